// ============================================================================
// sw_framer_relock_tb.sv : random stimulus for the relock harness
// ============================================================================

module sw_framer_relock_tb;

  import sw_pkg::*;
  import sw_build_pkg::*;

  localparam int unsigned TRIALS = 200;
  localparam int unsigned PAYLOAD_MAX_BITS = 256;
  localparam int unsigned TRIAL_CYCLES = 4000;
  localparam int unsigned PLEN_MAX = SW_CFG.packet_max;

  logic          clk;
  logic          rst_n;
  bank_t [  1:0] bank;
  logic  [  7:0] seq_window;
  logic  [ 23:0] hunt_limit;
  logic          tester_bank;
  logic  [  7:0] seq_start;
  logic          go_legal;
  logic          noise_valid;
  logic  [W-1:0] noise;
  logic  [ 11:0] count_pick;
  logic          first_pick;
  logic          last_pick;
  logic  [W-1:0] payload;
  logic          checked;

  sw_framer_relock #(
      .PAYLOAD_MAX_BITS(PAYLOAD_MAX_BITS)
  ) u_harness (
      .clk        (clk),
      .rst_n      (rst_n),
      .bank       (bank),
      .seq_window (seq_window),
      .hunt_limit (hunt_limit),
      .tester_bank(tester_bank),
      .seq_start  (seq_start),
      .go_legal   (go_legal),
      .noise_valid(noise_valid),
      .noise      (noise),
      .count_pick (count_pick),
      .first_pick (first_pick),
      .last_pick  (last_pick),
      .payload    (payload),
      .checked    (checked)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Trials
  // --------------------------------------------------------------------------

  int unsigned checks;
  int unsigned burst;
  int unsigned garbage;
  int unsigned cycle;
  logic        seen;

  task automatic pick_bank(int b);
    bank[b].valid  = (b == tester_bank) || ($urandom_range(1) == 1);
    bank[b].plen   = PLEN_W'($urandom_range(PLEN_MAX, W));
    bank[b].patlen = 16'($urandom_range(64, 1));
    bank[b].limit  = 12'(PAYLOAD_MAX_BITS / bank[b].plen);
  endtask

  initial begin
    checks      = 0;
    rst_n       = 1'b0;
    go_legal    = 1'b0;
    noise_valid = 1'b0;
    noise       = '0;
    count_pick  = '0;
    first_pick  = 1'b0;
    last_pick   = 1'b0;
    payload     = '0;
    bank        = '0;
    tester_bank = 1'b0;
    seq_window  = 8'd8;
    hunt_limit  = 24'd65536;
    seq_start   = '0;

    for (int trial = 0; trial < TRIALS; trial++) begin
      // Reset and configuration
      rst_n       = 1'b0;
      tester_bank = 1'($urandom_range(1));
      pick_bank(0);
      pick_bank(1);
      seq_window = 8'($urandom_range(255, 8));
      hunt_limit = 24'($urandom_range(4000, 0));
      seq_start  = 8'($urandom);
      garbage    = $urandom_range(400, 1);
      burst      = 0;
      repeat (2) @(posedge clk);
      #1 rst_n = 1'b1;

      // Corrupted frames, then the legal stream
      cycle = 0;
      seen  = 1'b0;
      while (!seen && (cycle < TRIAL_CYCLES)) begin
        @(negedge clk);
        seen = checked;
        cycle++;
        go_legal    = (cycle > garbage);
        noise_valid = ($urandom_range(7) != 0);
        if ((burst == 0) && ($urandom_range(15) == 0)) burst = $urandom_range(12, 1);
        noise = '0;
        if (burst != 0) begin
          noise = W'($urandom);
          burst--;
        end else if ($urandom_range(31) == 0) begin
          noise[$urandom_range(W-1)] = 1'b1;
        end
        count_pick = 12'($urandom_range(40));
        first_pick = ($urandom_range(3) == 0);
        last_pick  = ($urandom_range(3) == 0);
        payload    = W'($urandom);
        // A sync word and a header in the payload now and then
        if ($urandom_range(63) == 0) payload = SW_SYNC_WORD[7:0];
      end
      // Reset for the next trial goes in at the falling edge, because a
      // reset in the time step of the check edge disables the assertion.
      @(negedge clk);
      if (seen) checks++;
      else $error("trial %0d reached no relock check in %0d cycles", trial, TRIAL_CYCLES);
    end

    $display("relock checks: %0d of %0d trials", checks, TRIALS);
    if (checks != TRIALS) $error("relock checks missing");
    $display("%0d passed, %0d failed", checks, TRIALS - checks);
    $finish;
  end

endmodule
