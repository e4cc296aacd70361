// ============================================================================
// lint/verilator.vlt : Verilator lint waivers
// ============================================================================

`verilator_config

// ----------------------------------------------------------------------------
// Packages
// ----------------------------------------------------------------------------

// The package constants serve both builds, the register header and the
// testbench, so each build reads only part of them.
lint_off -rule UNUSEDPARAM -file "*/sw_pkg.sv"

// The build-dependent sizes are declared once for all units, and no unit reads
// every one of them.
lint_off -rule UNUSEDPARAM -file "*/sw_types.svh"

// ----------------------------------------------------------------------------
// Resets
// ----------------------------------------------------------------------------

// The concurrent assertions sample the resets on the clock, which Verilator
// counts as a synchronous use. The logic itself uses them only as
// asynchronous resets. This holds for the reset of the TAP crossing's ready
// flag as well. Outside synthesis the synchronized resets leave their
// synchronizers through an OR, so the warning names them and not the flops.
lint_off -rule SYNCASYNCNET -file "*/sw_psn.sv" -match "*'rst_n'"
lint_off -rule SYNCASYNCNET -file "*/sw_psn.sv" -match "*'trst_n'"
lint_off -rule SYNCASYNCNET -file "*/sw_psn.sv" -match "*'sw_psn.clk_rst_n'"
lint_off -rule SYNCASYNCNET -file "*/sw_psn.sv" -match "*'sw_psn.tck_rst_n'"
lint_off -rule SYNCASYNCNET -file "*/sw_tap_xfer.sv" -match "*.u_xfer.ready_rst_in'"
lint_off -rule SYNCASYNCNET -file "*/sw_tap_xfer.sv" -match "*.u_xfer.ready_rst_n'"

// The last flop of a release synchronizer is the asynchronous reset of its
// domain and is loaded from the flop before it, which is the intended use.
lint_off -rule SYNCASYNCNET -file "*/sw_rst_sync.sv" -match "*_rst_sync.stage'"

// ----------------------------------------------------------------------------
// Bits without a use
// ----------------------------------------------------------------------------

// No register depends on the APB4 protection level, so PPROT is not decoded.
lint_off -rule UNUSEDSIGNAL -file "*/sw_regs.sv" -match "*'apb_req'[2:0]"

// Bits 29:23 of a node map register are reserved and never stored.
lint_off -rule UNUSEDSIGNAL -file "*/sw_slot_sched.sv" -match "*'wval'[29:23]"

// Verdicts bypass the delay line through the verdict queue, so the delayed
// verdict bits are not read.
lint_off -rule UNUSEDSIGNAL -file "*/sw_seq_ingest.sv" -match "*'d'[2:0]"

// The control queue is read one item per cycle, so its second head is open.
lint_off -rule UNUSEDSIGNAL -file "*/sw_shift_seq.sv" -match "*'ctrl_head'*"
lint_off -rule UNUSEDSIGNAL -file "*/sw_shift_seq.sv" -match "*'ctrl_valid'[1]"

// The egress closes a frame after its last payload beat and its own CRC
// beats, so the input end-of-frame flag is not read.
lint_off -rule UNUSEDSIGNAL -file "*/sw_egress.sv" -match "*'in'[*"

// ----------------------------------------------------------------------------
// Outputs read only by assertions
// ----------------------------------------------------------------------------

// These submodule outputs feed only the assertions, which the synthesis pass
// leaves out.
lint_off -rule UNUSEDSIGNAL -file "*/sw_framer.sv" -match "*'trk_idle'"
lint_off -rule UNUSEDSIGNAL -file "*/sw_egress.sv" -match "*'frame_full'"
lint_off -rule UNUSEDSIGNAL -file "*/sw_egress.sv" -match "*'replay_valid'"
lint_off -rule UNUSEDSIGNAL -file "*/sw_egress.sv" -match "*'out_full'"
lint_off -rule UNUSEDSIGNAL -file "*/sw_node.sv" -match "*'capture_window'"

// The window entries' valid bits and banks exist for the checks that an
// unload of a shifted packet finds its entry, so only assertions read them.
lint_off -rule UNUSEDSIGNAL -file "*/sw_node_resp.sv" -match "*'entry_valid'"
lint_off -rule UNUSEDSIGNAL -file "*/sw_node_resp.sv" -match "*'entry_bank'"
lint_off -rule UNUSEDSIGNAL -file "*/sw_egress.sv" -match "*'frame_count'"
lint_off -rule UNUSEDSIGNAL -file "*/sw_egress.sv" -match "*'replay_count'"
lint_off -rule UNUSEDSIGNAL -file "*/sw_egress.sv" -match "*'out_count'"

// Burst tracker occupancy and head length feed the RLAST and depth checks.
lint_off -rule UNUSEDSIGNAL -file "*/sw_axi_rd.sv" -match "*'track_count'"
lint_off -rule UNUSEDSIGNAL -file "*/sw_axi_rd.sv" -match "*'head_len'"

// The group controller checks with these that the pipeline and the analysis
// are idle when it starts them.
lint_off -rule UNUSEDSIGNAL -file "*/sw_bist_group.sv" -match "*'seq_busy'"
lint_off -rule UNUSEDSIGNAL -file "*/sw_bist_group.sv" -match "*'bira_busy'"

// The frame buffer reads ahead only into free stage entries.
lint_off -rule UNUSEDSIGNAL -file "*/sw_src_out.sv" -match "*'stage_full'"

// Every read uses ID 0, so RID is only compared by an assertion.
lint_off -rule UNUSEDSIGNAL -file "*/sw_axi_rd.sv" -match "*'axi_rsp'[38:35]"

// The false sync flag of a record feeds only the record order check.
lint_off -rule UNUSEDSIGNAL -file "*/sw_seq_issue.sv" -match "*'rec_done'[20]"
