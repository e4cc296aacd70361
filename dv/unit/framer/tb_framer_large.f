--timescale 1ns/1ps
-f rtl/framer/sw_framer.f
dv/unit/framer/tb_framer_if.sv
dv/unit/framer/tb_framer_pkg.sv
dv/unit/framer/tb_framer_tests_pkg.sv
dv/unit/framer/tb_framer.sv
