// ============================================================================
// tb_framer_pkg.sv : framer unit testbench classes and reference model
// ============================================================================

package tb_framer_pkg;

  import sw_pkg::*;

  localparam int BUS_W = sw_build_pkg::W;
  localparam int WORD_BEATS = 32 / BUS_W;
  localparam int WINDOW_BEATS = 2 * WORD_BEATS;

  typedef logic [BUS_W-1:0] beat_t;
  typedef sw_build_pkg::fdesc_t fdesc_t;
  typedef sw_build_pkg::fstream_t fstream_t;
  typedef sw_build_pkg::bank_t bank_t;

  // --------------------------------------------------------------------------
  // Random numbers
  // --------------------------------------------------------------------------

  // xorshift32, so that a seed gives the same stream in every simulator
  class rng;
    bit [31:0] state;

    function new(int unsigned seed);
      state = (seed == 0) ? 32'h1234_5678 : seed;
      repeat (4) void'(next());
    endfunction

    function bit [31:0] next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int range(int lo, int hi);
      return lo + int'(next() % (hi - lo + 1));
    endfunction

    function bit chance(int percent);
      return (next() % 100) < percent;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Reference checksums
  // --------------------------------------------------------------------------

  // Table driven, byte at a time, unlike the bit serial helpers in the RTL
  class ref_crc;
    static bit [31:0] crc_table [256];
    static bit [ 7:0] hcrc_table[256];
    static bit        ready            = 0;

    static function void build();
      for (int i = 0; i < 256; i++) begin
        bit [31:0] c;
        bit [ 7:0] h;
        c = i;
        for (int k = 0; k < 8; k++) c = c[0] ? ((c >> 1) ^ 32'h82F6_3B78) : (c >> 1);
        crc_table[i] = c;
        h = i;
        for (int k = 0; k < 8; k++) h = h[7] ? ((h << 1) ^ 8'h07) : (h << 1);
        hcrc_table[i] = h;
      end
      ready = 1;
    endfunction

    static function bit [31:0] crc32c(byte unsigned data[$]);
      bit [31:0] c;
      if (!ready) build();
      c = 32'hFFFF_FFFF;
      foreach (data[i]) c = (c >> 8) ^ crc_table[(c^data[i])&8'hFF];
      return ~c;
    endfunction

    // Header bits go in from bit 8 upwards, so each byte enters bit reversed
    static function bit [7:0] hcrc(bit [31:0] header);
      bit [7:0] h;
      bit [7:0] reversed;
      if (!ready) build();
      h = 8'hFF;
      for (int k = 1; k < 4; k++) begin
        for (int i = 0; i < 8; i++) reversed[7-i] = header[8*k+i];
        h = hcrc_table[h^reversed];
      end
      return h;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Bank and register setting of one test
  // --------------------------------------------------------------------------

  class fr_config;
    bit          valid      [2];
    int          plen       [2];
    int          limit      [2];
    int          seq_window;
    int unsigned hunt_limit;

    function new();
      valid      = '{1, 1};
      plen       = (BUS_W == 32) ? '{49, 32} : '{13, 8};
      limit      = '{40, 30};
      seq_window = 8;
      hunt_limit = 65536;
    endfunction

    function int payload_beats(int bank, int count);
      return (count * plen[bank] + BUS_W - 1) / BUS_W;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Frames
  // --------------------------------------------------------------------------

  function automatic bit [31:0] make_header(bit [7:0] seq, bit first, bit last, bit bank,
                                            int count);
    bit [31:0] h;
    h = {1'b0, bank, last, first, seq, 12'(count), 8'h00};
    h[7:0] = ref_crc::hcrc(h);
    return h;
  endfunction

  function automatic void word_beats(bit [31:0] word, ref beat_t q[$]);
    for (int k = 0; k < WORD_BEATS; k++) q.push_back(word[k*BUS_W+:BUS_W]);
  endfunction

  class frame;
    bit    [ 7:0] seq;
    bit           first;
    bit           last;
    bit           bank;
    int           count;
    bit    [31:0] header;
    bit    [31:0] crc;
    beat_t        payload   [$];
    beat_t        beats     [$];
    int           start;
    bit           corrupted;

    function void build(fr_config cfg, rng r, bit [7:0] seq_in, bit first_in, bit last_in,
                        bit bank_in, int count_in);
      seq   = seq_in;
      first = first_in;
      last  = last_in;
      bank  = bank_in;
      count = count_in;
      payload.delete();
      for (int k = 0; k < cfg.payload_beats(bank, count); k++) payload.push_back(beat_t'(r.next()));
      finish();
    endfunction

    // Puts a sync word and a header of a frame that does not exist into the payload
    function void plant(int offset, bit [31:0] fake_header);
      beat_t fake[$];
      word_beats(SW_SYNC_WORD, fake);
      word_beats(fake_header, fake);
      foreach (fake[k]) payload[offset+k] = fake[k];
      finish();
    endfunction

    function void finish();
      byte unsigned bytes[$];
      beat_t        words[$];
      header = make_header(seq, first, last, bank, count);
      words.delete();
      word_beats(header, words);
      foreach (payload[k]) words.push_back(payload[k]);
      foreach (words[k]) for (int b = 0; b < BUS_W / 8; b++) bytes.push_back(words[k][8*b+:8]);
      crc = ref_crc::crc32c(bytes);
      beats.delete();
      word_beats(SW_SYNC_WORD, beats);
      word_beats(header, beats);
      foreach (payload[k]) beats.push_back(payload[k]);
      word_beats(crc, beats);
    endfunction

    function int length();
      return beats.size();
    endfunction

    // Sets the last four payload bytes so that the CRC field is zero, so a
    // frame cut before its CRC field would pass on fill beats alone
    function void zero_crc();
      bit [31:0] column[32];
      bit [31:0] base;
      bit [31:0] rows  [32];
      bit        rhs   [32];
      bit [31:0] x;
      tail(32'd0);
      base = crc;
      for (int i = 0; i < 32; i++) begin
        tail(32'd1 << i);
        column[i] = crc ^ base;
      end
      // Rows are CRC bits, columns the tail bits, solved over GF(2)
      for (int r = 0; r < 32; r++) begin
        for (int i = 0; i < 32; i++) rows[r][i] = column[i][r];
        rhs[r] = base[r];
      end
      for (int c = 0; c < 32; c++) begin
        int pivot;
        pivot = -1;
        for (int r = c; r < 32; r++) if (rows[r][c]) begin
          pivot = r;
          break;
        end
        if (pivot < 0) $fatal(1, "CRC tail has no solution");
        {rows[c], rows[pivot]} = {rows[pivot], rows[c]};
        {rhs[c], rhs[pivot]}   = {rhs[pivot], rhs[c]};
        for (int r = 0; r < 32; r++) begin
          if (r != c && rows[r][c]) begin
            rows[r] ^= rows[c];
            rhs[r] ^= rhs[c];
          end
        end
      end
      for (int i = 0; i < 32; i++) x[i] = rhs[i];
      tail(x);
      if (crc != 32'd0) $fatal(1, "CRC tail solved to %h", crc);
    endfunction

    function void tail(bit [31:0] value);
      int bytes;
      bytes = payload.size() * BUS_W / 8;
      if (bytes < 4) $fatal(1, "payload too short for a CRC tail");
      for (int k = 0; k < 4; k++) begin
        int at;
        at = bytes - 4 + k;
        payload[at/(BUS_W/8)][8*(at%(BUS_W/8))+:8] = value[8*k+:8];
      end
      finish();
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Input stream
  // --------------------------------------------------------------------------

  typedef struct {
    bit    valid;
    beat_t data;
    bit    cut;
    int    window;
  } item_t;

  class stream;
    item_t items    [$];
    int    beat_item[$];
    int    cut_item  = -1;

    function void beat(beat_t b);
      items.push_back('{1'b1, b, 1'b0, -1});
      beat_item.push_back(items.size() - 1);
    endfunction

    function void idle(int n);
      repeat (n) items.push_back('{1'b0, '0, 1'b0, -1});
    endfunction

    // The pins are given up: a pins_cut pulse without a beat
    function void cut();
      cut_item = items.size();
      items.push_back('{1'b0, '0, 1'b1, -1});
    endfunction

    // SEQ_WINDOW is written in the cycle of the last item
    function void write_window(int value);
      items[$].window = value;
    endfunction

    // The first n beats of a frame
    function void add_partial(frame f, int n);
      f.start = beat_item.size();
      for (int k = 0; k < n; k++) beat(f.beats[k]);
    endfunction

    function void add_frame(frame f, rng r, int idle_percent = 0, int max_idle = 3);
      f.start = beat_item.size();
      foreach (f.beats[k]) begin
        if (idle_percent > 0 && r.chance(idle_percent)) idle(r.range(1, max_idle));
        beat(f.beats[k]);
      end
    endfunction

    function void garbage(rng r, int n);
      repeat (n) beat(beat_t'(r.next()));
    endfunction

    function int beats();
      return beat_item.size();
    endfunction

    function beat_t get(int index);
      return items[beat_item[index]].data;
    endfunction

    function void put(int index, beat_t b);
      items[beat_item[index]].data = b;
    endfunction

    function void flip(int index, int bit_index);
      beat_t b;
      b = get(index);
      b[bit_index] = !b[bit_index];
      put(index, b);
    endfunction

    // Every beat of the burst changes
    function void burst(rng r, int index, int n);
      for (int k = index; k < index + n && k < beats(); k++) begin
        beat_t b;
        b = beat_t'(r.next());
        if (b == get(k)) b = ~b;
        put(k, b);
      end
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Expected output
  // --------------------------------------------------------------------------

  typedef enum int {
    EV_BEAT,
    EV_VERDICT,
    EV_ADOPT,
    EV_CUT
  } ev_kind_e;

  typedef struct {
    ev_kind_e kind;
    beat_t    data;
    sw_kind_e beat_kind;
    bit       sof;
    bit       eof;
    fdesc_t   desc;
    bit       crc_ok;
    bit       cut;
  } fevent_t;

  typedef struct {
    bit [7:0] seq;
    bit       crc_ok;
    bit       adopt;
    bit [7:0] miss;
    bit       miss_unknown;
    bit       cut;
    bit       unmatched;
  } frecord_t;

  function automatic string event_text(fevent_t e);
    case (e.kind)
      EV_BEAT:
      return $sformatf(
          "beat %s data=%h sof=%0b eof=%0b%s",
          e.beat_kind.name(),
          e.data,
          e.sof,
          e.eof,
          e.sof ? $sformatf(
              " desc=%p", e.desc
          ) : ""
      );
      EV_VERDICT: return $sformatf("verdict crc_ok=%0b cut=%0b", e.crc_ok, e.cut);
      EV_CUT: return $sformatf("cut record seq=%0d", e.desc.seq);
      default: return $sformatf("adopted desc=%p", e.desc);
    endcase
  endfunction

  function automatic string record_text(frecord_t r);
    return $sformatf(
        "{seq %0d crc_ok %0b adopt %0b miss %0d unknown %0b cut %0b unmatched %0b}",
        r.seq,
        r.crc_ok,
        r.adopt,
        r.miss,
        r.miss_unknown,
        r.cut,
        r.unmatched
    );
  endfunction

  // Records as the sequencer derives them from the stream, and the egress
  // record queue that they meet. Each status header takes one waiting record,
  // and each unmatched record is carried by a record frame of its own.
  class record_maker;
    frecord_t records[$];
    fdesc_t open_desc;
    int waiting;
    int waiting_max;

    function void push(frecord_t r);
      records.push_back(r);
      if (!r.unmatched) begin
        waiting++;
        if (waiting > waiting_max) waiting_max = waiting;
      end
    endfunction

    function void take(fevent_t e);
      frecord_t r;
      case (e.kind)
        EV_BEAT: if (e.sof) begin
          open_desc = e.desc;
          if (waiting > 0) waiting--;
        end
        EV_VERDICT: begin
          // A cut provisional frame is a false sync with a record of its own,
          // whose missing count is zero
          if (open_desc.prov && !e.crc_ok && e.cut) begin
            r = '{open_desc.seq, 1'b0, 1'b0, 8'd0, 1'b0, 1'b1, 1'b0};
            push(r);
          end else if (!open_desc.prov || e.crc_ok) begin
            r = '{open_desc.seq, e.crc_ok, 1'b0, open_desc.miss, open_desc.miss_unknown, e.cut, 1'b0};
            push(r);
          end
        end
        EV_CUT: begin
          r = '{e.desc.seq, 1'b1, 1'b0, 8'd0, 1'b0, 1'b1, e.desc.unmatched};
          push(r);
        end
        default: begin
          r = '{e.desc.seq, 1'b1, 1'b1, e.desc.miss, e.desc.miss_unknown, 1'b0, e.desc.unmatched};
          push(r);
        end
      endcase
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Owed cycles
  // --------------------------------------------------------------------------

  // The count of owed cycles that gates an adoption at a provisional verdict,
  // kept input cycle by input cycle from the fate of every beat as the
  // reference model decides it. It follows the rule of the specification and
  // knows nothing of the delay line.
  class owed_model;
    bit keep      [];
    bit header_end[];
    int added     [];
    int beat_at   [];
    int cycle;
    int owed;

    function new(int beats, int cycles, int cyc[$]);
      keep       = new[beats];
      header_end = new[beats];
      added      = new[beats];
      beat_at    = new[cycles];
      foreach (beat_at[c]) beat_at[c] = -1;
      foreach (cyc[i]) beat_at[cyc[i]] = i;
    endfunction

    function void step();
      int i;
      i = (cycle < beat_at.size()) ? beat_at[cycle] : -1;
      if (i < 0) begin
        if (owed > 1 - WINDOW_BEATS) owed--;
      end else begin
        if (!keep[i] && owed > 0) owed--;
        if (header_end[i] && owed < 0) owed = 0;
        owed += added[i];
      end
      cycle++;
    endfunction

    // Count at the input cycle of a provisional frame's last beat, before
    // that verdict adds to it
    function bit settled(int at);
      while (cycle < at) step();
      return owed <= 0;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------

  // Works frame by frame on the whole beat sequence of a test, in the terms
  // of the delineation rules, rather than cycle by cycle.
  class framer_model;
    typedef enum int {
      M_HUNT,
      M_LOCKED,
      M_ADOPT
    } mode_e;

    fr_config       cfg;
    beat_t          b              [$];
    int             cyc            [$];
    int             n;
    int             window         [];

    fevent_t        events         [$];
    bit             accepts        [$];
    int             lock_losses;
    int             header_rejects;
    mode_e          mode;
    int             relock_beat    [$];

    owed_model      owed_cycles;

    bit             ref_valid;
    bit       [7:0] ref_seq;
    bit       [7:0] next_seq;
    bit             pattern_open;
    bit             pattern_bank;
    bit             hunting;
    longint         hunt_start;

    // The status header of a failed provisional frame stands for the first
    // ADOPT record made before the next delivered frame is accepted. Every
    // other ADOPT record, and every CUT record without a frame, is unmatched.
    bit             header_free;

    // Pin cut. The first pass runs on the pin beats alone and tells what the
    // framer holds at the pulse, which gives the fill beats of the second.
    typedef enum int {
      STOP_SEARCH,
      STOP_FRAME,
      STOP_ADOPT
    } stop_e;

    int             items_total;
    int             cut_cycle;
    int             n_cut;
    int             fill_n;
    bit             cut_rules;
    bit             last_cut;
    bit             cut_pending;
    bit       [7:0] cut_seq;
    int             last_clear;
    stop_e          stop;
    int             stop_end;
    bit       [7:0] stop_seq;
    beat_t          b_all          [$];
    int             cyc_all        [$];

    function new(fr_config c, stream s);
      cfg = c;
      foreach (s.beat_item[i]) begin
        b.push_back(s.items[s.beat_item[i]].data);
        cyc.push_back(s.beat_item[i]);
      end
      n           = b.size();
      items_total = s.items.size();
      cut_cycle   = s.cut_item;
      n_cut       = 0;
      foreach (cyc[i]) if (cut_cycle >= 0 && cyc[i] < cut_cycle) n_cut = i + 1;
      fill_n      = 0;
      cut_rules   = 0;
      owed_cycles = new(n, items_total, cyc);
      window      = new[items_total];
      foreach (s.items[c]) begin
        if (s.items[c].window >= 0) window[c] = s.items[c].window;
        else window[c] = (c == 0) ? cfg.seq_window : window[c-1];
      end
    endfunction

    // SEQ_WINDOW in the input cycle of beat i. Tests write it away from any
    // header check, so the pipeline to the check does not matter.
    function int window_at(int i);
      return window[(cyc[i] < window.size()) ? cyc[i] : window.size() - 1];
    endfunction

    function bit is_fill(int i);
      return cut_rules && i >= n_cut && i < n_cut + fill_n;
    endfunction

    // The frame at j of length len lacked beats at the pulse
    function bit cut_inside(int j, int len);
      return cut_rules && j < n_cut && j + len - 1 >= n_cut;
    endfunction

    // Fill beats that break a sync word or header in progress at the pulse:
    // one ends a partial sync word, and a whole sync word needs the rest of
    // its header, whose check then fails
    function int sync_need();
      int since;
      int need;
      since = n_cut - 1 - last_clear;
      need  = 0;
      for (int k = 1; k < WORD_BEATS; k++) begin
        bit match;
        match = since >= k;
        for (int t = 0; t < k && match; t++)
          if (b[n_cut-k+t] != SW_SYNC_WORD[t*BUS_W+:BUS_W]) match = 0;
        if (match && need < 1) need = 1;
      end
      for (int m = 0; m < WORD_BEATS; m++) begin
        if (since >= WORD_BEATS + m && n_cut - m - WORD_BEATS >= 0 &&
            word_at(n_cut - m - WORD_BEATS) == SW_SYNC_WORD && need < WORD_BEATS - m)
          need = WORD_BEATS - m;
      end
      return need;
    endfunction

    function void emit_cut(bit [7:0] seq);
      fevent_t ev;
      fdesc_t  d;
      d           = '0;
      d.seq       = seq;
      d.cut       = 1;
      d.unmatched = 1;
      ev = '{
          kind: EV_CUT,
          data: '0,
          beat_kind: SW_KIND_SYNC,
          sof: 0,
          eof: 0,
          desc: d,
          crc_ok: 1,
          cut: 1
      };
      events.push_back(ev);
    endfunction

    // The CUT record without a frame leaves ahead of any frame after the cut
    function void flush_cut(int start);
      if (cut_pending && start >= n_cut) begin
        emit_cut(cut_seq);
        cut_pending = 0;
      end
    endfunction

    function void stop_at(stop_e kind, int last, bit [7:0] seq);
      stop     = kind;
      stop_end = last;
      stop_seq = seq;
      flush_cut(n);
    endfunction

    function bit settled(int e);
      return owed_cycles.settled(cyc[e]);
    endfunction

    function bit [31:0] word_at(int i);
      bit [31:0] w;
      for (int k = 0; k < WORD_BEATS; k++) w[k*BUS_W+:BUS_W] = b[i+k];
      return w;
    endfunction

    function sw_header_t header_at(int j);
      return word_at(j + WORD_BEATS);
    endfunction

    // Sync, HCRC, RSVD, bank and COUNT, the parts common to both lock states.
    // A header that holds a fill beat of the cut fails.
    function bit basic_ok(int j);
      sw_header_t h;
      if (j + WINDOW_BEATS > n) return 0;
      for (int i = j; i < j + WINDOW_BEATS; i++) if (is_fill(i)) return 0;
      if (word_at(j) != SW_SYNC_WORD) return 0;
      h = header_at(j);
      if (ref_crc::hcrc(h) != h.hcrc || h.reserved) return 0;
      if (!cfg.valid[h.bank] || h.count > cfg.limit[h.bank]) return 0;
      return 1;
    endfunction

    function int frame_length(int j);
      sw_header_t h;
      h = header_at(j);
      return 3 * WORD_BEATS + cfg.payload_beats(h.bank, h.count);
    endfunction

    function bit frame_crc_ok(int j, int len);
      byte unsigned bytes[$];
      for (int i = j + WORD_BEATS; i < j + len - WORD_BEATS; i++)
      for (int k = 0; k < BUS_W / 8; k++) bytes.push_back(b[i][8*k+:8]);
      return ref_crc::crc32c(bytes) == word_at(j + len - WORD_BEATS);
    endfunction

    // More than HUNT_LIMIT cycles have passed since lock was lost
    function bit expired(int h);
      return hunting && (longint'(cyc[h]) - hunt_start > longint'(cfg.hunt_limit) + 1);
    endfunction

    function bit pattern_conflict(sw_header_t h);
      return pattern_open && !h.first && (h.bank != pattern_bank);
    endfunction

    function bit hunt_ok(int j, output fdesc_t d);
      sw_header_t       h;
      bit               known;
      bit         [7:0] diff;
      d = '0;
      if (!basic_ok(j)) return 0;
      h     = header_at(j);
      known = ref_valid && !expired(j + WINDOW_BEATS - 1);
      diff  = h.seq - ref_seq;
      if (known && (diff == 0 || diff > window_at(j + WINDOW_BEATS - 1))) return 0;
      if (known && diff == 1 && pattern_conflict(h)) return 0;
      d.seq          = h.seq;
      d.first        = h.first;
      d.last         = h.last;
      d.bank         = h.bank;
      d.count        = h.count;
      d.prov         = 1;
      d.miss         = known ? diff - 8'd1 : 8'd0;
      d.miss_unknown = !known;
      return 1;
    endfunction

    // HUNT window after the reference frame, or the waiver
    function bit in_window(int j);
      bit [7:0] diff;
      diff = header_at(j).seq - ref_seq;
      if (!ref_valid || expired(j + WINDOW_BEATS - 1)) return 1;
      return diff != 0 && diff <= window_at(j + WINDOW_BEATS - 1);
    endfunction

    function bit lock_ok(int j, bit [7:0] expect_seq, output fdesc_t d);
      sw_header_t h;
      d = '0;
      if (!basic_ok(j)) return 0;
      h = header_at(j);
      if (h.seq != expect_seq || pattern_conflict(h)) return 0;
      d.seq   = h.seq;
      d.first = h.first;
      d.last  = h.last;
      d.bank  = h.bank;
      d.count = h.count;
      return 1;
    endfunction

    function void pattern_take(fdesc_t d);
      if (d.miss_unknown || d.miss != 0) pattern_open = 0;
      if (d.first) begin
        pattern_open = 1;
        pattern_bank = d.bank;
      end
      if (d.last) pattern_open = 0;
    endfunction

    // Record of an adopted frame that passed. Its missing count runs from the
    // reference frame, whatever rule found it, and is unknown when the waiver
    // held at the adoption.
    function void adopt_record(fdesc_t d, bit waived);
      fevent_t ev;
      d.prov         = 0;
      d.adopt        = 1;
      d.miss         = (ref_valid && !waived) ? d.seq - ref_seq - 8'd1 : 8'd0;
      d.miss_unknown = !ref_valid || waived;
      d.unmatched    = !header_free;
      header_free    = 0;
      ev = '{
          kind: EV_ADOPT,
          data: '0,
          beat_kind: SW_KIND_SYNC,
          sof: 0,
          eof: 0,
          desc: d,
          crc_ok: 1,
          cut: 0
      };
      events.push_back(ev);
      pattern_take(d);
      ref_valid = 1;
      ref_seq   = d.seq;
      next_seq  = d.seq + 1;
    endfunction

    function void emit_beat(int i, int pos, int len, fdesc_t d);
      fevent_t e;
      e = '{
          kind: EV_BEAT,
          data: b[i],
          beat_kind: SW_KIND_PAYLOAD,
          sof: 0,
          eof: 0,
          desc: '0,
          crc_ok: 0,
          cut: 0
      };
      owed_cycles.keep[i]       = 1;
      owed_cycles.header_end[i] = (pos == WINDOW_BEATS - 1);
      if (pos < WORD_BEATS) e.beat_kind = SW_KIND_SYNC;
      else if (pos < WINDOW_BEATS) e.beat_kind = SW_KIND_HEADER;
      else if (pos >= len - WORD_BEATS) e.beat_kind = SW_KIND_CRC;
      e.sof = (pos == 0);
      e.eof = (pos == len - 1);
      if (e.sof) e.desc = d;
      events.push_back(e);
    endfunction

    // Beats of a delivered frame, then its verdict. Returns 0 when the test
    // ends inside the frame.
    function bit deliver(int j, fdesc_t d, output bit crc_ok);
      fevent_t e;
      int      len;
      len = frame_length(j);
      for (int k = 0; k < len; k++) begin
        if (j + k >= n) return 0;
        emit_beat(j + k, k, len, d);
      end
      // A frame that the pins left unfinished is cut and fails
      last_cut = cut_inside(j, len);
      crc_ok   = frame_crc_ok(j, len) && !last_cut;
      e = '{
          kind: EV_VERDICT,
          data: '0,
          beat_kind: SW_KIND_SYNC,
          sof: 0,
          eof: 0,
          desc: '0,
          crc_ok: crc_ok,
          cut: last_cut
      };

      events.push_back(e);
      return 1;
    endfunction

    function void run();
      if (cut_cycle < 0) begin
        run_pass();
        return;
      end
      b_all       = b;
      cyc_all     = cyc;
      b           = b_all[0:n_cut-1];
      cyc         = cyc_all[0:n_cut-1];
      n           = n_cut;
      owed_cycles = new(n, items_total, cyc);
      run_pass();

      cut_pending = 0;
      cut_seq     = 0;
      case (stop)
        STOP_FRAME: fill_n = stop_end - n_cut + 1;
        STOP_ADOPT: begin
          fill_n = stop_end - n_cut + 1;
        end
        default: begin
          fill_n      = sync_need();
          cut_pending = (fill_n != 0);
        end
      endcase

      // Second pass with the fill beats, one per cycle after the pulse
      b.delete();
      cyc.delete();
      for (int i = 0; i < n_cut; i++) begin
        b.push_back(b_all[i]);
        cyc.push_back(cyc_all[i]);
      end
      for (int k = 0; k < fill_n; k++) begin
        b.push_back('0);
        cyc.push_back(cut_cycle + 1 + k);
      end
      for (int i = n_cut; i < b_all.size(); i++) begin
        if (cyc_all[i] <= cut_cycle + fill_n) $fatal(1, "beat %0d overlaps the fill beats", i);
        b.push_back(b_all[i]);
        cyc.push_back(cyc_all[i]);
      end
      n = b.size();
      events.delete();
      accepts.delete();
      relock_beat.delete();
      owed_cycles = new(n, items_total, cyc);
      cut_rules   = 1;
      run_pass();
    endfunction

    function void run_pass();
      int           hunt_from;
      int           fence;
      int           boundary;
      int           adopt_at;
      fdesc_t       adopt_desc;
      bit           adopt_waived;

      mode           = M_HUNT;
      hunt_from      = 0;
      fence          = -1;
      boundary       = 0;
      next_seq       = 0;
      adopt_at       = -1;
      adopt_desc     = '0;
      adopt_waived   = 0;
      ref_valid      = 0;
      ref_seq        = 0;
      pattern_open   = 0;
      pattern_bank   = 0;
      hunting        = 1;
      hunt_start     = 0;
      lock_losses    = 0;
      header_rejects = 0;
      last_clear     = -1;
      last_cut       = 0;
      header_free    = 0;
      stop           = STOP_SEARCH;

      forever begin
        case (mode)
          M_HUNT: begin
            int     found;
            fdesc_t d;
            int     len;
            int     e;
            bit     crc_ok;
            int     shadow_from;
            int     shadow_hit;
            fdesc_t shadow_desc;
            int     held;
            fdesc_t held_desc;

            found = -1;
            for (int c = hunt_from; c + WINDOW_BEATS <= n; c++) begin
              if (hunt_ok(c, d)) begin
                found = c;
                break;
              end
            end
            if (found < 0) begin
              stop_at(STOP_SEARCH, n, 0);
              return;
            end
            flush_cut(found);
            accepts.push_back(d.bank);

            // Overlaps the beats of a failed provisional frame
            if (found <= fence) begin
              adopt_at     = found;
              adopt_desc   = d;
              adopt_waived = expired(found + WINDOW_BEATS - 1);
              mode         = M_ADOPT;
              continue;
            end

            pattern_take(d);
            header_free = 0;
            len = frame_length(found);
            e = found + len - 1;

            // Second tracker while the provisional frame runs. A frame that
            // it passes is held, and it then expects the next sync word right
            // after that frame. Its events at the verdict beat come first.
            shadow_from = found + 1;
            shadow_hit  = -1;
            held        = -1;
            forever begin
              int k;
              int bound;
              k = -1;
              if (held >= 0) begin
                bound = held + frame_length(held);
                if (bound + WINDOW_BEATS - 1 > e) break;
                if (lock_ok(bound, held_desc.seq + 8'd1, shadow_desc) && in_window(bound)) begin
                  k = bound;
                end else begin
                  held        = -1;
                  shadow_from = bound;
                end
              end
              if (k < 0) begin
                for (
                    int c = shadow_from; c + WINDOW_BEATS - 1 <= e && c + WINDOW_BEATS <= n; c++
                ) begin
                  if (hunt_ok(c, shadow_desc)) begin
                    k = c;
                    break;
                  end
                end
              end
              if (k < 0) break;
              if (k + frame_length(k) - 1 > e) begin
                shadow_hit = k;
                held       = -1;
                break;
              end
              if (frame_crc_ok(k, frame_length(k))) begin
                held      = k;
                held_desc = shadow_desc;
              end else begin
                held = -1;
              end
              shadow_from = k + frame_length(k);
            end

            if (!deliver(found, d, crc_ok)) begin
              stop_at(STOP_FRAME, e, d.seq);
              return;
            end
            header_free = !crc_ok && !last_cut;
            // A cut provisional frame fails as a false sync. The second
            // tracker is dropped at the cut and the framer hunts on from the
            // beat after the cut frame, with the reference frame unchanged.
            if (last_cut) begin
              hunt_from = e + 1;
              fence     = e;
            end else if (crc_ok) begin
              last_clear = e;
              ref_valid = 1;
              ref_seq   = d.seq;
              next_seq  = d.seq + 1;
              boundary  = e + 1;
              hunting   = 0;
              mode      = M_LOCKED;
              relock_beat.push_back(e);
            end else if ((shadow_hit >= 0 || held >= 0) && !settled(e)) begin
              // Hunts on as if nothing were held
              if (shadow_hit >= 0) begin
                hunt_from = shadow_hit + frame_length(shadow_hit);
              end else begin
                hunt_from = shadow_from;
              end
              fence = e;
            end else if (shadow_hit >= 0) begin
              // One cycle owed when the frame ends on the next beat
              owed_cycles.added[e] = (shadow_hit + frame_length(shadow_hit) - 1 == e + 1);
              accepts.push_back(shadow_desc.bank);
              adopt_at     = shadow_hit;
              adopt_desc   = shadow_desc;
              adopt_waived = expired(e);
              mode         = M_ADOPT;
            end else if (held >= 0) begin
              // Adopted at the verdict, locked at the boundary after it. Its
              // record rides on the verdict's beat and owes two cycles.
              owed_cycles.added[e] = 2;
              adopt_record(held_desc, expired(e));
              boundary = held + frame_length(held);
              fence    = e;
              hunting  = 0;
              mode     = M_LOCKED;
              relock_beat.push_back(e);
            end else begin
              hunt_from = shadow_from;
              fence     = e;
            end
          end

          M_LOCKED: begin
            fdesc_t d;
            bit     crc_ok;
            int     h;
            h = boundary + WINDOW_BEATS - 1;
            if (h >= n) begin
              stop_at(STOP_SEARCH, n, 0);
              return;
            end
            if (lock_ok(boundary, next_seq, d)) begin
              flush_cut(boundary);
              accepts.push_back(d.bank);
              // Sync word inside a failed provisional frame, after a held frame
              if (boundary <= fence) begin
                adopt_at     = boundary;
                adopt_desc   = d;
                adopt_waived = 0;
                mode         = M_ADOPT;
                continue;
              end
              pattern_take(d);
              header_free = 0;
              if (!deliver(boundary, d, crc_ok)) begin
                stop_at(STOP_FRAME, boundary + frame_length(boundary) - 1, d.seq);
                return;
              end
              last_clear = boundary + frame_length(boundary) - 1;
              ref_valid = 1;
              ref_seq   = d.seq;
              next_seq  = d.seq + 1;
              boundary  = boundary + frame_length(boundary);
            end else begin
              lock_losses++;
              if (word_at(boundary) == SW_SYNC_WORD) header_rejects++;
              hunting    = 1;
              hunt_start = cyc[h];
              hunt_from  = boundary;
              if (fence < boundary - 1) fence = boundary - 1;
              mode = M_HUNT;
            end
          end

          default: begin
            int len;
            int e;
            len = frame_length(adopt_at);
            e   = adopt_at + len - 1;
            if (e >= n) begin
              stop_at(STOP_ADOPT, e, adopt_desc.seq);
              return;
            end
            // A cut adoption gets its CUT record at the pulse and no ADOPT record
            if (cut_inside(adopt_at, len)) begin
              emit_cut(adopt_desc.seq);
              hunt_from = e + 1;
              mode      = M_HUNT;
            end else if (frame_crc_ok(adopt_at, len)) begin
              // The last beat carries the record, like a delivered beat
              owed_cycles.keep[e] = 1;
              adopt_record(adopt_desc, adopt_waived);
              boundary = e + 1;
              hunting  = 0;
              mode     = M_LOCKED;
              relock_beat.push_back(e);
            end else begin
              hunt_from = e + 1;
              mode      = M_HUNT;
            end
          end
        endcase
      end
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Scoreboard
  // --------------------------------------------------------------------------

  class scoreboard;
    string       name;
    fevent_t     expected         [$];
    bit          accepts_exp      [$];
    bit          accepts_got      [$];
    record_maker got;
    int          errors;
    int          cycle;
    int          eof_cycle;
    bit          verdict_due;
    bit          open_bank;
    bit          frame_open;
    int          lock_losses;
    int          header_rejects;
    bit          saw_hunt_expired;
    int          locked_rise      [$];
    bit          locked_q;
    bit          prefix_only;
    int          compared;
    bit          framed_at        [$];
    int          framed_late_at   [$];
    bit          in_at            [$];
    logic        idle_at          [$];
    logic        pin_state_at     [$];
    int          accept_cycles    [$];

    function new(string test_name);
      name = test_name;
      got  = new();
    endfunction

    function void error(string text);
      errors++;
      if (errors <= 10) $display("ERROR [%s] cycle %0d: %s", name, cycle, text);
    endfunction

    function void load(framer_model m);
      foreach (m.events[i]) expected.push_back(m.events[i]);
      foreach (m.accepts[i]) accepts_exp.push_back(m.accepts[i]);
    endfunction

    function string summary();
      int adopted;
      int failed_crc;
      adopted    = 0;
      failed_crc = 0;
      foreach (got.records[i]) begin
        adopted += got.records[i].adopt;
        failed_crc += !got.records[i].crc_ok;
      end
      return $sformatf(
          "%0d events, %0d records, %0d CRC errors, %0d adopted, %0d lock losses",
          compared,
          got.records.size(),
          failed_crc,
          adopted,
          lock_losses
      );
    endfunction

    function void compare(fevent_t e);
      fevent_t x;
      compared++;
      got.take(e);
      if (expected.size() == 0) begin
        error($sformatf("unexpected %s", event_text(e)));
        return;
      end
      x = expected.pop_front();
      if (x != e) error($sformatf("got %s, expected %s", event_text(e), event_text(x)));
    endfunction

    // One cycle of the DUT outputs
    function void sample (fstream_t out, logic accept_valid, logic accept_bank, logic [1:0] in_use,
                          logic locked, logic hunt_expired, sw_events_t events, logic framed,
                          logic [1:0] framed_late, logic in_valid, logic idle,
                          logic pin_state);
      fevent_t e;
      cycle++;
      if ($isunknown({out.beat, out.desc_valid, out.vrd_valid, accept_valid, in_use, locked, framed}))
        error("unknown value on a control output");
      framed_at.push_back(framed);
      framed_late_at.push_back(framed_late);
      in_at.push_back(in_valid);
      idle_at.push_back(idle);
      pin_state_at.push_back(pin_state);
      if (accept_valid) begin
        accepts_got.push_back(accept_bank);
        accept_cycles.push_back(framed_at.size() - 1);
      end
      if (events.lock_loss) lock_losses++;
      if (events.hdr_reject) header_rejects++;
      if (hunt_expired) saw_hunt_expired = 1;
      if (locked && !locked_q) locked_rise.push_back(cycle);
      locked_q = locked;

      if (verdict_due && cycle - eof_cycle > 4) begin
        error("verdict later than four cycles after eof");
        verdict_due = 0;
      end

      // A verdict in the cycle of a beat belongs to an earlier frame
      if (out.vrd_valid) begin
        if (out.desc_valid && out.desc.adopt) begin
          if (out.beat) error("adopted record together with a beat");
          e = '{
              kind: EV_ADOPT,
              data: '0,
              beat_kind: SW_KIND_SYNC,
              sof: 0,
              eof: 0,
              desc: out.desc,
              crc_ok: out.vrd_crc_ok,
              cut: out.vrd_cut
          };
          if (!out.vrd_crc_ok) error("adopted record with a failing verdict");
          if (!in_use[out.desc.bank]) error("bank of an adopted frame not in use at its verdict");
        end else if (out.desc_valid && out.desc.cut) begin
          if (out.beat) error("cut record together with a beat");
          e = '{
              kind: EV_CUT,
              data: '0,
              beat_kind: SW_KIND_SYNC,
              sof: 0,
              eof: 0,
              desc: out.desc,
              crc_ok: out.vrd_crc_ok,
              cut: 1
          };
          if (!out.vrd_crc_ok || out.vrd_cut) error("cut record with a failing or cut verdict");
        end else begin
          if (!verdict_due) error("verdict without an eof beat");
          verdict_due = 0;
          e = '{
              kind: EV_VERDICT,
              data: '0,
              beat_kind: SW_KIND_SYNC,
              sof: 0,
              eof: 0,
              desc: '0,
              crc_ok: out.vrd_crc_ok,
              cut: out.vrd_cut
          };
        end
        compare(e);
      end else if (out.desc_valid && !out.beat) begin
        error("descriptor without a beat or verdict");
      end
      if (out.vrd_cut && !out.vrd_valid) error("cut flag without a verdict");

      if (out.beat) begin
        e = '{
            kind: EV_BEAT,
            data: out.data,
            beat_kind: out.kind,
            sof: out.sof,
            eof: out.eof,
            desc: out.sof ? out.desc : '0,
            crc_ok: 0,
            cut: 0
        };
        if (out.sof != out.desc_valid) error("sof and desc_valid differ");
        if (out.sof) begin
          open_bank  = out.desc.bank;
          frame_open = 1;
        end
        if (frame_open && !in_use[open_bank]) error("bank not in use while its frame is output");
        if (out.eof) begin
          if (verdict_due) error("eof before the previous verdict");
          verdict_due = 1;
          eof_cycle   = cycle;
          frame_open  = 0;
        end
        compare(e);
      end
    endfunction

    // After the drain
    function void finish(bit model_locked, int model_lock_losses, int model_header_rejects,
                         logic locked, logic [1:0] in_use);
      if (prefix_only) return;
      if (expected.size() != 0)
        error($sformatf(
              "%0d expected events missing, next %s", expected.size(), event_text(expected[0])));
      if (verdict_due) error("verdict missing");
      if (accepts_got != accepts_exp)
        error($sformatf("accept pulses %p, expected %p", accepts_got, accepts_exp));
      if (lock_losses != model_lock_losses)
        error($sformatf("lock_loss %0d, expected %0d", lock_losses, model_lock_losses));
      if (header_rejects != model_header_rejects)
        error($sformatf("hdr_reject %0d, expected %0d", header_rejects, model_header_rejects));
      if (locked != model_locked) error($sformatf("locked %0b at the end", locked));
      if (in_use != 0) error($sformatf("in_use %b after the drain", in_use));
    endfunction

    function int record_index(bit [7:0] seq);
      foreach (got.records[i]) if (got.records[i].seq == seq) return i;
      return -1;
    endfunction

    function void expect_record(bit [7:0] seq, bit crc_ok, bit adopt, int miss);
      int i;
      i = record_index(seq);
      if (i < 0) begin
        error($sformatf("no record for SEQ %0d", seq));
        return;
      end
      if (got.records[i].crc_ok != crc_ok || got.records[i].adopt != adopt ||
          (miss >= 0 && (got.records[i].miss_unknown || got.records[i].miss != miss)) ||
          (miss < 0 && !got.records[i].miss_unknown))
        error($sformatf(
              "record of SEQ %0d is %s, expected crc_ok=%0b adopt=%0b miss=%0d",
              seq,
              record_text(
                  got.records[i]
              ),
              crc_ok,
              adopt,
              miss
              ));
    endfunction

    function void expect_unmatched(bit [7:0] seq, bit unmatched);
      int i;
      i = record_index(seq);
      if (i >= 0 && got.records[i].unmatched != unmatched)
        error($sformatf("record of SEQ %0d is %s, expected unmatched=%0b", seq,
                        record_text(got.records[i]), unmatched));
    endfunction

    // With every record matched by a status header or a record frame, only
    // the record of the last delivered frame still waits at the end
    function void expect_balanced();
      if (got.waiting > 1)
        error($sformatf("%0d records wait for a status header at the end, at most %0d during the run",
                        got.waiting, got.waiting_max));
    endfunction

    function void expect_no_record(bit [7:0] seq);
      if (record_index(seq) >= 0) error($sformatf("unexpected record for SEQ %0d", seq));
    endfunction

    // Every SEQ from first to last is reported exactly once, as a record or
    // in the missing count of the next record
    function void expect_each_once(bit [7:0] first_seq, bit [7:0] last_seq);
      int       seen      [256];
      bit [7:0] prev;
      bit       have_prev;
      have_prev = 0;
      foreach (got.records[i]) begin
        frecord_t r;
        r = got.records[i];
        seen[r.seq]++;
        if (have_prev && !r.miss_unknown) begin
          if (r.miss != 8'(r.seq - prev - 8'd1))
            error($sformatf("record SEQ %0d misses %0d after SEQ %0d", r.seq, r.miss, prev));
          for (bit [7:0] s = prev + 8'd1; s != r.seq; s++) seen[s]++;
        end
        prev      = r.seq;
        have_prev = 1;
      end
      for (int k = 0; k <= int'(8'(last_seq - first_seq)); k++) begin
        bit [7:0] s;
        s = first_seq + 8'(k);
        if (seen[s] != 1) error($sformatf("SEQ %0d reported %0d times", s, seen[s]));
      end
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Driver and monitor
  // --------------------------------------------------------------------------

  // Inputs change and outputs are sampled at the falling edge
  class driver;
    virtual framer_if vif;

    function new(virtual framer_if v);
      vif = v;
    endfunction

    function void configure(fr_config cfg);
      for (int b = 0; b < 2; b++) begin
        vif.bank[b].valid  = cfg.valid[b];
        vif.bank[b].plen   = cfg.plen[b];
        vif.bank[b].patlen = 100;
        vif.bank[b].limit  = cfg.limit[b];
      end
      vif.seq_window = cfg.seq_window;
      vif.hunt_limit = cfg.hunt_limit;
    endfunction

    task hold_reset(int cycles);
      vif.rst_n    = 0;
      vif.in_valid = 0;
      vif.in_data  = '0;
      vif.pins_cut = 0;
      repeat (cycles) @(negedge vif.clk);
    endtask

    task play(stream s);
      foreach (s.items[i]) begin
        vif.in_valid = s.items[i].valid;
        vif.in_data  = s.items[i].data;
        vif.pins_cut = s.items[i].cut;
        if (s.items[i].window >= 0) vif.seq_window = s.items[i].window;
        @(negedge vif.clk);
      end
      vif.in_valid = 0;
      vif.in_data  = '0;
      vif.pins_cut = 0;
    endtask

    task idle(int cycles);
      vif.in_valid = 0;
      repeat (cycles) @(negedge vif.clk);
    endtask
  endclass

  class monitor;
    virtual framer_if vif;
    scoreboard        sb;
    int               reset_errors;

    function new(virtual framer_if v);
      vif = v;
    endfunction

    task run();
      forever begin
        // Just after the edge, so that an asynchronous reset has acted
        @(negedge vif.clk);
        #1;
        if (!vif.rst_n) begin
          if (vif.out.beat || vif.out.vrd_valid || vif.in_use != 0 || vif.locked || vif.prov ||
              vif.accept_valid)
            reset_errors++;
        end else if (sb != null) begin
          sb.sample(vif.out, vif.accept_valid, vif.accept_bank, vif.in_use, vif.locked,
                    vif.hunt_expired, vif.events, vif.framed, vif.framed_late, vif.in_valid,
                    vif.idle, vif.pin_state);
        end
      end
    endtask
  endclass

endpackage
