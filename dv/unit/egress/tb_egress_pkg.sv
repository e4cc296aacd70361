// ============================================================================
// tb_egress_pkg.sv : egress unit testbench classes
// ============================================================================

package tb_egress_pkg;

  import sw_pkg::*;
  import sw_build_pkg::ebeat_t;
  import sw_build_pkg::reply_t;

  localparam int unsigned BUS_W = sw_build_pkg::W;
  localparam int unsigned WORD_BEATS = 32 / BUS_W;
  localparam int unsigned REPLY_LAT = sw_reply_lat(sw_build_pkg::SW_CFG.tree_levels);
  localparam int unsigned MERGE_LAT = SW_EGRESS_MERGE_LAT;
  localparam int unsigned OUT_DEPTH = sw_build_pkg::SW_CFG.out_depth;
  localparam int unsigned RECORD_DEPTH = sw_build_pkg::SW_CFG.record_depth;
  localparam int unsigned QUEUE_LIMIT = 250;
  localparam int unsigned RECORD_LIMIT = 12;
  localparam int unsigned DRAIN_LIMIT = 4000;
  localparam int unsigned QUIET = 8 * WORD_BEATS + 16;
  localparam int unsigned CUT_ROUNDS = 24;

  // A beat driven in one step is seen at the output by sample this many steps
  // later at the earliest: a sof beat as the first sync beat, and an unload
  // as its finished payload beat after the reply latency
  localparam int unsigned SOF_TO_OUT = 4;
  localparam int unsigned UNLOAD_TO_OUT = REPLY_LAT + MERGE_LAT + 2;

  typedef enum {
    UNLOAD_FAST,
    UNLOAD_SLOW,
    UNLOAD_FROZEN
  } unload_mode_e;

  // Any record, a record of a frame, a CUT record with CRCE clear, or an ADOPT
  // record that a failed provisional frame's header stands for or that is
  // unmatched
  typedef enum {
    RECORD_ANY,
    RECORD_OF_FRAME,
    RECORD_CUT,
    RECORD_ADOPT,
    RECORD_ADOPT_UNMATCHED
  } record_kind_e;


  // ==========================================================================
  // CRC-32C reference, byte table
  // ==========================================================================

  class crc32c_ref;
    bit [31:0] lookup[256];

    function new();
      for (int b = 0; b < 256; b++) begin
        bit [31:0] c;
        c = b;
        for (int k = 0; k < 8; k++) c = c[0] ? ((c >> 1) ^ 32'h82F6_3B78) : (c >> 1);
        lookup[b] = c;
      end
    endfunction

    function bit [31:0] compute(byte unsigned data[$]);
      bit [31:0] c;
      c = 32'hFFFF_FFFF;
      foreach (data[i]) c = lookup[(c[7:0]^data[i])] ^ (c >> 8);
      return ~c;
    endfunction
  endclass

  // ==========================================================================
  // Frame description
  // ==========================================================================

  typedef class frame_c;

  // Payload beat as the sequencer would unload it
  typedef struct {
    frame_c      frame;
    logic        bank;
    int          phase;
    logic [15:0] psn;
    logic        has_next;
  } request_t;

  class frame_c;
    bit     [      7:0] seq;
    bit                 prov;
    bit                 bank;
    int                 count;
    int                 plen;
    bit     [     15:0] psn_base;
    bit     [BUS_W-1:0] payload       [$];
    bit     [BUS_W-1:0] received      [$];
    longint             ready         [$];
    longint             sof_cycle;
    bit                 expect_record;

    function int payload_beats();
      return (count * plen + BUS_W - 1) / BUS_W;
    endfunction

    function int total_beats();
      return 3 * WORD_BEATS + payload_beats();
    endfunction
  endclass

  // ==========================================================================
  // Node model and expected merge
  // ==========================================================================

  function automatic bit own_bit(bit bank, int pos);
    return ((pos * 5 + (bank ? 3 : 0)) % 7) < 4;
  endfunction

  function automatic bit response_bit(bit bank, bit [15:0] psn, int pos);
    bit [31:0] h;
    h = ({psn, 16'(pos)} * 32'h9E37_79B1) ^ (bank ? 32'h5BD1_E995 : 32'h1B87_3593);
    h = h ^ (h >> 15);
    return h[3] ^ h[17];
  endfunction

  // ==========================================================================
  // Environment
  // ==========================================================================

  class egress_env;
    virtual egress_if        vif;
    crc32c_ref               crc;

    int                      passed;
    int                      failed;
    longint                  cycle;

    // stimulus
    ebeat_t                  drive_q          [$];
    frame_c                  out_q            [$];
    frame_c                  in_q             [$];
    request_t                request_q        [$];
    int                      plen             [2];
    bit               [15:0] next_psn;
    bit               [ 7:0] next_seq;
    int                      idle_percent;
    // Beats driven less beats sent. The egress makes the sync, header and CRC
    // beats itself, so a short frame can leave before its last input beat and
    // the figure can fall below zero.
    int                      outstanding;

    // unloads, credit and replies from the node model
    unload_mode_e            mode;
    int                      credit;
    int                      credit_low;
    longint                  ready_at         [$];
    reply_t                  reply_at[longint];
    int                      payload_sent;
    int                      credits_back;
    int                      arrived;
    int                      unloaded;

    // records
    sw_record_t              record_feed      [$];
    sw_record_t              record_expect    [$];
    longint                  offer_cycle      [$];
    sw_record_t              offer_record     [$];
    int                      record_waiting;
    int                      records_accepted;
    int                      records_reported;
    int                      record_percent;
    int                      rec_ovf_seen;
    int                      drops;
    bit               [31:0] last_rv_header;
    bit                      drop_allowed;
    int                      unmatched_accepted;
    int                      record_frames;
    longint                  unmatched_offer_cycle;
    longint                  record_frame_starts [$];
    longint                  record_frame_ends   [$];

    // output frame in progress: sync and header beats, then the CRC of a
    // record frame, or the mirrored frame they belong to
    bit               [BUS_W-1:0] opening       [$];
    bit                      opening_record;
    longint                  opening_cycle;
    longint                  last_end_cycle;
    bit                      in_record_frame;
    frame_c                  bound;

    // bank tracking and output timing
    int                      sof_in           [2];
    int                      eof_out          [2];
    bit                      sof_pending;
    bit                      sof_pending_bank;
    longint                  first_out_cycle;
    longint                  last_out_cycle;
    int                      beats_out;
    int                      idle_while_ready;

    function new(virtual egress_if vif);
      this.vif = vif;
      crc      = new();
      plen[0]  = BUS_W;
      plen[1]  = BUS_W + 3;
    endfunction

    function void check(bit ok, string what);
      if (ok) passed++;
      else begin
        failed++;
        if (failed <= 20) $display("FAIL at cycle %0d: %s", cycle, what);
      end
    endfunction

    // ------------------------------------------------------------------------
    // Frame generation
    // ------------------------------------------------------------------------

    function void add_frame(int count, bit prov);
      frame_c f;
      ebeat_t b;
      f          = new();
      f.seq      = next_seq++;
      f.prov     = prov;
      f.bank     = 1'($urandom_range(0, 1));
      f.count    = count;
      f.plen     = plen[f.bank];
      f.psn_base = next_psn;
      f.sof_cycle = -1;
      next_psn   = next_psn + 16'(count);
      for (int i = 0; i < f.payload_beats(); i++) f.payload.push_back(BUS_W'($urandom()));

      for (int i = 0; i < f.total_beats(); i++) begin
        b      = ebeat_t'({$urandom(), $urandom(), $urandom(), $urandom()});
        b.beat = 1'b1;
        if (i < WORD_BEATS) begin
          b.kind = SW_KIND_SYNC;
          b.data = BUS_W'(SW_SYNC_WORD >> (i * BUS_W));
        end else if (i < 2 * WORD_BEATS) begin
          b.kind = SW_KIND_HEADER;
        end else if (i < 2 * WORD_BEATS + f.payload_beats()) begin
          request_t r;
          int       j0;
          j0         = (i - 2 * WORD_BEATS) * BUS_W;
          b.kind     = SW_KIND_PAYLOAD;
          b.data     = f.payload[i-2*WORD_BEATS];
          r.frame    = f;
          r.bank     = f.bank;
          r.phase    = j0 % f.plen;
          r.psn      = f.psn_base + 16'(j0 / f.plen);
          r.has_next = (j0 / f.plen + 1 < f.count);
          request_q.push_back(r);
        end else begin
          b.kind = SW_KIND_CRC;
        end
        b.sof          = (i == 0);
        b.eof          = (i == f.total_beats() - 1);
        b.last_payload = (i == 2 * WORD_BEATS + f.payload_beats() - 1) && (f.payload_beats() > 0);
        if (b.sof) begin
          b.seq   = f.seq;
          b.prov  = f.prov;
          b.bank  = f.bank;
          b.empty = (f.payload_beats() == 0);
        end
        drive_q.push_back(b);
      end
      in_q.push_back(f);
      out_q.push_back(f);
    endfunction

    function void add_record(record_kind_e kind = RECORD_ANY);
      sw_record_t r;
      r = sw_record_t'($urandom());
      if (kind == RECORD_OF_FRAME && r.cut) r.crc_error = 1'b1;
      if (r.cut && !r.crc_error) r.adopt = 1'b0;
      r.unmatched = r.cut && !r.crc_error;
      if (kind == RECORD_CUT) begin
        r           = '0;
        r.cut       = 1'b1;
        r.unmatched = 1'b1;
      end
      if (kind == RECORD_ADOPT || kind == RECORD_ADOPT_UNMATCHED) begin
        r           = '0;
        r.adopt     = 1'b1;
        r.miss      = 4'($urandom());
        r.unmatched = (kind == RECORD_ADOPT_UNMATCHED);
      end
      r.seq = 8'(records_accepted + record_feed.size());
      record_feed.push_back(r);
    endfunction

    // ------------------------------------------------------------------------
    // Expected egress frame
    // ------------------------------------------------------------------------

    function bit [BUS_W-1:0] expected_payload(frame_c f, int beat);
      bit [BUS_W-1:0] v;
      for (int i = 0; i < BUS_W; i++) begin
        int j;
        int k;
        int pos;
        j = beat * BUS_W + i;
        k = j / f.plen;
        pos = j % f.plen;
        v[i] = f.payload[beat][i];
        if (k < f.count && own_bit(f.bank, pos))
          v[i] = response_bit(f.bank, f.psn_base + 16'(k), pos);
      end
      return v;
    endfunction

    function bit [31:0] word_at(frame_c f, int first);
      bit [31:0] w;
      for (int i = 0; i < WORD_BEATS; i++) w[i*BUS_W+:BUS_W] = f.received[first+i];
      return w;
    endfunction

    function void check_header_record(bit [31:0] header, bit expect_record, string name);
      check(header[16] == expect_record, $sformatf(
            "%s RV %b, expected %b", name, header[16], expect_record));

      if (header[16]) begin
        sw_record_t r;
        records_reported++;
        last_rv_header = header & 32'h17FF_FF00;
        check(record_expect.size() != 0, $sformatf("%s carries a record never given", name));
        if (record_expect.size() != 0) begin
          r = record_expect.pop_front();
          check(
              header[15:8] == r.seq && header[17] == r.crc_error && header[18] == r.overrun &&
                header[19] == r.cmp_fail && header[20] == r.adopt &&
                header[24:21] == r.miss && header[26:25] == r.cap && header[28] == r.cut,
              $sformatf("%s record %h, expected RSEQ %h", name, header, r.seq));
        end
      end else begin
        check(header[28] == 1'b0 && header[26:8] == '0, $sformatf(
              "%s record bits without RV %h", name, header));
      end
    endfunction

    function bit [31:0] opening_word(int first);
      bit [31:0] w;
      for (int i = 0; i < WORD_BEATS; i++) w[i*BUS_W+:BUS_W] = opening[first+i];
      return w;
    endfunction

    // Sync word, status header with RF and a record, and the CRC over the
    // header alone
    function void check_record_frame();
      bit [31:0] header;
      bit [31:0] expected_crc;
      byte unsigned stream[$];

      record_frames++;
      header = opening_word(WORD_BEATS);
      check(opening_word(0) == SW_SYNC_WORD, $sformatf(
            "record frame sync word %h", opening_word(0)));
      check(header[31:30] == 2'b00 && header[29] && !header[27] && header[7:0] == 8'h00,
            $sformatf("record frame header %h", header));
      check(opening_record, "record frame with no record waiting");
      check(record_frames <= unmatched_accepted, $sformatf(
            "%0d record frames for %0d unmatched records", record_frames, unmatched_accepted));
      check_header_record(header, 1'b1, "record frame");
      for (int i = 0; i < 4; i++) stream.push_back(header[i*8+:8]);
      expected_crc = crc.compute(stream);
      check(opening_word(2 * WORD_BEATS) == expected_crc, $sformatf(
            "record frame CRC %h, expected %h", opening_word(2 * WORD_BEATS), expected_crc));
      record_frame_starts.push_back(opening_cycle);
      record_frame_ends.push_back(cycle);
    endfunction

    function void check_frame(frame_c f);
      bit [31:0] sync_word;
      bit [31:0] header;
      bit [31:0] crc_word;
      bit [31:0] expected_crc;
      byte unsigned stream[$];
      bit [BUS_W-1:0] beats[$];
      int pb;

      sync_word = word_at(f, 0);
      header    = word_at(f, WORD_BEATS);
      crc_word  = word_at(f, f.total_beats() - WORD_BEATS);
      pb        = f.payload_beats();

      check(sync_word == SW_SYNC_WORD, $sformatf("sync word %h", sync_word));
      check(header[31:29] == 3'h0, $sformatf("seq %0d header reserved bits %h", f.seq, header));
      check(header[27] == f.prov, $sformatf("seq %0d PROV %b", f.seq, header[27]));
      check(header[7:0] == f.seq, $sformatf("seq %0d header SEQ %h", f.seq, header[7:0]));
      check_header_record(header, f.expect_record, $sformatf("seq %0d", f.seq));

      for (int i = 0; i < pb; i++) begin
        bit [BUS_W-1:0] e;
        e = expected_payload(f, i);
        check(f.received[2*WORD_BEATS+i] == e, $sformatf(
              "seq %0d payload beat %0d %h, expected %h", f.seq, i, f.received[2*WORD_BEATS+i], e));
      end

      for (int i = 0; i < WORD_BEATS + pb; i++) beats.push_back(f.received[WORD_BEATS+i]);
      for (int i = 0; i < beats.size() * BUS_W / 8; i++) begin
        bit [BUS_W-1:0] v;
        v = beats[(i*8)/BUS_W];
        stream.push_back(8'(v >> ((i * 8) % BUS_W)));
      end
      expected_crc = crc.compute(stream);
      check(crc_word == expected_crc, $sformatf(
            "seq %0d CRC %h, expected %h", f.seq, crc_word, expected_crc));
    endfunction

    // Earliest cycle at which the next beat of the head frame may be seen at
    // the output, or -1 when it is not known to be available
    function longint next_ready(frame_c f);
      int index;
      int payload_index;
      index = f.received.size();
      if (index == 0) return (f.sof_cycle < 0) ? -1 : f.sof_cycle + SOF_TO_OUT;
      if (index < 2 * WORD_BEATS || index >= 2 * WORD_BEATS + f.payload_beats()) return 0;
      payload_index = index - 2 * WORD_BEATS;
      if (payload_index >= f.ready.size()) return -1;
      return f.ready[payload_index];
    endfunction

    // Earliest cycle at which the next output beat may be seen, or -1
    function longint output_ready();
      if (bound != null) return next_ready(bound);
      if (opening.size() != 0) return 0;
      if (out_q.size() != 0) return next_ready(out_q[0]);
      return -1;
    endfunction

    // ------------------------------------------------------------------------
    // Per-cycle sampling, before the edge updates the design
    // ------------------------------------------------------------------------

    function void sample ();
      sw_events_t others;
      bit         header_popped;
      bit         payload_beat;

      header_popped = 1'b0;
      payload_beat  = 1'b0;

      // Output may pause only while its next beat is not available
      if (!vif.out_valid) begin
        longint ready;
        ready = output_ready();
        if (ready >= 0 && ready <= cycle) idle_while_ready++;
        check(ready < 0 || ready > cycle, $sformatf(
              "output idle with a beat available since %0d (%0d opening beats, %0d frames)",
              ready, opening.size(), out_q.size()));
      end

      // The kind of an output frame is known once its header is complete
      if (vif.out_valid) begin
        frame_c f;
        outstanding--;
        beats_out++;
        if (first_out_cycle < 0) first_out_cycle = cycle;
        last_out_cycle = cycle;
        if (bound != null) begin
          f = bound;
          payload_beat = (f.received.size() >= 2 * WORD_BEATS) &&
              (f.received.size() < 2 * WORD_BEATS + f.payload_beats());
          f.received.push_back(vif.out_data);
          if (f.received.size() == f.total_beats()) begin
            eof_out[f.bank]++;
            check_frame(f);
            void'(out_q.pop_front());
            bound          = null;
            last_end_cycle = cycle;
          end
        end else begin
          if (opening.size() == 0) opening_cycle = cycle;
          if (opening.size() == WORD_BEATS) begin
            header_popped  = 1'b1;
            opening_record = (record_waiting != 0);
          end
          opening.push_back(vif.out_data);
          if (in_record_frame) begin
            outstanding++;
            if (opening.size() == 3 * WORD_BEATS) begin
              check_record_frame();
              opening.delete();
              in_record_frame = 1'b0;
              last_end_cycle  = cycle;
            end
          end else if (opening.size() == 2 * WORD_BEATS) begin
            bit [31:0] header;
            header = opening_word(WORD_BEATS);
            if (header[29]) begin
              in_record_frame = 1'b1;
              outstanding += 2 * WORD_BEATS;
            end else begin
              check(out_q.size() != 0, "output frame with no frame queued");
              if (out_q.size() != 0) begin
                bound = out_q[0];
                bound.expect_record = opening_record;
                foreach (opening[i]) bound.received.push_back(opening[i]);
              end
              opening.delete();
            end
          end
        end
      end

      // One credit for every payload beat, in the cycle it is seen
      check(vif.credit.credit == payload_beat, $sformatf(
            "credit %b for a %s beat", vif.credit.credit, payload_beat ? "payload" : "other"));
      if (payload_beat) payload_sent++;
      if (vif.credit.credit) begin
        credit++;
        credits_back++;
      end
      check(credit <= int'(OUT_DEPTH), $sformatf("credit %0d above the output queue", credit));

      // A header seen now took its record two steps ago, in the cycle of the
      // record offered then. That record is kept unless the queue was full
      // and no header took a record.
      if (header_popped && record_waiting != 0) record_waiting--;
      if (offer_cycle.size() != 0 && offer_cycle[0] == cycle - 2) begin
        sw_record_t offered;
        void'(offer_cycle.pop_front());
        offered = offer_record.pop_front();
        if (record_waiting < int'(RECORD_DEPTH)) begin
          records_accepted++;
          record_waiting++;
          if (offered.unmatched) begin
            unmatched_accepted++;
            unmatched_offer_cycle = cycle - 2;
          end
          record_expect.push_back(offered);
          check(!vif.events.rec_ovf, "rec_ovf for a record with room in the queue");
        end else begin
          drops++;
          check(vif.events.rec_ovf, "full record queue without rec_ovf");
        end
      end else begin
        check(!vif.events.rec_ovf, "rec_ovf without a record");
      end
      if (vif.events.rec_ovf) rec_ovf_seen++;

      for (int b = 0; b < 2; b++)
      check(vif.in_use[b] == ((sof_in[b] - eof_out[b]) > 0), $sformatf(
            "in_use[%0d] %b with %0d frames", b, vif.in_use[b], sof_in[b] - eof_out[b]));
      if (sof_pending) sof_in[sof_pending_bank]++;
      sof_pending    = 1'b0;

      others         = vif.events;
      others.rec_ovf = 1'b0;
      check(others == '0, "event other than rec_ovf");
    endfunction

    // ------------------------------------------------------------------------
    // Per-cycle driving, after the edge
    // ------------------------------------------------------------------------

    function automatic reply_t node_reply(request_t r, int lane);
      reply_t reply;
      reply = '0;
      for (int i = 0; i < BUS_W; i++) begin
        int pos;
        bit [15:0] psn;
        pos = r.phase + i;
        psn = r.psn;
        if (pos >= plen[r.bank] && r.has_next) begin
          pos = pos - plen[r.bank];
          psn = psn + 1;
        end
        if (pos < plen[r.bank] && own_bit(r.bank, pos)) begin
          reply.own[lane*BUS_W+i]  = 1'b1;
          reply.data[lane*BUS_W+i] = response_bit(r.bank, psn, pos);
        end
      end
      return reply;
    endfunction

    function void drive();
      ebeat_t b;
      int     count;
      int     arrived_before;
      reply_t reply;

      // Ingress beats
      arrived_before = arrived;
      b = '0;
      if (drive_q.size() != 0 && outstanding < int'(QUEUE_LIMIT) && $urandom_range(
              0, 99
          ) >= idle_percent) begin
        b = drive_q.pop_front();
        outstanding++;
        if (b.sof) begin
          sof_pending       = 1'b1;
          sof_pending_bank  = b.bank;
          in_q[0].sof_cycle = cycle;
        end
        if (b.kind == SW_KIND_PAYLOAD) arrived++;
        if (b.eof) void'(in_q.pop_front());
      end
      vif.in <= b;

      // Unload beats that arrived in earlier cycles, two at most, on credit
      count = 0;
      reply = '0;
      if (mode == UNLOAD_FAST || (mode == UNLOAD_SLOW && $urandom_range(0, 3) == 0)) begin
        while (count < 2 && credit > 0 && count < arrived_before - unloaded) begin
          reply |= node_reply(request_q[0], count);
          request_q[0].frame.ready.push_back(cycle + longint'(UNLOAD_TO_OUT));
          void'(request_q.pop_front());
          count++;
          credit--;
        end
      end
      unloaded += count;
      if (credit < credit_low) credit_low = credit;
      vif.unload.count <= 2'(count);
      if (count != 0) reply_at[cycle+longint'(REPLY_LAT)] = reply;

      // Records
      vif.rec_valid <= 1'b0;
      if (record_feed.size() != 0 && $urandom_range(0, 99) < record_percent &&
          (drop_allowed || record_waiting < RECORD_LIMIT)) begin
        offer_cycle.push_back(cycle);
        offer_record.push_back(record_feed.pop_front());
        vif.rec_valid <= 1'b1;
        vif.rec       <= offer_record[$];
      end

      if (reply_at.exists(cycle)) begin
        vif.reply <= reply_at[cycle];
        reply_at.delete(cycle);
      end else begin
        vif.reply <= '0;
      end
    endfunction

    task step();
      @(posedge vif.clk);
      cycle++;
      sample ();
      drive();
    endtask

    // ------------------------------------------------------------------------
    // Phases
    // ------------------------------------------------------------------------

    task drain(string phase);
      int waited;
      $display("%s: draining at cycle %0d, %0d failed", phase, cycle, failed);
      waited = 0;
      while ((drive_q.size() != 0 || out_q.size() != 0 || record_feed.size() != 0 ||
              record_expect.size() != 0 || offer_cycle.size() != 0) && waited < DRAIN_LIMIT) begin
        // Empty frames carry the records that are still waiting
        if (drive_q.size() == 0 && out_q.size() == 0) add_frame(0, 1'b0);
        step();
        waited++;
      end
      repeat (REPLY_LAT + 4) step();
      check(waited < DRAIN_LIMIT, $sformatf("%s: watchdog, %0d frames not sent", phase, out_q.size()
            ));
      check(vif.in_use == 2'b00, $sformatf("%s: in_use %b when empty", phase, vif.in_use));
      check(credit == int'(OUT_DEPTH), $sformatf("%s: credit %0d when empty", phase, credit));
      check(vif.last_record == last_rv_header, $sformatf(
            "%s: last_record %h, expected %h", phase, vif.last_record, last_rv_header));
    endtask

    task reset_design(bit check_now);
      if (!check_now) begin
        @(posedge vif.clk);
        #3;
      end else begin
        check(vif.out_valid == 1'b1, "out_valid high before the reset");
      end
      vif.rst_n = 1'b0;
      #1;
      if (check_now) begin
        check(vif.out_valid == 1'b0, "out_valid did not fall with rst_n");
        check(vif.in_use == 2'b00, "in_use did not clear with rst_n");
        check(vif.credit == '0, "credit pulse in reset");
      end
      vif.in        <= '0;
      vif.rec_valid <= 1'b0;
      vif.reply     <= '0;
      vif.unload    <= '0;
      repeat (3) @(posedge vif.clk);
      #2;
      vif.rst_n = 1'b1;

      drive_q.delete();
      out_q.delete();
      in_q.delete();
      request_q.delete();
      reply_at.delete();
      record_feed.delete();
      record_expect.delete();
      offer_cycle.delete();
      offer_record.delete();
      record_waiting   = 0;
      records_accepted = 0;
      unmatched_accepted     = 0;
      record_frames    = 0;
      opening.delete();
      in_record_frame  = 1'b0;
      bound            = null;
      records_reported = 0;
      last_rv_header   = '0;
      outstanding      = 0;
      sof_in           = '{0, 0};
      eof_out          = '{0, 0};
      sof_pending      = 1'b0;
      next_psn         = '0;
      first_out_cycle  = -1;
      credit           = OUT_DEPTH;
      credit_low       = OUT_DEPTH;
      arrived          = 0;
      unloaded         = 0;

      check(vif.out_valid == 1'b0 && vif.in_use == 2'b00 && vif.last_record == '0,
            "state after reset");
    endtask

    task random_frames(int frames, int max_count);
      for (int i = 0; i < frames; i++) begin
        add_frame($urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, max_count), $urandom_range(0, 7
                  ) == 0);
        if ($urandom_range(0, 1) == 0) add_record();
        if ($urandom_range(0, 9) == 0) begin
          mode = unload_mode_e'($urandom_range(0, 1));
          idle_percent = $urandom_range(0, 60);
        end
        while (drive_q.size() > 64) step();
      end
      mode = UNLOAD_FAST;
      drain("random");
    endtask

    // ------------------------------------------------------------------------
    // CUT records without frames
    // ------------------------------------------------------------------------

    // Rounds as after pins given up: a pattern of frames, each frame's record
    // offered once the frame has left, and CUT records with CRCE clear after
    // the pattern, in a frame's sof cycle or while a frame is sent. Headers
    // take every frame record but the last, so exactly one record waits
    // after each round.
    task cut_rounds(int rounds);
      int frames;
      int place;
      int cut_frame;
      int cut_step;
      int waited;
      bit cut_pending;
      int frames_before;
      int cuts_before;
      int records_before;

      mode           = UNLOAD_FAST;
      idle_percent   = 0;
      record_percent = 100;
      drop_allowed   = 1'b1;
      drops          = 0;
      rec_ovf_seen   = 0;
      frames_before  = record_frames;
      cuts_before    = unmatched_accepted;
      records_before = records_accepted;

      for (int round = 0; round < rounds; round++) begin
        frames    = $urandom_range(1, 4);
        place     = $urandom_range(0, 3);
        cut_frame = $urandom_range(0, frames - 1);
        record_frame_starts.delete();
        record_frame_ends.delete();

        for (int i = 0; i < frames; i++) begin
          add_frame($urandom_range(0, 5), 1'b0);
          cut_pending = (i == cut_frame) && (place == 1 || place == 2);
          cut_step    = (place == 1) ? 0 : $urandom_range(1, 3 * WORD_BEATS + 12);
          waited      = 0;
          while (out_q.size() != 0 || cut_pending) begin
            if (cut_pending && (waited == cut_step || out_q.size() == 0)) begin
              add_record(RECORD_CUT);
              cut_pending = 1'b0;
            end
            step();
            waited++;
          end
          add_record(RECORD_OF_FRAME);
          repeat ($urandom_range(1, 4)) step();
        end

        if (place == 0 || place == 3) add_record(RECORD_CUT);
        if (place == 3) add_record(RECORD_CUT);
        repeat (QUIET) step();

        check(record_waiting == 1, $sformatf(
              "CUT round %0d (place %0d): %0d records wait, expected 1", round, place,
              record_waiting));
        check(opening.size() == 0 && bound == null && out_q.size() == 0, $sformatf(
              "CUT round %0d: output frame still in progress", round));
        if (place == 3)
          check(record_frame_ends.size() == 2 && record_frame_starts[1] == record_frame_ends[0] + 1,
                $sformatf("CUT round %0d: %0d record frames, not back to back", round,
                          record_frame_ends.size()));
      end

      check(drops == 0 && rec_ovf_seen == 0, $sformatf(
            "CUT rounds: %0d records dropped, %0d rec_ovf pulses", drops, rec_ovf_seen));
      check(record_frames > frames_before, "CUT rounds sent no record frame");
      $display("CUT rounds: %0d record frames for %0d unmatched records, %0d records",
               record_frames - frames_before, unmatched_accepted - cuts_before,
               records_accepted - records_before);
      drop_allowed   = 1'b0;
      record_percent = 30;
      drain("CUT rounds");
      check(record_expect.size() == 0, "records left after the CUT rounds");
    endtask

    // A CUT record in the cycle of a sof is sent ahead of that frame in a
    // record frame. One a cycle later rides in that frame's own header, and
    // leaves no record frame owed.
    task cut_beside_sof();
      int sent_before;

      mode           = UNLOAD_FAST;
      idle_percent   = 0;
      record_percent = 100;

      sent_before = record_frames;
      record_frame_starts.delete();
      add_frame(2, 1'b0);
      add_record(RECORD_CUT);
      while (out_q.size() != 0) step();
      repeat (QUIET) step();
      check(record_frames == sent_before + 1, $sformatf(
            "CUT record in a sof cycle: %0d record frames, expected 1", record_frames - sent_before));
      check(record_frame_starts.size() != 0 &&
            record_frame_starts[0] == unmatched_offer_cycle + SOF_TO_OUT, $sformatf(
            "CUT record offered at %0d, record frame from %0d, expected %0d", unmatched_offer_cycle,
            record_frame_starts.size() != 0 ? record_frame_starts[0] : -1,
            unmatched_offer_cycle + SOF_TO_OUT));
      check(record_waiting == 0, $sformatf(
            "CUT record in a sof cycle: %0d records wait", record_waiting));

      sent_before = record_frames;
      add_frame(2, 1'b0);
      step();
      add_record(RECORD_CUT);
      while (out_q.size() != 0) step();
      repeat (QUIET) step();
      check(record_frames == sent_before && record_waiting == 0, $sformatf(
            "CUT record a cycle after a sof: %0d record frames, %0d records wait",
            record_frames - sent_before, record_waiting));

      add_record(RECORD_OF_FRAME);
      repeat (QUIET) step();
      check(record_frames == sent_before && record_waiting == 1, $sformatf(
            "frame record after a header took the CUT record: %0d record frames, %0d wait",
            record_frames - sent_before, record_waiting));
      record_percent = 30;
      drain("CUT record beside a sof");
      check(record_expect.size() == 0, "records left after the CUT records beside a sof");
    endtask

    // Rounds as after a failed provisional frame: frames with their records,
    // the failed frame with none, the ADOPT record that its header stands for
    // and an unmatched ADOPT record, offered before the next frame or while
    // it is sent. Each round owes one record frame, so exactly one record
    // waits after it, however many rounds run.
    task adopt_rounds(int rounds);
      int frames;
      int frames_before;
      int unmatched_before;
      bit during;

      mode             = UNLOAD_FAST;
      idle_percent     = 0;
      record_percent   = 100;
      drop_allowed     = 1'b1;
      drops            = 0;
      rec_ovf_seen     = 0;
      frames_before    = record_frames;
      unmatched_before = unmatched_accepted;

      for (int round = 0; round < rounds; round++) begin
        frames = $urandom_range(1, 3);
        for (int i = 0; i < frames; i++) begin
          add_frame($urandom_range(0, 5), 1'b0);
          while (out_q.size() != 0) step();
          add_record(RECORD_OF_FRAME);
          repeat ($urandom_range(1, 4)) step();
        end

        add_frame($urandom_range(0, 5), 1'b1);
        while (out_q.size() != 0) step();
        add_record(RECORD_ADOPT);
        during = 1'($urandom_range(0, 1));
        if (!during) add_record(RECORD_ADOPT_UNMATCHED);
        add_frame($urandom_range(0, 5), 1'b0);
        if (during) begin
          repeat ($urandom_range(1, 3 * WORD_BEATS + 4)) step();
          add_record(RECORD_ADOPT_UNMATCHED);
        end
        while (out_q.size() != 0 || record_feed.size() != 0) step();
        add_record(RECORD_OF_FRAME);
        repeat (QUIET) step();

        check(record_waiting == 1, $sformatf(
              "ADOPT round %0d (during %0b): %0d records wait, expected 1", round, during,
              record_waiting));
      end

      check(drops == 0 && rec_ovf_seen == 0, $sformatf(
            "ADOPT rounds: %0d records dropped, %0d rec_ovf pulses", drops, rec_ovf_seen));
      check(record_frames - frames_before == rounds &&
            unmatched_accepted - unmatched_before == rounds, $sformatf(
            "ADOPT rounds: %0d record frames for %0d unmatched records in %0d rounds",
            record_frames - frames_before, unmatched_accepted - unmatched_before, rounds));
      drop_allowed   = 1'b0;
      record_percent = 30;
      drain("ADOPT rounds");
      check(record_expect.size() == 0, "records left after the ADOPT rounds");
    endtask

    task run();
      byte unsigned probe[$];
      string check_text;
      int total;

      check_text = "123456789";
      first_out_cycle = -1;
      foreach (check_text[i]) probe.push_back(check_text[i]);
      check(crc.compute(probe) == 32'hE306_9283, "testbench CRC-32C reference");

      reset_design(1'b0);

      // Long frames carry the PSN close to its wrap
      mode         = UNLOAD_FAST;
      idle_percent = 0;
      plen         = '{BUS_W, BUS_W};
      while (next_psn < 16'hFF80) begin
        add_frame((32'hFF80 - 32'(next_psn)) > 4000 ? 4000 : int'(32'hFF80 - 32'(next_psn)), 1'b0);
        while (drive_q.size() > 64) step();
      end
      drain("long frames");

      // Random traffic across the PSN wrap
      plen           = '{BUS_W, BUS_W + 3};
      record_percent = 30;
      idle_percent   = 20;
      random_frames(120, 12);
      check(next_psn < 16'h1000, "random traffic did not cross the PSN wrap");

      // Back-to-back frames with every beat unloaded at once
      idle_percent     = 0;
      first_out_cycle  = -1;
      beats_out        = 0;
      idle_while_ready = 0;
      total            = 0;
      for (int i = 0; i < 4; i++) begin
        add_frame(6 + i, 1'b0);
        total += out_q[$].total_beats();
      end
      drain("throughput");
      check(beats_out == total && idle_while_ready == 0, $sformatf(
            "throughput: %0d beats, %0d idle cycles with a beat available", beats_out,
            idle_while_ready));

      // Record queue overflow while no frame is sent
      drop_allowed = 1'b1;
      drops = 0;
      rec_ovf_seen = 0;
      record_percent = 100;
      for (int i = 0; i < RECORD_DEPTH + 4; i++) add_record(RECORD_OF_FRAME);
      while (record_feed.size() != 0) step();
      repeat (4) step();
      check(drops == 4 && rec_ovf_seen == 4, $sformatf(
            "record overflow: %0d drops, %0d rec_ovf pulses", drops, rec_ovf_seen));

      // A record that meets the full queue as a header takes one is kept
      drops = 0;
      rec_ovf_seen = 0;
      for (int i = 0; i < 6; i++) add_frame(1, 1'b0);
      for (int i = 0; i < 400; i++) add_record(RECORD_OF_FRAME);
      while (out_q.size() != 0) step();
      check(drops == rec_ovf_seen, $sformatf(
            "full queue with headers: %0d drops, %0d rec_ovf pulses", drops, rec_ovf_seen));
      record_feed.delete();
      drop_allowed   = 1'b0;
      record_percent = 30;
      for (int i = 0; i < RECORD_DEPTH + 2; i++) add_frame(2, 1'b0);
      drain("record overflow");
      check(record_expect.size() == 0, "records left after overflow");

      // Long stall on unloads fills the replay queue
      mode         = UNLOAD_FROZEN;
      idle_percent = 0;
      plen[0]      = 2 * BUS_W + 5;
      plen[1]      = 3 * BUS_W + 1;
      for (int i = 0; i < 30; i++) add_frame(4, 1'b0);
      repeat (400) step();
      check(out_q.size() > 0, "stall: frames left while frozen");
      mode = UNLOAD_SLOW;
      drain("stall");
      check(credit_low == 0 || credit_low < int'(OUT_DEPTH), "stall never used output credit");

      // CUT records with CRCE clear among frame records, more rounds than
      // the record queue holds
      plen = '{BUS_W, BUS_W + 3};
      cut_rounds(CUT_ROUNDS);
      cut_beside_sof();
      adopt_rounds(CUT_ROUNDS);

      // Reset in the middle of a frame
      mode         = UNLOAD_FAST;
      idle_percent = 0;
      for (int i = 0; i < 4; i++) add_frame(8, 1'b0);
      repeat (3 * WORD_BEATS + REPLY_LAT + 6) step();
      do begin
        step();
        #3;
      end while (!vif.out_valid);
      reset_design(1'b1);

      plen[0]        = BUS_W + 1;
      plen[1]        = 2 * BUS_W;
      record_percent = 50;
      idle_percent   = 30;
      random_frames(60, 20);
      check(record_expect.size() == 0, "records never reported");

      $display("random after reset: %0d record frames for %0d unmatched records",
               record_frames, unmatched_accepted);
      $display("%0d passed, %0d failed", passed, failed);
    endtask
  endclass

endpackage
