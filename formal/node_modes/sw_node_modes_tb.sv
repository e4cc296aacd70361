// ============================================================================
// sw_node_modes_tb.sv : random stimulus for the node mode harness
// ============================================================================

module sw_node_modes_tb;

  import sw_pkg::*;
  import sw_build_pkg::*;

  localparam int unsigned TRIALS = 400;
  localparam int unsigned TRIAL_CYCLES = 400;
  localparam int unsigned PICK_W = 3;
  localparam int unsigned LENGTH_MAX = 12;
  localparam int unsigned PLEN_MAX = 128;

  logic                     clk;
  logic                     rst_n;
  bank_t       [       1:0] bank;
  nmap_t       [       1:0] nmap;
  logic        [       1:0] other_compare;
  logic        [       1:0] other_compress;
  logic        [1:0][  3:0] other_channels;
  logic        [1:0][  1:0] other_qlog;
  xmask_wr_t                xmask_write;
  xmask_wr_t                other_xmask_write;
  logic                     idle_pick;
  logic                     start_pick;
  logic                     first_pick;
  logic                     bank_pick;
  logic        [PICK_W-1:0] count_pick;
  logic                     carry_pick;
  logic                     pair_pick;
  logic        [   2*W-1:0] data_pick;
  logic                     verdict_pick;
  logic                     commit_pick;
  logic                     invalidate_pick;
  logic                     capture_pick;
  logic                     ack_pick;
  logic        [CHAINS-1:0] scan_out;
  logic                     captured;

  sw_node_modes #(
      .PACKET_MAX(PLEN_MAX),
      .LENGTH_MAX(LENGTH_MAX),
      .PICK_W    (PICK_W)
  ) u_harness (
      .clk            (clk),
      .rst_n          (rst_n),
      .bank           (bank),
      .nmap           (nmap),
      .other_compare  (other_compare),
      .other_compress (other_compress),
      .other_channels (other_channels),
      .other_qlog     (other_qlog),
      .xmask_write    (xmask_write),
      .other_xmask_write(other_xmask_write),
      .idle_pick      (idle_pick),
      .start_pick     (start_pick),
      .first_pick     (first_pick),
      .bank_pick      (bank_pick),
      .count_pick     (count_pick),
      .carry_pick     (carry_pick),
      .pair_pick      (pair_pick),
      .data_pick      (data_pick),
      .verdict_pick   (verdict_pick),
      .commit_pick    (commit_pick),
      .invalidate_pick(invalidate_pick),
      .capture_pick   (capture_pick),
      .ack_pick       (ack_pick),
      .scan_out       (scan_out),
      .captured       (captured)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Maps
  // --------------------------------------------------------------------------

  int unsigned captures;
  int unsigned mixed_captures;
  int unsigned shifts;
  int unsigned xmask_writes;
  int unsigned passed;
  int unsigned failed;

  // Mode fields for one node, with a slot that fits from the shared offset
  task automatic pick_mode(int b, int room, output logic compare, output logic compress,
                           output logic [3:0] channels, output logic [1:0] qlog);
    int q;
    do begin
      compress = 1'($urandom_range(1));
      compare  = 1'($urandom_range(1));
      channels = 4'($urandom_range(CH_MAX, 1));
      qlog     = 2'($urandom_range($clog2(CH_MAX)));
      q        = 1 << qlog;
    end while (!(compress ? (q <= nmap[b].count) &&
                 ((compare ? channels + 2 * q : ((channels > q) ? channels : q)) <= room) :
                 ((compare ? 3 * nmap[b].count : nmap[b].count) <= room)));
  endtask

  // Every mode fits a slot of 3n bits, so the offset leaves that much room
  task automatic pick_map(int b);
    int room;
    bank[b].valid = 1'b1;
    bank[b].plen = PLEN_W'($urandom_range(PLEN_MAX, W));
    bank[b].patlen = 16'($urandom_range(LENGTH_MAX, 1));
    bank[b].limit = 12'd4095;
    nmap[b] = '0;
    nmap[b].enable = ($urandom_range(5) != 0);
    nmap[b].count = CCOUNT_W'($urandom_range((CHAINS < bank[b].plen / 3) ? CHAINS :
                                             bank[b].plen / 3, 1));
    nmap[b].offset = PHASE_W'($urandom_range(bank[b].plen - 3 * nmap[b].count));
    room = bank[b].plen - nmap[b].offset;
    pick_mode(b, room, nmap[b].compare, nmap[b].compress, nmap[b].channels, nmap[b].qlog);
    pick_mode(b, room, other_compare[b], other_compress[b], other_channels[b], other_qlog[b]);
  endtask

  // X-mask write of either bank. The trials write only in an idle cycle with
  // no shift in either node's pipeline, as the slot scheduler's bank rules
  // leave it, because the node asserts that a shift keeps its bank's mask.
  task automatic random_xmask_write(output xmask_wr_t write);
    write       = '0;
    write.valid = ($urandom_range(1) == 1);
    write.bank  = 1'($urandom_range(1));
    write.half  = 1'($urandom_range(1));
    write.strb  = 4'($urandom);
    write.data  = $urandom;
  endtask

  // --------------------------------------------------------------------------
  // Trials
  // --------------------------------------------------------------------------

  initial begin
    captures        = 0;
    mixed_captures  = 0;
    shifts          = 0;
    xmask_writes    = 0;
    rst_n           = 1'b0;
    bank            = '0;
    nmap            = '0;
    other_compare   = '0;
    other_compress  = '0;
    other_channels  = '0;
    other_qlog      = '0;
    xmask_write     = '0;
    other_xmask_write = '0;
    idle_pick       = 1'b1;
    start_pick      = 1'b0;
    first_pick      = 1'b0;
    bank_pick       = 1'b0;
    count_pick      = '0;
    carry_pick      = 1'b0;
    pair_pick       = 1'b0;
    data_pick       = '0;
    verdict_pick    = 1'b0;
    commit_pick     = 1'b0;
    invalidate_pick = 1'b0;
    capture_pick    = 1'b0;
    ack_pick        = 1'b0;
    scan_out        = '0;

    passed          = 0;
    failed          = 0;

    for (int trial = 0; trial < TRIALS; trial++) begin
      int slow_ack;
      int mismatches;
      int fall_wait;
      rst_n = 1'b0;
      pick_map(0);
      pick_map(1);
      slow_ack = $urandom_range(3);
      repeat (2) @(posedge clk);
      #1 rst_n = 1'b1;

      mismatches = 0;
      fall_wait  = 0;
      repeat (TRIAL_CYCLES) begin
        @(negedge clk);
        if (u_harness.core_req_a.shift !== u_harness.core_req_b.shift ||
            u_harness.core_req_a.capture_req !== u_harness.core_req_b.capture_req)
          mismatches++;
        if (captured) begin
          captures++;
          if (nmap[u_harness.frame_bank_q].compress != other_compress[u_harness.frame_bank_q] ||
              nmap[u_harness.frame_bank_q].compare != other_compare[u_harness.frame_bank_q])
            mixed_captures++;
        end
        if (u_harness.core_req_a.shift) shifts++;
        idle_pick       = ($urandom_range(3) == 0);
        start_pick      = ($urandom_range(1) == 1);
        first_pick      = ($urandom_range(2) == 0);
        bank_pick       = 1'($urandom_range(1));
        count_pick      = PICK_W'($urandom);

        // Half of the frames end the pattern exactly, so captures are frequent
        if ($urandom_range(1) == 1 && !first_pick &&
            bank[u_harness.frame_bank_q].patlen > u_harness.total_q &&
            bank[u_harness.frame_bank_q].patlen - u_harness.total_q < (1 << PICK_W))
          count_pick = PICK_W'(bank[u_harness.frame_bank_q].patlen - u_harness.total_q);
        carry_pick      = ($urandom_range(1) == 1);
        pair_pick       = ($urandom_range(1) == 1);
        data_pick       = (2 * W)'({$urandom, $urandom});
        verdict_pick    = ($urandom_range(2) != 0);
        commit_pick     = ($urandom_range(1) == 1);
        invalidate_pick = ($urandom_range(15) == 0);
        capture_pick    = ($urandom_range(7) != 0);

        // Some trials raise the acknowledge late, so the request times out.
        // Every core lowers it within A_MAX, because the node may shift
        // under a high acknowledge of a core that does not.
        if (u_harness.ack_a_q && !u_harness.core_req_a.capture_req) begin
          fall_wait++;
          ack_pick = ($urandom_range(1) == 1) || (fall_wait >= SW_CFG.ack_max);
        end else begin
          fall_wait = 0;
          ack_pick  = (slow_ack == 0) ? ($urandom_range(15) == 0) : ($urandom_range(1) == 1);
        end
        scan_out        = CHAINS'($urandom);
        xmask_write       = '0;
        other_xmask_write = '0;
        if (!u_harness.u_node_a.s1_shift && !u_harness.u_node_a.s2_shift &&
            !u_harness.u_node_a.s3_shift && !u_harness.u_node_b.s1_shift &&
            !u_harness.u_node_b.s2_shift && !u_harness.u_node_b.s3_shift &&
            $urandom_range(3) == 0) begin
          idle_pick = 1'b1;
          random_xmask_write(xmask_write);
          random_xmask_write(other_xmask_write);
          xmask_writes += xmask_write.valid + other_xmask_write.valid;
        end
      end
      if (mismatches == 0) passed++;
      else failed++;
    end

    $display("node mode trials: %0d, shifts %0d, captures %0d, %0d of them between different modes",
             TRIALS, shifts, captures, mixed_captures);
    if (captures < TRIALS / 2) $error("too few captures");
    if (mixed_captures == 0) $error("no capture between different modes");
    $display("X-mask writes: %0d", xmask_writes);
    if (xmask_writes == 0) $error("no X-mask write");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
