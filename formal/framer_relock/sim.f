+incdir+rtl
rtl/sw_pkg.sv
formal/sw_build_pkg_formal.sv
rtl/framer/sw_crc32c.sv
rtl/framer/sw_delin.sv
rtl/framer/sw_frame_candidate.sv
rtl/framer/sw_frame_tracker.sv
rtl/framer/sw_frame_line.sv
rtl/framer/sw_framer.sv
formal/framer_relock/sw_framer_relock.sv
formal/framer_relock/sw_framer_relock_tb.sv
