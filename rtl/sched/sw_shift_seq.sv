// ============================================================================
// sw_shift_seq.sv : shift sequencer with stimulus and unload queues
// ============================================================================

module sw_shift_seq #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    parameter type bank_t = sw_build_pkg::bank_t,
    parameter type fstream_t = sw_build_pkg::fstream_t,
    parameter type cmd_t = sw_build_pkg::cmd_t,
    parameter type unload_t = sw_build_pkg::unload_t,
    parameter type nstat_t = sw_build_pkg::nstat_t,
    parameter type ebeat_t = sw_build_pkg::ebeat_t,
    parameter type eunload_t = sw_build_pkg::eunload_t,
    parameter type ecredit_t = sw_build_pkg::ecredit_t
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  fstream_t                 in,
    input  bank_t              [1:0] bank,
    output cmd_t                     cmd,
    input  nstat_t                   stat,
    output ebeat_t                   ebeat,
    output eunload_t                 eunload,
    input  ecredit_t                 ecredit,
    input  logic               [1:0] egress_in_use,
    output logic                     rec_valid,
    output sw_pkg::sw_record_t       rec,
    output logic               [1:0] in_use,
    output logic                     pattern_open,
    output logic                     capture_active,
    output sw_pkg::sw_events_t       events
);

  import sw_pkg::*;

  localparam int unsigned W = CFG.bus_width;
  localparam int unsigned PHASE_W = $clog2(CFG.packet_max);
  localparam int unsigned BEAT_DEPTH = CFG.beat_fifo_depth;
  localparam int unsigned CTRL_DEPTH = CFG.ctrl_depth;
  localparam int unsigned UNLOAD_DEPTH = CFG.unload_depth;
  localparam int unsigned POS_W = $clog2(BEAT_DEPTH) + 1;
  localparam int unsigned BEAT_COUNT_W = $clog2(BEAT_DEPTH + 1);
  localparam int unsigned CTRL_COUNT_W = $clog2(CTRL_DEPTH + 1);
  localparam int unsigned UNLOAD_COUNT_W = $clog2(UNLOAD_DEPTH + 1);
  localparam int unsigned RUN_W = $clog2(UNLOAD_DEPTH) + 1;
  localparam int unsigned RUN_BEATS_W = SW_COUNT_W + PHASE_W + 1;
  localparam int unsigned FLIGHT_W = 5;

  // --------------------------------------------------------------------------
  // Queue items
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic [W-1:0]       data;
    logic [PHASE_W-1:0] phase;
    logic               ends;
    logic               has_next;
    logic               frame;
    logic               first;
    logic               bank;
  } beat_item_t;

  // pos is the number of beats written before the item, so the item is
  // issued once the read side has taken exactly those beats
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

  // A run stands for count beats of skipped packets from phase and psn to
  // the end of its frame. full marks the run of a fully overrun frame, and
  // listed a run whose skip enters the skip list.
  typedef struct packed {
    logic                   run;
    logic                   bank;
    logic [PHASE_W-1:0]     phase;
    logic [SW_PSN_W-1:0]    psn;
    logic [SW_PSN_W-1:0]    psn_last;
    logic                   has_next;
    logic                   done;
    logic [RUN_BEATS_W-1:0] count;
    logic                   listed;
    logic                   full;
  } unload_item_t;

  // --------------------------------------------------------------------------
  // Write side
  // --------------------------------------------------------------------------

  logic                              beat_push;
  beat_item_t                        beat_item;
  logic                              ctrl_push;
  ctrl_item_t                        ctrl_item;
  ctrl_item_t                        ctrl_entry;
  logic                              unload_push;
  unload_item_t                      unload_item;
  logic         [  BEAT_COUNT_W-1:0] beat_count;
  logic         [  CTRL_COUNT_W-1:0] ctrl_count;
  logic         [UNLOAD_COUNT_W-1:0] unload_count;
  logic         [         POS_W-1:0] beat_wr;
  logic         [         RUN_W-1:0] run_wr;
  logic                              run_open;
  logic         [   RUN_BEATS_W-1:0] run_arrived;
  logic                              capture_pop;
  logic         [               1:0] handoff;
  logic                              open_bank;
  sw_events_t                        ingest_events;
  logic                              ctrl_push_q;
  ctrl_item_t                        ctrl_entry_q;
  logic                              ctrl_hold;
  logic         [  CTRL_COUNT_W-1:0] ctrl_taken;

  sw_seq_ingest #(
      .CFG          (CFG),
      .bank_t       (bank_t),
      .fstream_t    (fstream_t),
      .ebeat_t      (ebeat_t),
      .beat_item_t  (beat_item_t),
      .ctrl_item_t  (ctrl_item_t),
      .unload_item_t(unload_item_t)
  ) u_ingest (
      .clk         (clk),
      .rst_n       (rst_n),
      .in          (in),
      .bank        (bank),
      .beat_count  (beat_count),
      .ctrl_count  (ctrl_taken),
      .unload_count(unload_count),
      .capture_pop (capture_pop),
      .beat_push   (beat_push),
      .beat_item   (beat_item),
      .ctrl_push   (ctrl_push),
      .ctrl_item   (ctrl_item),
      .unload_push (unload_push),
      .unload_item (unload_item),
      .run_wr      (run_wr),
      .run_open    (run_open),
      .run_arrived (run_arrived),
      .ebeat       (ebeat),
      .handoff     (handoff),
      .pattern_open(pattern_open),
      .open_bank   (open_bank),
      .events      (ingest_events)
  );

  always_comb begin
    ctrl_entry     = ctrl_item;
    ctrl_entry.pos = beat_wr;
  end

  // Control items pass a register on their way into the queue, because the
  // end rules are too deep to reach the queue's storage in the same cycle.
  // Beats wait while an item is on its way, so none overtakes it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_wr      <= '0;
      ctrl_push_q  <= 1'b0;
      ctrl_entry_q <= '0;
    end else begin
      beat_wr     <= beat_wr + POS_W'(beat_push);
      ctrl_push_q <= ctrl_push;
      if (ctrl_push) ctrl_entry_q <= ctrl_entry;
    end
  end

  assign ctrl_taken = ctrl_count + CTRL_COUNT_W'(ctrl_push_q);

  // --------------------------------------------------------------------------
  // Queues
  // --------------------------------------------------------------------------

  beat_item_t   [1:0] beat_head;
  logic         [1:0] beat_valid;
  logic         [1:0] beat_pop;
  ctrl_item_t   [1:0] ctrl_head;
  logic         [1:0] ctrl_valid;
  logic               ctrl_pop;
  unload_item_t [1:0] unload_head;
  logic         [1:0] unload_valid;
  logic         [1:0] unload_pop;

  sw_pair_queue #(
      .T    (beat_item_t),
      .DEPTH(BEAT_DEPTH),
      .BANKS(2)
  ) u_beat_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (beat_push),
      .push_data (beat_item),
      .count     (beat_count),
      .head      (beat_head),
      .head_valid(beat_valid),
      .pop       (beat_pop)
  );

  sw_pair_queue #(
      .T    (ctrl_item_t),
      .DEPTH(CTRL_DEPTH),
      .BANKS(1)
  ) u_ctrl_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (ctrl_push_q),
      .push_data (ctrl_entry_q),
      .count     (ctrl_count),
      .head      (ctrl_head),
      .head_valid(ctrl_valid),
      .pop       ({1'b0, ctrl_pop})
  );

  assign ctrl_hold = !ctrl_valid[0] && (ctrl_push_q || ctrl_count != '0);

  sw_pair_queue #(
      .T    (unload_item_t),
      .DEPTH(UNLOAD_DEPTH),
      .BANKS(2)
  ) u_unload_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (unload_push),
      .push_data (unload_item),
      .count     (unload_count),
      .head      (unload_head),
      .head_valid(unload_valid),
      .pop       (unload_pop)
  );

  // --------------------------------------------------------------------------
  // Unload release
  // --------------------------------------------------------------------------

  logic                   skip_full;
  logic                   skip_issue;
  unload_t [         1:0] unload;
  logic    [         1:0] done_pop;
  logic    [SW_PSN_W-1:0] rd_psn;

  sw_seq_unload #(
      .CFG          (CFG),
      .bank_t       (bank_t),
      .unload_t     (unload_t),
      .unload_item_t(unload_item_t)
  ) u_unload (
      .clk          (clk),
      .rst_n        (rst_n),
      .bank         (bank),
      .head         (unload_head),
      .head_valid   (unload_valid),
      .pop          (unload_pop),
      .rd_psn       (rd_psn),
      .skip_issue   (skip_issue),
      .skip_psn     (ctrl_head[0].psn),
      .skip_count   (ctrl_head[0].skip_count),
      .skip_full    (skip_full),
      .run_wr       (run_wr),
      .run_open     (run_open),
      .run_arrived  (run_arrived),
      .credit_return(ecredit.credit),
      .unload       (unload),
      .done_pop     (done_pop)
  );

  // --------------------------------------------------------------------------
  // Command issue
  // --------------------------------------------------------------------------

  logic             capture_bank;
  logic       [1:0] unload_count_q;
  sw_events_t       issue_events;

  sw_seq_issue #(
      .CFG        (CFG),
      .cmd_t      (cmd_t),
      .nstat_t    (nstat_t),
      .unload_t   (unload_t),
      .beat_item_t(beat_item_t),
      .ctrl_item_t(ctrl_item_t)
  ) u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .beat_head     (beat_head),
      .beat_valid    (beat_valid),
      .beat_pop      (beat_pop),
      .ctrl_head     (ctrl_head[0]),
      .ctrl_valid    (ctrl_valid[0]),
      .ctrl_pop      (ctrl_pop),
      .ctrl_hold     (ctrl_hold),
      .skip_full     (skip_full),
      .skip_issue    (skip_issue),
      .unload        (unload),
      .done_pop      (done_pop),
      .rd_psn        (rd_psn),
      .cmd           (cmd),
      .unload_count  (unload_count_q),
      .stat          (stat),
      .rec_valid     (rec_valid),
      .rec           (rec),
      .capture_pop   (capture_pop),
      .capture_active(capture_active),
      .capture_bank  (capture_bank),
      .events        (issue_events)
  );

  always_comb begin
    eunload       = '0;
    eunload.count = unload_count_q;
  end

  // --------------------------------------------------------------------------
  // Banks in use
  // --------------------------------------------------------------------------

  // Frames per bank from the descriptor at the input until the egress has
  // taken the sync beat, or to the end item of an adopted frame. The count
  // falls one cycle after the hand-off so that it overlaps the egress's own
  // in_use, which is registered.
  logic [1:0][FLIGHT_W-1:0] flight;
  logic [1:0]               flight_inc;
  logic [1:0]               handoff_q;

  always_comb begin
    for (int b = 0; b < 2; b++) flight_inc[b] = in.desc_valid && (in.desc.bank == 1'(b));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight    <= '0;
      handoff_q <= '0;
      in_use    <= '0;
    end else begin
      handoff_q <= handoff;
      for (int b = 0; b < 2; b++) begin
        flight[b] <= flight[b] + FLIGHT_W'(flight_inc[b]) - FLIGHT_W'(handoff_q[b]);
        in_use[b] <= (flight[b] != '0) || flight_inc[b] || egress_in_use[b] ||
            (pattern_open && (open_bank == 1'(b))) ||
            (capture_active && (capture_bank == 1'(b)));
      end
    end
  end

  assign events = ingest_events | issue_events;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_beat_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_push |-> beat_count < BEAT_COUNT_W'(BEAT_DEPTH));
  a_ctrl_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_push_q |-> ctrl_count < CTRL_COUNT_W'(CTRL_DEPTH));
  a_beats_behind_items :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_pop != '0 && ctrl_valid[0] |-> POS_W'(ctrl_head[0].pos - (beat_wr - POS_W'(beat_count)))
      >= POS_W'(beat_pop));
  a_unload_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    unload_push |-> unload_count < UNLOAD_COUNT_W'(UNLOAD_DEPTH));
  a_ctrl_after_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_valid[0] |-> POS_W'(ctrl_head[0].pos - (beat_wr - POS_W'(beat_count))) <=
      POS_W'(BEAT_DEPTH));
  a_unload_beats_match :
  assert property (@(posedge clk) disable iff (!rst_n)
    eunload.count == 2'(cmd.unload[0].valid) + 2'(cmd.unload[1].valid));
  a_flight_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(flight[0] == '1 && flight_inc[0]) && !(flight[1] == '1 && flight_inc[1]));
  a_flight_handoff :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(flight[0] == '0 && handoff_q[0]) && !(flight[1] == '0 && handoff_q[1]));
`endif

endmodule
