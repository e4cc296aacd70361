-f rtl/sched/sw_shift_seq.f
dv/unit/seq/tb_seq_pkg.sv
dv/unit/seq/tb_seq.sv
