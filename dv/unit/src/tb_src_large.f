--timescale 1ns/1ps
+incdir+rtl
rtl/sw_pkg.sv
rtl/build/large/sw_build_pkg.sv
rtl/common/sw_fifo.sv
rtl/common/sw_ram_sp.sv
rtl/framer/sw_crc32c.sv
rtl/framer/sw_delin.sv
rtl/framer/sw_frame_candidate.sv
rtl/framer/sw_frame_tracker.sv
rtl/framer/sw_frame_line.sv
rtl/framer/sw_framer.sv
rtl/src/sw_axi_rd.sv
rtl/src/sw_src_regs.sv
rtl/src/sw_src_fetch.sv
rtl/src/sw_src_out.sv
rtl/src/sw_src_pins.sv
rtl/src/sw_axi_src.sv
dv/common/sw_axi_mem_model.sv
dv/unit/src/src_if.sv
dv/unit/src/tb_src_pkg.sv
dv/unit/src/tb_src.sv
