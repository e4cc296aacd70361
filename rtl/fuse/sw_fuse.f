+incdir+rtl
rtl/sw_pkg.sv
rtl/build/large/sw_build_pkg.sv
rtl/common/sw_ram_1r1w.sv
rtl/framer/sw_crc32c.sv
rtl/fuse/sw_secded_enc.sv
rtl/fuse/sw_secded_dec.sv
rtl/fuse/sw_fuse_regs.sv
rtl/fuse/sw_fuse_collect.sv
rtl/fuse/sw_fuse_send.sv
rtl/fuse/sw_fuse_load.sv
rtl/fuse/sw_fuse_program.sv
rtl/fuse/sw_fuse_ctrl.sv
