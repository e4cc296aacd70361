--timescale 1ns/1ps
-f rtl/tap/sw_tap_cfg.f
+incdir+dv/common
dv/common/sw_tap_if.sv
dv/unit/tap/tb_tap_pkg.sv
dv/unit/tap/tb_tap.sv
