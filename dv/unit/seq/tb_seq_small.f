+incdir+rtl
rtl/sw_pkg.sv
rtl/build/small/sw_build_pkg.sv
rtl/common/sw_ram_1r1w.sv
rtl/common/sw_pair_queue.sv
rtl/sched/sw_seq_ingest.sv
rtl/sched/sw_seq_unload.sv
rtl/sched/sw_seq_issue.sv
rtl/sched/sw_shift_seq.sv
dv/unit/seq/tb_seq_pkg.sv
dv/unit/seq/tb_seq.sv
