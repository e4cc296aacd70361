+incdir+rtl
rtl/sw_pkg.sv
rtl/build/large/sw_build_pkg.sv
rtl/regs/sw_regs.sv
