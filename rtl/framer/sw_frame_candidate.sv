// ============================================================================
// sw_frame_candidate.sv : framer sync window and candidate pipeline
// ============================================================================

module sw_frame_candidate #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    parameter type bank_t = sw_build_pkg::bank_t,
    localparam int unsigned W = CFG.bus_width,
    localparam int unsigned PLEN_W = $clog2(CFG.packet_max) + 1,
    localparam int unsigned BODY_W = sw_pkg::SW_COUNT_W + PLEN_W,
    localparam int unsigned NEED_W = $clog2(32 / W + 1)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            in_valid,
    input  logic               [     W-1:0] in_data,
    input  bank_t              [       1:0] bank,
    input  logic               [       7:0] seq_window,
    input  logic               [       7:0] ref_seq,
    input  logic               [       7:0] frame_seq    [2],
    input  logic                            ref_load,
    input  logic                            ref_from,
    input  logic                            frame_closed,
    output logic                            in_window,
    output logic               [       7:0] s3_seq_miss,
    output logic                            s3_valid,
    output logic               [     W-1:0] s3_data,
    output logic                            s3_sync,
    output logic                            s3_header_ok,
    output sw_pkg::sw_header_t              s3_header,
    output logic               [BODY_W-1:0] s3_body_beats,
    output logic               [      31:0] s3_header_crc,
    output logic                            pipe_empty,
    output logic               [       3:0] pipe_valid,
    output logic                            sync_held,
    output logic               [NEED_W-1:0] sync_need,
    output logic                            empty
);

  import sw_pkg::*;

  localparam int unsigned WORD_BEATS = 32 / W;
  localparam int unsigned LOG_W = $clog2(W);
  localparam int unsigned MUL_SPLIT = 7;

  // Sync and header plus CRC field, rounded up to whole beats
  localparam logic [BODY_W:0] BODY_ROUND = (BODY_W + 1)'(32 + W - 1);

  // --------------------------------------------------------------------------
  // Input register and sync window
  // --------------------------------------------------------------------------

  logic                    in_valid_q;
  logic       [     W-1:0] in_data_q;
  logic                    s1_valid_q;
  logic       [      63:0] window_q;
  logic       [      63:0] window_next;
  // Only the bank field is read
  /* verilator lint_off UNUSEDSIGNAL */
  sw_header_t              next_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [PLEN_W-1:0] plen_q;

  // The packet width and the count limit are read a cycle early, to keep the
  // bank registers off the multiply and the header check. The width is picked
  // by the bank of the header that the window will hold. A bank write clears
  // VALID, which returns only after a commit and validation, long after the
  // header check has seen it low, so a stale value is never used.
  assign window_next = {in_data_q, window_q[63:W]};
  assign next_header = window_next[63:32];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_data_q  <= '0;
      s1_valid_q <= 1'b0;
      window_q   <= '0;
      plen_q     <= '0;
    end else begin
      in_valid_q <= in_valid;
      in_data_q  <= in_data;
      s1_valid_q <= in_valid_q;
      if (in_valid_q) begin
        window_q <= window_next;
        plen_q   <= bank[next_header.bank].plen;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Candidate pipeline
  // --------------------------------------------------------------------------

  // Every beat is treated as the last header beat of a candidate. The sync
  // compare, HCRC, header CRC and payload length are worked out ahead of the
  // trackers, so the multiply never stalls the stream.

  sw_header_t                                   s1_header;
  logic                                         s1_sync;
  logic                                         s1_header_ok;
  logic       [                     PLEN_W-1:0] s1_plen;
  logic       [       SW_COUNT_W+MUL_SPLIT-1:0] s1_prod_lo;
  logic       [SW_COUNT_W+PLEN_W-MUL_SPLIT-1:0] s1_prod_hi;

  assign s1_header    = window_q[63:32];
  assign s1_sync      = (window_q[31:0] == SW_SYNC_WORD);
  assign s1_header_ok = !s1_header.reserved && (sw_hcrc8(window_q[63:32]) == s1_header.hcrc);
  assign s1_plen      = plen_q;
  assign s1_prod_lo   = s1_header.count * s1_plen[MUL_SPLIT-1:0];
  assign s1_prod_hi   = s1_header.count * s1_plen[PLEN_W-1:MUL_SPLIT];

  logic                                         s2_valid_q;
  logic       [                          W-1:0] s2_data_q;
  logic                                         s2_sync_q;
  logic                                         s2_header_ok_q;
  sw_header_t                                   s2_header_q;
  logic       [       SW_COUNT_W+MUL_SPLIT-1:0] s2_prod_lo_q;
  logic       [SW_COUNT_W+PLEN_W-MUL_SPLIT-1:0] s2_prod_hi_q;
  logic       [                       BODY_W:0] s2_sum;
  logic       [                     BODY_W-1:0] s2_body_beats;
  logic       [                           31:0] s2_header_crc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q     <= 1'b0;
      s2_data_q      <= '0;
      s2_sync_q      <= 1'b0;
      s2_header_ok_q <= 1'b0;
      s2_header_q    <= '0;
      s2_prod_lo_q   <= '0;
      s2_prod_hi_q   <= '0;
    end else begin
      s2_valid_q     <= s1_valid_q;
      s2_data_q      <= window_q[63-:W];
      s2_sync_q      <= s1_sync;
      s2_header_ok_q <= s1_header_ok;
      s2_header_q    <= s1_header;
      s2_prod_lo_q   <= s1_prod_lo;
      s2_prod_hi_q   <= s1_prod_hi;
    end
  end

  // Body beats = ceil(COUNT x P / W) + CRC beats
  assign s2_sum = ((BODY_W + 1)'(s2_prod_hi_q) << MUL_SPLIT) + (BODY_W + 1)'(s2_prod_lo_q) +
                  BODY_ROUND;
  assign s2_body_beats = BODY_W'(s2_sum >> LOG_W);

  sw_crc32c #(
      .DATA_W(32)
  ) u_header_crc (
      .crc_in (SW_CRC32C_INIT),
      .data   (s2_header_q),
      .crc_out(s2_header_crc)
  );

  logic                    s3_valid_q;
  logic       [     W-1:0] s3_data_q;
  logic                    s3_sync_q;
  logic                    s3_header_ok_q;
  sw_header_t              s3_header_q;
  logic       [BODY_W-1:0] s3_body_beats_q;
  logic       [      31:0] s3_header_crc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q      <= 1'b0;
      s3_data_q       <= '0;
      s3_sync_q       <= 1'b0;
      s3_header_ok_q  <= 1'b0;
      s3_header_q     <= '0;
      s3_body_beats_q <= '0;
      s3_header_crc_q <= '0;
    end else begin
      s3_valid_q      <= s2_valid_q;
      s3_data_q       <= s2_data_q;
      s3_sync_q       <= s2_sync_q;
      s3_header_ok_q  <= s2_header_ok_q && (s2_header_q.count <= bank[s2_header_q.bank].limit);
      s3_header_q     <= s2_header_q;
      s3_body_beats_q <= s2_body_beats;
      s3_header_crc_q <= s2_header_crc;
    end
  end

  // --------------------------------------------------------------------------
  // Sequence window
  // --------------------------------------------------------------------------

  // The HUNT window compare is made from stage 2 to keep it off the accept
  // path. This is safe because the reference frame never changes during a
  // provisional frame or in the cycle before one starts.
  logic [7:0] window_diff;
  logic       in_window_q;

  assign window_diff = s2_header_q.seq - ref_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_window_q <= 1'b0;
    else in_window_q <= (window_diff != '0) && (window_diff <= seq_window);
  end

  // The missing count SEQ - REF_SEQ - 1 of the beat at stage 3 is formed
  // from stage 2 against the reference frame that stage 3 will see. A record
  // made in this cycle loads the frame of one tracker as that reference, so
  // the count against each tracker's frame is formed beside the one against
  // the reference held now, and the load picks one at the register. The
  // count is then exact in every cycle, and no subtraction or pick lies on
  // the accept path.
  logic [SW_SEQ_W-1:0] frame_miss [2];
  logic [SW_SEQ_W-1:0] seq_miss_q;

  for (genvar t = 0; t < 2; t++) begin : g_frame_miss
    assign frame_miss[t] = s2_header_q.seq - frame_seq[t] - SW_SEQ_W'(1'b1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) seq_miss_q <= '1;
    else if (ref_load) seq_miss_q <= frame_miss[ref_from];
    else seq_miss_q <= window_diff - SW_SEQ_W'(1'b1);
  end

  // --------------------------------------------------------------------------
  // Idle input
  // --------------------------------------------------------------------------

  // Beats since the end of a frame whose bits can no longer start a sync
  // word. Only a closed frame (one that ends in LOCKED, or a provisional
  // frame that passes) clears the count, because a hunting tracker may still find a sync
  // word that overlaps the end of any other frame.
  localparam int unsigned SINCE_W = $clog2(2 * WORD_BEATS);
  localparam logic [SINCE_W-1:0] SINCE_MAX = SINCE_W'(2 * WORD_BEATS - 1);

  logic [   SINCE_W-1:0] since_end_q;
  logic [WORD_BEATS-1:0] sync_begun;
  logic [WORD_BEATS-1:0] sync_whole;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_end_q <= '0;
    end else if (s3_valid_q) begin
      if (frame_closed) begin
        since_end_q <= '0;
      end else if (since_end_q != SINCE_MAX) begin
        since_end_q <= since_end_q + 1'b1;
      end
    end
  end

  // Newest beats that begin a sync word
  assign sync_begun[0] = 1'b0;
  for (genvar k = 1; k < WORD_BEATS; k++) begin : g_sync_begun
    assign sync_begun[k] = (since_end_q >= SINCE_W'(k)) &&
        (window_q[63-:k*W] == SW_SYNC_WORD[k*W-1:0]);
  end

  // A whole sync word followed by part of a header
  for (genvar m = 0; m < WORD_BEATS; m++) begin : g_sync_whole
    assign sync_whole[m] = (since_end_q >= SINCE_W'(WORD_BEATS + m)) &&
        (window_q[63-m*W-:32] == SW_SYNC_WORD);
  end

  assign pipe_empty = !in_valid_q && !s1_valid_q && !s2_valid_q && !s3_valid_q;
  assign pipe_valid = {s3_valid_q, s2_valid_q, s1_valid_q, in_valid_q};
  assign sync_held  = (sync_begun != '0) || (sync_whole != '0);
  assign empty      = !in_valid && pipe_empty && !sync_held;

  // Beats that break the sync word in progress. One ends a partial sync
  // word, while a whole one needs the rest of its header to be checked.
  always_comb begin
    sync_need = (sync_begun != '0) ? NEED_W'(1) : '0;
    for (int m = WORD_BEATS - 1; m >= 0; m--) begin
      if (sync_whole[m]) sync_need = NEED_W'(WORD_BEATS - m);
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  assign in_window     = in_window_q;
  assign s3_seq_miss   = seq_miss_q;
  assign s3_valid      = s3_valid_q;
  assign s3_data       = s3_data_q;
  assign s3_sync       = s3_sync_q;
  assign s3_header_ok  = s3_header_ok_q;
  assign s3_header     = s3_header_q;
  assign s3_body_beats = s3_body_beats_q;
  assign s3_header_crc = s3_header_crc_q;

endmodule
