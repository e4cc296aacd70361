--timescale 1ns/1ps
+incdir+rtl
rtl/sw_pkg.sv
rtl/build/small/sw_build_pkg.sv
rtl/framer/sw_crc32c.sv
rtl/framer/sw_delin.sv
rtl/framer/sw_frame_candidate.sv
rtl/framer/sw_frame_tracker.sv
rtl/framer/sw_frame_line.sv
rtl/framer/sw_framer.sv
dv/unit/framer/tb_framer_if.sv
dv/unit/framer/tb_framer_pkg.sv
dv/unit/framer/tb_framer_tests_pkg.sv
dv/unit/framer/tb_framer.sv
