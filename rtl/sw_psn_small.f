+incdir+rtl
rtl/sw_pkg.sv
rtl/build/small/sw_build_pkg.sv
rtl/common/sw_sync.sv
rtl/common/sw_rst_sync.sv
rtl/common/sw_clk_gate.sv
rtl/common/sw_ram_1r1w.sv
rtl/common/sw_ram_sp.sv
rtl/common/sw_fifo.sv
rtl/common/sw_ram_fifo.sv
rtl/common/sw_pair_queue.sv
rtl/common/sw_tree_fanout.sv
rtl/common/sw_tree_merge.sv
rtl/framer/sw_crc32c.sv
rtl/framer/sw_delin.sv
rtl/framer/sw_frame_candidate.sv
rtl/framer/sw_frame_tracker.sv
rtl/framer/sw_frame_line.sv
rtl/framer/sw_framer.sv
rtl/sched/sw_slot_sched.sv
rtl/sched/sw_seq_ingest.sv
rtl/sched/sw_seq_unload.sv
rtl/sched/sw_seq_issue.sv
rtl/sched/sw_shift_seq.sv
rtl/node/sw_node_decomp.sv
rtl/node/sw_node_compact.sv
rtl/node/sw_node_cmp.sv
rtl/node/sw_node_regs.sv
rtl/node/sw_node_resp.sv
rtl/node/sw_node_capture.sv
rtl/node/sw_node.sv
rtl/egress/sw_egress.sv
rtl/regs/sw_regs.sv
rtl/tap/sw_tap_ctrl.sv
rtl/tap/sw_tap_mailbox.sv
rtl/tap/sw_tap_xfer.sv
rtl/tap/sw_tap_cfg.sv
rtl/src/sw_axi_rd.sv
rtl/src/sw_src_regs.sv
rtl/src/sw_src_fetch.sv
rtl/src/sw_src_out.sv
rtl/src/sw_src_pins.sv
rtl/src/sw_axi_src.sv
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
rtl/fuse/sw_secded_enc.sv
rtl/fuse/sw_secded_dec.sv
rtl/fuse/sw_fuse_regs.sv
rtl/fuse/sw_fuse_collect.sv
rtl/fuse/sw_fuse_send.sv
rtl/fuse/sw_fuse_load.sv
rtl/fuse/sw_fuse_program.sv
rtl/fuse/sw_fuse_ctrl.sv
rtl/top/sw_psn.sv
