+incdir+rtl
rtl/sw_pkg.sv
rtl/build/small/sw_build_pkg.sv
rtl/sched/sw_seq_issue.sv
formal/seq_room/sw_seq_issue_before.sv
formal/seq_room/sw_seq_room.sv
formal/seq_room/sw_seq_room_tb.sv
