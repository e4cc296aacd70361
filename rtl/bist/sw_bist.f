+incdir+rtl
rtl/sw_pkg.sv
rtl/build/large/sw_build_pkg.sv
rtl/bist/sw_bist_pkg.sv
rtl/bist/sw_bira_store.sv
rtl/bist/sw_bira.sv
rtl/bist/sw_bist_walk.sv
rtl/bist/sw_bist_transparent.sv
rtl/bist/sw_bist_seq.sv
rtl/bist/sw_bist_hold.sv
rtl/bist/sw_bist_results.sv
rtl/bist/sw_bist_regs.sv
rtl/bist/sw_bist_group.sv
rtl/bist/sw_repair_chain.sv
