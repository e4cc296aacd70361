// ============================================================================
// sw_src_fetch.sv : source fetch, frame check and run control
// ============================================================================

module sw_src_fetch #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    parameter type bank_t = sw_build_pkg::bank_t,
    localparam int unsigned W = CFG.bus_width,
    localparam int unsigned WORD_W = sw_pkg::SW_AXI_DATA_W,
    localparam int unsigned WADDR_W = sw_pkg::SW_AXI_ADDR_W - 2,
    localparam int unsigned BANK_WORDS = 1024,
    localparam int unsigned BANK_ADDR_W = $clog2(BANK_WORDS),
    localparam int unsigned SEG_W = BANK_ADDR_W + 1,
    localparam int unsigned PLEN_W = $clog2(CFG.packet_max) + 1,
    localparam int unsigned PRODUCT_W = sw_pkg::SW_COUNT_W + PLEN_W,
    localparam int unsigned FBEATS_W = PRODUCT_W + 1,
    localparam int unsigned FWORDS_W = FBEATS_W,
    localparam int unsigned COUNT_W = 16,
    localparam int unsigned RETRY_W = 4,
    localparam int unsigned CODE_W = 3
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  bank_t [            1:0] bank,
    input  logic                    start,
    input  logic                    abort,
    input  logic  [    WADDR_W-1:0] base_addr,
    input  logic  [    COUNT_W-1:0] frame_count,
    input  logic  [    RETRY_W-1:0] retry_limit,
    output logic                    seg_start,
    output logic  [    WADDR_W-1:0] seg_addr,
    output logic  [      SEG_W-1:0] seg_words,
    output logic                    rd_stop,
    input  logic                    rd_idle,
    input  logic                    beat_valid,
    input  logic  [     WORD_W-1:0] beat_data,
    input  logic                    beat_err,
    output logic                    fill_write,
    output logic                    fill_bank,
    output logic  [BANK_ADDR_W-1:0] fill_addr,
    output logic                    frame_good,
    output logic  [   FBEATS_W-1:0] frame_beats,
    output logic  [   FWORDS_W-1:0] frame_words,
    input  logic  [            1:0] bank_full,
    input  logic                    drain_quiet,
    input  logic  [    COUNT_W-1:0] frames_sent,
    output logic                    busy,
    output logic                    aborting,
    output logic                    run_end,
    output logic                    run_done,
    output logic                    run_error,
    output logic                    run_aborted,
    output logic  [     CODE_W-1:0] error_code,
    output logic  [    WADDR_W-1:0] error_addr,
    output logic                    refetch,
    output logic                    check_fail,
    output logic                    resp_fail
);

  import sw_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  localparam int unsigned INDEX_W = BANK_ADDR_W + 1;
  localparam int unsigned BPW = WORD_W / W;
  localparam int unsigned BPW_W = (BPW > 1) ? $clog2(BPW) : 1;
  localparam int unsigned W_SHIFT = $clog2(W);
  localparam int unsigned BPW_SHIFT = $clog2(BPW);
  localparam int unsigned BEATS_ROUND = 3 * 32 + W - 1;
  localparam int unsigned HEAD_WORDS = 3;
  localparam int unsigned SPLIT = PLEN_W / 2;

  localparam logic [CODE_W-1:0] CODE_CHECK = 3'd1;
  localparam logic [CODE_W-1:0] CODE_RESPONSE = 3'd2;
  localparam logic [CODE_W-1:0] CODE_LENGTH = 3'd3;

  // Register value after a frame followed by its own CRC
  localparam logic [31:0] CRC_RESIDUE = sw_crc32c_step(SW_CRC32C_INIT, 32'd0, 32);

  // --------------------------------------------------------------------------
  // Fetch attempt state
  // --------------------------------------------------------------------------

  typedef enum logic [1:0] {
    FETCH_IDLE,
    FETCH_HEAD,
    FETCH_BODY,
    FETCH_CHECK
  } fetch_state_e;

  fetch_state_e                                 fetch_state;
  logic                                         stopping;
  logic         [   COUNT_W-1:0]                frames_fetched;
  logic         [   WADDR_W-1:0]                fetch_addr;
  logic         [   WADDR_W-1:0]                body_addr;
  logic         [   WADDR_W-1:0]                next_frame_addr;
  logic         [   RETRY_W-1:0]                retries;
  logic         [   INDEX_W-1:0]                word_index;
  logic                                         sync_ok;
  logic                                         header_ok;
  logic                                         resp_bad;
  logic                                         check_bad;
  logic                                         too_long;
  logic         [          31:0]                crc;
  logic                                         want_frame;
  logic                                         attempt_start;
  logic                                         head_decide;
  logic                                         frame_fits;
  logic                                         frame_failed;
  logic                                         give_up;

  // --------------------------------------------------------------------------
  // Frame length pipeline
  // --------------------------------------------------------------------------

  logic         [           3:0]                len_step;
  logic         [SW_COUNT_W-1:0]                hdr_count;
  logic         [    PLEN_W-1:0]                hdr_plen;
  logic                                         hdr_bank_ok;
  logic         [           1:0][PRODUCT_W-1:0] partial;
  logic         [           1:0]                tail_top;
  logic                                         body_needed;
  logic         [     SEG_W-1:0]                body_words;
  logic                                         len_known;
  logic                                         header_beat;

  assign header_beat = beat_valid && (word_index == INDEX_W'(1)) && (fetch_state == FETCH_HEAD);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len_step    <= '0;
      hdr_count   <= '0;
      hdr_plen    <= '0;
      hdr_bank_ok <= 1'b0;
      partial     <= '0;
      frame_beats <= '0;
      frame_words <= '0;
      tail_top    <= '0;
      frame_fits  <= 1'b0;
      body_needed <= 1'b0;
      body_words  <= '0;
    end else begin
      len_step <= {len_step[2:0], header_beat};
      if (header_beat) begin
        hdr_count   <= beat_data[19:8];
        hdr_plen    <= bank[beat_data[30]].plen;
        hdr_bank_ok <= bank[beat_data[30]].valid;
      end

      // Partial products of COUNT and P
      if (len_step[0]) partial[0] <= hdr_count * hdr_plen[SPLIT-1:0];
      if (len_step[0]) partial[1] <= hdr_count * hdr_plen[PLEN_W-1:SPLIT];

      // Beats, sync, header and CRC included
      if (len_step[1]) begin
        frame_beats <= FBEATS_W'(((FBEATS_W'(partial[1]) << SPLIT) + FBEATS_W'(partial[0]) +
                                  FBEATS_W'(BEATS_ROUND)) >> W_SHIFT);
      end

      // Words, bytes of the last word and the body request. The request is
      // decided from the beat count a cycle ahead of its use, which keeps
      // compares on frame_words off the read engine's load path.
      if (len_step[2]) begin
        frame_words <= (frame_beats + FWORDS_W'(BPW - 1)) >> BPW_SHIFT;
        frame_fits <= hdr_bank_ok && (frame_beats <= FBEATS_W'(BANK_WORDS * BPW));
        body_needed <= (frame_beats > FBEATS_W'(HEAD_WORDS * BPW));
        body_words  <= SEG_W'((frame_beats + FBEATS_W'(BPW - 1) - FBEATS_W'(HEAD_WORDS * BPW)) >>
                              BPW_SHIFT);
        if (BPW == 1) tail_top <= 2'd3;
        else if (frame_beats[BPW_W-1:0] == '0) tail_top <= 2'd3;
        else tail_top <= 2'(int'(frame_beats[BPW_W-1:0]) * (W / 8) - 1);
      end
    end
  end

  assign len_known = (fetch_state == FETCH_BODY);

  // --------------------------------------------------------------------------
  // CRC on arrival
  // --------------------------------------------------------------------------

  logic [ 3:0][31:0] crc_by_bytes;
  logic [31:0]       crc_next;
  logic [ 1:0]       beat_top;

  for (genvar b = 0; b < 4; b++) begin : g_crc
    sw_crc32c #(
        .DATA_W(8 * (b + 1))
    ) u_crc (
        .crc_in (crc),
        .data   (beat_data[8*(b+1)-1:0]),
        .crc_out(crc_by_bytes[b])
    );
  end

  // Only the last word of a frame can be partial, and its index is above 2,
  // so the length is known by the time it arrives.
  assign beat_top = (len_known && (FWORDS_W'(word_index) == frame_words - 1'b1)) ? tail_top : 2'd3;
  assign crc_next = crc_by_bytes[beat_top];

  // --------------------------------------------------------------------------
  // Attempt control
  // --------------------------------------------------------------------------

  assign want_frame = busy && !stopping && !aborting && (frames_fetched != frame_count);
  assign attempt_start = (fetch_state == FETCH_IDLE) && want_frame && !bank_full[fill_bank] &&
      rd_idle;
  assign head_decide = (fetch_state == FETCH_HEAD) && len_step[3];
  assign rd_stop = (fetch_state == FETCH_BODY) && (resp_bad || aborting);

  always_comb begin
    seg_start = 1'b0;
    seg_addr  = fetch_addr;
    seg_words = SEG_W'(HEAD_WORDS);
    if (attempt_start) begin
      seg_start = 1'b1;
    end else if (head_decide && header_ok && frame_fits && body_needed && !resp_bad &&
                 !aborting) begin
      seg_start = 1'b1;
      seg_addr  = body_addr;
      seg_words = body_words;
    end
  end

  assign frame_failed = (fetch_state == FETCH_CHECK) && !aborting &&
      (resp_bad || too_long || check_bad || (crc != CRC_RESIDUE));
  assign frame_good = (fetch_state == FETCH_CHECK) && !aborting && !frame_failed;
  assign give_up = frame_failed && (retries == retry_limit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_state <= FETCH_IDLE;
    end else begin
      case (fetch_state)
        FETCH_IDLE:  if (attempt_start) fetch_state <= FETCH_HEAD;
        FETCH_HEAD:  if (head_decide) fetch_state <= FETCH_BODY;
        FETCH_BODY:  if (rd_idle) fetch_state <= FETCH_CHECK;
        FETCH_CHECK: fetch_state <= FETCH_IDLE;
        default:     fetch_state <= FETCH_IDLE;
      endcase
    end
  end

  // Beat checks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_index <= '0;
      sync_ok    <= 1'b0;
      header_ok  <= 1'b0;
      resp_bad   <= 1'b0;
      check_bad  <= 1'b0;
      too_long   <= 1'b0;
      crc        <= SW_CRC32C_INIT;
    end else if (attempt_start) begin
      word_index <= '0;
      sync_ok    <= 1'b0;
      header_ok  <= 1'b0;
      resp_bad   <= 1'b0;
      check_bad  <= 1'b0;
      too_long   <= 1'b0;
      crc        <= SW_CRC32C_INIT;
    end else begin
      if (beat_valid) begin
        word_index <= word_index + 1'b1;
        if (beat_err) resp_bad <= 1'b1;
        if (word_index == '0) sync_ok <= (beat_data == SW_SYNC_WORD);
        if (header_beat) begin
          header_ok <= sync_ok && (sw_hcrc8(beat_data) == beat_data[7:0]);
        end
        if (word_index != '0) crc <= crc_next;
      end
      if (head_decide) begin
        if (!header_ok) check_bad <= 1'b1;
        else if (!frame_fits) too_long <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Run control
  // --------------------------------------------------------------------------

  logic all_sent;

  assign all_sent = (frames_sent == frame_count);
  assign run_end = busy && (all_sent || ((stopping || aborting) && (fetch_state == FETCH_IDLE) &&
      rd_idle && drain_quiet && (bank_full == '0)));
  assign run_done = run_end && all_sent && !aborting;
  assign run_error = run_end && !all_sent && stopping && !aborting;
  assign run_aborted = run_end && aborting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy           <= 1'b0;
      stopping       <= 1'b0;
      aborting       <= 1'b0;
      frames_fetched <= '0;
      fetch_addr     <= '0;
      retries        <= '0;
      fill_bank      <= 1'b0;
      error_code     <= '0;
      error_addr     <= '0;
    end else if (start) begin
      busy           <= 1'b1;
      stopping       <= 1'b0;
      aborting       <= 1'b0;
      frames_fetched <= '0;
      fetch_addr     <= base_addr;
      retries        <= '0;
      fill_bank      <= 1'b0;
    end else begin
      if (run_end) busy <= 1'b0;
      if (abort) aborting <= 1'b1;
      if (frame_failed) begin
        if (give_up) begin
          stopping   <= 1'b1;
          error_code <= resp_bad ? CODE_RESPONSE : (too_long ? CODE_LENGTH : CODE_CHECK);
          error_addr <= fetch_addr;
        end else begin
          retries <= retries + 1'b1;
        end
      end
      if (frame_good) begin
        retries        <= '0;
        fetch_addr     <= next_frame_addr;
        frames_fetched <= frames_fetched + 1'b1;
        fill_bank      <= !fill_bank;
      end
    end
  end

  // Both sums are ready at least a cycle before their use: the body address
  // from the attempt start, the next frame address from the header decision.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      body_addr       <= '0;
      next_frame_addr <= '0;
    end else begin
      body_addr       <= fetch_addr + WADDR_W'(HEAD_WORDS);
      next_frame_addr <= fetch_addr + WADDR_W'(frame_words);
    end
  end

  assign refetch = frame_failed && !give_up;
  assign resp_fail = frame_failed && resp_bad;
  assign check_fail = frame_failed && !resp_bad;

  // Bank fill
  assign fill_write = beat_valid && (word_index < INDEX_W'(BANK_WORDS));
  assign fill_addr = BANK_ADDR_W'(word_index);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_fill_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n) fill_write |-> !bank_full[fill_bank]);
  a_body_addr_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_decide |-> body_addr == fetch_addr + WADDR_W'(HEAD_WORDS));
  a_body_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_decide |-> frame_fits == (hdr_bank_ok && frame_words <= FWORDS_W'(BANK_WORDS)) &&
      body_needed == (frame_words > FWORDS_W'(HEAD_WORDS)) &&
      (!frame_fits || !body_needed ||
       FWORDS_W'(body_words) == frame_words - FWORDS_W'(HEAD_WORDS)));
  a_next_frame_addr_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_good |-> next_frame_addr == fetch_addr + WADDR_W'(frame_words));
  a_frame_fits_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_good |-> frame_words <= FWORDS_W'(BANK_WORDS));
  a_beats_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> fetch_state inside {FETCH_HEAD, FETCH_BODY});
  a_attempt_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) attempt_start |-> rd_idle);
  a_sent_not_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> frames_sent <= frames_fetched);
`endif

endmodule
