// ============================================================================
// sw_psn_cover.sv : test plan cover points bound into sw_psn
// ============================================================================

module sw_psn_cover #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG
) (
    input logic clk,
    input logic rst_n,
    input logic tck,
    input logic trst_n,
    input logic repair_done,
    input sw_pkg::sw_mem_req_t [CFG.num_mems-1:0] mem_req,
    input sw_pkg::sw_mem_rsp_t [CFG.num_mems-1:0] mem_rsp
);

  localparam int unsigned NODES = CFG.num_nodes;
  localparam int unsigned CHAINS = CFG.max_chains;
  localparam int unsigned GROUPS = CFG.num_groups;
  localparam int unsigned MAILBOXES = 1 + CFG.num_nodes + CFG.num_groups;
  localparam int unsigned MEMBERS = CFG.mems_per_group;

  // The names below reach into sw_psn from the bound instance, so no
  // generate block here may share a name with one of sw_psn.

  // --------------------------------------------------------------------------
  // Node, mailbox and group summaries
  // --------------------------------------------------------------------------

  logic [    NODES-1:0] timeout_request;
  logic [    NODES-1:0] timeout_release;
  logic [    NODES-1:0] log_full;
  logic [    NODES-1:0] len_refused;
  logic [    NODES-1:0] clear_with_commit;
  logic [MAILBOXES-1:0] busy_capture;
  logic [MAILBOXES-1:0] go_while_busy;
  logic [MAILBOXES-1:0] reset_capture;
  logic [   GROUPS-1:0] bist_done;

  for (genvar n = 0; n < NODES; n++) begin : g_cover_node
    assign timeout_request[n] = g_node[n].u_node.u_capture.handshake_timeout &&
        g_node[n].u_node.u_capture.req_capture;
    assign timeout_release[n] = g_node[n].u_node.u_capture.handshake_timeout &&
        !g_node[n].u_node.u_capture.req_capture;
    assign log_full[n] = g_node[n].u_node.log_full;
    assign len_refused[n] = g_node[n].u_node.u_regs.len_refused;
    assign clear_with_commit[n] = g_node[n].u_node.u_cmp.clear &&
        g_node[n].u_node.u_cmp.commit_now;
  end

  for (genvar i = 0; i < MAILBOXES; i++) begin : g_cover_mailbox
    assign busy_capture[i] = u_tap_cfg.g_mailbox[i].u_mailbox.capture &&
        u_tap_cfg.g_mailbox[i].u_mailbox.open && u_tap_cfg.g_mailbox[i].u_mailbox.busy;
    assign go_while_busy[i] = u_tap_cfg.g_mailbox[i].u_mailbox.update &&
        u_tap_cfg.g_mailbox[i].u_mailbox.open && u_tap_cfg.g_mailbox[i].u_mailbox.segment[0] &&
        u_tap_cfg.g_mailbox[i].u_mailbox.busy;
    assign reset_capture[i] = u_tap_cfg.g_mailbox[i].u_mailbox.capture &&
        u_tap_cfg.g_mailbox[i].u_mailbox.open && u_tap_cfg.g_mailbox[i].u_mailbox.clk_in_reset;
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_cover_group
    assign bist_done[g] = g_group[g].u_bist_group.done_irq;
  end

  // --------------------------------------------------------------------------
  // Transparent runs, from the group registers and the memory ports
  // --------------------------------------------------------------------------

  localparam int unsigned PHASE_HOLD_WAIT = 12;
  localparam int unsigned PHASE_PREDICT = 13;
  localparam int unsigned PHASE_TEST = 14;

  logic [GROUPS-1:0]      tp_abort_wait_low;
  logic [GROUPS-1:0]      tp_abort_wait_high;
  logic [GROUPS-1:0]      tp_abort_predict;
  logic [GROUPS-1:0]      tp_abort_test;
  logic [GROUPS-1:0]      tp_abort_boundary;
  logic [GROUPS-1:0]      tp_wait_low;
  logic [GROUPS-1:0]      tp_wait_high;
  logic [GROUPS-1:0][9:0] tp_result;

  for (genvar g = 0; g < GROUPS; g++) begin : g_cover_transparent
    logic       abort;
    logic       waiting;
    logic       hold;
    logic       hold_ack;
    logic       corner;
    int unsigned memory;
    int unsigned rows;
    int unsigned cols;

    assign abort = g_group[g].u_bist_group.u_regs.abort;
    assign waiting = g_group[g].u_bist_group.u_regs.run_transparent &&
        g_group[g].u_bist_group.u_regs.phase == 4'(PHASE_HOLD_WAIT);
    assign memory = g * MEMBERS + int'(g_group[g].u_bist_group.u_regs.current_mem);
    assign hold = mem_req[memory].hold;
    assign hold_ack = mem_rsp[memory].hold_ack;
    assign rows = int'(CFG.geom_rows[memory%4]);
    assign cols = int'(CFG.geom_cols[memory%4]);

    // The first or the last address of a memory, where an element starts or ends
    assign corner = mem_req[memory].en && ((mem_req[memory].row == '0 && mem_req[memory].col == '0) ||
        (int'(mem_req[memory].row) == rows - 1 && int'(mem_req[memory].col) == cols - 1));

    assign tp_wait_low[g] = waiting && !hold && hold_ack;
    assign tp_wait_high[g] = waiting && hold && !hold_ack;
    assign tp_abort_wait_low[g] = abort && tp_wait_low[g];
    assign tp_abort_wait_high[g] = abort && tp_wait_high[g];
    assign tp_abort_predict[g] = abort && g_group[g].u_bist_group.u_regs.phase == 4'(PHASE_PREDICT);
    assign tp_abort_test[g] = abort && g_group[g].u_bist_group.u_regs.phase == 4'(PHASE_TEST);
    assign tp_abort_boundary[g] = tp_abort_test[g] && corner;

    for (genvar code = 5; code <= 9; code++) begin : g_code
      logic [MEMBERS-1:0] holds_code;
      for (genvar i = 0; i < MEMBERS; i++) begin : g_member
        assign holds_code[i] = g_group[g].u_bist_group.u_regs.mem_result[i][3:0] == 4'(code);
      end
      assign tp_result[g][code] = |holds_code;
    end
    assign tp_result[g][4:0] = '0;
  end

  // --------------------------------------------------------------------------
  // Node modes, from the node ports
  // --------------------------------------------------------------------------

  // A shift counts for a mode only when the banks of the last two frame starts give the
  // node the same map entry, because the last shifts of a frame can follow the next
  // frame's start command.
  logic [NODES-1:0]      bank_now;
  logic [NODES-1:0]      bank_before;
  logic [NODES-1:0][3:0] mode_shift;
  logic [NODES-1:0][3:0] q_shift;
  logic [NODES-1:0]      masked_shift;
  logic [NODES-1:0]      masked_x;

  for (genvar n = 0; n < NODES; n++) begin : g_cover_mode
    sw_build_pkg::nmap_t map_now;
    sw_build_pkg::nmap_t map_before;
    logic [CHAINS-1:0]   xmask_now;
    logic [CHAINS-1:0]   xmask_before;
    logic                steady;
    logic                shift;
    logic [CHAINS-1:0]   in_count;
    logic [CHAINS-1:0]   masked;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_now[n]    <= 1'b0;
        bank_before[n] <= 1'b0;
      end else if (g_node[n].u_node.cmd.frame) begin
        bank_now[n]    <= g_node[n].u_node.cmd.bank;
        bank_before[n] <= bank_now[n];
      end
    end

    assign map_now    = g_node[n].u_node.nmap[bank_now[n]];
    assign map_before = g_node[n].u_node.nmap[bank_before[n]];
    assign xmask_now    = g_node[n].u_node.xmask[bank_now[n]];
    assign xmask_before = g_node[n].u_node.xmask[bank_before[n]];
    assign steady     = map_now.enable && map_now == map_before && xmask_now == xmask_before;
    assign shift      = steady && g_node[n].u_node.core_req.shift;
    assign in_count   = {CHAINS{1'b1}} >> (CHAINS - int'(map_now.count));
    assign masked     = xmask_now & in_count;

    for (genvar m = 0; m < 4; m++) begin : g_mode
      assign mode_shift[n][m] = shift && {map_now.compress, map_now.compare} == 2'(m);
      assign q_shift[n][m]    = shift && map_now.compress && map_now.qlog == 2'(m);
    end

    assign masked_shift[n] = shift && map_now.compress && masked != '0;
    assign masked_x[n]     = masked_shift[n] && $isunknown(g_node[n].u_node.core_rsp.scan_out & masked);
  end

  // --------------------------------------------------------------------------
  // Framer
  // --------------------------------------------------------------------------

  c_prov_pass :
  cover property (@(posedge clk) disable iff (!rst_n) u_framer.s_cmd_idle);

  c_prov_fail_hunt :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_framer.swap && !u_framer.adopt_accept && !u_framer.held_adopt);

  c_prov_fail_adopt :
  cover property (@(posedge clk) disable iff (!rst_n) u_framer.swap && u_framer.adopt_accept);

  c_prov_fail_held :
  cover property (@(posedge clk) disable iff (!rst_n) u_framer.held_adopt);

  c_hunt_adopt :
  cover property (@(posedge clk) disable iff (!rst_n) u_framer.adopt_accept && !u_framer.swap);

  c_adopt_pass :
  cover property (@(posedge clk) disable iff (!rst_n) u_framer.adopt_done);

  c_lock_loss :
  cover property (@(posedge clk) disable iff (!rst_n) u_framer.lock_loss);

  c_header_reject :
  cover property (@(posedge clk) disable iff (!rst_n) u_framer.header_reject);

  c_crc_error :
  cover property (@(posedge clk) disable iff (!rst_n) u_shift_seq.events.crc_err);

  c_missing_frame :
  cover property (@(posedge clk) disable iff (!rst_n) u_shift_seq.events.missing);

  c_hunt_expired :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(u_framer.hunt_expired));

  // --------------------------------------------------------------------------
  // Sequencer
  // --------------------------------------------------------------------------

  c_pair_with_end :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_shift_seq.cmd.nbeats == 2'd2 && u_shift_seq.cmd.ends);

  c_end_held_by_egress :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_shift_seq.u_issue.beat_valid[0] && u_shift_seq.u_issue.beat_head[0].ends &&
    !u_shift_seq.u_issue.window_room && !u_shift_seq.u_issue.stall);

  c_skip :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_shift_seq.u_issue.send_ctrl && u_shift_seq.u_issue.ctrl_head.skip);

  c_run_waits_input :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_shift_seq.u_unload.run_active && u_shift_seq.u_unload.run_current &&
    !u_shift_seq.u_unload.run_one_ready);

  c_invalidate :
  cover property (@(posedge clk) disable iff (!rst_n) u_shift_seq.cmd.invalidate);

  c_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) u_shift_seq.events.overrun);

  c_capture :
  cover property (@(posedge clk) disable iff (!rst_n) u_shift_seq.events.capture);

  c_capture_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) u_shift_seq.events.timeout);

  c_suppressed :
  cover property (@(posedge clk) disable iff (!rst_n) u_shift_seq.events.suppressed);

  c_abandoned :
  cover property (@(posedge clk) disable iff (!rst_n) u_shift_seq.events.abandoned);

  // --------------------------------------------------------------------------
  // Nodes
  // --------------------------------------------------------------------------

  c_timeout_ack_rise :
  cover property (@(posedge clk) disable iff (!rst_n) |timeout_request);

  c_timeout_ack_fall :
  cover property (@(posedge clk) disable iff (!rst_n) |timeout_release);

  c_fail_log_full :
  cover property (@(posedge clk) disable iff (!rst_n) |log_full);

  c_chain_len_refused :
  cover property (@(posedge clk) disable iff (!rst_n) |len_refused);

  c_clear_with_commit :
  cover property (@(posedge clk) disable iff (!rst_n) |clear_with_commit);

  // --------------------------------------------------------------------------
  // Node modes
  // --------------------------------------------------------------------------

  c_shift_stream :
  cover property (@(posedge clk) disable iff (!rst_n) |(mode_shift & {NODES{4'b0001}}));

  c_shift_compare :
  cover property (@(posedge clk) disable iff (!rst_n) |(mode_shift & {NODES{4'b0010}}));

  c_shift_compressed_stream :
  cover property (@(posedge clk) disable iff (!rst_n) |(mode_shift & {NODES{4'b0100}}));

  c_shift_compressed_compare :
  cover property (@(posedge clk) disable iff (!rst_n) |(mode_shift & {NODES{4'b1000}}));

  c_compress_q1 :
  cover property (@(posedge clk) disable iff (!rst_n) |(q_shift & {NODES{4'b0001}}));

  c_compress_q2 :
  cover property (@(posedge clk) disable iff (!rst_n) |(q_shift & {NODES{4'b0010}}));

  c_compress_q4 :
  cover property (@(posedge clk) disable iff (!rst_n) |(q_shift & {NODES{4'b0100}}));

  c_compress_q8 :
  cover property (@(posedge clk) disable iff (!rst_n) |(q_shift & {NODES{4'b1000}}));

  c_compress_masked :
  cover property (@(posedge clk) disable iff (!rst_n) |masked_shift);

  c_compress_masked_x :
  cover property (@(posedge clk) disable iff (!rst_n) |masked_x);

  // --------------------------------------------------------------------------
  // Egress
  // --------------------------------------------------------------------------

  c_record_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) u_egress.events.rec_ovf);

  // --------------------------------------------------------------------------
  // Slot scheduler
  // --------------------------------------------------------------------------

  c_bank_write_in_use :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_slot_sched.take && u_slot_sched.cfg_req.write && u_slot_sched.in_bank &&
    u_slot_sched.in_use[u_slot_sched.req_bank]);

  c_bank_write_at_accept :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_slot_sched.take && u_slot_sched.cfg_req.write && u_slot_sched.in_bank &&
    u_slot_sched.accept_valid && (u_slot_sched.accept_bank == u_slot_sched.req_bank) &&
    !u_slot_sched.in_use[u_slot_sched.req_bank]);

  c_commit_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_slot_sched.take && u_slot_sched.cfg_req.write && u_slot_sched.is_ctrl &&
    u_slot_sched.commit_refused);

  c_bank_err_plen :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_slot_sched.finish && u_slot_sched.finish_code == 4'd1);

  c_bank_err_patlen :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_slot_sched.finish && u_slot_sched.finish_code == 4'd2);

  c_node_err_count :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_slot_sched.finish && u_slot_sched.finish_code == 4'd3);

  c_node_err_slot :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_slot_sched.finish && u_slot_sched.finish_code == 4'd4);

  c_node_err_overlap :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_slot_sched.finish && u_slot_sched.finish_code == 4'd5);

  c_lencheck_fail :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_slot_sched.finish && u_slot_sched.finish_code == 4'd6);

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  c_apb_and_tap :
  cover property (@(posedge clk) disable iff (!rst_n) u_regs.apb_want && u_regs.tap_want);

  c_irq_set_and_clear :
  cover property (@(posedge clk) disable iff (!rst_n) |(u_regs.irq_set & u_regs.irq_clear));

  // --------------------------------------------------------------------------
  // TAP and configuration network
  // --------------------------------------------------------------------------

  c_mailbox_busy_capture :
  cover property (@(posedge tck) disable iff (!trst_n) |busy_capture);

  c_mailbox_go_while_busy :
  cover property (@(posedge tck) disable iff (!trst_n) |go_while_busy);

  c_mailbox_reset_capture :
  cover property (@(posedge tck) disable iff (!trst_n) |reset_capture);

  c_mailbox_lost :
  cover property (@(posedge tck) disable iff (!trst_n)
    u_tap_cfg.result_load && u_tap_cfg.result_lost);

  // --------------------------------------------------------------------------
  // In-system source
  // --------------------------------------------------------------------------

  c_src_refetch :
  cover property (@(posedge clk) disable iff (!rst_n) u_axi_src.refetch);

  c_src_hold :
  cover property (@(posedge clk) disable iff (!rst_n) u_axi_src.active && u_axi_src.hold);

  c_src_check_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_axi_src.run_error && u_axi_src.error_code == 3'd1);

  c_src_resp_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_axi_src.run_error && u_axi_src.error_code == 3'd2);

  c_src_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_axi_src.run_error && u_axi_src.error_code == 3'd3);

  c_src_abort :
  cover property (@(posedge clk) disable iff (!rst_n) u_axi_src.run_aborted);

  // --------------------------------------------------------------------------
  // Memory test and repair
  // --------------------------------------------------------------------------

  c_power_up_load :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(repair_done));

  c_bist_run_done :
  cover property (@(posedge clk) disable iff (!rst_n) |bist_done);

  // --------------------------------------------------------------------------
  // Transparent March test
  // --------------------------------------------------------------------------

  c_tp_pass :
  cover property (@(posedge clk) disable iff (!rst_n) |(tp_result & {GROUPS{10'h020}}));

  c_tp_fail :
  cover property (@(posedge clk) disable iff (!rst_n) |(tp_result & {GROUPS{10'h040}}));

  c_tp_hold_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) |(tp_result & {GROUPS{10'h080}}));

  c_tp_hold_lost :
  cover property (@(posedge clk) disable iff (!rst_n) |(tp_result & {GROUPS{10'h100}}));

  c_tp_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) |(tp_result & {GROUPS{10'h200}}));

  c_tp_wait_ack_low :
  cover property (@(posedge clk) disable iff (!rst_n) |tp_wait_low);

  c_tp_wait_ack_high :
  cover property (@(posedge clk) disable iff (!rst_n) |tp_wait_high);

  c_tp_abort_wait_low :
  cover property (@(posedge clk) disable iff (!rst_n) |tp_abort_wait_low);

  c_tp_abort_wait_high :
  cover property (@(posedge clk) disable iff (!rst_n) |tp_abort_wait_high);

  c_tp_abort_predict :
  cover property (@(posedge clk) disable iff (!rst_n) |tp_abort_predict);

  c_tp_abort_test :
  cover property (@(posedge clk) disable iff (!rst_n) |tp_abort_test);

  c_tp_abort_boundary :
  cover property (@(posedge clk) disable iff (!rst_n) |tp_abort_boundary);

endmodule

bind sw_psn sw_psn_cover #(.CFG(CFG)) u_cover (.*);
