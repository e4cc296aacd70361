// ============================================================================
// sw_seq_issue_before.sv : sequencer issue before the equality room check
// ============================================================================

module sw_seq_issue_before #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    parameter type cmd_t = sw_build_pkg::cmd_t,
    parameter type nstat_t = sw_build_pkg::nstat_t,
    parameter type unload_t = sw_build_pkg::unload_t,
    parameter type beat_item_t = logic,
    parameter type ctrl_item_t = logic,
    localparam int unsigned POS_W = $clog2(CFG.beat_fifo_depth) + 1
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  beat_item_t         [                 1:0] beat_head,
    input  logic               [                 1:0] beat_valid,
    output logic               [                 1:0] beat_pop,
    input  ctrl_item_t                                ctrl_head,
    input  logic                                      ctrl_valid,
    output logic                                      ctrl_pop,
    input  logic                                      ctrl_hold,
    input  logic                                      skip_full,
    output logic                                      skip_issue,
    input  unload_t            [                 1:0] unload,
    input  logic               [                 1:0] done_pop,
    output logic               [sw_pkg::SW_PSN_W-1:0] rd_psn,
    output cmd_t                                      cmd,
    output logic               [                 1:0] unload_count,
    input  nstat_t                                    stat,
    output logic                                      rec_valid,
    output sw_pkg::sw_record_t                        rec,
    output logic                                      capture_pop,
    output logic                                      capture_active,
    output logic                                      capture_bank,
    output sw_pkg::sw_events_t                        events
);

  import sw_pkg::*;

  localparam int unsigned W = CFG.bus_width;
  localparam int unsigned WAIT = 2 * CFG.tree_levels + 3;
  localparam int unsigned WAIT_W = $clog2(WAIT + 1);
  localparam int unsigned SAMPLE = 2 * CFG.tree_levels + SW_NODE_VRD_LAT;
  localparam int unsigned HELD = SW_WINDOW;
  localparam int unsigned HELD_W = $clog2(HELD);

  typedef struct packed {
    logic       valid;
    logic       capture;
    logic       false_sync;
    sw_record_t rec;
  } rec_stage_t;

  // --------------------------------------------------------------------------
  // Capture window
  // --------------------------------------------------------------------------

  logic              window;
  logic [WAIT_W-1:0] window_count;
  logic              window_end;
  logic              stall;

  assign window_end = window && (window_count == WAIT_W'(WAIT)) && !stat.busy;
  assign stall      = window && !window_end;

  // --------------------------------------------------------------------------
  // Packets held in the node windows
  // --------------------------------------------------------------------------

  // Shifted packets whose done beat has not been unloaded, oldest in entry
  // 0. Unloads leave in PSN order, so only the oldest is compared, and the
  // list shifts down so that the compare starts from a flop. A done beat
  // leaves the list one cycle after its command, which only delays a shift
  // and keeps the unload release off the list's input.
  logic [    HELD-1:0][SW_PSN_W-1:0] held;
  logic [         1:0]               done_pop_q;
  logic [    HELD_W:0]               held_count;
  logic [    HELD_W:0]               held_keep;
  logic [SW_PSN_W-1:0]               held_gap;
  logic                              window_room;
  logic                              held_push;

  assign held_gap    = rd_psn - held[0];
  assign window_room = (held_count == '0) || (held_gap < SW_PSN_W'(HELD));
  assign held_keep   = held_count - (HELD_W + 1)'(done_pop_q);

  // --------------------------------------------------------------------------
  // Command choice
  // --------------------------------------------------------------------------

  logic [POS_W-1:0] beat_rd;
  logic             ctrl_due;
  logic             ctrl_between;
  logic             skip_wait;
  logic             pair_fits;
  logic             pair_ends;
  logic             send_ctrl;
  logic             send_pair;
  logic             send_single;

  assign ctrl_due = ctrl_valid && (ctrl_head.pos == beat_rd);
  assign ctrl_between = ctrl_valid && (ctrl_head.pos == beat_rd + 1'b1);
  assign skip_wait = ctrl_head.skip && ctrl_head.listed && skip_full;

  assign pair_fits = beat_valid[1] && !ctrl_between && !beat_head[1].frame &&
                     !(beat_head[0].ends && beat_head[1].ends);
  assign pair_ends = beat_head[0].ends || beat_head[1].ends;

  always_comb begin
    send_ctrl   = 1'b0;
    send_pair   = 1'b0;
    send_single = 1'b0;
    if (!stall) begin
      if (ctrl_due) begin
        send_ctrl = !skip_wait;
      end else if (beat_valid[0] && !ctrl_hold) begin
        if (pair_fits && (!pair_ends || window_room)) send_pair = 1'b1;
        else if (!beat_head[0].ends || window_room) send_single = 1'b1;
      end
    end
  end

  assign ctrl_pop    = send_ctrl;
  assign beat_pop    = send_pair ? 2'd2 : (send_single ? 2'd1 : 2'd0);
  assign skip_issue  = send_ctrl && ctrl_head.skip && ctrl_head.listed;
  assign capture_pop = send_ctrl && ctrl_head.capture;
  assign held_push   = (send_pair || send_single) && (send_pair ? pair_ends : beat_head[0].ends);

  // --------------------------------------------------------------------------
  // Command register
  // --------------------------------------------------------------------------

  cmd_t cmd_next;

  always_comb begin
    cmd_next = '0;
    if (send_ctrl) begin
      cmd_next.frame      = ctrl_head.frame;
      cmd_next.first      = ctrl_head.first;
      cmd_next.bank       = ctrl_head.bank;
      cmd_next.psn        = rd_psn;
      cmd_next.verdict    = ctrl_head.verdict;
      cmd_next.commit     = ctrl_head.commit;
      cmd_next.invalidate = ctrl_head.invalidate;
      cmd_next.capture    = ctrl_head.capture;
    end else if (send_pair || send_single) begin
      cmd_next.frame = beat_head[0].frame;
      cmd_next.first = beat_head[0].first;
      cmd_next.bank = beat_head[0].bank;
      cmd_next.nbeats = send_pair ? 2'd2 : 2'd1;
      cmd_next.data   = send_pair ? {beat_head[1].data, beat_head[0].data} :
                                    {{W{1'b0}}, beat_head[0].data};
      cmd_next.phase = beat_head[0].phase;
      cmd_next.psn = rd_psn;
      if (send_pair) begin
        cmd_next.ends     = pair_ends;
        cmd_next.has_next = beat_head[0].ends || beat_head[1].has_next;
      end else begin
        cmd_next.ends     = beat_head[0].ends;
        cmd_next.has_next = beat_head[0].has_next;
      end
    end
    cmd_next.unload = unload;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd          <= '0;
      unload_count <= '0;
      rd_psn       <= '0;
      beat_rd      <= '0;
      window       <= 1'b0;
      window_count <= '0;
      capture_bank <= 1'b0;
      held         <= '0;
      held_count   <= '0;
      done_pop_q   <= '0;
    end else begin
      cmd          <= cmd_next;
      unload_count <= 2'(unload[0].valid) + 2'(unload[1].valid);
      beat_rd      <= beat_rd + POS_W'(beat_pop);
      if (send_ctrl && ctrl_head.skip) begin
        rd_psn <= ctrl_head.psn + SW_PSN_W'(ctrl_head.skip_count);
      end else if (held_push) begin
        rd_psn <= rd_psn + 1'b1;
      end
      // The slot after the kept entries takes rd_psn in every cycle, and
      // only the count tells whether it was shifted, which keeps the issue
      // decision off the entries' enables
      for (int i = 0; i < HELD; i++) begin
        if (held_keep == (HELD_W + 1)'(i)) held[i] <= rd_psn;
        else if (i + 2 < HELD && done_pop_q == 2'd2) held[i] <= held[(i+2)%HELD];
        else if (i + 1 < HELD && done_pop_q == 2'd1) held[i] <= held[(i+1)%HELD];
      end
      held_count <= held_keep + (HELD_W + 1)'(held_push);
      done_pop_q <= done_pop;
      if (send_ctrl && ctrl_head.capture) begin
        window       <= 1'b1;
        window_count <= '0;
        capture_bank <= ctrl_head.bank;
      end else if (window_end) begin
        window <= 1'b0;
      end else if (window && (window_count != WAIT_W'(WAIT))) begin
        window_count <= window_count + 1'b1;
      end
    end
  end

  assign capture_active = window;

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------

  // A record waits until the merged cmp_fail of its verdict command is back,
  // then a LAST frame's record also waits for its capture outcome.
  rec_stage_t [SAMPLE:0] rec_q;
  rec_stage_t            rec_done;
  logic                  held_valid;
  sw_record_t            held_rec;
  logic                  outcome_known;
  logic                  outcome_timeout;
  logic                  outcome_now;
  logic                  outcome_flag;
  sw_cap_e               outcome_cap;

  assign outcome_now  = outcome_known || window_end;
  assign outcome_flag = outcome_known ? outcome_timeout : stat.timeout;
  assign outcome_cap  = outcome_flag ? SW_CAP_TIMEOUT : SW_CAP_CAPTURED;

  always_comb begin
    rec_done              = rec_q[SAMPLE];
    rec_done.rec.cmp_fail = stat.cmp_fail;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_q           <= '0;
      held_valid      <= 1'b0;
      held_rec        <= '0;
      outcome_known   <= 1'b0;
      outcome_timeout <= 1'b0;
      rec_valid       <= 1'b0;
      rec             <= '0;
    end else begin
      rec_q[0]         <= '0;
      rec_q[0].valid   <= send_ctrl && ctrl_head.record;
      rec_q[0].capture    <= ctrl_head.capture;
      rec_q[0].false_sync <= ctrl_head.false_sync;
      rec_q[0].rec        <= ctrl_head.rec;
      for (int i = 1; i <= SAMPLE; i++) rec_q[i] <= rec_q[i-1];

      rec_valid <= 1'b0;
      if (window_end) begin
        outcome_known   <= 1'b1;
        outcome_timeout <= stat.timeout;
      end

      if (held_valid && outcome_now) begin
        rec_valid     <= 1'b1;
        rec           <= held_rec;
        rec.cap       <= outcome_cap;
        held_valid    <= 1'b0;
        outcome_known <= 1'b0;
      end else if (rec_done.valid && !rec_done.capture) begin
        rec_valid <= 1'b1;
        rec       <= rec_done.rec;
      end else if (rec_done.valid && outcome_now) begin
        rec_valid     <= 1'b1;
        rec           <= rec_done.rec;
        rec.cap       <= outcome_cap;
        outcome_known <= 1'b0;
      end else if (rec_done.valid) begin
        held_valid <= 1'b1;
        held_rec   <= rec_done.rec;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events         <= '0;
      events.capture <= window_end;
      events.timeout <= window_end && stat.timeout;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic send_any;

  assign send_any = send_ctrl || send_pair || send_single;

  a_one_end_per_command :
  assert property (@(posedge clk) disable iff (!rst_n)
    send_pair |-> !(beat_head[0].ends && beat_head[1].ends));
  a_no_command_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) stall |-> !send_any);
  a_capture_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd.capture |=> cmd.nbeats == '0 && !cmd.frame && !cmd.verdict);
  a_skip_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    send_ctrl && ctrl_head.skip |-> ctrl_head.psn == rd_psn);
  a_window_four :
  assert property (@(posedge clk) disable iff (!rst_n) held_count <= (HELD_W + 1)'(HELD));
  a_window_room :
  assert property (@(posedge clk) disable iff (!rst_n) held_push |-> window_room);
  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n) held_count >= (HELD_W + 1)'(done_pop_q));
  a_unload_order :
  assert property (@(posedge clk) disable iff (!rst_n) unload[1].valid |-> unload[0].valid);
  a_record_not_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) held_valid |-> !rec_done.valid);
  a_capture_has_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    send_ctrl && ctrl_head.capture |-> ctrl_head.record && ctrl_head.verdict);
  logic                rec_seen;
  logic [SW_SEQ_W-1:0] rec_last_seq;
  logic                rec_stray;
  logic                rec_false_sync;

  // The record of a cut provisional frame leaves the reference frame as it
  // was, as does a CUT record without a frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rec_false_sync <= 1'b0;
    else if (held_valid && outcome_now) rec_false_sync <= 1'b0;
    else if (rec_done.valid && (!rec_done.capture || outcome_now)) rec_false_sync <= rec_done.false_sync;
  end

  assign rec_stray = (rec.cut && !rec.crc_error) || rec_false_sync;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_seen     <= 1'b0;
      rec_last_seq <= '0;
    end else if (rec_valid && !rec_stray) begin
      rec_seen     <= 1'b1;
      rec_last_seq <= rec.seq;
    end
  end

  a_records_in_frame_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid && rec_seen && (rec.miss != 4'd15) && !rec_stray |->
      rec.seq == rec_last_seq + 1'b1 + SW_SEQ_W'(rec.miss));
  a_false_sync_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid && rec_false_sync |->
      rec.cut && rec.crc_error && rec.miss == '0 && rec.cap == SW_CAP_NONE && !rec.adopt);
  a_cut_record_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid && rec.cut && !rec.crc_error |->
      !rec.adopt && !rec.overrun && !rec.cmp_fail && rec.miss == '0 && rec.cap == SW_CAP_NONE);
  a_outcome_consumed :
  assert property (@(posedge clk) disable iff (!rst_n) window_end |-> !outcome_known);
`endif

endmodule
