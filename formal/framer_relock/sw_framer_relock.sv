// ============================================================================
// sw_framer_relock.sv : framer relock harness
// ============================================================================

module sw_framer_relock #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    parameter type bank_t = sw_build_pkg::bank_t,
    parameter type fstream_t = sw_build_pkg::fstream_t,
    parameter type fdesc_t = sw_build_pkg::fdesc_t,
    parameter int unsigned PAYLOAD_MAX_BITS = 0,
    parameter int unsigned FIXED_PLEN = 0,
    parameter bit CRC_CUT = 1'b0,
    parameter bit CRC_FIELD_FREE = CRC_CUT,
    parameter bit CRC_LEMMA = 1'b0,
    localparam int unsigned W = CFG.bus_width,
    localparam int unsigned COUNT_W = sw_pkg::SW_COUNT_W,
    localparam int unsigned SEQ_W = sw_pkg::SW_SEQ_W
) (
    input  logic                clk,
    input  logic                rst_n,
    input  bank_t [        1:0] bank,
    input  logic  [        7:0] seq_window,
    input  logic  [       23:0] hunt_limit,
    input  logic                tester_bank,
    input  logic  [  SEQ_W-1:0] seq_start,
    input  logic                go_legal,
    input  logic                noise_valid,
    input  logic  [      W-1:0] noise,
    input  logic  [COUNT_W-1:0] count_pick,
    input  logic                first_pick,
    input  logic                last_pick,
    input  logic  [      W-1:0] payload,
    output logic                checked
);

  import sw_pkg::*;

  localparam int unsigned WORD_BEATS = 32 / W;
  localparam int unsigned LOG_W = $clog2(W);
  localparam int unsigned PLEN_W = $clog2(CFG.packet_max) + 1;
  localparam int unsigned BITS_W = COUNT_W + PLEN_W;
  localparam int unsigned INDEX_W = $clog2(WORD_BEATS);
  localparam int unsigned RUN_W = 10;

  // Beat at the input to its verdict at the locked output
  localparam int unsigned LOCK_LATENCY = 5;
  // Most tester frames by which a recorded frame may trail
  localparam int unsigned SEQ_LAG_MAX = 3;
  localparam int unsigned SEQ_WINDOW_MIN = 8;
  localparam int unsigned FIXED_LIMIT = (FIXED_PLEN == 0) ? 0 : PAYLOAD_MAX_BITS / FIXED_PLEN;

  typedef enum logic [1:0] {
    FIELD_SYNC    = 2'd0,
    FIELD_HEADER  = 2'd1,
    FIELD_PAYLOAD = 2'd2,
    FIELD_CRC     = 2'd3
  } field_e;

  // --------------------------------------------------------------------------
  // Reference header check
  // --------------------------------------------------------------------------

  function automatic logic [7:0] header_check(logic [31:0] header);
    logic [7:0] crc;
    crc = 8'hFF;
    for (int i = 8; i < 32; i++) begin
      if (crc[7] ^ header[i]) crc = {crc[6:0], 1'b0} ^ 8'h07;
      else crc = {crc[6:0], 1'b0};
    end
    return crc;
  endfunction

  // --------------------------------------------------------------------------
  // Bank settings
  // --------------------------------------------------------------------------

  // With FIXED_PLEN set, both banks are valid with the same packet width and
  // the count limit that fills PAYLOAD_MAX_BITS, so the framer sees constants
  bank_t [1:0] bank_use;

  always_comb begin
    bank_use = bank;
    if (FIXED_PLEN != 0) begin
      for (int b = 0; b < 2; b++) begin
        bank_use[b].valid = 1'b1;
        bank_use[b].plen  = PLEN_W'(FIXED_PLEN);
        bank_use[b].limit = COUNT_W'(FIXED_LIMIT);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Tester stream
  // --------------------------------------------------------------------------

  field_e               field_q;
  field_e               field;
  logic   [INDEX_W-1:0] index_q;
  logic   [INDEX_W-1:0] index;
  logic   [ BITS_W-1:0] bits_left_q;
  logic   [       31:0] header_q;
  logic   [       31:0] crc_q;
  logic   [  SEQ_W-1:0] seq_q;
  logic                 legal_q;
  logic   [      W-1:0] tester_data;
  logic                 tester_beat;
  logic                 legal_start;
  logic                 legal_now;
  logic   [COUNT_W-1:0] count_use;
  logic   [       31:0] header_new;
  logic   [ BITS_W-1:0] payload_bits;
  logic   [      W-1:0] payload_mask;
  logic   [       31:0] crc_final;
  logic   [       31:0] header_crc;
  logic   [       31:0] beat_crc;
  logic                 in_valid;
  logic   [      W-1:0] in_data;

  // The legal stream starts with a new frame in any cycle, and a frame cut
  // short by the start is left unfinished as noise
  assign legal_start = go_legal && !legal_q;
  assign legal_now = legal_q || go_legal;
  assign tester_beat = legal_now || noise_valid;
  assign field = legal_start ? FIELD_SYNC : field_q;
  assign index = legal_start ? '0 : index_q;

  assign count_use = (count_pick > bank_use[tester_bank].limit) ?
      bank_use[tester_bank].limit : count_pick;
  assign payload_bits = BITS_W'(count_use) * BITS_W'(bank_use[tester_bank].plen);

  always_comb begin
    header_new        = '0;
    header_new[30]    = tester_bank;
    header_new[29]    = last_pick;
    header_new[28]    = first_pick;
    header_new[27:20] = seq_q;
    header_new[19:8]  = count_use;
    header_new[7:0]   = header_check(header_new);
  end

  always_comb begin
    for (int i = 0; i < W; i++) payload_mask[i] = (BITS_W'(i) < bits_left_q);
  end

  assign crc_final = ~crc_q;

  // The frame CRC uses the design's CRC module in the same word and beat
  // split as the trackers, so the solver compares like with like. The
  // crc-equiv check proves the module equal to the bit-serial CRC-32C.
  sw_crc32c #(
      .DATA_W(32)
  ) u_header_crc (
      .crc_in (SW_CRC32C_INIT),
      .data   (header_q),
      .crc_out(header_crc)
  );

  sw_crc32c #(
      .DATA_W(W)
  ) u_beat_crc (
      .crc_in (crc_q),
      .data   (tester_data),
      .crc_out(beat_crc)
  );

  // Once the framer's CRC is cut free, the tester's CRC field may be free as
  // well, which only widens the streams
  always_comb begin
    unique case (field)
      FIELD_SYNC:    tester_data = SW_SYNC_WORD[W*index+:W];
      FIELD_HEADER:  tester_data = header_q[W*index+:W];
      FIELD_PAYLOAD: tester_data = payload & payload_mask;
      default:       tester_data = CRC_FIELD_FREE ? payload : crc_final[W*index+:W];
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      field_q     <= FIELD_SYNC;
      index_q     <= '0;
      bits_left_q <= '0;
      header_q    <= '0;
      crc_q       <= '0;
      seq_q       <= seq_start;
      legal_q     <= 1'b0;
    end else if (tester_beat) begin
      legal_q <= legal_now;
      field_q <= field;
      index_q <= index + 1'b1;

      unique case (field)
        FIELD_SYNC: begin
          if (index == '0) begin
            header_q    <= header_new;
            bits_left_q <= payload_bits;
            seq_q       <= seq_q + 1'b1;
          end
          if (index == INDEX_W'(WORD_BEATS - 1)) field_q <= FIELD_HEADER;
        end

        FIELD_HEADER: begin
          if (index == INDEX_W'(WORD_BEATS - 1)) begin
            crc_q   <= header_crc;
            field_q <= (bits_left_q == '0) ? FIELD_CRC : FIELD_PAYLOAD;
            index_q <= '0;
          end
        end

        FIELD_PAYLOAD: begin
          crc_q   <= beat_crc;
          index_q <= '0;
          if (bits_left_q <= BITS_W'(W)) begin
            field_q     <= FIELD_CRC;
            bits_left_q <= '0;
          end else begin
            bits_left_q <= bits_left_q - BITS_W'(W);
          end
        end

        default: begin
          if (index == INDEX_W'(WORD_BEATS - 1)) field_q <= FIELD_SYNC;
        end
      endcase
    end
  end

  assign in_valid = tester_beat;
  assign in_data  = legal_now ? tester_data : (tester_data ^ noise);

  // --------------------------------------------------------------------------
  // Framer under test
  // --------------------------------------------------------------------------

  fstream_t         out;
  logic             accept_valid;
  logic             accept_bank;
  logic       [1:0] in_use;
  logic             locked;
  logic             prov;
  logic             hunt_expired;
  logic             idle;
  logic             framed;
  logic       [1:0] framed_late;
  logic             pin_state;
  sw_events_t       events;

  sw_framer #(
      .CFG      (CFG),
      .bank_t   (bank_t),
      .fstream_t(fstream_t),
      .fdesc_t  (fdesc_t)
  ) u_framer (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_data     (in_data),
      .pins_cut    (1'b0),
      .bank        (bank_use),
      .seq_window  (seq_window),
      .hunt_limit  (hunt_limit),
      .out         (out),
      .accept_valid(accept_valid),
      .accept_bank (accept_bank),
      .in_use      (in_use),
      .locked      (locked),
      .prov        (prov),
      .hunt_expired(hunt_expired),
      .idle        (idle),
      .framed      (framed),
      .framed_late (framed_late),
      .pin_state   (pin_state),
      .events      (events)
  );

  // --------------------------------------------------------------------------
  // Relock bound
  // --------------------------------------------------------------------------

  // Longest frame that a valid bank admits, in beats
  logic [       1:0][BITS_W-1:0] frame_beats;
  logic [BITS_W-1:0]             frame_max;
  logic [ RUN_W-1:0]             bound;

  for (genvar b = 0; b < 2; b++) begin : g_frame_beats
    logic [BITS_W-1:0] bits;

    assign bits = BITS_W'(bank_use[b].limit) * BITS_W'(bank_use[b].plen);
    assign frame_beats[b] = bank_use[b].valid ?
        BITS_W'(3 * WORD_BEATS) + ((bits + BITS_W'(W - 1)) >> LOG_W) : '0;
  end

  assign frame_max = (frame_beats[0] > frame_beats[1]) ? frame_beats[0] : frame_beats[1];
  // The last beat of the second frame plus the latency to the locked output
  assign bound = RUN_W'(2 * frame_max) - RUN_W'(1) + RUN_W'(LOCK_LATENCY);

  // Cycles since the first legal beat, and a frame end that passed its CRC
  logic             started_q;
  logic [RUN_W-1:0] run_q;
  logic             passed_q;
  logic             relocked_q;
  logic             pass_end;
  logic             passed;
  logic             relocked;

  // A held frame is adopted at the provisional verdict, after its own end,
  // so whether it ended after the legal start is kept from its end
  logic             end_after_start;
  logic             held_after_start_q;
  logic             pass_seen;
  logic             pass_after_start;

  assign end_after_start = started_q && (run_q >= RUN_W'(LOCK_LATENCY - 1));
  assign pass_seen = u_framer.ref_load && (u_framer.p_crc_ok || u_framer.held_adopt);
  assign pass_after_start = (u_framer.held_adopt && !u_framer.s_passed) ? held_after_start_q :
      end_after_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_after_start_q <= 1'b0;
    else if (u_framer.s_passed) held_after_start_q <= end_after_start;
  end

  assign pass_end = pass_seen && pass_after_start;
  assign passed = passed_q || pass_end;
  assign relocked = relocked_q || (locked && passed_q);
  assign checked = started_q && (run_q == bound);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q  <= 1'b0;
      run_q      <= '0;
      passed_q   <= 1'b0;
      relocked_q <= 1'b0;
    end else begin
      if (legal_now) started_q <= 1'b1;
      if (legal_now && !started_q) run_q <= RUN_W'(1);
      else if (started_q && (run_q != '1)) run_q <= run_q + 1'b1;
      passed_q   <= passed;
      relocked_q <= relocked;
    end
  end

  // Lock lost after the stream turned legal
  logic lost_since_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lost_since_start_q <= 1'b0;
    else if (started_q && u_framer.lock_loss) lost_since_start_q <= 1'b1;
  end

  // Recorded frames carry a SEQ that the tester had sent when the frame's
  // last beat went in, which is LOCK_LATENCY - 1 cycles before the record
  logic [LOCK_LATENCY-2:0][SEQ_W-1:0] seq_history_q;
  logic [       SEQ_W-1:0]            record_lag;
  logic [       SEQ_W-1:0]            held_lag_q;
  logic [       SEQ_W-1:0]            shadow_lag;
  logic [       SEQ_W-1:0]            primary_lag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) seq_history_q <= '0;
    else seq_history_q <= {seq_history_q[LOCK_LATENCY-3:0], seq_q};
  end

  assign primary_lag = seq_history_q[LOCK_LATENCY-2] - u_framer.p_frame_desc.seq;
  assign shadow_lag  = seq_history_q[LOCK_LATENCY-2] - u_framer.s_frame_desc.seq;

  // The lag of a held frame is taken when it passed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_lag_q <= '0;
    else if (u_framer.s_passed) held_lag_q <= shadow_lag;
  end

  always_comb begin
    if (!u_framer.held_adopt) record_lag = primary_lag;
    else if (u_framer.s_passed) record_lag = shadow_lag;
    else record_lag = held_lag_q;
  end

  // Tester frames as the trackers see them. A tracker frame is the tester's
  // own when it was accepted at the last header beat of a legal frame and
  // ends at that frame's last CRC beat.
  logic                    header_end;
  logic                    crc_end;
  logic [LOCK_LATENCY-2:0] header_end_q;
  logic [LOCK_LATENCY-2:0] crc_end_q;
  logic [             1:0] own_frame_q;
  logic [             1:0] own_frame_end;

  assign header_end = legal_now && (field == FIELD_HEADER) && (index == INDEX_W'(WORD_BEATS - 1));
  assign crc_end = legal_now && (field == FIELD_CRC) && (index == INDEX_W'(WORD_BEATS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_end_q <= '0;
      crc_end_q    <= '0;
    end else begin
      header_end_q <= {header_end_q[LOCK_LATENCY-3:0], header_end};
      crc_end_q    <= {crc_end_q[LOCK_LATENCY-3:0], crc_end};
    end
  end

  for (genvar t = 0; t < 2; t++) begin : g_own_frame
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) own_frame_q[t] <= 1'b0;
      else if (u_framer.trk_accept[t]) own_frame_q[t] <= header_end_q[LOCK_LATENCY-2];
    end

    assign own_frame_end[t] = u_framer.trk_frame_end[t] && own_frame_q[t] &&
        crc_end_q[LOCK_LATENCY-2];
  end

  // Tester CRC as the trackers see it, for the per-beat check of the lemma
  logic [LOCK_LATENCY-2:0][31:0] crc_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) crc_history_q <= '0;
    else crc_history_q <= {crc_history_q[LOCK_LATENCY-3:0], crc_q};
  end

  // Beats of the tester frame left from the current beat on, counting the
  // current one, as a tracker's remain_q counts them
  logic [BITS_W:0] tester_left;

  always_comb begin
    unique case (field)
      FIELD_PAYLOAD:
      tester_left = (((BITS_W + 1)'(bits_left_q) + (BITS_W + 1)'(W - 1)) >> LOG_W) +
          (BITS_W + 1)'(WORD_BEATS);
      FIELD_CRC:     tester_left = (BITS_W + 1)'(WORD_BEATS) - (BITS_W + 1)'(index);
      default:       tester_left = '0;
    endcase
  end

  // Tester beats, headers and fields as the trackers see them. These carry
  // the alignment of a tester frame, so that each step of the lemma compares
  // one beat of CRC. They need no reset, because they are read only for
  // tester frames.
  logic   [LOCK_LATENCY-2:0][     W-1:0] data_history_q;
  logic   [LOCK_LATENCY-2:0][      31:0] header_history_q;
  logic   [LOCK_LATENCY-2:0][  BITS_W:0] left_history_q;
  logic   [LOCK_LATENCY-2:0]             legal_history_q;
  field_e                                field_history_q  [LOCK_LATENCY-1];

  always_ff @(posedge clk) begin
    data_history_q     <= {data_history_q[LOCK_LATENCY-3:0], tester_data};
    header_history_q   <= {header_history_q[LOCK_LATENCY-3:0], header_q};
    left_history_q     <= {left_history_q[LOCK_LATENCY-3:0], tester_left};
    legal_history_q    <= {legal_history_q[LOCK_LATENCY-3:0], legal_now};
    field_history_q[0] <= field;
    for (int i = 1; i < LOCK_LATENCY - 1; i++) field_history_q[i] <= field_history_q[i-1];
  end

  // Tester header while its sync word and header go out
  logic header_phase;
  logic header_consistent;

  assign header_phase = ((field_q == FIELD_SYNC) && (index_q != '0)) || (field_q == FIELD_HEADER);
  assign header_consistent = (header_q[30] == tester_bank) &&
      (header_q[19:8] <= bank_use[tester_bank].limit) &&
      (bits_left_q == BITS_W'(header_q[19:8]) * BITS_W'(bank_use[tester_bank].plen));

  // Held frame adopted after the legal start
  logic held_since_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_since_start_q <= 1'b0;
    else if (started_q && u_framer.held_adopt) held_since_start_q <= 1'b1;
  end

  // Lock on a frame that ended before the legal stream reached the trackers
  logic noise_end;
  logic noise_locked_q;

  assign noise_end = pass_seen && !pass_after_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) noise_locked_q <= 1'b0;
    else if (noise_end) noise_locked_q <= 1'b1;
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

`ifdef FORMAL
  // Reset in the first cycle only
  logic init_q = 1'b0;

  always_ff @(posedge clk) init_q <= 1'b1;

  always_comb begin
    if (!init_q) assume (!rst_n);
    else assume (rst_n);
  end

  // pins_cut is tied low, so the framer's fill never starts. Its state
  // keeps the reset value, an invariant that is inductive on its own, and it
  // is assumed so that the induction does not start inside a fill.
  always_comb begin
    if (rst_n) begin
      assume (!u_framer.fill_busy_q && (u_framer.fill_left_q == '0) && !u_framer.cut_frame_q &&
              !u_framer.cut_wait_q);
    end
  end

  always_ff @(posedge clk) begin
    if (init_q) begin
      assume (bank == $past(bank));
      assume (seq_window == $past(seq_window));
      assume (hunt_limit == $past(hunt_limit));
      assume (tester_bank == $past(tester_bank));
    end
  end

  always_comb begin
    assume (bank_use[tester_bank].valid);
    assume (seq_window >= 8'(SEQ_WINDOW_MIN));
    for (int b = 0; b < 2; b++) begin
      assume (bank_use[b].plen >= PLEN_W'(W));
      assume (bank_use[b].plen <= PLEN_W'(CFG.packet_max));
      assume (BITS_W'(bank_use[b].limit) * BITS_W'(bank_use[b].plen) <=
              BITS_W'(PAYLOAD_MAX_BITS));
    end
    if (u_framer.ref_load && !CRC_LEMMA)
      assume ((record_lag != '0) && (record_lag <= SEQ_W'(SEQ_LAG_MAX)));
  end

  // Under CRC_CUT the tracker verdicts are cut free, and a tester frame must
  // pass. The CRC lemma proves that by induction.
  for (genvar t = 0; t < 2; t++) begin : g_own_frame_checks
    always_comb begin
      if (CRC_CUT && own_frame_end[t]) assume (u_framer.trk_crc_ok[t]);
    end
  end

  // CRC lemma. The tester invariants and a_own_remain strengthen the
  // induction, and every one of them is proved with the lemma.
  always_ff @(posedge clk) begin
    if (CRC_LEMMA && rst_n) begin
      a_tester_payload : assert ((field_q != FIELD_PAYLOAD) || (bits_left_q != '0));
      a_tester_header : assert (!header_phase || header_consistent);
    end
  end

  for (genvar t = 0; t < 2; t++) begin : g_lemma
    logic own;

    assign own = own_frame_q[t] && u_framer.trk_in_frame[t];

    always_ff @(posedge clk) begin
      if (CRC_LEMMA && rst_n) begin
        if (u_framer.trk_accept[t] && header_end_q[LOCK_LATENCY-2])
          a_own_header : assert (u_framer.s3_header == header_history_q[LOCK_LATENCY-2]);
        if (own) begin
          a_own_remain : assert (legal_history_q[LOCK_LATENCY-2] &&
              (left_history_q[LOCK_LATENCY-2] != '0) &&
              ((BITS_W + 1)'(u_framer.g_tracker[t].u_tracker.u_delin.remain_q) ==
               left_history_q[LOCK_LATENCY-2]));
          a_own_beat : assert (u_framer.s3_valid &&
              (u_framer.s3_data == data_history_q[LOCK_LATENCY-2]));
          a_own_field : assert (u_framer.g_tracker[t].u_tracker.u_delin.in_crc ==
              (field_history_q[LOCK_LATENCY-2] == FIELD_CRC));
          a_own_frame_crc : assert (u_framer.g_tracker[t].u_tracker.u_delin.crc_q ==
              crc_history_q[LOCK_LATENCY-2]);
        end
        if (own_frame_end[t]) a_own_frame_passes : assert (u_framer.trk_crc_ok[t]);
      end
      if (CRC_LEMMA && rst_n) c_own_frame_end : cover (own_frame_end[t]);
    end
  end

  // The second tracker takes a tester frame only after a provisional frame,
  // so this cover asks for a payload frame on either tracker
  always_ff @(posedge clk) begin
    if (CRC_LEMMA && rst_n && (PAYLOAD_MAX_BITS != 0))
      c_own_payload_end : cover (
          (own_frame_end[0] && (u_framer.trk_frame_desc[0].count != '0)) ||
          (own_frame_end[1] && (u_framer.trk_frame_desc[1].count != '0)));
  end

  always_ff @(posedge clk) begin
    if (!CRC_LEMMA) begin
      if (rst_n && checked) a_relock : assert (relocked);
      if (rst_n) c_relock_by_adoption : cover (started_q && u_framer.adopt_done);
      // A held frame must end before the provisional frame, so it needs a
      // provisional frame longer than the frame that the second tracker holds
      if (rst_n && (PAYLOAD_MAX_BITS != 0))
        c_relock_by_held_frame : cover (started_q && u_framer.held_adopt);
      if (rst_n) c_false_sync_after_start : cover (started_q && u_framer.swap);
      if (rst_n) c_lock_lost_at_start : cover (started_q && u_framer.lock_loss && run_q < 8);
      if (rst_n) c_check_after_lock_loss : cover (checked && lost_since_start_q);
      if (rst_n) c_check_after_noise_lock : cover (checked && noise_locked_q);
      // A false sync inside payload needs payload
      if (rst_n && (PAYLOAD_MAX_BITS != 0))
        c_check_after_noise_held : cover (checked && noise_locked_q && held_since_start_q);
      if (rst_n && (PAYLOAD_MAX_BITS != 0))
        c_payload_false_sync : cover (started_q && u_framer.deliver_accept &&
            !header_end_q[LOCK_LATENCY-2] &&
            (run_q >= RUN_W'(2 * WORD_BEATS + LOCK_LATENCY - 1)));
    end
  end
`else
  a_tester_payload :
  assert property (@(posedge clk) disable iff (!rst_n) field_q == FIELD_PAYLOAD |-> bits_left_q != '0);
  a_tester_header :
  assert property (@(posedge clk) disable iff (!rst_n) header_phase |-> header_consistent);
  for (genvar t = 0; t < 2; t++) begin : g_own_frame_checks
    a_own_remain :
    assert property (@(posedge clk) disable iff (!rst_n)
      own_frame_q[t] && u_framer.trk_in_frame[t] |->
      legal_history_q[LOCK_LATENCY-2] && left_history_q[LOCK_LATENCY-2] != '0 &&
      (BITS_W + 1)'(u_framer.g_tracker[t].u_tracker.u_delin.remain_q) == left_history_q[LOCK_LATENCY-2]);
    a_own_frame_crc :
    assert property (@(posedge clk) disable iff (!rst_n)
      own_frame_q[t] && u_framer.trk_in_frame[t] |->
      u_framer.g_tracker[t].u_tracker.u_delin.crc_q == crc_history_q[LOCK_LATENCY-2]);
    a_own_frame_passes :
    assert property (@(posedge clk) disable iff (!rst_n) own_frame_end[t] |-> u_framer.trk_crc_ok[t]);
    a_own_header :
    assert property (@(posedge clk) disable iff (!rst_n)
      u_framer.trk_accept[t] && header_end_q[LOCK_LATENCY-2] |->
      u_framer.s3_header == header_history_q[LOCK_LATENCY-2]);
    a_own_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
      own_frame_q[t] && u_framer.trk_in_frame[t] |->
      u_framer.s3_valid && u_framer.s3_data == data_history_q[LOCK_LATENCY-2]);
    a_own_field :
    assert property (@(posedge clk) disable iff (!rst_n)
      own_frame_q[t] && u_framer.trk_in_frame[t] |->
      u_framer.g_tracker[t].u_tracker.u_delin.in_crc == (field_history_q[LOCK_LATENCY-2] == FIELD_CRC));
  end
  a_relock :
  assert property (@(posedge clk) disable iff (!rst_n) checked |-> relocked);
  m_record_from_tester :
  assume property (@(posedge clk)
    rst_n && u_framer.ref_load |-> record_lag != '0 && record_lag <= SEQ_W'(SEQ_LAG_MAX));
  m_bank_valid :
  assume property (@(posedge clk) rst_n |-> bank_use[tester_bank].valid);
  m_payload_short :
  assume property (@(posedge clk)
    rst_n |-> BITS_W'(bank_use[0].limit) * BITS_W'(bank_use[0].plen) <= BITS_W'(PAYLOAD_MAX_BITS) &&
    BITS_W'(bank_use[1].limit) * BITS_W'(bank_use[1].plen) <= BITS_W'(PAYLOAD_MAX_BITS));
  m_window :
  assume property (@(posedge clk) rst_n |-> seq_window >= 8'(SEQ_WINDOW_MIN));
`endif

endmodule
