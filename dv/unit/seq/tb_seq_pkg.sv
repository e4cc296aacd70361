// ============================================================================
// tb_seq_pkg.sv : sequencer testbench classes
// ============================================================================

package tb_seq_pkg;

  import sw_pkg::*;
  import sw_build_pkg::*;

  localparam int unsigned BUS_W = SW_CFG.bus_width;
  localparam int unsigned FIELD_BEATS = 32 / BUS_W;
  localparam int unsigned PSN_MOD = 65536;

  // --------------------------------------------------------------------------
  // Random numbers
  // --------------------------------------------------------------------------

  // xorshift32, so every simulator draws the same stimulus from a seed
  class tb_rng;
    int unsigned state;

    function new(int unsigned seed);
      state = seed ^ 32'h9E37_79B9;
      if (state == 0) state = 1;
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int unsigned below(int unsigned n);
      return (n == 0) ? 0 : next() % n;
    endfunction

    function int range(int lo, int hi);
      return lo + int'(below(32'(hi - lo + 1)));
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Frame
  // --------------------------------------------------------------------------

  class tb_frame;
    bit [      7:0] seq;
    bit             first;
    bit             last;
    bit             bank;
    bit             prov;
    bit             adopt;
    bit [      7:0] miss;
    bit             miss_unknown;
    bit             crc_ok;
    int             count;
    int             plen;
    int             first_psn;
    int             gap_before;
    int             inner_gap;
    int             idle_at;
    int             idle_len;
    int             eof_idx;
    int             nbeats;
    bit [BUS_W-1:0] payload      [];
    int             phase        [];
    int             psn          [];
    bit             ends         [];
    bit             has_next     [];
    int             psn_last     [];

    // Tags from bit positions, independent of the design's running phase
    function void build(tb_rng rng);
      longint bits;
      nbeats   = (count * plen + BUS_W - 1) / BUS_W;
      payload  = new[nbeats];
      phase    = new[nbeats];
      psn      = new[nbeats];
      ends     = new[nbeats];
      has_next = new[nbeats];
      psn_last = new[nbeats];
      bits     = longint'(count) * plen;
      for (int i = 0; i < nbeats; i++) begin
        longint start;
        longint stop;
        longint pkt;
        bit [31:0] word;
        start = longint'(i) * BUS_W;
        stop  = start + BUS_W;
        pkt   = start / plen;
        word  = rng.next();
        for (int b = 0; b < BUS_W; b++) begin
          if (b % 32 == 0 && b != 0) word = rng.next();
          payload[i][b] = (start + b < bits) ? word[b%32] : 1'b0;
        end
        phase[i]    = int'(start % plen);
        psn[i]      = int'((first_psn + pkt) % PSN_MOD);
        ends[i]     = stop >= (pkt + 1) * plen;
        has_next[i] = ends[i] && (stop > (pkt + 1) * plen) && (pkt + 1 < count);
        psn_last[i] = int'((first_psn + pkt + (has_next[i] ? 1 : 0)) % PSN_MOD);
      end
    endfunction

    function int end_psn();
      return (first_psn + count) % PSN_MOD;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Reference pattern tracker
  // --------------------------------------------------------------------------

  typedef struct {
    bit invalidate;
    bit abandon;
    bit inpat;
  } start_result_t;

  typedef struct {
    bit      record;
    bit      commit;
    bit      invalidate;
    bit      capture;
    bit      suppress;
    sw_cap_e cap;
  } end_result_t;

  class tb_tracker;
    bit open;
    bit open_bank;
    bit clean;
    int total;
    bit inpat;
    int patlen[2];

    function tb_tracker copy();
      tb_tracker t;
      t           = new();
      t.open      = open;
      t.open_bank = open_bank;
      t.clean     = clean;
      t.total     = total;
      t.inpat     = inpat;
      t.patlen    = patlen;
      return t;
    endfunction

    function void reset();
      open  = 0;
      clean = 0;
      total = 0;
      inpat = 0;
    endfunction

    function start_result_t start(tb_frame f);
      start_result_t r;
      bit miss_any;
      miss_any     = (f.miss != 0) || f.miss_unknown;
      r.abandon    = open && (miss_any || f.first);
      r.invalidate = miss_any || r.abandon;
      r.inpat      = 0;
      if (f.first) begin
        open      = 1;
        open_bank = f.bank;
        clean     = 1;
        total     = f.count;
        r.inpat   = 1;
      end else if (open && !miss_any) begin
        total   = total + f.count;
        r.inpat = 1;
      end else begin
        open = 0;
      end
      if (r.inpat && total > patlen[f.bank]) clean = 0;
      inpat = r.inpat;
      return r;
    endfunction

    function end_result_t finish(tb_frame f, bit overrun);
      end_result_t r;
      r = '{record: 1, commit: 0, invalidate: 0, capture: 0, suppress: 0, cap: SW_CAP_NONE};
      if (!f.adopt && f.prov && !f.crc_ok) begin
        r.record     = 0;
        clean        = 0;
        r.invalidate = 1;
        return r;
      end
      if (f.adopt || !f.crc_ok || overrun) clean = 0;
      r.invalidate = f.adopt || overrun;
      r.commit     = !f.adopt && f.crc_ok && !overrun;
      if (f.last) begin
        r.capture = !f.adopt && inpat && clean && f.crc_ok && (total == patlen[f.bank]);
        open      = 0;
        if (r.capture) begin
          r.cap = SW_CAP_CAPTURED;
        end else begin
          r.cap        = SW_CAP_SUPPRESSED;
          r.suppress   = 1;
          r.invalidate = 1;
        end
      end
      return r;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Scenario settings and generator
  // --------------------------------------------------------------------------

  // One frame of a directed scenario, with an idle stretch inside its payload
  typedef struct {
    bit first;
    bit last;
    bit bank;
    int count;
    int gap_before;
    int idle_at;
    int idle_len;
  } tb_fixed_t;

  typedef struct {
    string     name;
    int        seed;
    int        frames;
    int        plen[2];
    int        patlen[2];
    int        max_gap;
    int        inner_gap_pct;
    int        crc_err_pct;
    int        miss_pct;
    int        prov_fail_pct;
    int        bad_total_pct;
    int        orphan_pct;
    int        max_frame_packets;
    int        min_frame_packets;
    int        cut_pct;
    int        idle_after_last;
    int        egress_mode;
    int        timeout_pct;
    int        fail_pct;
    bit        expect_no_overrun;
    bit        expect_overrun;
    bit        expect_pairs;
    bit        check_replay;
    bit        check_early_run;
    bit        expect_conflict;
    bit        first_cycle;
    int        abort_at;
    bit        allow_overrun;
    int        stall_from;
    int        stall_len;
    tb_fixed_t fixed[$];
  } tb_scenario_t;

  class tb_generator;
    tb_rng              rng;
    tb_scenario_t       sc;
    tb_frame            frames   [$];
    fstream_t           cycles   [$];
    int                 psn;
    bit           [7:0] seq;
    bit           [7:0] ref_seq;
    bit                 have_ref;
    bit                 cur_bank;
    bit                 hunting;

    function new(tb_scenario_t scenario);
      sc       = scenario;
      rng      = new(scenario.seed);
      psn      = 0;
      seq      = 8'(rng.below(256));
      ref_seq  = seq;
      have_ref = 0;
      cur_bank = 0;
      hunting  = 0;
    endfunction

    function tb_frame new_frame(bit first, bit last, bit bank, int count);
      tb_frame f;
      f              = new();
      f.first        = first;
      f.last         = last;
      f.bank         = bank;
      f.count        = count;
      f.plen         = sc.plen[bank];
      f.crc_ok       = 1;
      f.gap_before   = rng.range(0, sc.max_gap);
      f.inner_gap    = sc.inner_gap_pct;
      f.miss         = 0;
      f.miss_unknown = 0;
      f.idle_at      = -1;
      f.idle_len     = 0;
      return f;
    endfunction

    // Frame delineation outcome before the frame: locked, gap, false sync
    function void place(tb_frame f);
      int gap;
      if (have_ref && hunting) begin
        gap    = rng.range(0, 3);
        f.prov = 1;
        f.miss = 8'(gap);
        f.seq  = ref_seq + 8'(gap) + 8'd1;
      end else if (have_ref && rng.chance(sc.miss_pct)) begin
        gap            = rng.range(1, 20);
        f.prov         = 1;
        f.miss_unknown = rng.chance(20);
        f.miss         = f.miss_unknown ? 8'd0 : 8'(gap);
        f.seq          = ref_seq + 8'(gap) + 8'd1;
      end else if (!have_ref) begin
        f.prov         = 1;
        f.miss_unknown = 1;
        f.seq          = seq;
      end else begin
        f.seq = ref_seq + 8'd1;
      end
      if (!f.prov && rng.chance(sc.crc_err_pct)) f.crc_ok = 0;
      f.first_psn = psn;
      psn         = (psn + f.count) % PSN_MOD;
      f.build(rng);
      frames.push_back(f);
      if (f.crc_ok || !f.prov) begin
        ref_seq  = f.seq;
        have_ref = 1;
      end
      hunting = 0;
    endfunction

    // A false sync that fails its CRC, then either a relock or an adoption
    function void place_false_sync();
      tb_frame f;
      tb_frame a;
      f              = new_frame(0, rng.chance(30), cur_bank, rng.range(0, 6));
      f.prov         = 1;
      f.crc_ok       = 0;
      f.seq          = 8'(rng.below(256));
      f.miss         = 8'(rng.below(4));
      f.miss_unknown = 0;
      f.first_psn    = psn;
      psn            = (psn + f.count) % PSN_MOD;
      f.build(rng);
      frames.push_back(f);
      hunting = 1;
      if (rng.chance(60)) begin
        a              = new_frame(rng.chance(30), rng.chance(30), cur_bank, rng.range(0, 8));
        a.adopt        = 1;
        a.prov         = 0;
        a.miss         = 8'(rng.below(3));
        a.miss_unknown = 0;
        a.seq          = ref_seq + a.miss + 8'd1;
        a.first_psn    = psn;
        a.nbeats       = 0;
        frames.push_back(a);
        ref_seq = a.seq;
        hunting = 0;
      end
    endfunction

    function void make_frames();
      int done;
      done = 0;
      if (sc.fixed.size() != 0) begin
        foreach (sc.fixed[i]) begin
          tb_frame f;
          f = new_frame(sc.fixed[i].first, sc.fixed[i].last, sc.fixed[i].bank, sc.fixed[i].count);
          f.gap_before = sc.fixed[i].gap_before;
          f.idle_at = sc.fixed[i].idle_at;
          f.idle_len = sc.fixed[i].idle_len;
          place(f);
        end
        return;
      end
      while (done < sc.frames) begin
        int left;
        int nf;
        bit bank;
        bit cut;
        if (rng.chance(sc.orphan_pct)) begin
          place(new_frame(0, rng.chance(20), cur_bank, rng.range(0, sc.max_frame_packets)));
          done++;
          continue;
        end
        if (rng.chance(sc.prov_fail_pct)) begin
          place_false_sync();
          done++;
          continue;
        end
        bank     = rng.chance(50);
        cur_bank = bank;
        left     = sc.patlen[bank];
        if (rng.chance(sc.bad_total_pct)) left = left + rng.range(-2, 2);
        if (left < 0) left = 0;
        nf = rng.range(1, 3);
        // A cut pattern loses its LAST frame, so the next FIRST abandons it
        if (nf > 1 && rng.chance(sc.cut_pct)) begin
          nf  = nf - 1;
          cut = 1;
        end else begin
          cut = 0;
        end
        for (int i = 0; i < nf; i++) begin
          int n;
          n = (i == nf - 1) ? left : rng.range(0, left);
          if (i != nf - 1 && n < sc.min_frame_packets)
            n = (left < sc.min_frame_packets) ? left : sc.min_frame_packets;
          if (n > 4095) n = 4095;
          place(new_frame(i == 0, (i == nf - 1) && !cut, bank, n));
          left = left - n;
          done++;
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // Cycle schedule
    // ------------------------------------------------------------------------

    function void idle(int n);
      fstream_t c;
      c = '0;
      repeat (n) cycles.push_back(c);
    endfunction

    function void beat(sw_kind_e kind, bit sof, bit eof, bit [BUS_W-1:0] data, tb_frame f);
      fstream_t c;
      c      = '0;
      c.beat = 1;
      c.kind = kind;
      c.sof  = sof;
      c.eof  = eof;
      c.data = data;
      if (sof) begin
        c.desc_valid        = 1;
        c.desc.seq          = f.seq;
        c.desc.first        = f.first;
        c.desc.last         = f.last;
        c.desc.bank         = f.bank;
        c.desc.count        = 12'(f.count);
        c.desc.prov         = f.prov;
        c.desc.miss         = f.miss;
        c.desc.miss_unknown = f.miss_unknown;
      end
      cycles.push_back(c);
      if (f.inner_gap != 0 && rng.chance(f.inner_gap)) idle(rng.range(1, 3));
    endfunction

    function void make_cycles();
      int last_vrd;
      last_vrd = -1;
      if (!sc.first_cycle) idle(3);
      foreach (frames[i]) begin
        tb_frame f;
        f = frames[i];
        if (f.adopt) begin
          fstream_t c;
          idle(6);
          c                   = '0;
          c.desc_valid        = 1;
          c.desc.seq          = f.seq;
          c.desc.first        = f.first;
          c.desc.last         = f.last;
          c.desc.bank         = f.bank;
          c.desc.count        = 12'(f.count);
          c.desc.adopt        = 1;
          c.desc.miss         = f.miss;
          c.desc.miss_unknown = f.miss_unknown;
          c.vrd_valid         = 1;
          c.vrd_crc_ok        = 1;
          cycles.push_back(c);
          last_vrd = cycles.size() - 1;
          idle(1);
          continue;
        end
        idle(f.gap_before);
        for (int b = 0; b < FIELD_BEATS; b++)
        beat(SW_KIND_SYNC, b == 0, 0, BUS_W'(SW_SYNC_WORD >> (b * BUS_W)), f);
        for (int b = 0; b < FIELD_BEATS; b++) beat(SW_KIND_HEADER, 0, 0, BUS_W'(rng.next()), f);
        for (int b = 0; b < f.nbeats; b++) begin
          if (b == f.idle_at) idle(f.idle_len);
          beat(SW_KIND_PAYLOAD, 0, 0, f.payload[b], f);
        end
        for (int b = 0; b < FIELD_BEATS; b++) begin
          fstream_t c;
          c      = '0;
          c.beat = 1;
          c.kind = SW_KIND_CRC;
          c.eof  = (b == FIELD_BEATS - 1);
          c.data = BUS_W'(rng.next());
          cycles.push_back(c);
        end
        begin
          int eof_idx;
          int vrd_idx;
          eof_idx   = cycles.size() - 1;
          f.eof_idx = eof_idx;
          vrd_idx   = eof_idx + rng.range(1, 4);
          if (vrd_idx <= last_vrd) vrd_idx = last_vrd + 1;
          while (cycles.size() <= vrd_idx) idle(1);
          cycles[vrd_idx].vrd_valid  = 1;
          cycles[vrd_idx].vrd_crc_ok = f.crc_ok;
          last_vrd                   = vrd_idx;
          if (f.last) idle(sc.idle_after_last);
        end
      end
      idle(8);
    endfunction
  endclass

endpackage
