// ============================================================================
// sw_seq_ingest.sv : sequencer write side and pattern tracker
// ============================================================================

module sw_seq_ingest #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    parameter type bank_t = sw_build_pkg::bank_t,
    parameter type fstream_t = sw_build_pkg::fstream_t,
    parameter type ebeat_t = sw_build_pkg::ebeat_t,
    parameter type beat_item_t = logic,
    parameter type ctrl_item_t = logic,
    parameter type unload_item_t = logic,
    localparam int unsigned BEAT_COUNT_W = $clog2(CFG.beat_fifo_depth + 1),
    localparam int unsigned CTRL_COUNT_W = $clog2(CFG.ctrl_depth + 1),
    localparam int unsigned UNLOAD_COUNT_W = $clog2(CFG.unload_depth + 1),
    localparam int unsigned RUN_W = $clog2(CFG.unload_depth) + 1,
    localparam int unsigned RUN_BEATS_W = sw_pkg::SW_COUNT_W + $clog2(CFG.packet_max) + 1
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  fstream_t                                in,
    input  bank_t              [               1:0] bank,
    input  logic               [  BEAT_COUNT_W-1:0] beat_count,
    input  logic               [  CTRL_COUNT_W-1:0] ctrl_count,
    input  logic               [UNLOAD_COUNT_W-1:0] unload_count,
    input  logic                                    capture_pop,
    output logic                                    beat_push,
    output beat_item_t                              beat_item,
    output logic                                    ctrl_push,
    output ctrl_item_t                              ctrl_item,
    output logic                                    unload_push,
    output unload_item_t                            unload_item,
    output logic               [         RUN_W-1:0] run_wr,
    output logic                                    run_open,
    output logic               [   RUN_BEATS_W-1:0] run_arrived,
    output ebeat_t                                  ebeat,
    output logic               [               1:0] handoff,
    output logic                                    pattern_open,
    output logic                                    open_bank,
    output sw_pkg::sw_events_t                      events
);

  import sw_pkg::*;

  localparam int unsigned W = CFG.bus_width;
  localparam int unsigned PHASE_W = $clog2(CFG.packet_max);
  localparam int unsigned PLEN_W = PHASE_W + 1;
  localparam int unsigned REACH_W = PLEN_W + 1;
  localparam int unsigned TOTAL_W = SW_PATLEN_W + 1;
  localparam int unsigned DEPTH = CFG.beat_fifo_depth;
  localparam int unsigned BITS_W = SW_COUNT_W + PLEN_W;
  localparam int unsigned W_LOG = $clog2(W);
  localparam int unsigned RESERVE = sw_admit_reserve(
      CFG.bus_width, CFG.tree_levels, CFG.beat_fifo_depth
  );
  localparam int unsigned CAPTURES_W = $clog2(CFG.ctrl_depth + 1);

  // The verdict trails its frame's eof beat by up to four cycles. Delaying
  // the stream by that much lets every frame end be written with its verdict.
  localparam int unsigned DELAY = 4;

  typedef struct packed {
    logic               open;
    logic               bank;
    logic               clean;
    logic [TOTAL_W-1:0] total;
  } track_t;

  // --------------------------------------------------------------------------
  // Delay line
  // --------------------------------------------------------------------------

  fstream_t [DELAY-1:0] delay_q;
  fstream_t             d;
  logic                 in_adopt;
  logic                 in_cut;
  logic                 d_sof;
  logic                 d_eof;
  logic                 d_payload;
  logic                 d_adopt;
  logic                 d_cut;

  // A descriptor with adopt or cut set is a record without beats
  assign in_adopt = in.desc_valid && in.desc.adopt;
  assign in_cut   = in.desc_valid && in.desc.cut;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_q <= '0;
    end else begin
      delay_q[0] <= in;
      for (int i = 1; i < DELAY; i++) delay_q[i] <= delay_q[i-1];
    end
  end

  assign d         = delay_q[DELAY-1];
  assign d_sof     = d.beat && d.sof && d.desc_valid;
  assign d_eof     = d.beat && d.eof;
  assign d_payload = d.beat && (d.kind == SW_KIND_PAYLOAD);
  assign d_adopt   = d.desc_valid && d.desc.adopt;
  assign d_cut     = d.desc_valid && d.desc.cut;

  // --------------------------------------------------------------------------
  // Verdict queue
  // --------------------------------------------------------------------------

  logic [1:0] vq_valid;
  logic [1:0] vq_ok;
  logic [1:0] vq_cut;
  logic [1:0] vq_valid_next;
  logic [1:0] vq_ok_next;
  logic [1:0] vq_cut_next;
  logic       vrd_in;
  logic       vrd_ok;
  logic       vrd_cut;

  assign vrd_in  = in.vrd_valid && !in_adopt && !in_cut;
  assign vrd_ok  = vq_valid[0] ? vq_ok[0] : in.vrd_crc_ok;
  assign vrd_cut = vq_valid[0] ? vq_cut[0] : in.vrd_cut;

  always_comb begin
    vq_valid_next = vq_valid;
    vq_ok_next    = vq_ok;
    vq_cut_next   = vq_cut;
    if (d_eof && vq_valid[0]) begin
      vq_valid_next = {1'b0, vq_valid[1]};
      vq_ok_next    = {1'b0, vq_ok[1]};
      vq_cut_next   = {1'b0, vq_cut[1]};
    end
    if (vrd_in && !(d_eof && !vq_valid[0])) begin
      if (!vq_valid_next[0]) begin
        vq_valid_next[0] = 1'b1;
        vq_ok_next[0]    = in.vrd_crc_ok;
        vq_cut_next[0]   = in.vrd_cut;
      end else begin
        vq_valid_next[1] = 1'b1;
        vq_ok_next[1]    = in.vrd_crc_ok;
        vq_cut_next[1]   = in.vrd_cut;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vq_valid <= '0;
      vq_ok    <= '0;
      vq_cut   <= '0;
    end else begin
      vq_valid <= vq_valid_next;
      vq_ok    <= vq_ok_next;
      vq_cut   <= vq_cut_next;
    end
  end

  // --------------------------------------------------------------------------
  // Frame context
  // --------------------------------------------------------------------------

  logic                     in_frame;
  logic   [     PLEN_W-1:0] plen;
  logic   [SW_PATLEN_W-1:0] patlen;
  logic   [ SW_COUNT_W-1:0] frame_count;
  logic   [RUN_BEATS_W-1:0] beats_left;
  logic                     first_beat;
  logic   [    PHASE_W-1:0] phase;
  logic   [   SW_PSN_W-1:0] psn;
  logic   [   SW_PSN_W-1:0] psn_plus_one;
  logic   [   SW_PSN_W-1:0] start_psn;
  logic   [   SW_PSN_W-1:0] end_psn;
  logic                     overrun;
  logic                     refused;
  logic                     start_pending;
  logic                     frame_inpat;
  logic   [   SW_SEQ_W-1:0] frame_seq;
  logic                     frame_first;
  logic                     frame_last;
  logic                     frame_bank;
  logic                     frame_prov;
  logic   [   SW_SEQ_W-1:0] frame_miss;
  logic                     frame_miss_unknown;
  track_t                   track;
  logic   [ CAPTURES_W-1:0] captures;
  logic                     capture_pushed;

  // --------------------------------------------------------------------------
  // Payload length
  // --------------------------------------------------------------------------

  // The payload length in beats, ceil(COUNT x P / W), is formed from the
  // descriptor at the input over the four cycles of the delay line. The
  // multiply is split at bit 7 of P to fit the clock. Descriptors are at
  // least three cycles apart, and the pipeline runs freely, so its output in
  // the cycle of the delayed sync beat belongs to that frame.
  localparam int unsigned SPLIT = 7;

  logic [ SW_COUNT_W-1:0] len_count;
  logic [     PLEN_W-1:0] len_plen;
  logic [     BITS_W-1:0] len_low;
  logic [     BITS_W-1:0] len_high;
  logic [     BITS_W-1:0] len_bits;
  logic [RUN_BEATS_W-1:0] len_beats;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len_count <= '0;
      len_plen  <= '0;
      len_low   <= '0;
      len_high  <= '0;
      len_bits  <= '0;
      len_beats <= '0;
    end else begin
      if (in.desc_valid && !in.desc.cut) begin
        len_count <= in.desc.count;
        len_plen  <= bank[in.desc.bank].plen;
      end
      len_low   <= BITS_W'(len_count) * BITS_W'(len_plen[SPLIT-1:0]);
      len_high  <= BITS_W'(len_count) * BITS_W'(len_plen[PLEN_W-1:SPLIT]);
      len_bits  <= len_low + (len_high << SPLIT);
      len_beats <= RUN_BEATS_W'((len_bits + BITS_W'(W - 1)) >> W_LOG);
    end
  end

  // --------------------------------------------------------------------------
  // Beat tagging
  // --------------------------------------------------------------------------

  logic [REACH_W-1:0] reach;
  logic               beat_ends;
  logic               beat_beyond;
  logic               beat_has_next;
  logic [PHASE_W-1:0] next_phase;
  logic               beat_last;
  logic               queue_short;
  logic               beat_overrun;
  logic               refused_first;
  logic               capture_busy;
  logic               capture_late;

  // A capture item that is issued in this cycle no longer waits. The count
  // takes a written capture item one cycle late to keep the end rules off
  // its adder. No second end item can come in that cycle, because frames are
  // at least three beats apart.
  assign capture_busy = (captures > CAPTURES_W'(1)) || ((captures == CAPTURES_W'(1)) && !capture_pop);

  // The last payload beat of a LAST frame overruns while an earlier capture
  // still waits, so the frame can never queue a second capture. Its skipped
  // packets show the overrun in the egress payload.
  assign capture_late = beat_last && frame_last && capture_busy;

  assign reach = REACH_W'(phase) + REACH_W'(W);
  assign beat_ends = reach >= REACH_W'(plen);
  assign beat_beyond = reach > REACH_W'(plen);
  assign beat_has_next = beat_ends && beat_beyond && (psn_plus_one != end_psn);
  assign next_phase = beat_ends ? PHASE_W'(reach - REACH_W'(plen)) : PHASE_W'(reach);
  assign beat_last = (beats_left == RUN_BEATS_W'(1));

  // A beat overruns when the stimulus FIFO is full or the unload queue is
  // down to the admission reserve. Stopping at the reserve, and not at the
  // one entry the run item needs, keeps room for the run items of the fully
  // overrun frames that can follow.
  assign queue_short   = (beat_count == BEAT_COUNT_W'(DEPTH)) ||
                         (unload_count > UNLOAD_COUNT_W'(CFG.unload_depth - RESERVE)) ||
                         capture_late;
  assign beat_overrun = d_payload && in_frame && !overrun && !refused && queue_short;
  assign refused_first = d_payload && in_frame && refused && first_beat;

  // --------------------------------------------------------------------------
  // Admission
  // --------------------------------------------------------------------------

  logic admit;

  assign admit = (ctrl_count <= CTRL_COUNT_W'(CFG.ctrl_depth - RESERVE)) &&
                 (unload_count <= UNLOAD_COUNT_W'(CFG.unload_depth - RESERVE));

  // --------------------------------------------------------------------------
  // Pattern tracker, frame start rules
  // --------------------------------------------------------------------------

  logic                     desc_miss_any;
  logic                     start_abandon;
  logic                     start_invalidate;
  logic                     start_inpat;
  logic   [SW_PATLEN_W-1:0] desc_patlen;
  track_t                   start_track;

  assign desc_patlen = bank[d.desc.bank].patlen;

  always_comb begin
    desc_miss_any    = (d.desc.miss != '0) || d.desc.miss_unknown;
    start_abandon    = track.open && (desc_miss_any || d.desc.first);
    start_invalidate = desc_miss_any || start_abandon;
    start_track      = track;
    start_inpat      = 1'b0;
    if (d.desc.first) begin
      start_track.open  = 1'b1;
      start_track.bank  = d.desc.bank;
      start_track.clean = 1'b1;
      start_track.total = TOTAL_W'(d.desc.count);
      start_inpat       = 1'b1;
    end else if (track.open && !desc_miss_any) begin
      start_track.total = track.total + TOTAL_W'(d.desc.count);
      start_inpat       = 1'b1;
    end else begin
      start_track.open = 1'b0;
    end
    if (start_inpat && (start_track.total > TOTAL_W'(desc_patlen))) start_track.clean = 1'b0;
  end

  // --------------------------------------------------------------------------
  // Pattern tracker, frame end rules
  // --------------------------------------------------------------------------

  track_t                    end_base;
  track_t                    end_track;
  logic                      end_inpat;
  logic                      end_crc_ok;
  logic                      end_last;
  logic                      end_false_sync;
  logic                      end_prov_cut;
  logic                      end_cut;
  logic                      end_ovr_base;
  logic                      end_would_capture;
  logic                      end_overrun;
  logic    [SW_PATLEN_W-1:0] end_patlen;
  logic                      end_record;
  logic                      end_commit;
  logic                      end_invalidate;
  logic                      end_capture;
  logic                      end_suppress;
  sw_cap_e                   end_cap;
  logic    [   SW_SEQ_W-1:0] end_miss;
  logic                      end_miss_unknown;


  always_comb begin
    end_base = d_adopt ? start_track : track;
    end_inpat = d_adopt ? start_inpat : (frame_inpat && !d_cut);
    end_crc_ok = (d_adopt || d_cut) ? 1'b1 : vrd_ok;
    end_last = d_adopt ? d.desc.last : (frame_last && !d_cut);
    end_ovr_base = !d_adopt && !d_cut && (overrun || refused);
    end_patlen = d_adopt ? desc_patlen : patlen;
    end_cut = d_cut || (d_eof && vrd_cut);

    // A cut provisional frame is a false sync with a record of its own
    end_false_sync = !d_adopt && !d_cut && frame_prov && !vrd_ok;
    end_prov_cut = end_false_sync && vrd_cut;
    end_miss = d_adopt ? d.desc.miss : ((d_cut || end_prov_cut) ? '0 : frame_miss);
    end_miss_unknown = d_adopt ? d.desc.miss_unknown : (!d_cut && !end_prov_cut && frame_miss_unknown);

    // A LAST frame that would queue a second capture is an overrun
    end_would_capture = !d_adopt && !end_false_sync && end_last && end_inpat &&
        end_base.clean && end_crc_ok && !end_ovr_base &&
        (end_base.total == TOTAL_W'(end_patlen));
    end_overrun = end_ovr_base || (end_would_capture && capture_busy);

    end_track = end_base;
    end_record = 1'b1;
    end_commit = 1'b0;
    end_invalidate = 1'b0;
    end_capture = 1'b0;
    end_suppress = 1'b0;
    end_cap = SW_CAP_NONE;

    if (end_false_sync) begin
      // False sync: no record but at a cut, and the pattern can no longer
      // capture
      end_record      = end_prov_cut;
      end_track.clean = 1'b0;
      end_invalidate  = 1'b1;
    end else begin
      if (d_adopt || end_cut || !end_crc_ok || end_overrun) end_track.clean = 1'b0;
      end_invalidate = d_adopt || end_cut || end_overrun;
      end_commit     = !d_adopt && !d_cut && end_crc_ok && !end_overrun;
      if (end_last) begin
        end_capture = !d_adopt && end_inpat && end_track.clean && end_crc_ok &&
            (end_track.total == TOTAL_W'(end_patlen));
        end_track.open = 1'b0;
        if (end_capture) begin
          end_cap = SW_CAP_CAPTURED;
        end else begin
          end_cap        = SW_CAP_SUPPRESSED;
          end_suppress   = 1'b1;
          end_invalidate = 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Items
  // --------------------------------------------------------------------------

  sw_record_t end_rec;

  always_comb begin
    end_rec           = '0;
    end_rec.seq       = (d_adopt || d_cut) ? d.desc.seq : frame_seq;
    end_rec.cut       = end_cut;
    end_rec.crc_error = !end_crc_ok;
    end_rec.overrun   = end_overrun;
    end_rec.adopt     = d_adopt;
    end_rec.unmatched = (d_adopt || d_cut) && d.desc.unmatched;
    end_rec.miss      = (end_miss_unknown || (end_miss > 8'd15)) ? 4'd15 : end_miss[3:0];
    end_rec.cap       = end_cap;
  end

  // Stimulus beats
  always_comb begin
    beat_push          = 1'b0;
    beat_item          = '0;
    beat_item.data     = d.data;
    beat_item.phase    = phase;
    beat_item.ends     = beat_ends;
    beat_item.has_next = beat_has_next;
    beat_item.frame    = start_pending;
    beat_item.first    = frame_first;
    beat_item.bank     = frame_bank;
    if (d_payload && in_frame && !overrun && !refused && !beat_overrun) beat_push = 1'b1;
  end

  // Unload items, one per queued beat and one run for the rest of a frame
  always_comb begin
    unload_push          = beat_push || beat_overrun || refused_first;
    unload_item          = '0;
    unload_item.run      = beat_overrun || refused_first;
    unload_item.bank     = frame_bank;
    unload_item.phase    = phase;
    unload_item.psn      = psn;
    unload_item.psn_last = beat_has_next ? psn_plus_one : psn;
    unload_item.has_next = beat_has_next;
    unload_item.done     = beat_ends;
    unload_item.count    = beats_left;
    unload_item.listed   = beat_overrun;
    unload_item.full     = refused_first;
  end

  // Control items: frame start, skip, verdict
  always_comb begin
    ctrl_push = 1'b0;
    ctrl_item = '0;
    if (d_sof && start_invalidate && admit) begin
      ctrl_push            = 1'b1;
      ctrl_item.frame      = 1'b1;
      ctrl_item.first      = d.desc.first;
      ctrl_item.bank       = d.desc.bank;
      ctrl_item.invalidate = 1'b1;
    end
    if (beat_overrun) begin
      ctrl_push            = 1'b1;
      ctrl_item.frame      = start_pending;
      ctrl_item.first      = frame_first;
      ctrl_item.bank       = frame_bank;
      ctrl_item.skip       = 1'b1;
      ctrl_item.listed     = 1'b1;
      ctrl_item.psn        = psn;
      ctrl_item.skip_count = SW_COUNT_W'(end_psn - psn);
    end
    if (d_eof || d_adopt || d_cut) begin
      ctrl_push            = 1'b1;
      ctrl_item.frame      = d_eof && start_pending;
      ctrl_item.first      = frame_first;
      ctrl_item.bank       = (d_adopt || d_cut) ? d.desc.bank : frame_bank;
      ctrl_item.skip       = d_eof && refused && (frame_count != '0);
      ctrl_item.psn        = start_psn;
      ctrl_item.skip_count = frame_count;
      ctrl_item.verdict    = d_eof;
      ctrl_item.commit     = end_commit;
      ctrl_item.invalidate = end_invalidate;
      ctrl_item.capture    = end_capture;
      ctrl_item.record     = end_record;
      ctrl_item.false_sync = end_prov_cut;
      ctrl_item.rec        = end_rec;
    end
  end

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame           <= 1'b0;
      plen               <= '0;
      patlen             <= '0;
      frame_count        <= '0;
      beats_left         <= '0;
      first_beat         <= 1'b0;
      phase              <= '0;
      psn                <= '0;
      psn_plus_one       <= SW_PSN_W'(1);
      start_psn          <= '0;
      end_psn            <= '0;
      overrun            <= 1'b0;
      refused            <= 1'b0;
      start_pending      <= 1'b0;
      frame_inpat        <= 1'b0;
      frame_seq          <= '0;
      frame_first        <= 1'b0;
      frame_last         <= 1'b0;
      frame_bank         <= 1'b0;
      frame_prov         <= 1'b0;
      frame_miss         <= '0;
      frame_miss_unknown <= 1'b0;
      track              <= '0;
      captures           <= '0;
      capture_pushed     <= 1'b0;
      run_wr             <= '0;
      run_open           <= 1'b0;
      run_arrived        <= '0;
    end else begin
      if (d_sof) begin
        in_frame           <= 1'b1;
        plen               <= bank[d.desc.bank].plen;
        patlen             <= desc_patlen;
        frame_count        <= d.desc.count;
        beats_left         <= len_beats;
        first_beat         <= 1'b1;
        phase              <= '0;
        start_psn          <= psn;
        end_psn            <= psn + SW_PSN_W'(d.desc.count);
        overrun            <= 1'b0;
        refused            <= !admit;
        start_pending      <= admit && !start_invalidate;
        frame_inpat        <= start_inpat;
        frame_seq          <= d.desc.seq;
        frame_first        <= d.desc.first;
        frame_last         <= d.desc.last;
        frame_bank         <= d.desc.bank;
        frame_prov         <= d.desc.prov;
        frame_miss         <= d.desc.miss;
        frame_miss_unknown <= d.desc.miss_unknown;
        track              <= start_track;

        // A refused frame takes its frame start with the verdict item
        if (!admit) start_pending <= 1'b1;
      end

      if (d_payload && in_frame) begin
        beats_left <= beats_left - 1'b1;
        first_beat <= 1'b0;
        phase      <= next_phase;
        if (beat_ends) begin
          psn          <= psn_plus_one;
          psn_plus_one <= psn_plus_one + 1'b1;
        end
        if (beat_push || beat_overrun) start_pending <= 1'b0;
        if (beat_overrun) overrun <= 1'b1;
        if (beat_overrun || refused_first) begin
          run_wr      <= run_wr + 1'b1;
          run_open    <= 1'b1;
          run_arrived <= RUN_BEATS_W'(1);
        end else if (run_open) begin
          run_arrived <= run_arrived + 1'b1;
        end
      end

      if (d_eof) begin
        in_frame      <= 1'b0;
        start_pending <= 1'b0;
        run_open      <= 1'b0;
        track         <= end_track;
      end
      if (d_adopt || d_cut) track <= end_track;

      capture_pushed <= ctrl_push && ctrl_item.capture;
      captures       <= captures + CAPTURES_W'(capture_pushed) - CAPTURES_W'(capture_pop);
    end
  end

  assign pattern_open = track.open;
  assign open_bank    = track.bank;

  // --------------------------------------------------------------------------
  // Egress stream and events
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ebeat   <= '0;
      handoff <= '0;
      events  <= '0;
    end else begin
      ebeat                <= '0;
      ebeat.beat           <= d.beat;
      ebeat.kind           <= d.kind;
      ebeat.sof            <= d.sof;
      ebeat.eof            <= d.eof;
      ebeat.data           <= d.data;
      ebeat.prov           <= d_sof ? d.desc.prov : frame_prov;
      ebeat.seq            <= d_sof ? d.desc.seq : frame_seq;
      ebeat.bank           <= d_sof ? d.desc.bank : frame_bank;
      ebeat.empty          <= d_sof && (d.desc.count == '0);
      ebeat.last_payload   <= d_payload && in_frame && beat_last;
      handoff              <= '0;
      handoff[d.desc.bank] <= d_sof || d_adopt;

      events               <= '0;
      events.abandoned     <= (d_sof || d_adopt) && start_abandon;
      events.suppressed    <= (d_eof || d_adopt) && end_suppress;

      // A record of a cut without a frame is counted nowhere
      if ((d_eof || d_adopt) && end_record) begin
        events.frame_ok <= end_crc_ok;
        events.crc_err  <= !end_crc_ok;
        events.overrun  <= end_overrun;
        events.adopted  <= d_adopt;
        events.missing  <= (end_miss != '0) || end_miss_unknown;
        events.miss_add <= end_miss_unknown ? 9'd1 : 9'(end_miss);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic vrd_have;

  assign vrd_have = vq_valid[0] || vrd_in;

  a_verdict_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) d_eof |-> vrd_have);
  a_verdict_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) vrd_in && vq_valid[1] |-> d_eof);
  a_sof_outside_frame :
  assert property (@(posedge clk) disable iff (!rst_n) d_sof |-> !in_frame);
  a_payload_inside_frame :
  assert property (@(posedge clk) disable iff (!rst_n) d_payload |-> in_frame);
  a_adopt_alone :
  assert property (@(posedge clk) disable iff (!rst_n) d_adopt |-> !d.beat && !in_frame);
  a_cut_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    d_cut |-> !d.beat && !in_frame && !d.desc.adopt);
  a_cut_record_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    d_cut |-> end_record && end_invalidate && !end_commit && !end_capture && end_rec.cut &&
    !end_rec.crc_error && (end_track.open == track.open) && !end_track.clean);
  a_cut_frame_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    d_eof && vrd_cut |-> end_record && end_rec.crc_error && end_rec.cut && !end_commit);
  a_desc_with_sof :
  assert property (@(posedge clk) disable iff (!rst_n)
    d.desc_valid && !d.desc.adopt && !d.desc.cut |-> d.beat && d.sof);
  a_bank_valid :
  assert property (@(posedge clk) disable iff (!rst_n) d_sof |-> bank[d.desc.bank].valid);
  a_pattern_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    d_sof && track.open && !d.desc.first && !desc_miss_any |-> d.desc.bank == track.bank);
  a_one_ctrl_push :
  assert property (@(posedge clk) disable iff (!rst_n) !(d_sof && (d_eof || d_adopt || d_cut)));
  a_psn_plus_one :
  assert property (@(posedge clk) disable iff (!rst_n) psn_plus_one == psn + 1'b1);
  a_capture_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(captures == '0 && !capture_pushed && capture_pop) && captures <= CAPTURES_W'(2));
  a_end_apart :
  assert property (@(posedge clk) disable iff (!rst_n) capture_pushed |-> !(d_eof || d_adopt));
  a_run_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    unload_push && unload_item.run |-> unload_item.count != '0);
  a_skip_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) beat_overrun |-> psn != end_psn);
  a_one_item_kind :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {d_sof && start_invalidate && admit, beat_overrun, d_eof || d_adopt || d_cut}
  ));
  a_length_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n)
    d_sof |-> len_beats == RUN_BEATS_W'((BITS_W'(d.desc.count) * BITS_W'(bank[d.desc.bank].plen) +
      BITS_W'(W - 1)) >> W_LOG));
  a_frame_length :
  assert property (@(posedge clk) disable iff (!rst_n) d_payload && in_frame |-> beats_left != '0);
  a_last_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
    d_payload && in_frame && beat_last |-> reach >= REACH_W'(plen) && psn_plus_one == end_psn);
  a_run_arrival :
  assert property (@(posedge clk) disable iff (!rst_n) run_open |-> run_arrived != '0);
  a_frame_padding :
  assert property (@(posedge clk) disable iff (!rst_n)
    d_payload && beat_ends && !beat_has_next && beat_beyond |-> psn + 1'b1 == end_psn);
`endif

endmodule
