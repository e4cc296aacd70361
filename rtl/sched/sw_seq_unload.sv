// ============================================================================
// sw_seq_unload.sv : unload release, run expansion and output credit
// ============================================================================

module sw_seq_unload #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    parameter type bank_t = sw_build_pkg::bank_t,
    parameter type unload_t = sw_build_pkg::unload_t,
    parameter type unload_item_t = logic,
    localparam int unsigned RUN_W = $clog2(CFG.unload_depth) + 1,
    localparam int unsigned RUN_BEATS_W = sw_pkg::SW_COUNT_W + $clog2(CFG.packet_max) + 1
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  bank_t        [                   1:0] bank,
    input  unload_item_t [                   1:0] head,
    input  logic         [                   1:0] head_valid,
    output logic         [                   1:0] pop,
    input  logic         [  sw_pkg::SW_PSN_W-1:0] rd_psn,
    input  logic                                  skip_issue,
    input  logic         [  sw_pkg::SW_PSN_W-1:0] skip_psn,
    input  logic         [sw_pkg::SW_COUNT_W-1:0] skip_count,
    output logic                                  skip_full,
    input  logic         [             RUN_W-1:0] run_wr,
    input  logic                                  run_open,
    input  logic         [       RUN_BEATS_W-1:0] run_arrived,
    input  logic                                  credit_return,
    output unload_t      [                   1:0] unload,
    output logic         [                   1:0] done_pop
);

  import sw_pkg::*;

  localparam int unsigned W = CFG.bus_width;
  localparam int unsigned PHASE_W = $clog2(CFG.packet_max);
  localparam int unsigned PLEN_W = PHASE_W + 1;
  localparam int unsigned SUM_W = PLEN_W + 2;
  localparam int unsigned OUT_DEPTH = CFG.out_depth;
  localparam int unsigned CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned SKIPS = 4;
  localparam int unsigned SKIP_W = $clog2(SKIPS);
  localparam logic [SW_PSN_W-1:0] HALF = SW_PSN_W'(1 << (SW_PSN_W - 1));

  typedef struct packed {
    logic [SW_PSN_W-1:0]   start;
    logic [SW_COUNT_W-1:0] count;
  } range_t;

  // Packet q has been shifted or skipped once the issue PSN lies past it
  function automatic logic behind(logic [SW_PSN_W-1:0] issue, logic [SW_PSN_W-1:0] q);
    return SW_PSN_W'(issue - q - 1'b1) < HALF;
  endfunction

  // --------------------------------------------------------------------------
  // Output credit
  // --------------------------------------------------------------------------

  logic [CREDIT_W-1:0] credit;
  logic [         1:0] issued;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit <= CREDIT_W'(OUT_DEPTH);
    end else begin
      credit <= credit - CREDIT_W'(issued) + CREDIT_W'(credit_return);
    end
  end

  // --------------------------------------------------------------------------
  // Skip list
  // --------------------------------------------------------------------------

  range_t [ SKIPS-1:0] skips;
  logic   [SKIP_W-1:0] skip_head;
  logic   [  SKIP_W:0] skip_fill;
  logic                skip_pop;
  range_t              skip_old;
  range_t              skip_young;

  assign skip_full  = (skip_fill == (SKIP_W + 1)'(SKIPS));
  assign skip_old   = skips[skip_head];
  assign skip_young = skips[skip_head+1'b1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skips     <= '0;
      skip_head <= '0;
      skip_fill <= '0;
    end else begin
      if (skip_issue)
        skips[skip_head+SKIP_W'(skip_fill)] <= '{start: skip_psn, count: skip_count};
      skip_head <= skip_head + SKIP_W'(skip_pop);
      skip_fill <= skip_fill + (SKIP_W + 1)'(skip_issue) - (SKIP_W + 1)'(skip_pop);
    end
  end

  // A queued beat can touch only a range whose run has not finished, and
  // those are the two oldest
  function automatic logic skipped(logic [SW_PSN_W-1:0] q, range_t old_range, range_t young_range,
                                   logic [SKIP_W:0] fill);
    logic in_old;
    logic in_young;
    in_old = (fill != '0) && (SW_PSN_W'(q - old_range.start) < SW_PSN_W'(old_range.count));
    in_young = (fill > (SKIP_W + 1)'(1)) &&
               (SW_PSN_W'(q - young_range.start) < SW_PSN_W'(young_range.count));
    return in_old || in_young;
  endfunction

  // --------------------------------------------------------------------------
  // Run expansion
  // --------------------------------------------------------------------------

  logic                      run_active;
  logic                      run_bank;
  logic                      run_listed;
  logic    [      SUM_W-1:0] run_less_one;
  logic    [      SUM_W-1:0] run_less_two;
  logic    [      SUM_W-1:0] run_less_both;
  logic    [    PHASE_W-1:0] run_phase;
  logic    [   SW_PSN_W-1:0] run_psn;
  logic    [RUN_BEATS_W-1:0] run_left;
  logic    [RUN_BEATS_W-1:0] run_taken;
  logic    [RUN_BEATS_W-1:0] run_taken_next;
  logic    [      RUN_W-1:0] run_loaded;
  logic                      run_current;
  logic                      run_one_ready;
  logic                      run_two_ready;
  logic                      run_left_one;
  logic                      run_left_two;
  logic    [            1:0] run_n;
  logic                      run_load;
  logic    [     PLEN_W-1:0] load_plen;
  logic                      run_finish;
  unload_t [            1:0] run_beat;
  logic    [    PHASE_W-1:0] step_phase     [2];
  logic    [   SW_PSN_W-1:0] step_psn       [2];

  // Only the run of the frame still arriving can outrun the ingest. The
  // arrival tests are equalities, because run_taken never passes
  // run_arrived, which keeps the wide subtractions off the path to run_n.
  assign run_current = run_open && (run_loaded == run_wr);
  assign run_one_ready = !run_current || (run_arrived != run_taken);
  assign run_two_ready = !run_current ||
                         ((run_arrived != run_taken) && (run_arrived != run_taken_next));
  assign run_left_one = (run_left == RUN_BEATS_W'(1));
  assign run_left_two = (run_left == RUN_BEATS_W'(2));

  // Beats of a run step the phase by W and the PSN at every packet end. The
  // phase sums for one and two beats, less zero, one or two packet lengths,
  // are formed side by side from offsets taken at the run load, so the
  // second wrap does not wait for the first. A sum is negative when its top
  // bit is set.
  logic [ PHASE_W-1:0] sum_one;
  logic [   SUM_W-1:0] sum_one_wrap;
  logic [ PHASE_W-1:0] sum_two;
  logic [   SUM_W-1:0] sum_two_wrap;
  logic [   SUM_W-1:0] sum_two_both;
  logic [ PHASE_W-1:0] reach_second;
  logic [   SUM_W-1:0] reach_second_wrap;
  logic                wrap_first;
  logic                wrap_second;
  logic [ PHASE_W-1:0] phase_second;
  logic [SW_PSN_W-1:0] psn_plus_one;
  logic [SW_PSN_W-1:0] psn_plus_two;

  assign sum_one           = run_phase + PHASE_W'(W);
  assign sum_one_wrap      = SUM_W'(run_phase) + run_less_one;
  assign sum_two           = run_phase + PHASE_W'(2 * W);
  assign sum_two_wrap      = SUM_W'(run_phase) + run_less_two;
  assign sum_two_both      = SUM_W'(run_phase) + run_less_both;

  assign wrap_first        = !sum_one_wrap[SUM_W-1];
  assign phase_second      = wrap_first ? PHASE_W'(sum_one_wrap) : sum_one;
  assign reach_second      = wrap_first ? PHASE_W'(sum_two_wrap) : sum_two;
  assign reach_second_wrap = wrap_first ? sum_two_both : sum_two_wrap;
  assign wrap_second       = !reach_second_wrap[SUM_W-1];
  assign psn_plus_one      = run_psn + 1'b1;
  assign psn_plus_two      = run_psn + SW_PSN_W'(2);

  always_comb begin
    step_phase[0] = phase_second;
    step_psn[0]   = wrap_first ? psn_plus_one : run_psn;
    step_phase[1] = wrap_second ? PHASE_W'(reach_second_wrap) : reach_second;
    case ({
      wrap_first, wrap_second
    })
      2'b11:   step_psn[1] = psn_plus_two;
      2'b00:   step_psn[1] = run_psn;
      default: step_psn[1] = psn_plus_one;
    endcase

    for (int i = 0; i < 2; i++) begin
      run_beat[i]       = '0;
      run_beat[i].valid = 1'b1;
      run_beat[i].bank  = run_bank;
    end
    run_beat[0].phase    = run_phase;
    run_beat[0].psn      = run_psn;
    run_beat[0].has_next = wrap_first && (sum_one_wrap != '0) && !run_left_one;
    run_beat[0].done     = wrap_first;
    run_beat[1].phase    = phase_second;
    run_beat[1].psn      = step_psn[0];
    run_beat[1].has_next = wrap_second && (reach_second_wrap != '0) && !run_left_two;
    run_beat[1].done     = wrap_second;
  end

  always_comb begin
    run_n = '0;
    if (run_active && run_one_ready && credit != '0) run_n = 2'd1;
    if (run_active && run_two_ready && !run_left_one && credit > CREDIT_W'(1)) run_n = 2'd2;
  end

  assign run_finish = (run_n == 2'd1 && run_left_one) || (run_n == 2'd2 && run_left_two);
  assign skip_pop = run_finish && run_listed;

  // A fully overrun frame has no skip ahead of its run, so its run starts
  // at once. Any other run waits until its skip has been issued.
  assign run_load = !run_active && head_valid[0] && head[0].run && (head[0].full || behind(
      rd_psn, head[0].psn
  ));
  assign load_plen = bank[head[0].bank].plen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_active     <= 1'b0;
      run_bank       <= 1'b0;
      run_listed     <= 1'b0;
      run_less_one   <= '0;
      run_less_two   <= '0;
      run_less_both  <= '0;
      run_phase      <= '0;
      run_psn        <= '0;
      run_left       <= '0;
      run_taken      <= '0;
      run_taken_next <= RUN_BEATS_W'(1);
      run_loaded     <= '0;
    end else begin
      if (run_load) begin
        run_active     <= 1'b1;
        run_bank       <= head[0].bank;
        run_listed     <= head[0].listed;
        run_less_one   <= SUM_W'(W) - SUM_W'(load_plen);
        run_less_two   <= SUM_W'(2 * W) - SUM_W'(load_plen);
        run_less_both  <= SUM_W'(2 * W) - (SUM_W'(load_plen) << 1);
        run_phase      <= head[0].phase;
        run_psn        <= head[0].psn;
        run_left       <= head[0].count;
        run_taken      <= '0;
        run_taken_next <= RUN_BEATS_W'(1);
        run_loaded     <= run_loaded + 1'b1;
      end else if (run_n != '0) begin
        run_phase      <= step_phase[run_n[1]];
        run_psn        <= step_psn[run_n[1]];
        run_left       <= run_n[1] ? run_left - RUN_BEATS_W'(2) : run_left - RUN_BEATS_W'(1);
        run_taken      <= run_n[1] ? run_taken_next + 1'b1 : run_taken_next;
        run_taken_next <= run_n[1] ? run_taken_next + RUN_BEATS_W'(2) : run_taken_next + 1'b1;
        if (run_finish) run_active <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Beat release
  // --------------------------------------------------------------------------

  logic    [1:0] item_go;
  unload_t [1:0] item_beat;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      item_beat[i] = '0;
      item_beat[i].valid = 1'b1;
      item_beat[i].bank = head[i].bank;
      item_beat[i].phase = head[i].phase;
      item_beat[i].psn = head[i].psn;
      item_beat[i].has_next = head[i].has_next;
      item_beat[i].done = head[i].done;
      item_beat[i].shifted[0] = !skipped(head[i].psn, skip_old, skip_young, skip_fill);
      item_beat[i].shifted[1] = head[i].has_next &&
          !skipped(head[i].psn_last, skip_old, skip_young, skip_fill);
    end
    item_go[0] = !run_active && head_valid[0] && !head[0].run && behind(rd_psn, head[0].psn_last) &&
        (credit != '0);
    item_go[1] = item_go[0] && head_valid[1] && !head[1].run && behind(rd_psn, head[1].psn_last) &&
        (credit > CREDIT_W'(1));
  end

  always_comb begin
    unload   = '0;
    pop      = '0;
    done_pop = '0;
    issued   = '0;
    if (run_active) begin
      if (run_n != '0) unload[0] = run_beat[0];
      if (run_n == 2'd2) unload[1] = run_beat[1];
      issued = run_n;
    end else if (run_load) begin
      pop = 2'd1;
    end else begin
      if (item_go[0]) unload[0] = item_beat[0];
      if (item_go[1]) unload[1] = item_beat[1];
      pop = 2'(item_go[0]) + 2'(item_go[1]);
      issued = pop;
      done_pop = 2'(item_go[0] && item_beat[0].done && item_beat[0].shifted[0]) +
                 2'(item_go[1] && item_beat[1].done && item_beat[1].shifted[0]);
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) credit <= CREDIT_W'(OUT_DEPTH));
  a_credit_covers :
  assert property (@(posedge clk) disable iff (!rst_n) CREDIT_W'(issued) <= credit);
  a_skip_list_room :
  assert property (@(posedge clk) disable iff (!rst_n) skip_issue |-> !skip_full || skip_pop);
  a_skip_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n) skip_pop |-> skip_fill != '0);
  a_run_within_arrival :
  assert property (@(posedge clk) disable iff (!rst_n) run_current |-> run_taken <= run_arrived);
  a_run_beats_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    run_active |-> unload[0].shifted == '0 && unload[1].shifted == '0);
  a_run_taken_next :
  assert property (@(posedge clk) disable iff (!rst_n) run_taken_next == run_taken + 1'b1);
  a_run_item_fields :
  assert property (@(posedge clk) disable iff (!rst_n) run_load |-> head[0].count != '0);
  a_unload_after_shift :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!unload[0].valid || !unload[0].shifted[0] || behind(
      rd_psn, unload[0].psn
  )) && (!unload[1].valid || !unload[1].shifted[0] || behind(
      rd_psn, unload[1].psn
  )) && (!unload[0].valid || !unload[0].shifted[1] || behind(
      rd_psn, unload[0].psn + 1'b1
  )) && (!unload[1].valid || !unload[1].shifted[1] || behind(
      rd_psn, unload[1].psn + 1'b1
  )));
`endif

endmodule
