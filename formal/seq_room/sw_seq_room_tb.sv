// ============================================================================
// sw_seq_room_tb.sv : random stimulus for the window room harness
// ============================================================================

module sw_seq_room_tb;

  import sw_pkg::*;
  import sw_build_pkg::*;
  import sw_seq_room_pkg::*;

  localparam int unsigned TRIALS = 400;
  localparam int unsigned TRIAL_CYCLES = 400;
  localparam int unsigned SKIP_MAX = 15;

  logic             clk;
  logic             rst_n;
  beat_item_t [1:0] beat_head;
  logic       [1:0] beat_valid;
  ctrl_item_t       ctrl_head;
  logic             ctrl_valid;
  logic             ctrl_hold;
  logic             skip_full;
  unload_t    [1:0] unload;
  logic       [1:0] done_pop;
  nstat_t           stat;

  sw_seq_room u_harness (
      .clk       (clk),
      .rst_n     (rst_n),
      .beat_head (beat_head),
      .beat_valid(beat_valid),
      .ctrl_head (ctrl_head),
      .ctrl_valid(ctrl_valid),
      .ctrl_hold (ctrl_hold),
      .skip_full (skip_full),
      .unload    (unload),
      .done_pop  (done_pop),
      .stat      (stat)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  logic [SW_SEQ_W-1:0] next_seq;
  int unsigned         pushes_behind;
  int unsigned         refusals;
  int unsigned         full_windows;
  int unsigned         skips;
  int unsigned         passed;
  int unsigned         failed;

  task automatic pick_beats();
    for (int b = 0; b < 2; b++) begin
      beat_head[b].data     = W'({$urandom, $urandom});
      beat_head[b].phase    = PHASE_W'($urandom);
      beat_head[b].ends     = ($urandom_range(2) == 0);
      beat_head[b].has_next = 1'($urandom_range(1));
      beat_head[b].frame    = ($urandom_range(3) == 0);
      beat_head[b].first    = 1'($urandom_range(1));
      beat_head[b].bank     = 1'($urandom_range(1));
    end
    beat_valid[0] = ($urandom_range(3) != 0);
    beat_valid[1] = beat_valid[0] && ($urandom_range(1) == 1);
  endtask

  // A skip names the read PSN, as the shift sequencer's control items do,
  // and records count on in SEQ order.
  task automatic pick_ctrl();
    ctrl_head            = '0;
    ctrl_valid           = ($urandom_range(3) == 0);
    case ($urandom_range(3))
      0:       ctrl_head.pos = u_harness.u_after.beat_rd;
      1:       ctrl_head.pos = u_harness.u_after.beat_rd + 1'b1;
      default: ctrl_head.pos = POS_W'($urandom);
    endcase
    ctrl_head.frame      = 1'($urandom_range(1));
    ctrl_head.first      = 1'($urandom_range(1));
    ctrl_head.bank       = 1'($urandom_range(1));
    ctrl_head.skip       = ($urandom_range(3) == 0);
    ctrl_head.listed     = 1'($urandom_range(1));
    ctrl_head.psn        = ctrl_head.skip ? u_harness.out_after.rd_psn : SW_PSN_W'($urandom);
    ctrl_head.skip_count = SW_COUNT_W'($urandom_range(SKIP_MAX));
    ctrl_head.verdict    = 1'($urandom_range(1));
    ctrl_head.commit     = 1'($urandom_range(1));
    ctrl_head.invalidate = ($urandom_range(7) == 0);
    ctrl_head.capture    = ($urandom_range(7) == 0);
    ctrl_head.record     = 1'($urandom_range(1));
    if (ctrl_head.capture) begin
      ctrl_head.record  = 1'b1;
      ctrl_head.verdict = 1'b1;
    end
    ctrl_head.rec           = sw_record_t'({$urandom, $urandom});
    ctrl_head.rec.cut       = 1'b0;
    ctrl_head.rec.miss      = SW_MISS_W'($urandom_range(3));
    ctrl_head.rec.seq       = next_seq + SW_SEQ_W'(ctrl_head.rec.miss);
    ctrl_head.rec.cap       = SW_CAP_NONE;
  endtask

  task automatic pick_unload();
    for (int u = 0; u < 2; u++) unload[u] = unload_t'({$urandom, $urandom});
    unload[0].valid = 1'($urandom_range(1));
    unload[1].valid = unload[0].valid && ($urandom_range(1) == 1);
  endtask

  // --------------------------------------------------------------------------
  // Trials
  // --------------------------------------------------------------------------

  initial begin
    rst_n         = 1'b0;
    beat_head     = '0;
    beat_valid    = '0;
    ctrl_head     = '0;
    ctrl_valid    = 1'b0;
    ctrl_hold     = 1'b0;
    skip_full     = 1'b0;
    unload        = '0;
    done_pop      = '0;
    stat          = '0;
    pushes_behind = 0;
    refusals      = 0;
    full_windows  = 0;
    skips         = 0;
    passed        = 0;
    failed        = 0;

    for (int trial = 0; trial < TRIALS; trial++) begin
      int mismatches;
      int drain;
      rst_n    = 1'b0;
      next_seq = '0;
      drain    = $urandom_range(3);
      repeat (2) @(posedge clk);
      #1 rst_n = 1'b1;

      mismatches = 0;
      repeat (TRIAL_CYCLES) begin
        int room;
        @(negedge clk);
        pick_beats();
        pick_ctrl();
        pick_unload();
        ctrl_hold = ($urandom_range(7) == 0);
        skip_full = ($urandom_range(3) == 0);
        stat      = nstat_t'($urandom);
        stat.busy = ($urandom_range(3) == 0);

        // Done packets leave at most as fast as the list fills, at a rate
        // that the trial's drain setting slows down
        #1;
        room     = u_harness.u_before.held_keep + u_harness.u_before.held_push;
        done_pop = 2'($urandom_range((room > 2) ? 2 : room));
        if ($urandom_range(drain) != 0) done_pop = '0;

        #1;
        if (u_harness.out_before !== u_harness.out_after) mismatches++;
        if (u_harness.u_before.held_count != '0 && u_harness.u_before.held_push) pushes_behind++;
        if (u_harness.u_before.held_count != '0 && !u_harness.u_before.window_room) refusals++;
        if (u_harness.u_before.held_count == SW_WINDOW) full_windows++;
        if (u_harness.out_before.skip_issue) skips++;
        if (u_harness.out_before.ctrl_pop && ctrl_head.record)
          next_seq = ctrl_head.rec.seq + 1'b1;
      end
      if (mismatches == 0) passed++;
      else failed++;
    end

    $display("window room trials: %0d, pushes behind a held packet %0d, refusals %0d",
             TRIALS, pushes_behind, refusals);
    $display("full windows %0d, skips %0d", full_windows, skips);
    if (refusals == 0) $error("the room check never refused");
    if (full_windows == 0) $error("the window never filled");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
