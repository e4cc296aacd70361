+incdir+rtl
rtl/sw_pkg.sv
rtl/build/large/sw_build_pkg.sv
rtl/common/sw_fifo.sv
rtl/common/sw_ram_sp.sv
rtl/framer/sw_crc32c.sv
rtl/src/sw_axi_rd.sv
rtl/src/sw_src_regs.sv
rtl/src/sw_src_fetch.sv
rtl/src/sw_src_out.sv
rtl/src/sw_src_pins.sv
rtl/src/sw_axi_src.sv
