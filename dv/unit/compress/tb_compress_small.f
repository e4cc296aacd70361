--timescale 1ns/1ps
+incdir+rtl
rtl/sw_pkg.sv
rtl/build/small/sw_build_pkg.sv
rtl/node/sw_node_decomp.sv
rtl/node/sw_node_compact.sv
dv/unit/compress/tb_compress.sv
