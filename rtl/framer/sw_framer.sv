// ============================================================================
// sw_framer.sv : ingress framer, lock control and beat delay line
// ============================================================================

module sw_framer #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    parameter type bank_t = sw_build_pkg::bank_t,
    parameter type fstream_t = sw_build_pkg::fstream_t,
    parameter type fdesc_t = sw_build_pkg::fdesc_t,
    parameter type fentry_t = sw_build_pkg::fentry_t
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   in_valid,
    input  logic               [CFG.bus_width-1:0] in_data,
    input  logic                                   pins_cut,
    input  bank_t              [              1:0] bank,
    input  logic               [              7:0] seq_window,
    input  logic               [             23:0] hunt_limit,
    output fstream_t                               out,
    output logic                                   accept_valid,
    output logic                                   accept_bank,
    output logic               [              1:0] in_use,
    output logic                                   locked,
    output logic                                   prov,
    output logic                                   hunt_expired,
    output logic                                   idle,
    output logic                                   framed,
    output logic               [              1:0] framed_late,
    output logic                                   pin_state,
    output sw_pkg::sw_events_t                     events
);

  import sw_pkg::*;

  localparam int unsigned W = CFG.bus_width;
  localparam int unsigned WORD_BEATS = 32 / W;
  localparam int unsigned WINDOW_BEATS = 2 * WORD_BEATS;
  localparam int unsigned PLEN_W = $clog2(CFG.packet_max) + 1;
  localparam int unsigned BODY_W = SW_COUNT_W + PLEN_W;
  localparam int unsigned FRESH_W = $clog2(WINDOW_BEATS);
  localparam logic [FRESH_W-1:0] PENDING_FULL = FRESH_W'(WINDOW_BEATS - 1);
  localparam int unsigned NEED_W = $clog2(WORD_BEATS + 1);

  typedef enum logic [1:0] {
    F_HUNT   = 2'd0,
    F_PROV   = 2'd1,
    F_LOCKED = 2'd2,
    F_ADOPT  = 2'd3
  } fstate_e;

  fstate_e                 fstate_q;
  fstate_e                 fstate_d;
  logic                    prim_q;
  logic                    ref_valid_q;
  logic       [       7:0] ref_seq_q;
  logic                    pattern_open_q;
  logic                    pattern_bank_q;
  logic                    hunt_expired_q;
  logic       [      23:0] hunt_count_q;

  // --------------------------------------------------------------------------
  // Sync window and candidate pipeline
  // --------------------------------------------------------------------------

  logic                    frame_closed;
  logic                    in_window;
  logic                    s3_valid;
  logic       [     W-1:0] s3_data;
  logic                    s3_sync;
  logic                    s3_header_ok;
  sw_header_t              s3_header;
  logic       [BODY_W-1:0] s3_body_beats;
  logic       [      31:0] s3_header_crc;
  logic                    pipe_empty;
  logic       [       3:0] pipe_valid;
  logic                    sync_held;
  logic       [NEED_W-1:0] sync_need;
  logic                    input_empty;
  logic                    fill_beat;

  // Reference load, for the missing count formed from stage 2
  logic       [       7:0] trk_seq        [2];
  logic                    ref_load;
  logic                    ref_from;
  logic       [       7:0] s3_seq_miss;

  sw_frame_candidate #(
      .CFG   (CFG),
      .bank_t(bank_t)
  ) u_candidate (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid || fill_beat),
      .in_data      (fill_beat ? '0 : in_data),
      .bank         (bank),
      .seq_window   (seq_window),
      .ref_seq      (ref_seq_q),
      .frame_seq    (trk_seq),
      .ref_load     (ref_load),
      .ref_from     (ref_from),
      .frame_closed (frame_closed),
      .in_window    (in_window),
      .s3_seq_miss  (s3_seq_miss),
      .s3_valid     (s3_valid),
      .s3_data      (s3_data),
      .s3_sync      (s3_sync),
      .s3_header_ok (s3_header_ok),
      .s3_header    (s3_header),
      .s3_body_beats(s3_body_beats),
      .s3_header_crc(s3_header_crc),
      .pipe_empty   (pipe_empty),
      .pipe_valid   (pipe_valid),
      .sync_held    (sync_held),
      .sync_need    (sync_need),
      .empty        (input_empty)
  );

  // --------------------------------------------------------------------------
  // Trackers
  // --------------------------------------------------------------------------

  logic                       waived;
  logic                       window_ok;
  logic     [1:0]             cmd_idle;
  logic     [1:0]             cmd_shadow;
  logic     [1:0]             cmd_boundary;
  logic     [1:0]             cmd_hunt;
  logic     [1:0]             trk_idle;
  logic     [1:0]             trk_in_frame;
  logic     [1:0]             trk_accept;
  logic     [1:0]             trk_accept_hunt;
  fdesc_t   [1:0]             trk_accept_desc;
  logic     [1:0]             trk_boundary_fail;
  logic     [1:0]             trk_header_reject;
  fdesc_t   [1:0]             trk_frame_desc;
  logic     [1:0]             trk_body_beat;
  sw_kind_e                   trk_body_kind     [2];
  logic     [1:0]             trk_frame_end;
  logic     [1:0]             trk_crc_ok;
  logic     [1:0][BODY_W-1:0] trk_remain;
  fdesc_t   [1:0]             trk_record;
  logic     [1:0]             trk_record_gap;
  logic                       fill_busy_q;

  // The waiver ends in the cycle that lock returns, one cycle ahead of the
  // register, so that a boundary that fails in that cycle hunts under the
  // window
  assign waived = hunt_expired_q && (fstate_q != F_LOCKED);

  // The second tracker's header check always holds the HUNT window, also at
  // the boundary after a held frame, so that a held frame's missing count
  // cannot wrap. A hunting tracker applies the same window itself.
  assign window_ok = !ref_valid_q || waived || in_window;

  for (genvar t = 0; t < 2; t++) begin : g_tracker
    sw_frame_tracker #(
        .CFG          (CFG),
        .bank_t       (bank_t),
        .fdesc_t      (fdesc_t),
        .BODY_W       (BODY_W),
        .START_HUNTING(t == 0)
    ) u_tracker (
        .clk          (clk),
        .rst_n        (rst_n),
        .beat_valid   (s3_valid),
        .beat_data    (s3_data),
        .sync_match   (s3_sync),
        .header_ok    (s3_header_ok && !fill_busy_q),
        .primary      (1'(t) == prim_q),
        .window_ok    (window_ok),
        .header       (s3_header),
        .header_crc   (s3_header_crc),
        .body_beats   (s3_body_beats),
        .bank         (bank),
        .seq_window   (seq_window),
        .ref_valid    (ref_valid_q),
        .seq_miss     (s3_seq_miss),
        .seq_waived   (waived),
        .pattern_open (pattern_open_q),
        .pattern_bank (pattern_bank_q),
        .cmd_idle     (cmd_idle[t]),
        .cmd_shadow   (cmd_shadow[t]),
        .cmd_boundary (cmd_boundary[t]),
        .cmd_hunt     (cmd_hunt[t]),
        .idle         (trk_idle[t]),
        .in_frame     (trk_in_frame[t]),
        .accept       (trk_accept[t]),
        .accept_hunt  (trk_accept_hunt[t]),
        .accept_desc  (trk_accept_desc[t]),
        .boundary_fail(trk_boundary_fail[t]),
        .header_reject(trk_header_reject[t]),
        .frame_desc   (trk_frame_desc[t]),
        .body_beat    (trk_body_beat[t]),
        .body_kind    (trk_body_kind[t]),
        .frame_end    (trk_frame_end[t]),
        .crc_ok       (trk_crc_ok[t]),
        .remain       (trk_remain[t]),
        .record       (trk_record[t]),
        .record_gap   (trk_record_gap[t])
    );
  end

  // Primary and second tracker by role
  logic     shadow;
  logic     p_accept;
  logic     p_accept_hunt;
  fdesc_t   p_accept_desc;
  logic     p_boundary_fail;
  logic     p_header_reject;
  // Only SEQ and BANK of a running frame are read here
  /* verilator lint_off UNUSEDSIGNAL */
  fdesc_t   p_frame_desc;
  fdesc_t   s_frame_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     p_body_beat;
  sw_kind_e p_body_kind;
  logic     p_frame_end;
  logic     p_crc_ok;
  logic     s_accept;
  logic     s_accept_bank;
  logic     s_boundary_fail;
  logic     s_in_frame;
  logic     s_frame_end;
  logic     s_crc_ok;
  logic     s_passed;
  logic     p_in_frame;

  assign shadow          = !prim_q;
  assign p_accept        = trk_accept[prim_q];
  assign p_accept_hunt   = trk_accept_hunt[prim_q];
  assign p_accept_desc   = trk_accept_desc[prim_q];
  assign p_boundary_fail = trk_boundary_fail[prim_q];
  assign p_header_reject = trk_header_reject[prim_q];
  assign p_frame_desc    = trk_frame_desc[prim_q];
  assign p_body_beat     = trk_body_beat[prim_q];
  assign p_body_kind     = trk_body_kind[prim_q];
  assign p_frame_end     = trk_frame_end[prim_q];
  assign p_crc_ok        = trk_crc_ok[prim_q];
  assign s_accept        = trk_accept[shadow];
  assign s_accept_bank   = trk_accept_desc[shadow].bank;
  assign s_boundary_fail = trk_boundary_fail[shadow];
  assign s_in_frame      = trk_in_frame[shadow];
  assign s_frame_desc    = trk_frame_desc[shadow];
  assign s_frame_end     = trk_frame_end[shadow];
  assign s_crc_ok        = trk_crc_ok[shadow];
  assign s_passed        = s_frame_end && s_crc_ok;
  assign p_in_frame      = trk_in_frame[prim_q];
  assign trk_seq[0]      = trk_frame_desc[0].seq;
  assign trk_seq[1]      = trk_frame_desc[1].seq;

  // --------------------------------------------------------------------------
  // Pin cut and fill
  // --------------------------------------------------------------------------

  // Beats that form no frame do not hold off the pulse, so pin beats can
  // still be in the candidate pipeline when it comes. The cut is decided
  // once they have left it, so every frame whose last beat arrived before
  // the pulse has its verdict and the state below is settled. Fill beats
  // then complete the frame in progress or break the sync word. The state
  // is checked again once they have left the pipeline, because the last pin
  // beats of a frame that did not end in LOCKED can hold a sync word that
  // only the fill beats bring into view.
  logic                cut_wait_q;
  logic                cut_start;
  logic                cut_held;
  logic [  BODY_W-1:0] cut_need;
  logic                cut_delivered;
  logic                cut_record;
  logic [SW_SEQ_W-1:0] cut_seq;
  logic                cut_frame_q;
  logic [  BODY_W-1:0] fill_left_q;
  logic                fill_check;

  assign cut_start     = (pins_cut || cut_wait_q) && !in_valid && pipe_empty;
  assign cut_held      = p_in_frame || sync_held;
  assign cut_need      = p_in_frame ? trk_remain[prim_q] : BODY_W'(sync_need);
  assign cut_delivered = cut_start && p_in_frame && (fstate_q inside {F_PROV, F_LOCKED});
  assign cut_record    = cut_start && cut_held && !cut_delivered;
  assign cut_seq       = (p_in_frame && (fstate_q == F_ADOPT)) ? p_frame_desc.seq : '0;
  assign fill_beat     = fill_busy_q && (fill_left_q != '0);
  assign fill_check    = fill_busy_q && (fill_left_q == '0) && pipe_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cut_wait_q <= 1'b0;
    else cut_wait_q <= (pins_cut || cut_wait_q) && !cut_start;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_busy_q <= 1'b0;
      fill_left_q <= '0;
    end else if (cut_start || fill_check) begin
      fill_busy_q <= cut_held;
      fill_left_q <= cut_held ? cut_need : '0;
    end else if (fill_beat) begin
      fill_left_q <= fill_left_q - 1'b1;
    end
  end

  // The frame in progress at the pulse fails whatever its beats hold
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cut_frame_q <= 1'b0;
    else if (cut_start && p_in_frame) cut_frame_q <= 1'b1;
    else if (s3_valid && p_frame_end) cut_frame_q <= 1'b0;
  end

  // --------------------------------------------------------------------------
  // Lock control
  // --------------------------------------------------------------------------

  logic [FRESH_W-1:0] pending_q;
  logic               deliver_accept;
  logic               adopt_accept;
  logic               adopt_accept_bank;
  logic               adopt_done;
  logic               held_adopt;
  logic               held_q;
  logic               swap;
  logic               p_cmd_idle;
  logic               p_cmd_boundary;
  logic               s_cmd_idle;
  logic               s_cmd_shadow;
  logic               s_cmd_boundary;
  logic               s_cmd_hunt;
  logic               line_settled;
  logic               lock_loss;
  logic               header_reject;

  always_comb begin
    fstate_d          = fstate_q;
    deliver_accept    = 1'b0;
    adopt_accept      = 1'b0;
    adopt_accept_bank = 1'b0;
    adopt_done        = 1'b0;
    held_adopt        = 1'b0;
    ref_load          = 1'b0;
    swap              = 1'b0;
    p_cmd_idle        = 1'b0;
    p_cmd_boundary    = 1'b0;
    s_cmd_idle        = 1'b0;
    s_cmd_shadow      = 1'b0;
    s_cmd_boundary    = 1'b0;
    s_cmd_hunt        = 1'b0;
    lock_loss         = 1'b0;
    header_reject     = 1'b0;

    if (s3_valid) begin
      unique case (fstate_q)
        // A candidate that overlaps beats already sent with a failed
        // provisional frame cannot be delivered again, so it is adopted
        F_HUNT: begin
          if (p_accept) begin
            if (pending_q == PENDING_FULL) begin
              deliver_accept = 1'b1;
              s_cmd_shadow   = 1'b1;
              fstate_d       = F_PROV;
            end else begin
              adopt_accept      = 1'b1;
              adopt_accept_bank = p_accept_desc.bank;
              fstate_d          = F_ADOPT;
            end
          end
        end

        // A cut provisional frame is a false sync that has its own record.
        // The second tracker was dropped at the cut, so the primary hunts on.
        F_PROV: begin
          if (p_frame_end && cut_frame_q) begin
            fstate_d = F_HUNT;
          end else if (p_frame_end) begin
            if (p_crc_ok) begin
              ref_load       = 1'b1;
              p_cmd_boundary = 1'b1;
              s_cmd_idle     = 1'b1;
              fstate_d       = F_LOCKED;
            end else begin
              swap       = 1'b1;
              p_cmd_idle = 1'b1;
              // An adoption waits until the line has made up the stall of
              // every earlier record, because back-to-back records would
              // overflow it. The second tracker then hunts on from its place.
              if (!line_settled) begin
                s_cmd_hunt = held_q && !s_boundary_fail && !s_accept;
                fstate_d   = F_HUNT;
              end else if (s_accept || (s_in_frame && !s_frame_end)) begin
                adopt_accept      = 1'b1;
                adopt_accept_bank = s_accept ? s_accept_bank : s_frame_desc.bank;
                fstate_d          = F_ADOPT;
              end else if (s_passed || (held_q && !s_boundary_fail)) begin
                held_adopt     = 1'b1;
                ref_load       = 1'b1;
                s_cmd_boundary = s_passed;
                fstate_d       = F_LOCKED;
              end else begin
                fstate_d = F_HUNT;
              end
            end
          end else if (s_passed) begin
            s_cmd_boundary = 1'b1;
          end
        end

        F_LOCKED: begin
          if (p_frame_end) begin
            ref_load       = 1'b1;
            p_cmd_boundary = 1'b1;
          end
          if (p_boundary_fail) begin
            lock_loss     = 1'b1;
            header_reject = p_header_reject;
            fstate_d      = F_HUNT;
          end
          // After a held frame is adopted, the next sync word can start
          // inside the failed provisional frame, whose beats have been sent
          if (p_accept) begin
            if (pending_q == PENDING_FULL) begin
              deliver_accept = 1'b1;
              if (p_accept_hunt) begin
                s_cmd_shadow = 1'b1;
                fstate_d     = F_PROV;
              end
            end else begin
              adopt_accept      = 1'b1;
              adopt_accept_bank = p_accept_desc.bank;
              fstate_d          = F_ADOPT;
            end
          end
        end

        F_ADOPT: begin
          if (p_frame_end) begin
            if (p_crc_ok && !cut_frame_q) begin
              ref_load       = 1'b1;
              adopt_done     = 1'b1;
              p_cmd_boundary = 1'b1;
              fstate_d       = F_LOCKED;
            end else begin
              fstate_d = F_HUNT;
            end
          end
        end
      endcase
    end
  end

  always_comb begin
    cmd_idle             = '0;
    cmd_shadow           = '0;
    cmd_boundary         = '0;
    cmd_hunt             = '0;
    cmd_idle[prim_q]     = p_cmd_idle;
    cmd_boundary[prim_q] = p_cmd_boundary;
    cmd_idle[shadow]     = s_cmd_idle;
    cmd_shadow[shadow]   = s_cmd_shadow;
    cmd_boundary[shadow] = s_cmd_boundary;
    cmd_hunt[shadow]     = s_cmd_hunt;

    // The second tracker of a cut provisional frame is discarded
    if (cut_start && (fstate_q == F_PROV)) cmd_idle[shadow] = 1'b1;
  end

  // Frame passed by the second tracker, waiting for the provisional verdict.
  // The tracker keeps its descriptor until it accepts again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else if (cut_start) begin
      held_q <= 1'b0;
    end else if (s3_valid) begin
      if ((fstate_q == F_PROV) && !p_frame_end && s_frame_end) held_q <= s_crc_ok;
      else if (p_frame_end || s_accept || s_boundary_fail) held_q <= 1'b0;
    end
  end

  // Adopted record. Its missing count runs from the reference frame, however
  // the frame was found, and is unknown when the waiver holds at the
  // adoption. The flag keeps the waiver of an in-frame adoption until its
  // record is made, and a held adoption makes its record at once.
  logic   adopt_waived_q;
  logic   record_waived;
  logic   adopt_record;
  fdesc_t record_desc;
  logic   record_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) adopt_waived_q <= 1'b0;
    else if (s3_valid && adopt_accept) adopt_waived_q <= waived;
  end

  assign record_waived = held_adopt ? waived : adopt_waived_q;
  assign adopt_record  = adopt_done || held_adopt;

  // Header of a failed provisional frame, free to stand for the first ADOPT
  // record after its verdict. A held adoption takes it at the verdict, and the
  // framer is LOCKED in the next cycle, which ends the header's turn. Only the
  // lock state and the verdict set the flag, so no header check reaches it.
  logic header_free_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_free_q <= 1'b0;
    end else begin
      unique case (fstate_q)
        F_PROV:   header_free_q <= s3_valid && p_frame_end && !p_crc_ok && !cut_frame_q;
        F_LOCKED: header_free_q <= 1'b0;
        F_ADOPT: begin
          if (s3_valid && p_frame_end && p_crc_ok && !cut_frame_q) header_free_q <= 1'b0;
        end
        default:  ;
      endcase
    end
  end

  always_comb begin
    record_desc = held_adopt ? trk_record[shadow] : trk_record[prim_q];
    record_gap  = held_adopt ? trk_record_gap[shadow] : trk_record_gap[prim_q];
    if (record_waived) begin
      record_desc.miss         = '0;
      record_desc.miss_unknown = 1'b1;
      record_gap               = 1'b1;
    end
    record_desc.unmatched = (fstate_q == F_ADOPT) && !header_free_q;
  end

  // Open pattern as the sequencer will see it
  /* verilator lint_off UNUSEDSIGNAL */
  fdesc_t       pattern_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [1:0] pattern_d;
  logic         pattern_gap;

  assign pattern_desc = deliver_accept ? p_accept_desc : record_desc;

  assign pattern_gap = deliver_accept ? (p_accept_desc.miss_unknown || (p_accept_desc.miss != '0)) :
      record_gap;

  always_comb begin
    pattern_d = {pattern_open_q, pattern_bank_q};
    if (deliver_accept || adopt_record) begin
      if (pattern_gap) pattern_d[1] = 1'b0;
      if (pattern_desc.first) pattern_d = {1'b1, pattern_desc.bank};
      if (pattern_desc.last) pattern_d[1] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fstate_q       <= F_HUNT;
      prim_q         <= 1'b0;
      ref_valid_q    <= 1'b0;
      ref_seq_q      <= '0;
      pattern_open_q <= 1'b0;
      pattern_bank_q <= 1'b0;
    end else begin
      fstate_q                         <= fstate_d;
      prim_q                           <= prim_q ^ swap;
      {pattern_open_q, pattern_bank_q} <= pattern_d;
      if (ref_load) begin
        ref_valid_q <= 1'b1;
        ref_seq_q   <= trk_seq[ref_from];
      end
    end
  end

  // Tracker whose frame becomes the reference
  assign ref_from = prim_q ^ held_adopt;

  // The hunt limit runs from the loss of lock until lock returns, so a failed
  // provisional frame does not restart it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hunt_count_q   <= '0;
      hunt_expired_q <= 1'b0;
    end else if (fstate_q == F_LOCKED) begin
      hunt_count_q   <= '0;
      hunt_expired_q <= 1'b0;
    end else if (!hunt_expired_q) begin
      hunt_count_q <= hunt_count_q + 24'd1;
      if (hunt_count_q >= hunt_limit) hunt_expired_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Delay line
  // --------------------------------------------------------------------------

  fentry_t               push_entry;
  logic    [FRESH_W-1:0] pending_d;
  logic                  out_bank;
  logic    [        1:0] adopt_banks;
  fdesc_t                deliver_desc;

  always_comb begin
    push_entry      = '0;
    push_entry.data = s3_data;
    push_entry.bank = p_frame_desc.bank;
    if (cut_record) begin
      push_entry.cut  = 1'b1;
      push_entry.data = W'(cut_seq);
    end else if (deliver_accept) begin
      push_entry.keep = 1'b1;
      push_entry.kind = SW_KIND_HEADER;
    end else if (p_body_beat && (fstate_q inside {F_PROV, F_LOCKED})) begin
      push_entry.keep      = 1'b1;
      push_entry.kind      = p_body_kind;
      push_entry.eof       = p_frame_end;
      push_entry.crc_ok    = p_crc_ok && !cut_frame_q;
      push_entry.cut       = p_frame_end && cut_frame_q;
      push_entry.adopt_rec = held_adopt;
    end else if (adopt_done) begin
      push_entry.adopt_rec = 1'b1;
    end
  end

  // The newest pending_q beats may still become the sync and header of a
  // frame and are held back in the line
  always_comb begin
    pending_d = pending_q;
    if (cut_record) begin
      pending_d = '0;
    end else if (s3_valid) begin
      if (deliver_accept || adopt_accept || p_body_beat) pending_d = '0;
      else if (pending_q != PENDING_FULL) pending_d = pending_q + FRESH_W'(1'b1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pending_q <= '0;
    else pending_q <= pending_d;
  end

  always_comb begin
    deliver_desc      = p_accept_desc;
    deliver_desc.prov = p_accept_hunt;
  end

  sw_frame_line #(
      .CFG      (CFG),
      .fstream_t(fstream_t),
      .fdesc_t  (fdesc_t),
      .fentry_t (fentry_t)
  ) u_line (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (s3_valid || cut_record),
      .push_entry  (push_entry),
      .pending     (pending_q),
      .deliver     (deliver_accept),
      .deliver_desc(deliver_desc),
      .record      (adopt_record),
      .record_desc (record_desc),
      .out         (out),
      .out_bank    (out_bank),
      .adopt_banks (adopt_banks),
      .settled     (line_settled)
  );

  // --------------------------------------------------------------------------
  // Bank use and status
  // --------------------------------------------------------------------------

  logic [1:0][1:0] delivered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delivered_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        delivered_q[b] <= delivered_q[b] +
                          2'(deliver_accept && (p_accept_desc.bank == 1'(b))) -
                          2'(out.beat && out.eof && (out_bank == 1'(b)));
      end
    end
  end

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      in_use[b] = (delivered_q[b] != '0) ||
                  (trk_in_frame[0] && (trk_frame_desc[0].bank == 1'(b))) ||
                  (trk_in_frame[1] && (trk_frame_desc[1].bank == 1'(b))) ||
                  (held_q && (s_frame_desc.bank == 1'(b))) ||
                  adopt_banks[b];
    end
  end

  // The pulse comes with the header check, so that the scheduler can refuse a
  // bank write that would land under the accepted header
  assign accept_valid = deliver_accept || adopt_accept;
  assign accept_bank  = deliver_accept ? p_accept_desc.bank : adopt_accept_bank;

  sw_events_t events_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q <= '0;
    end else begin
      events_q            <= '0;
      events_q.lock_loss  <= lock_loss;
      events_q.hdr_reject <= header_reject;
    end
  end

  assign events = events_q;
  assign locked = (fstate_q == F_LOCKED);
  assign prov = (fstate_q == F_PROV);
  assign hunt_expired = hunt_expired_q;

  // --------------------------------------------------------------------------
  // Idle input
  // --------------------------------------------------------------------------

  assign frame_closed = p_frame_end && ((fstate_q == F_LOCKED) ||
                                        ((fstate_q == F_PROV) && p_crc_ok && !cut_frame_q));
  assign idle = input_empty && (in_use == '0);

  // --------------------------------------------------------------------------
  // Pin beats inside a frame
  // --------------------------------------------------------------------------

  // These are formed from registers alone, so the pin wait bound in the
  // source adds no path from the input valid through the idle decode.
  // framed tells whether a beat taken now falls inside a frame that a
  // tracker has accepted. The beats taken after a header, before its check
  // at stage 3, are known to be inside the frame only at the accept, and
  // framed_late then gives the age of the newest of them (1 to 3 cycles).
  logic [2:0] pipe_beats;
  logic [2:0] behind;
  logic [2:0] order_s1;
  logic [2:0] order_input;
  logic [1:0] body_left;
  logic [1:0] body_new;
  logic [1:0] late_d;

  // Beats in the pipeline, and those taken after the beat at stage 3, in
  // the order of their arrival: stage 2, stage 1, input register
  assign pipe_beats = 3'(pipe_valid[0]) + 3'(pipe_valid[1]) + 3'(pipe_valid[2]) + 3'(pipe_valid[3]);
  assign behind = 3'(pipe_valid[0]) + 3'(pipe_valid[1]) + 3'(pipe_valid[2]);
  assign order_s1 = 3'(pipe_valid[2]) + 3'(pipe_valid[1]);
  assign order_input = behind;

  for (genvar t = 0; t < 2; t++) begin : g_framed
    assign body_left[t] = trk_in_frame[t] && (trk_remain[t] > BODY_W'(pipe_beats));
    assign body_new[t]  = s3_valid && trk_accept[t] && (s3_body_beats > BODY_W'(behind));
  end

  // A frame holds at least one beat after its header, so a beat at stage 2
  // behind an accepted header is always inside it
  always_comb begin
    late_d = '0;
    if (s3_valid && (trk_accept != '0)) begin
      if (pipe_valid[0] && (s3_body_beats >= BODY_W'(order_input))) late_d = 2'd1;
      else if (pipe_valid[1] && (s3_body_beats >= BODY_W'(order_s1))) late_d = 2'd2;
      else if (pipe_valid[2]) late_d = 2'd3;
    end
  end

  assign framed      = (body_left != '0) || (body_new != '0);
  assign framed_late = late_d;
  assign pin_state   = !pipe_empty || sync_held || (in_use != '0) || fill_busy_q || cut_wait_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_deliver_whole_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    deliver_accept |-> pending_q == PENDING_FULL);
  a_beats_only_delivered :
  assert property (@(posedge clk) disable iff (!rst_n)
    s3_valid && push_entry.keep |-> (fstate_q inside {F_PROV, F_LOCKED}) || deliver_accept);
  a_shadow_only_provisional :
  assert property (@(posedge clk) disable iff (!rst_n) fstate_q != F_PROV |-> trk_idle[shadow]);
  a_accept_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) !(deliver_accept && adopt_accept));
  a_in_use_on_accept :
  assert property (@(posedge clk) disable iff (!rst_n) accept_valid |=> in_use[$past(accept_bank)]);
  for (genvar b = 0; b < 2; b++) begin : g_bank_checks
    a_limit_stable_while_valid :
    assert property (@(posedge clk) disable iff (!rst_n) bank[b].valid && $past(
        bank[b].valid
    ) |-> bank[b].limit == $past(
        bank[b].limit
    ));
    a_plen_stable_while_valid :
    assert property (@(posedge clk) disable iff (!rst_n) bank[b].valid && $past(
        bank[b].valid
    ) |-> bank[b].plen == $past(
        bank[b].plen
    ));
    a_valid_returns_late :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        bank[b].valid
    ) |-> !$past(
        bank[b].valid, 2
    ) && !$past(
        bank[b].valid, 3
    ));
  end

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {out.beat, out.desc_valid, out.vrd_valid, accept_valid, in_use}
  ));

  // Held frame
  a_held_only_provisional :
  assert property (@(posedge clk) disable iff (!rst_n) held_q |-> fstate_q == F_PROV && !s_in_frame);
  a_held_cleared_at_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
    s3_valid && (fstate_q == F_PROV) && p_frame_end |=> !held_q);
  a_held_adopt_at_failure :
  assert property (@(posedge clk) disable iff (!rst_n)
    held_adopt |-> (fstate_q == F_PROV) && p_frame_end && !p_crc_ok && (held_q || s_passed));
  a_one_adoption :
  assert property (@(posedge clk) disable iff (!rst_n) !(held_adopt && adopt_accept));

  // Waiver at the adoption, and the HUNT window of the second tracker
  a_record_from_reference :
  assert property (@(posedge clk) disable iff (!rst_n)
    adopt_record |-> record_desc.seq == (held_adopt ? s_frame_desc.seq : p_frame_desc.seq) &&
    record_desc.miss_unknown == (!ref_valid_q || (held_adopt ? waived : adopt_waived_q)) &&
    (record_desc.miss_unknown ||
    record_desc.miss == record_desc.seq - ref_seq_q - SW_SEQ_W'(1'b1)));

  // SEQ_WINDOW can be written while an adopted frame runs, so the record is
  // checked against the window that held when its tracker accepted it
  logic [7:0] chk_accept_window_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_accept_window_q[0] <= '0;
      chk_accept_window_q[1] <= '0;
    end else if (s3_valid) begin
      if (trk_accept[0]) chk_accept_window_q[0] <= seq_window;
      if (trk_accept[1]) chk_accept_window_q[1] <= seq_window;
    end
  end

  a_adopted_miss_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    adopt_record && !record_desc.miss_unknown |->
    (record_desc.miss == '0) ||
    (record_desc.miss < chk_accept_window_q[held_adopt ? shadow : prim_q]));
  // Status headers for ADOPT records, counted from the last provisional
  // verdict until the next delivered frame is accepted
  logic       chk_header_free_q;
  logic       chk_held_q;
  logic [1:0] chk_adopts_q;
  logic       chk_prov_end;
  logic       chk_prov_fail;

  assign chk_prov_end  = s3_valid && (fstate_q == F_PROV) && p_frame_end;
  assign chk_prov_fail = chk_prov_end && !p_crc_ok && !cut_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_header_free_q <= 1'b0;
      chk_held_q        <= 1'b0;
      chk_adopts_q      <= '0;
    end else if (chk_prov_end) begin
      chk_header_free_q <= chk_prov_fail && !held_adopt;
      chk_held_q        <= held_adopt;
      chk_adopts_q      <= 2'(held_adopt);
    end else if (deliver_accept) begin
      chk_header_free_q <= 1'b0;
      chk_held_q        <= 1'b0;
      chk_adopts_q      <= '0;
    end else if (adopt_record) begin
      chk_header_free_q <= 1'b0;
      if (chk_adopts_q != 2'd3) chk_adopts_q <= chk_adopts_q + 2'd1;
    end
  end

  a_record_unmatched_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    adopt_record |-> record_desc.unmatched == !(held_adopt || chk_header_free_q));
  a_unmatched_after_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    adopt_record && record_desc.unmatched |-> chk_held_q && chk_adopts_q == 2'd1);
  a_adoptions_per_failure :
  assert property (@(posedge clk) disable iff (!rst_n) chk_adopts_q <= 2'd2);
  a_header_free_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n)
    header_free_q && fstate_q == F_LOCKED |-> $past(
      fstate_q
  ) == F_PROV);
  a_second_tracker_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    s3_valid && s_accept && ref_valid_q && !waived |->
    (s3_header.seq - ref_seq_q) inside {[8'd1 : seq_window]});
  a_seq_miss_from_reference :
  assert property (@(posedge clk) disable iff (!rst_n)
    s3_seq_miss == s3_header.seq - ref_seq_q - SW_SEQ_W'(1'b1));
  a_reference_still_in_provisional :
  assert property (@(posedge clk) disable iff (!rst_n) fstate_q == F_PROV |-> $stable(
      ref_seq_q
  ) && $stable(
      ref_valid_q
  ));
  a_no_waiver_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fstate_q == F_LOCKED) && s3_valid && trk_accept_hunt[prim_q] |->
    trk_accept_desc[prim_q].miss_unknown == !ref_valid_q);

  // Pin cut
  logic       chk_cut_out;
  logic [1:0] chk_cut_due_q;

  assign chk_cut_out = (out.vrd_valid && out.vrd_cut) || (out.desc_valid && out.desc.cut);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_cut_due_q <= '0;
    else chk_cut_due_q <= chk_cut_due_q + 2'(cut_start && cut_held) - 2'(chk_cut_out);
  end

  a_cut_after_quiet_input :
  assert property (@(posedge clk) disable iff (!rst_n) cut_start |-> pipe_empty && !in_valid);
  a_one_cut_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) pins_cut |-> !fill_busy_q && !cut_wait_q);
  a_no_pin_beat_after_cut :
  assert property (@(posedge clk) disable iff (!rst_n) cut_wait_q || fill_busy_q |-> !in_valid);
  a_pin_state_covers_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid && !pin_state |-> idle);
  a_fill_only_after_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_beat |-> !in_valid && (cut_held || !pipe_empty));
  a_fill_starts_no_frame :
  assert property (@(posedge clk) disable iff (!rst_n) fill_busy_q |-> !(s3_valid && |trk_accept));
  a_fill_count_zero_while_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !fill_busy_q |-> fill_left_q == '0);
  a_fill_ends_without_pin_state :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      fill_busy_q
  ) |-> pipe_empty && !sync_held && !p_in_frame);
  a_cut_records_due :
  assert property (@(posedge clk) disable iff (!rst_n) chk_cut_due_q <= 2'd1);
  a_cut_record_owed :
  assert property (@(posedge clk) disable iff (!rst_n) chk_cut_out |-> chk_cut_due_q == 2'd1);
  a_cut_record_paid :
  assert property (@(posedge clk) disable iff (!rst_n)
    cut_start && cut_held |-> chk_cut_due_q == 2'd0);
  // A CUT record without a frame leaves the line behind the last beat of
  // every delivered frame, so it follows their records in the sequencer
  logic [3:0] chk_eof_in_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_eof_in_line_q <= '0;
    else
      chk_eof_in_line_q <= chk_eof_in_line_q +
                              4'((s3_valid || cut_record) && push_entry.keep && push_entry.eof) -
                              4'(out.beat && out.eof);
  end

  a_cut_record_after_arrivals :
  assert property (@(posedge clk) disable iff (!rst_n) cut_record |-> pipe_empty && !in_valid);
  a_cut_record_behind_frames :
  assert property (@(posedge clk) disable iff (!rst_n)
    out.desc_valid && out.desc.cut |-> chk_eof_in_line_q == '0 && !out.beat);
  a_cut_record_before_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    idle |-> chk_cut_due_q == 2'd0 || chk_cut_out);
`endif

endmodule
