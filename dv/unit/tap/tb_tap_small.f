--timescale 1ns/1ps
+incdir+rtl
+incdir+dv/common
rtl/sw_pkg.sv
rtl/build/small/sw_build_pkg.sv
rtl/common/sw_sync.sv
rtl/common/sw_rst_sync.sv
rtl/tap/sw_tap_ctrl.sv
rtl/tap/sw_tap_mailbox.sv
rtl/tap/sw_tap_xfer.sv
rtl/tap/sw_tap_cfg.sv
dv/common/sw_tap_if.sv
dv/unit/tap/tb_tap_pkg.sv
dv/unit/tap/tb_tap.sv
