+incdir+rtl
rtl/sw_pkg.sv
rtl/build/large/sw_build_pkg.sv
rtl/bist/sw_repair_chain.sv
