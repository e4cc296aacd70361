--timescale 1ns/1ps
+incdir+rtl
rtl/sw_pkg.sv
rtl/build/small/sw_build_pkg.sv
rtl/bist/sw_bist_pkg.sv
rtl/bist/sw_bist_walk.sv
rtl/bist/sw_bist_transparent.sv
rtl/bist/sw_bist_seq.sv
dv/unit/bist/tb_bist_example.sv
