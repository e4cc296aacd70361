# ============================================================================
# seq_room.sby : sequencer window room check against the subtraction
# ============================================================================

[tasks]
large
small
cover

[options]
large: mode prove
large: depth 4
small: mode prove
small: depth 4
cover: mode cover
cover: depth 20

[engines]
large: smtbmc bitwuzla
small: smtbmc bitwuzla
cover: smtbmc yices

[script]
large: read_slang -D FORMAL -D SYNTHESIS --top sw_seq_room sw_pkg.sv sw_build_pkg_large.sv sw_seq_issue.sv sw_seq_issue_before.sv sw_seq_room.sv
~large: read_slang -D FORMAL -D SYNTHESIS --top sw_seq_room sw_pkg.sv sw_build_pkg_small.sv sw_seq_issue.sv sw_seq_issue_before.sv sw_seq_room.sv
prep -top sw_seq_room

[files]
../../rtl/sw_pkg.sv
../../rtl/sw_types.svh
../../rtl/sw_ring_tables.svh
sw_build_pkg_large.sv ../../rtl/build/large/sw_build_pkg.sv
sw_build_pkg_small.sv ../../rtl/build/small/sw_build_pkg.sv
../../rtl/sched/sw_seq_issue.sv
sw_seq_issue_before.sv
sw_seq_room.sv
