+incdir+rtl
rtl/sw_pkg.sv
rtl/build/large/sw_build_pkg.sv
rtl/framer/sw_crc32c.sv
rtl/framer/sw_delin.sv
rtl/framer/sw_frame_candidate.sv
rtl/framer/sw_frame_tracker.sv
rtl/framer/sw_frame_line.sv
rtl/framer/sw_framer.sv
