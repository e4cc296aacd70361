--timescale 1ns/1ps
+incdir+rtl
rtl/sw_pkg.sv
rtl/build/large/sw_build_pkg.sv
rtl/bist/sw_repair_chain.sv
dv/unit/chain/tb_chain.sv
