--timescale 1ns/1ps
-f rtl/egress/sw_egress.f
dv/unit/egress/egress_if.sv
dv/unit/egress/tb_egress_pkg.sv
dv/unit/egress/tb_egress.sv
