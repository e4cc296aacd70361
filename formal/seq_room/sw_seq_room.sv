// ============================================================================
// sw_seq_room.sv : sequencer issue equal before and after the room change
// ============================================================================

// Queue items as the shift sequencer declares them
package sw_seq_room_pkg;

  import sw_pkg::*;
  import sw_build_pkg::*;

  localparam int unsigned POS_W = $clog2(SW_CFG.beat_fifo_depth) + 1;

  typedef struct packed {
    logic [W-1:0]       data;
    logic [PHASE_W-1:0] phase;
    logic               ends;
    logic               has_next;
    logic               frame;
    logic               first;
    logic               bank;
  } beat_item_t;

  typedef struct packed {
    logic [POS_W-1:0]      pos;
    logic                  frame;
    logic                  first;
    logic                  bank;
    logic                  skip;
    logic                  listed;
    logic [SW_PSN_W-1:0]   psn;
    logic [SW_COUNT_W-1:0] skip_count;
    logic                  verdict;
    logic                  commit;
    logic                  invalidate;
    logic                  capture;
    logic                  record;
    logic                  false_sync;
    sw_record_t            rec;
  } ctrl_item_t;

endpackage

module sw_seq_room
  import sw_pkg::*;
  import sw_build_pkg::*;
  import sw_seq_room_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input beat_item_t    [1:0] beat_head,
    input logic          [1:0] beat_valid,
    input ctrl_item_t          ctrl_head,
    input logic                ctrl_valid,
    input logic                ctrl_hold,
    input logic                skip_full,
    input unload_t       [1:0] unload,
    input logic          [1:0] done_pop,
    input nstat_t              stat
);

  localparam int unsigned HELD = SW_WINDOW;

  // --------------------------------------------------------------------------
  // Both designs
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic          [1:0] beat_pop;
    logic                ctrl_pop;
    logic                skip_issue;
    logic [SW_PSN_W-1:0] rd_psn;
    cmd_t                cmd;
    logic          [1:0] unload_count;
    logic                rec_valid;
    sw_record_t          rec;
    logic                capture_pop;
    logic                capture_active;
    logic                capture_bank;
    sw_events_t          events;
  } issue_out_t;

  issue_out_t out_before;
  issue_out_t out_after;

  sw_seq_issue_before #(
      .CFG        (SW_CFG),
      .cmd_t      (cmd_t),
      .nstat_t    (nstat_t),
      .unload_t   (unload_t),
      .beat_item_t(beat_item_t),
      .ctrl_item_t(ctrl_item_t)
  ) u_before (
      .clk           (clk),
      .rst_n         (rst_n),
      .beat_head     (beat_head),
      .beat_valid    (beat_valid),
      .beat_pop      (out_before.beat_pop),
      .ctrl_head     (ctrl_head),
      .ctrl_valid    (ctrl_valid),
      .ctrl_pop      (out_before.ctrl_pop),
      .ctrl_hold     (ctrl_hold),
      .skip_full     (skip_full),
      .skip_issue    (out_before.skip_issue),
      .unload        (unload),
      .done_pop      (done_pop),
      .rd_psn        (out_before.rd_psn),
      .cmd           (out_before.cmd),
      .unload_count  (out_before.unload_count),
      .stat          (stat),
      .rec_valid     (out_before.rec_valid),
      .rec           (out_before.rec),
      .capture_pop   (out_before.capture_pop),
      .capture_active(out_before.capture_active),
      .capture_bank  (out_before.capture_bank),
      .events        (out_before.events)
  );

  sw_seq_issue #(
      .CFG        (SW_CFG),
      .cmd_t      (cmd_t),
      .nstat_t    (nstat_t),
      .unload_t   (unload_t),
      .beat_item_t(beat_item_t),
      .ctrl_item_t(ctrl_item_t)
  ) u_after (
      .clk           (clk),
      .rst_n         (rst_n),
      .beat_head     (beat_head),
      .beat_valid    (beat_valid),
      .beat_pop      (out_after.beat_pop),
      .ctrl_head     (ctrl_head),
      .ctrl_valid    (ctrl_valid),
      .ctrl_pop      (out_after.ctrl_pop),
      .ctrl_hold     (ctrl_hold),
      .skip_full     (skip_full),
      .skip_issue    (out_after.skip_issue),
      .unload        (unload),
      .done_pop      (done_pop),
      .rd_psn        (out_after.rd_psn),
      .cmd           (out_after.cmd),
      .unload_count  (out_after.unload_count),
      .stat          (stat),
      .rec_valid     (out_after.rec_valid),
      .rec           (out_after.rec),
      .capture_pop   (out_after.capture_pop),
      .capture_active(out_after.capture_active),
      .capture_bank  (out_after.capture_bank),
      .events        (out_after.events)
  );

  // --------------------------------------------------------------------------
  // Lemmas
  // --------------------------------------------------------------------------

  // The registers that both designs share, and the held entries of the later
  // design against the earlier PSN plus the distance d. Entries at and above
  // the held count are stale in both designs and left out.
  logic same_state;
  logic held_reach;
  logic done_held;

  assign same_state = u_before.beat_rd == u_after.beat_rd &&
                      u_before.window_count == u_after.window_count &&
                      u_before.held_count == u_after.held_count &&
                      u_before.done_pop_q == u_after.done_pop_q &&
                      u_before.rec_q == u_after.rec_q &&
                      u_before.held_valid == u_after.held_valid &&
                      u_before.held_rec == u_after.held_rec &&
                      u_before.outcome_known == u_after.outcome_known &&
                      u_before.outcome_timeout == u_after.outcome_timeout;

  always_comb begin
    held_reach = 1'b1;
    for (int i = 0; i < HELD; i++)
      for (int d = 0; d < HELD; d++)
        if (i < u_before.held_count)
          held_reach &= (u_after.held[i][d] == u_before.held[i] + SW_PSN_W'(d));
  end

  // The unload side never releases more done packets than the list holds,
  // the rule that both designs assert as a_done_held.
  assign done_held = u_before.held_count >= u_before.done_pop_q;

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

`ifdef FORMAL
  logic init_q = 1'b0;

  always_ff @(posedge clk) init_q <= 1'b1;

  always_comb begin
    if (!init_q) assume (!rst_n);
    else assume (rst_n);
    if (rst_n) assume (done_held);
  end

  always_comb begin
    if (rst_n) begin
      a_same_beat_pop : assert (out_before.beat_pop == out_after.beat_pop);
      a_same_ctrl_pop : assert (out_before.ctrl_pop == out_after.ctrl_pop);
      a_same_skip_issue : assert (out_before.skip_issue == out_after.skip_issue);
      a_same_rd_psn : assert (out_before.rd_psn == out_after.rd_psn);
      a_same_cmd : assert (out_before.cmd == out_after.cmd);
      a_same_unload_count : assert (out_before.unload_count == out_after.unload_count);
      a_same_rec_valid : assert (out_before.rec_valid == out_after.rec_valid);
      a_same_rec : assert (out_before.rec == out_after.rec);
      a_same_capture_pop : assert (out_before.capture_pop == out_after.capture_pop);
      a_same_capture_active : assert (out_before.capture_active == out_after.capture_active);
      a_same_capture_bank : assert (out_before.capture_bank == out_after.capture_bank);
      a_same_events : assert (out_before.events == out_after.events);
      a_same_state : assert (same_state);
      a_held_reach : assert (held_reach);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_window_full : cover (u_before.held_count == HELD);
      c_room_refused : cover (u_before.held_count != '0 && !u_before.window_room &&
                              beat_valid[0] && beat_head[0].ends);
      c_push_behind : cover (u_before.held_count != '0 && u_before.held_push);
    end
  end
`else
  m_done_held : assume property (@(posedge clk) rst_n |-> done_held);
  a_same_beat_pop :
  assert property (@(posedge clk) rst_n |-> out_before.beat_pop == out_after.beat_pop);
  a_same_ctrl_pop :
  assert property (@(posedge clk) rst_n |-> out_before.ctrl_pop == out_after.ctrl_pop);
  a_same_skip_issue :
  assert property (@(posedge clk) rst_n |-> out_before.skip_issue == out_after.skip_issue);
  a_same_rd_psn :
  assert property (@(posedge clk) rst_n |-> out_before.rd_psn == out_after.rd_psn);
  a_same_cmd :
  assert property (@(posedge clk) rst_n |-> out_before.cmd == out_after.cmd);
  a_same_unload_count :
  assert property (@(posedge clk) rst_n |-> out_before.unload_count == out_after.unload_count);
  a_same_rec_valid :
  assert property (@(posedge clk) rst_n |-> out_before.rec_valid == out_after.rec_valid);
  a_same_rec :
  assert property (@(posedge clk) rst_n |-> out_before.rec == out_after.rec);
  a_same_capture_pop :
  assert property (@(posedge clk) rst_n |-> out_before.capture_pop == out_after.capture_pop);
  a_same_capture_active :
  assert property (@(posedge clk) rst_n |-> out_before.capture_active == out_after.capture_active);
  a_same_capture_bank :
  assert property (@(posedge clk) rst_n |-> out_before.capture_bank == out_after.capture_bank);
  a_same_events :
  assert property (@(posedge clk) rst_n |-> out_before.events == out_after.events);
  a_same_state : assert property (@(posedge clk) rst_n |-> same_state);
  a_held_reach : assert property (@(posedge clk) rst_n |-> held_reach);
`endif

endmodule
