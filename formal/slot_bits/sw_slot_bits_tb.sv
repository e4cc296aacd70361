// ============================================================================
// sw_slot_bits_tb.sv : random stimulus for the slot bit harness
// ============================================================================

module sw_slot_bits_tb;

  import sw_pkg::*;
  import sw_build_pkg::*;

  localparam int unsigned TRIALS = 400;
  localparam int unsigned TRIAL_CYCLES = 400;
  localparam int unsigned WATCH_W = 4;
  localparam int unsigned PICK_W = 3;
  localparam int unsigned LENGTH_MAX = 24;
  // Packets stay at 128 bits or less, so that a trial holds many shifts
  localparam int unsigned PLEN_MAX = (SW_CFG.packet_max < 128) ? SW_CFG.packet_max : 128;
  localparam int unsigned CHAIN_W = $clog2(CHAINS);

  logic                    clk;
  logic                    rst_n;
  bank_t     [        1:0] bank;
  nmap_t     [        1:0] nmap;
  logic      [       15:0] watch_len;
  logic      [WATCH_W-1:0] watch_shift;
  logic      [CHAIN_W-1:0] watch_chain;
  logic                    idle_pick;
  logic                    start_pick;
  logic                    first_pick;
  logic                    bank_pick;
  logic      [ PICK_W-1:0] count_pick;
  logic                    carry_pick;
  logic                    pair_pick;
  logic      [    2*W-1:0] data_pick;
  core_rsp_t               core_rsp;
  logic                    checked;
  logic                    ring_checked;

  sw_slot_bits #(
      .PACKET_MAX  (PLEN_MAX),
      .LENGTH_MAX  (LENGTH_MAX),
      .SPARSE_DATA (1'b0),
      .WATCH_W     (WATCH_W),
      .PICK_W      (PICK_W),
      .COMPRESSED  (1'b1)
  ) u_harness (
      .clk         (clk),
      .rst_n       (rst_n),
      .bank        (bank),
      .nmap        (nmap),
      .watch_len   (watch_len),
      .watch_shift (watch_shift),
      .watch_chain (watch_chain),
      .idle_pick   (idle_pick),
      .start_pick  (start_pick),
      .first_pick  (first_pick),
      .bank_pick   (bank_pick),
      .count_pick  (count_pick),
      .carry_pick  (carry_pick),
      .pair_pick   (pair_pick),
      .data_pick   (data_pick),
      .core_rsp    (core_rsp),
      .checked     (checked),
      .ring_checked(ring_checked)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Trials
  // --------------------------------------------------------------------------

  int unsigned checks;
  int unsigned trial_checks;
  int unsigned ring_checks;
  int unsigned slot_width;
  int unsigned outputs;
  int unsigned passed;
  int unsigned failed;

  // Slot map rules 1 to 4, 7 and 8 hold by construction
  task automatic pick_map(int b);
    nmap[b] = '0;
    bank[b].valid = 1'b1;
    bank[b].plen = PLEN_W'($urandom_range(PLEN_MAX, W));
    bank[b].patlen = 16'($urandom_range(LENGTH_MAX, 1));
    bank[b].limit = 12'd4095;
    nmap[b].enable = ($urandom_range(3) != 0);
    nmap[b].compress = ($urandom_range(2) == 0);
    if (nmap[b].compress) begin
      nmap[b].count = CCOUNT_W'($urandom_range(CHAINS, 1));
      nmap[b].channels = 4'($urandom_range(CH_MAX, 1));
      while (((2 << nmap[b].qlog) <= CH_MAX) && ((2 << nmap[b].qlog) <= nmap[b].count) &&
             ($urandom_range(1) == 1)) begin
        nmap[b].qlog++;
      end
      outputs = 1 << nmap[b].qlog;
      slot_width = nmap[b].channels + 2 * outputs;
      nmap[b].compare = ($urandom_range(1) == 1) && (slot_width <= bank[b].plen);
      if (!nmap[b].compare) slot_width = (nmap[b].channels > outputs) ? nmap[b].channels : outputs;
    end else begin
      nmap[b].compare = ($urandom_range(1) == 1) && (bank[b].plen >= 3);
      slot_width = nmap[b].compare ? 3 : 1;
      nmap[b].count = CCOUNT_W'($urandom_range((CHAINS < bank[b].plen / slot_width) ? CHAINS :
                                               bank[b].plen / slot_width, 1));
      slot_width = slot_width * nmap[b].count;
    end
    nmap[b].offset = PHASE_W'($urandom_range(bank[b].plen - slot_width));
  endtask

  initial begin
    checks      = 0;
    ring_checks = 0;
    rst_n       = 1'b0;
    bank        = '0;
    nmap        = '0;
    watch_len   = '0;
    watch_shift = '0;
    watch_chain = '0;
    idle_pick   = 1'b1;
    start_pick  = 1'b0;
    first_pick  = 1'b0;
    bank_pick   = 1'b0;
    count_pick  = '0;
    carry_pick  = 1'b0;
    pair_pick   = 1'b0;
    data_pick   = '0;
    core_rsp    = '0;

    for (int trial = 0; trial < TRIALS; trial++) begin
      rst_n = 1'b0;
      pick_map(0);
      pick_map(1);
      watch_chain = CHAIN_W'($urandom_range(CHAINS - 1));
      watch_shift = WATCH_W'($urandom_range(LENGTH_MAX));
      watch_len   = 16'($urandom_range(LENGTH_MAX));
      repeat (2) @(posedge clk);
      #1 rst_n = 1'b1;

      trial_checks = 0;
      repeat (TRIAL_CYCLES) begin
        @(negedge clk);
        if (checked) trial_checks++;
        if (ring_checked) ring_checks++;
        idle_pick = ($urandom_range(3) == 0);
        start_pick = ($urandom_range(1) == 1);
        first_pick = ($urandom_range(2) == 0);
        bank_pick = 1'($urandom_range(1));
        count_pick = PICK_W'($urandom);
        carry_pick = ($urandom_range(1) == 1);
        pair_pick = ($urandom_range(1) == 1);
        data_pick = (2 * W)'($urandom);
        core_rsp = '0;
        core_rsp.scan_out = CHAINS'($urandom);
      end
      checks += trial_checks;
    end

    $display("slot bit checks: %0d, ring checks: %0d in %0d trials", checks, ring_checks, TRIALS);
    if (checks < TRIALS) $error("too few slot bit checks");
    if (ring_checks < TRIALS) $error("too few ring checks");
    failed = u_harness.failures;
    passed = (checks + ring_checks > failed) ? checks + ring_checks - failed : 0;
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
