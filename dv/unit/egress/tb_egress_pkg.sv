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

    function void add_record();
      sw_record_t r;
      r     = sw_record_t'($urandom());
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
      check(header[16] == f.expect_record, $sformatf(
            "seq %0d RV %b, expected %b", f.seq, header[16], f.expect_record));

      if (header[16]) begin
        sw_record_t r;
        records_reported++;
        last_rv_header = header & 32'h17FF_FF00;
        check(record_expect.size() != 0, $sformatf("seq %0d carries a record never given", f.seq));
        if (record_expect.size() != 0) begin
          r = record_expect.pop_front();
          check(
              header[15:8] == r.seq && header[17] == r.crc_error && header[18] == r.overrun &&
                header[19] == r.cmp_fail && header[20] == r.adopt &&
                header[24:21] == r.miss && header[26:25] == r.cap && header[28] == r.cut,
              $sformatf("seq %0d record %h, expected RSEQ %h", f.seq, header, r.seq));
        end
      end else begin
        check(header[28] == 1'b0 && header[26:8] == '0, $sformatf(
              "seq %0d record bits without RV %h", f.seq, header));
      end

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
      if (!vif.out_valid && out_q.size() != 0) begin
        longint ready;
        ready = next_ready(out_q[0]);
        if (ready >= 0 && ready <= cycle) idle_while_ready++;
        check(ready < 0 || ready > cycle, $sformatf(
              "seq %0d beat %0d available since %0d but output idle", out_q[0].seq,
              out_q[0].received.size(), ready));
      end

      if (vif.out_valid) begin
        frame_c f;
        outstanding--;
        beats_out++;
        if (first_out_cycle < 0) first_out_cycle = cycle;
        last_out_cycle = cycle;
        check(out_q.size() != 0, "output beat with no frame queued");
        if (out_q.size() != 0) begin
          f = out_q[0];
          if (f.received.size() == WORD_BEATS) begin
            header_popped   = 1'b1;
            f.expect_record = (record_waiting != 0);
          end
          payload_beat = (f.received.size() >= 2 * WORD_BEATS) &&
              (f.received.size() < 2 * WORD_BEATS + f.payload_beats());
          f.received.push_back(vif.out_data);
          if (f.received.size() == f.total_beats()) begin
            eof_out[f.bank]++;
            check_frame(f);
            void'(out_q.pop_front());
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
      for (int i = 0; i < RECORD_DEPTH + 4; i++) add_record();
      while (record_feed.size() != 0) step();
      repeat (4) step();
      check(drops == 4 && rec_ovf_seen == 4, $sformatf(
            "record overflow: %0d drops, %0d rec_ovf pulses", drops, rec_ovf_seen));

      // A record that meets the full queue as a header takes one is kept
      drops = 0;
      rec_ovf_seen = 0;
      for (int i = 0; i < 6; i++) add_frame(1, 1'b0);
      for (int i = 0; i < 400; i++) add_record();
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

      $display("%0d passed, %0d failed", passed, failed);
    endtask
  endclass

endpackage
