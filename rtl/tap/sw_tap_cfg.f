+incdir+rtl
rtl/sw_pkg.sv
rtl/build/large/sw_build_pkg.sv
rtl/common/sw_sync.sv
rtl/common/sw_rst_sync.sv
rtl/tap/sw_tap_ctrl.sv
rtl/tap/sw_tap_mailbox.sv
rtl/tap/sw_tap_xfer.sv
rtl/tap/sw_tap_cfg.sv
