--timescale 1ns/1ps
+incdir+rtl
rtl/sw_pkg.sv
rtl/build/small/sw_build_pkg.sv
rtl/common/sw_ram_1r1w.sv
rtl/common/sw_fifo.sv
rtl/common/sw_ram_fifo.sv
rtl/common/sw_pair_queue.sv
rtl/framer/sw_crc32c.sv
rtl/egress/sw_egress.sv
dv/unit/egress/egress_if.sv
dv/unit/egress/tb_egress_pkg.sv
dv/unit/egress/tb_egress.sv
