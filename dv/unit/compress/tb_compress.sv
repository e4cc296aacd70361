// ============================================================================
// tb_compress.sv : decompressor and compactor unit testbench
// ============================================================================

module tb_compress;

  import sw_pkg::*;

  localparam sw_cfg_t CFG = sw_build_pkg::SW_CFG;
  localparam int CHAINS = CFG.max_chains;
  localparam int CH_MAX = CFG.max_channels;
  localparam int QLOG_MAX = $clog2(CH_MAX);
  localparam int IMPULSE_SHIFTS = 100;
  localparam int RUN_SHIFTS = 2000;
  localparam int PERIOD_SHIFTS = 20000;
  localparam int PERIOD_MIN = 10000;
  localparam int COMPACT_VECTORS = 3000;
  localparam int WATCHDOG_CYCLES = 400000;

  // --------------------------------------------------------------------------
  // Ring tables 8.6a and 8.6b, typed from the specification
  // --------------------------------------------------------------------------

  localparam int INJECT_A[8] = '{1, 5, 9, 13, 17, 21, 25, 29};
  localparam int INJECT_B[8] = '{18, 22, 26, 30, 2, 6, 10, 14};

  localparam int TAPS[64][3] = '{
      '{4, 10, 23},  '{9, 10, 28},  '{1, 6, 29},   '{1, 10, 23},
      '{0, 4, 10},   '{13, 16, 29}, '{9, 22, 24},  '{6, 11, 27},
      '{21, 29, 30}, '{8, 12, 29},  '{10, 20, 24}, '{16, 18, 31},
      '{4, 18, 25},  '{1, 4, 18},   '{12, 19, 29}, '{4, 6, 26},
      '{16, 26, 28}, '{1, 13, 21},  '{6, 16, 31},  '{1, 14, 21},
      '{24, 26, 29}, '{8, 20, 28},  '{1, 4, 13},   '{11, 19, 24},
      '{6, 8, 11},   '{4, 15, 29},  '{11, 18, 20}, '{2, 7, 27},
      '{14, 20, 29}, '{3, 15, 30},  '{7, 8, 20},   '{5, 10, 30},
      '{4, 9, 25},   '{8, 17, 19},  '{15, 22, 31}, '{3, 4, 25},
      '{6, 20, 22},  '{5, 24, 31},  '{9, 14, 16},  '{16, 22, 25},
      '{4, 26, 27},  '{8, 18, 31},  '{14, 16, 26}, '{10, 19, 28},
      '{0, 7, 9},    '{17, 18, 21}, '{7, 10, 20},  '{9, 17, 26},
      '{6, 8, 10},   '{3, 10, 14},  '{3, 14, 23},  '{5, 8, 21},
      '{10, 15, 18}, '{0, 1, 10},   '{3, 7, 20},   '{4, 14, 22},
      '{13, 15, 31}, '{4, 15, 31},  '{4, 20, 25},  '{6, 22, 23},
      '{11, 15, 17}, '{11, 23, 26}, '{8, 13, 26},  '{5, 10, 13}
  };

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                clk;
  logic                rst_n;
  logic                advance;
  logic                first;
  logic [CH_MAX-1:0]   channels;
  logic [CHAINS-1:0]   stimulus;
  logic [CHAINS-1:0]   response;
  logic [CHAINS-1:0]   xmask;
  logic [1:0]          qlog;
  logic [CH_MAX-1:0]   outputs;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  sw_node_decomp #(
      .CFG(CFG)
  ) u_decomp (
      .clk     (clk),
      .rst_n   (rst_n),
      .advance (advance),
      .first   (first),
      .channels(channels),
      .stimulus(stimulus)
  );

  sw_node_compact #(
      .CFG(CFG)
  ) u_compact (
      .response(response),
      .xmask   (xmask),
      .qlog    (qlog),
      .outputs (outputs)
  );

  // ==========================================================================
  // Models
  // ==========================================================================

  function automatic logic [31:0] ring_step(logic [31:0] state, bit clear,
                                            logic [CH_MAX-1:0] channel_bits);
    logic [31:0] next;
    if (clear) state = '0;

    // Multiply by x modulo x^32 + x^22 + x^2 + x + 1
    next = {state[30:0], state[31]};
    next[1] ^= state[31];
    next[2] ^= state[31];
    next[22] ^= state[31];

    // Inject
    for (int i = 0; i < CH_MAX; i++) begin
      next[INJECT_A[i]] ^= channel_bits[i];
      next[INJECT_B[i]] ^= channel_bits[i];
    end
    return next;
  endfunction

  function automatic logic [CHAINS-1:0] phase_shift(logic [31:0] state);
    logic [CHAINS-1:0] chain_bits;
    for (int c = 0; c < CHAINS; c++)
      chain_bits[c] = state[TAPS[c][0]] ^ state[TAPS[c][1]] ^ state[TAPS[c][2]];
    return chain_bits;
  endfunction

  function automatic logic [CH_MAX-1:0] compact(logic [CHAINS-1:0] chain_bits,
                                                logic [CHAINS-1:0] mask, int q);
    logic [CH_MAX-1:0] result;
    result = '0;
    for (int c = 0; c < CHAINS; c++) if (!mask[c]) result[c % q] ^= chain_bits[c];
    return result;
  endfunction

  // ==========================================================================
  // Checking
  // ==========================================================================

  int          cycle_count;
  int          passed;
  int          failed;
  int          case_errors;
  int          reports;
  string       case_name;
  logic [31:0] model_state;
  logic [CHAINS-1:0] last_stimulus;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count >= WATCHDOG_CYCLES) begin
      $display("ERROR: watchdog, %0d cycles", cycle_count);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "compression testbench stopped by its watchdog");
    end
  end

  function automatic void error(string text);
    if (reports < 20) $display("ERROR at cycle %0d in %s: %s", cycle_count, case_name, text);
    reports++;
    case_errors++;
  endfunction

  function automatic void start_case(string name);
    case_name   = name;
    case_errors = 0;
  endfunction

  function automatic void end_case();
    if (case_errors == 0) passed++;
    else failed++;
  endfunction

  // --------------------------------------------------------------------------
  // Decompressor drive
  // --------------------------------------------------------------------------

  // Inputs change at the falling edge. With advance high the stimulus is
  // checked before the rising edge and the model takes the new state.
  task automatic shift_cycle(bit do_advance, bit clear, logic [CH_MAX-1:0] channel_bits,
                             string what = "");
    logic [31:0]       next;
    logic [CHAINS-1:0] expected;
    @(negedge clk);
    advance  = do_advance;
    first    = clear;
    channels = channel_bits;
    #2;
    if (do_advance) begin
      next     = ring_step(model_state, clear, channel_bits);
      expected = phase_shift(next);
      last_stimulus = stimulus;
      if (stimulus !== expected)
        error($sformatf("%s first %0b channels %h: stimulus %h, expected %h (state %h to %h)",
                        what, clear, channel_bits, stimulus, expected, model_state, next));
      @(posedge clk);
      model_state = next;
    end else begin
      @(posedge clk);
    end
  endtask

  // Holds drive random first and channel values, which must not matter
  task automatic hold(int cycles);
    for (int k = 0; k < cycles; k++) shift_cycle(1'b0, 1'($urandom()), CH_MAX'($urandom()));
  endtask

  // Reset wins over a shift in the same cycles
  task automatic reset_ring(bit shifting = 1'b0);
    @(negedge clk);
    advance  = shifting;
    first    = 1'b0;
    channels = shifting ? draw_channels(CH_MAX) : '0;
    rst_n    = 1'b0;
    @(negedge clk);
    @(negedge clk);
    advance     = 1'b0;
    rst_n       = 1'b1;
    model_state = '0;
  endtask

  function automatic logic [CH_MAX-1:0] draw_channels(int m);
    logic [CH_MAX-1:0] bits;
    bits = CH_MAX'($urandom());
    for (int i = m; i < CH_MAX; i++) bits[i] = 1'b0;
    return bits;
  endfunction

  // ==========================================================================
  // Decompressor cases
  // ==========================================================================

  // Reset leaves a zero state, so a shift without a clear starts from zero
  task automatic reset_start();
    start_case("reset start");
    reset_ring();
    for (int k = 0; k < 40; k++) shift_cycle(1'b1, 1'b0, draw_channels(CH_MAX), "after reset");
    end_case();
  endtask

  // One channel bit at one shift of a pattern, zeros otherwise
  task automatic impulses();
    int positions[4];
    for (int i = 0; i < CH_MAX; i++) begin
      positions = '{0, 1, 2 + ($urandom() % 30), 40 + ($urandom() % 50)};
      foreach (positions[p]) begin
        start_case($sformatf("impulse on channel %0d at shift %0d", i, positions[p]));

        // Leave a nonzero state behind, which the clear must remove
        for (int k = 0; k < 5; k++) shift_cycle(1'b1, 1'b0, draw_channels(CH_MAX), "fill");
        for (int k = 0; k < IMPULSE_SHIFTS; k++)
          shift_cycle(1'b1, k == 0, (k == positions[p]) ? CH_MAX'(1) << i : '0,
                      $sformatf("shift %0d", k));
        end_case();
      end
    end
  endtask

  // Long runs of random channels with holds and clears
  task automatic random_runs();
    for (int m = 1; m <= CH_MAX; m++) begin
      start_case($sformatf("random run with m = %0d", m));
      for (int k = 0; k < RUN_SHIFTS; k++) begin
        bit clear;
        clear = (k == 0) || (($urandom() % 150) == 0);
        if (($urandom() % 4) == 0) hold(1 + $urandom() % 4);
        shift_cycle(1'b1, clear, draw_channels(m), $sformatf("shift %0d", k));
      end
      end_case();
    end
  endtask

  // Reset in the middle of a run, then shifts with and without a clear
  task automatic reset_mid_run();
    for (int trial = 0; trial < 4; trial++) begin
      start_case($sformatf("reset in mid-run %0d", trial));
      shift_cycle(1'b1, 1'b1, draw_channels(CH_MAX), "clear");
      for (int k = 0; k < 20 + $urandom() % 40; k++)
        shift_cycle(1'b1, 1'b0, draw_channels(CH_MAX), "before reset");
      reset_ring(trial >= 2);
      hold($urandom() % 3);
      for (int k = 0; k < 30; k++)
        shift_cycle(1'b1, (trial % 2 == 1) && k == 5, draw_channels(CH_MAX), "after reset");
      end_case();
    end
  endtask

  // The ring runs free after one injection and must not repeat early. The
  // state is seen only through the phase shifter, so a state period p would
  // show as a stimulus sequence of period p.
  task automatic ring_period();
    logic [CHAINS-1:0] seen[PERIOD_SHIFTS];
    logic [31:0]       start_state;
    int                model_period;
    int                early;

    start_case("ring period");
    shift_cycle(1'b1, 1'b1, CH_MAX'(1), "injection");
    start_state = model_state;
    seen[0] = last_stimulus;
    model_period = 0;
    for (int k = 1; k < PERIOD_SHIFTS; k++) begin
      shift_cycle(1'b1, 1'b0, '0, $sformatf("free shift %0d", k));
      seen[k] = last_stimulus;
      if (model_period == 0 && model_state == start_state) model_period = k;
    end
    if (model_period != 0 && model_period <= PERIOD_MIN)
      error($sformatf("model state repeats after %0d shifts", model_period));

    early = 0;
    for (int p = 1; p <= PERIOD_MIN && early == 0; p++) begin
      int k;
      k = 0;
      while (k + p < PERIOD_SHIFTS && seen[k] == seen[k+p]) k++;
      if (k + p >= PERIOD_SHIFTS) early = p;
    end
    if (early != 0) error($sformatf("stimulus repeats with period %0d", early));
    $display("ring period: no repeat within %0d shifts, stimulus checked over %0d", PERIOD_MIN,
             PERIOD_SHIFTS);
    end_case();
  endtask

  // ==========================================================================
  // Compactor cases
  // ==========================================================================

  task automatic compact_check(logic [CHAINS-1:0] chain_bits, logic [CHAINS-1:0] mask, int q_log,
                               string what);
    logic [CH_MAX-1:0] expected;
    response = chain_bits;
    xmask    = mask;
    qlog     = 2'(q_log);
    #1;
    expected = compact(chain_bits, mask, 1 << q_log);
    if (outputs !== expected)
      error($sformatf("%s: response %h xmask %h q %0d, outputs %b, expected %b", what, chain_bits,
                      mask, 1 << q_log, outputs, expected));
  endtask

  // One chain at a time, open and masked, for every q
  task automatic compact_single();
    for (int q_log = 0; q_log <= QLOG_MAX; q_log++) begin
      start_case($sformatf("compactor single chains, q = %0d", 1 << q_log));
      for (int c = 0; c < CHAINS; c++) begin
        compact_check(CHAINS'(1) << c, '0, q_log, $sformatf("chain %0d", c));
        compact_check(CHAINS'(1) << c, CHAINS'(1) << c, q_log, $sformatf("chain %0d masked", c));
        compact_check(~(CHAINS'(1) << c), '0, q_log, $sformatf("all but chain %0d", c));
      end
      end_case();
    end
  endtask

  function automatic logic [CHAINS-1:0] draw_mask();
    logic [CHAINS-1:0] mask;
    for (int c = 0; c < CHAINS; c++) mask[c] = 1'($urandom());
    case ($urandom() % 4)
      0: mask = '0;
      1: mask = mask & CHAINS'({$urandom(), $urandom()});
      2: mask = mask | CHAINS'({$urandom(), $urandom()});
      default: ;
    endcase
    return mask;
  endfunction

  // Random responses and X-masks for every q
  task automatic compact_random();
    for (int q_log = 0; q_log <= QLOG_MAX; q_log++) begin
      start_case($sformatf("compactor random, q = %0d", 1 << q_log));
      for (int k = 0; k < COMPACT_VECTORS; k++)
        compact_check(CHAINS'({$urandom(), $urandom()}), draw_mask(), q_log,
                      $sformatf("vector %0d", k));
      end_case();
    end
  endtask

  // Masked chains carry X and every output must stay known. An open chain
  // carrying X must make its own output unknown, else the compactor is not
  // simulated in four states and the masked case shows nothing.
  task automatic compact_unknown();
    for (int q_log = 0; q_log <= QLOG_MAX; q_log++) begin
      logic [CH_MAX-1:0] expected;
      start_case($sformatf("compactor X on masked chains, q = %0d", 1 << q_log));
      for (int k = 0; k < COMPACT_VECTORS / 4; k++) begin
        logic [CHAINS-1:0] known;
        logic [CHAINS-1:0] mask;
        logic [CHAINS-1:0] carried;
        known = CHAINS'({$urandom(), $urandom()});
        mask  = (k == 0) ? '1 : draw_mask() | (CHAINS'(1) << ($urandom() % CHAINS));
        for (int c = 0; c < CHAINS; c++) carried[c] = mask[c] ? 1'bx : known[c];
        response = carried;
        xmask    = mask;
        qlog     = 2'(q_log);
        #1;
        expected = compact(known, mask, 1 << q_log);
        if ($isunknown(outputs) || outputs !== expected)
          error($sformatf("vector %0d: xmask %h q %0d, outputs %b, expected %b", k, mask,
                          1 << q_log, outputs, expected));
      end
      end_case();

      start_case($sformatf("compactor X on an open chain, q = %0d", 1 << q_log));
      for (int c = 0; c < CHAINS; c++) begin
        logic [CHAINS-1:0] carried;
        carried    = CHAINS'({$urandom(), $urandom()});
        carried[c] = 1'bx;
        response   = carried;
        xmask      = '0;
        qlog       = 2'(q_log);
        #1;
        if (outputs[c%(1<<q_log)] !== 1'bx)
          error($sformatf("chain %0d carries X but output %0d is %b, so X does not reach the compactor", c,
                          c % (1 << q_log), outputs[c%(1<<q_log)]));
      end
      end_case();
    end
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("compression testbench: %0d chains, CH_MAX %0d, seed %0d", CHAINS, CH_MAX, seed);
    advance  = 1'b0;
    first    = 1'b0;
    channels = '0;
    response = '0;
    xmask    = '0;
    qlog     = '0;
    passed   = 0;
    failed   = 0;
    reports  = 0;

    // A falling edge, so that an asynchronous reset takes the random state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;

`ifdef SW_XMASK_FOUR_STATE
    compact_unknown();
`else
    reset_start();
    impulses();
    random_runs();
    reset_mid_run();
    ring_period();
    compact_single();
    compact_random();
`endif

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "compression testbench failed");
    $finish;
  end

endmodule
