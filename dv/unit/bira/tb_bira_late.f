--timescale 1ns/1ps
+incdir+rtl
rtl/sw_pkg.sv
rtl/build/large/sw_build_pkg.sv
rtl/bist/sw_bira_store.sv
rtl/bist/sw_bira.sv
dv/unit/bira/bira_if.sv
dv/unit/bira/tb_bira_pkg.sv
dv/unit/bira/tb_bira.sv
dv/unit/bira/tb_bira_late.sv
