// ============================================================================
// tb_framer_tests_pkg.sv : framer unit test scenarios
// ============================================================================

package tb_framer_tests_pkg;

  import sw_pkg::*;
  import tb_framer_pkg::*;

  // --------------------------------------------------------------------------
  // Base scenario
  // --------------------------------------------------------------------------

  class scenario;
    string    name;
    fr_config cfg;
    rng       r;
    stream    s;
    stream    after_reset;
    frame     frames       [$];
    int       frame_length;

    function new(string test_name, int unsigned seed);
      name = test_name;
      cfg  = new();
      r    = new(seed);
      s    = new();
    endfunction

    virtual function void build();
    endfunction

    virtual function void check(scoreboard sb, framer_model m);
    endfunction

    function frame make(bit [7:0] seq, bit first, bit last, bit bank, int count);
      frame f;
      f = new();
      f.build(cfg, r, seq, first, last, bank, count);
      return f;
    endfunction

    function frame add(bit [7:0] seq, bit first, bit last, bit bank, int count,
                       int idle_percent = 0, stream to = null);
      frame f;
      f = make(seq, first, last, bank, count);
      if (to == null) to = s;
      to.add_frame(f, r, idle_percent);
      frames.push_back(f);
      return f;
    endfunction

    // Frames in patterns of one to four frames on one bank, all of one length
    function void add_run(bit [7:0] first_seq, int n, int count, stream to = null, bit bank = 0);
      int left;
      left = 0;
      for (int k = 0; k < n; k++) begin
        bit   first;
        frame f;
        first = (left == 0);
        if (first) left = r.range(1, 4);
        left--;
        f = add(first_seq + 8'(k), first, left == 0, bank, count, 0, to);
        frame_length = f.length();
      end
    endfunction

    // A false sync and header in the payload of f whose frame ends end_pos
    // beats after the start of f
    function void plant_ending(frame f, int end_pos, bit [7:0] seq, bit first, bit bank);
      for (int c = 0; c <= cfg.limit[bank]; c++) begin
        int fake_start;
        fake_start = end_pos - (3 * WORD_BEATS + cfg.payload_beats(bank, c)) + 1 - WINDOW_BEATS;
        if (fake_start >= 0 && fake_start + WINDOW_BEATS <= f.payload.size()) begin
          f.plant(fake_start, make_header(seq, first, 1'b0, bank, c));
          return;
        end
      end
      $fatal(1, "no false frame ends at %0d", end_pos);
    endfunction

    function frame by_seq(bit [7:0] seq);
      foreach (frames[i]) if (frames[i].seq == seq) return frames[i];
      return null;
    endfunction

    // First item of a frame in the stream
    function int item_of(frame f);
      return s.beat_item[f.start];
    endfunction

    // Lock is back by the end of the frame after the one hit, allowing for
    // the pipeline from the input to the status output
    function void expect_relock(scoreboard sb, frame hit);
      int start;
      int span;
      start = item_of(hit);
      span  = hit.length() + by_seq(hit.seq + 8'd1).length();
      foreach (sb.locked_rise[i]) begin
        if (sb.locked_rise[i] > start) begin
          if (sb.locked_rise[i] - start > span + 10)
            sb.error($sformatf(
                     "lock returned %0d cycles after the hit, two frames are %0d beats",
                     sb.locked_rise[i] - start,
                     span
                     ));
          return;
        end
      end
      sb.error("lock did not return");
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Clean streams
  // --------------------------------------------------------------------------

  // Random pattern lengths, both banks, COUNT zero a quarter of the time
  class sc_clean extends scenario;
    int idle_percent;
    int n;

    function new(string test_name, int unsigned seed, int idle_pct);
      super.new(test_name, seed);
      idle_percent = idle_pct;
      n            = 60;
    endfunction

    virtual function void build();
      int left;
      bit bank;
      left = 0;
      bank = 0;
      for (int k = 0; k < n; k++) begin
        bit first;
        int count;
        first = (left == 0);
        if (first) begin
          left = r.range(1, 4);
          bank = r.chance(50);
        end
        left--;
        count = r.chance(25) ? 0 : r.range(1, cfg.limit[bank]);
        void'(add(8'(k + 3), first, left == 0, bank, count, idle_percent));
        if (idle_percent > 0 && r.chance(30)) s.idle(r.range(1, 6));
      end
    endfunction

    virtual function void check(scoreboard sb, framer_model m);
      if (sb.got.records.size() != n) sb.error($sformatf("%0d records", sb.got.records.size()));
      foreach (sb.got.records[i]) begin
        if (!sb.got.records[i].crc_ok) sb.error("clean frame failed its CRC");
        if (i == 0 && !sb.got.records[i].miss_unknown) sb.error("first record has a known miss");
      end
      sb.expect_each_once(3, 8'(n + 2));
      if (sb.lock_losses != 0) sb.error("lock lost on a clean stream");
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Single errors while locked
  // --------------------------------------------------------------------------

  typedef enum int {
    HIT_PAYLOAD,
    HIT_SYNC,
    HIT_HEADER
  } hit_e;

  class sc_hit extends scenario;
    hit_e where;

    function new(string test_name, int unsigned seed, hit_e hit);
      super.new(test_name, seed);
      where = hit;
    endfunction

    virtual function void build();
      frame f;
      add_run(0, 30, 12);
      f = by_seq(12);
      case (where)
        HIT_PAYLOAD: s.flip(f.start + WINDOW_BEATS + 3, 5);
        HIT_SYNC:    s.flip(f.start + WORD_BEATS - 1, 2);
        default:     s.flip(f.start + WORD_BEATS, 4);
      endcase
    endfunction

    virtual function void check(scoreboard sb, framer_model m);
      sb.expect_each_once(0, 29);
      if (where == HIT_PAYLOAD) begin
        sb.expect_record(12, 0, 0, 0);
        sb.expect_record(13, 1, 0, 0);
        if (sb.lock_losses != 0) sb.error("CRC error dropped lock");
      end else begin
        sb.expect_no_record(12);
        sb.expect_record(13, 1, 0, 1);
        if (sb.lock_losses != 1) sb.error("lock loss not seen once");
        if (sb.header_rejects != (where == HIT_HEADER))
          sb.error($sformatf("%0d header rejects", sb.header_rejects));
      end
    endfunction
  endclass

  class sc_seq_jump extends scenario;
    function new(string test_name, int unsigned seed);
      super.new(test_name, seed);
    endfunction

    virtual function void build();
      add_run(0, 15, 6);
      add_run(18, 15, 6);
    endfunction

    virtual function void check(scoreboard sb, framer_model m);
      sb.expect_record(18, 1, 0, 3);
      sb.expect_each_once(0, 32);
      if (sb.lock_losses != 1 || sb.header_rejects != 1) sb.error("SEQ jump not rejected once");
    endfunction
  endclass

  // Jumps of SEQ_WINDOW + 1 and SEQ_WINDOW after the reference
  class sc_seq_window_edge extends scenario;
    function new(string test_name, int unsigned seed);
      super.new(test_name, seed);
    endfunction

    virtual function void build();
      cfg.seq_window = 5;
      add_run(0, 15, 6);
      add_run(20, 2, 6);
      add_run(19, 10, 6);
    endfunction

    virtual function void check(scoreboard sb, framer_model m);
      sb.expect_record(19, 1, 0, 4);
      if (sb.record_index(19) != 15) sb.error("a frame was taken outside the window");
      sb.expect_record(20, 1, 0, 0);
      if (sb.lock_losses != 1) sb.error("lock loss count");
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // False sync words in payload
  // --------------------------------------------------------------------------

  class sc_false_sync_locked extends scenario;
    function new(string test_name, int unsigned seed);
      super.new(test_name, seed);
    endfunction

    virtual function void build();
      for (int k = 0; k < 30; k++) begin
        frame f;
        f = make(8'(k), 1'b1, 1'b1, 1'b0, r.range(8, cfg.limit[0]));
        f.plant(r.range(0, f.payload.size() - WINDOW_BEATS), make_header(
                8'(k + 1), 1'b0, 1'b0, 1'b0, r.range(0, cfg.limit[0])));
        s.add_frame(f, r);
        frames.push_back(f);
      end
    endfunction

    virtual function void check(scoreboard sb, framer_model m);
      sb.expect_each_once(0, 29);
      foreach (sb.got.records[i]) if (!sb.got.records[i].crc_ok) sb.error("frame failed");
      if (sb.lock_losses != 0) sb.error("false sync in payload dropped lock");
    endfunction
  endclass

  // A burst on a sync word, and a sync word with a passing header in the
  // payload of the frame that was hit, once or in every frame
  class sc_burst_false_sync extends scenario;
    bit every;
    int hits  [$];

    function new(string test_name, int unsigned seed, bit in_every_frame);
      super.new(test_name, seed);
      every = in_every_frame;
      if (every) hits = '{8, 20};
      else hits = '{10};
    endfunction

    function bit is_hit(int k);
      foreach (hits[i]) if (hits[i] == k) return 1;
      return 0;
    endfunction

    virtual function void build();
      int left;
      left = 0;
      for (int k = 0; k < 30; k++) begin
        frame f;
        bit   first;
        first = (left == 0);
        if (first) left = 3;
        left--;
        f = make(8'(k), first, left == 0, 1'b0, 20);
        if (every || is_hit(k)) f.plant(4, make_header(8'(k + 1), 1'b0, 1'b0, 1'b0, 20));
        s.add_frame(f, r);
        frames.push_back(f);
        frame_length = f.length();
      end
      foreach (hits[i]) s.burst(r, by_seq(8'(hits[i])).start, WORD_BEATS);
    endfunction

    virtual function void check(scoreboard sb, framer_model m);
      sb.expect_each_once(0, 29);
      foreach (hits[i]) begin
        sb.expect_no_record(8'(hits[i]));
        sb.expect_record(8'(hits[i] + 1), 1, 1, 1);
        sb.expect_record(8'(hits[i] + 2), 1, 0, 0);
        expect_relock(sb, by_seq(8'(hits[i])));
      end
      if (sb.lock_losses != hits.size()) sb.error("lock loss count");
    endfunction
  endclass

  // A burst on the sync of a frame whose payload holds a false header. The
  // false frame ends at a chosen beat of the next frame: inside its sync or
  // header (found after the failed frame's last beat was sent), on its header
  // end, one beat before its end, on its end (passed and held by the second
  // tracker in the verdict's beat), or before it starts.
  typedef struct {
    int       end_offset;
    bit [7:0] hit_seq;
    int       expect_adopt;
  } span_case_t;

  class sc_false_frame_span extends scenario;
    span_case_t cases[$];
    int         n;

    function new(string test_name, int unsigned seed);
      super.new(test_name, seed);
    endfunction

    virtual function void build();
      int       length;
      int       offsets[$];
      bit [7:0] seq;
      for (int k = 0; k < WINDOW_BEATS; k++) offsets.push_back(k);
      length = 3 * WORD_BEATS + cfg.payload_beats(1, 10);
      offsets.push_back(length - 2);
      offsets.push_back(length - 1);
      offsets.push_back(-1);
      seq = 0;
      foreach (offsets[i]) begin
        frame       f;
        span_case_t c;
        add_run(seq, 5, 10);
        seq += 5;
        // The false header opens a pattern on bank 0, the next frames use bank 1
        f = make(seq, 1'b1, 1'b1, 1'b0, 10);
        plant_ending(f, f.length() + offsets[i], seq + 8'd1, 1'b1, 1'b0);
        s.add_frame(f, r);
        frames.push_back(f);
        s.burst(r, f.start, WORD_BEATS);
        c.end_offset   = offsets[i];
        c.hit_seq      = seq;
        c.expect_adopt = (offsets[i] >= 0);
        cases.push_back(c);
        seq++;
        add_run(seq, 4, 10, null, 1'b1);
        seq += 4;
      end
      add_run(seq, 3, 10);
      n = seq + 3;
    endfunction

    virtual function void check(scoreboard sb, framer_model m);
      sb.expect_each_once(0, 8'(n - 1));
      foreach (cases[i]) begin
        bit [7:0] hit;
        hit = cases[i].hit_seq;
        sb.expect_no_record(hit);
        if (cases[i].expect_adopt) begin
          sb.expect_record(hit + 1, 1, 1, 1);
          sb.expect_record(hit + 2, 1, 0, 0);
          expect_relock(sb, by_seq(hit));
        end else if (cases[i].end_offset < 0) begin
          sb.expect_record(hit + 1, 1, 0, 1);
        end else begin
          sb.expect_no_record(hit + 1);
          sb.expect_record(hit + 2, 1, 0, 2);
        end
      end
      if (sb.lock_losses != cases.size()) sb.error("lock loss count");
    endfunction
  endclass

  // Frames that the second tracker passes while a provisional frame runs.
  // Frame 8's sync is hit, and a false frame in its payload becomes the
  // provisional frame. It ends one beat after frame 9 (EARLY), on frame 9's
  // last beat (SAME), or two beats after the header of frame 10, which is
  // hit so that the second tracker's boundary check fails (BOUNDARY_FAIL).
  // In PROV_PASS frame 9 is a real provisional frame whose payload ends with
  // a whole frame of COUNT zero. EARLY_SHORT is EARLY with a short frame 10,
  // so its ADOPT record follows the held frame's while that one still waits
  // in the framer's output stage.
  typedef enum int {
    HELD_EARLY,
    HELD_EARLY_SHORT,
    HELD_SAME,
    HELD_PROV_PASS,
    HELD_BOUNDARY_FAIL
  } held_e;

  class sc_held_frame extends scenario;
    held_e kind;
    int    short_count;

    function new(string test_name, int unsigned seed, held_e held_kind, int count = 0);
      super.new(test_name, seed);
      kind        = held_kind;
      short_count = count;
    endfunction

    virtual function void build();
      frame hit;
      frame inner;
      frame prov;
      add_run(0, 8, 10);
      if (kind == HELD_PROV_PASS) begin
        hit  = add(8, 1'b1, 1'b1, 1'b0, 10);
        prov = make(9, 1'b1, 1'b1, 1'b0, 20);
        inner = make(14, 1'b1, 1'b1, 1'b0, 0);
        foreach (inner.beats[k])
        prov.payload[prov.payload.size()-inner.length()+k] = inner.beats[k];
        prov.finish();
        s.add_frame(prov, r);
        frames.push_back(prov);
        add_run(10, 10, 10);
      end else begin
        int   end_pos;
        int   length;
        frame next;
        hit    = make(8, 1'b1, 1'b1, 1'b0, 10);
        length = hit.length();
        case (kind)
          HELD_EARLY, HELD_EARLY_SHORT: end_pos = 2 * length;
          HELD_SAME:                    end_pos = 2 * length - 1;
          default:                      end_pos = 2 * length + WINDOW_BEATS + 1;
        endcase
        plant_ending(hit, end_pos, 8'd9, 1'b1, 1'b0);
        s.add_frame(hit, r);
        frames.push_back(hit);
        if (kind == HELD_EARLY_SHORT) begin
          void'(add(9, 1'b1, 1'b1, 1'b0, 10));
          void'(add(10, 1'b1, 1'b1, 1'b0, short_count));
          add_run(11, 8, 10);
        end else begin
          add_run(9, 10, 10);
        end
        next = by_seq(10);
        if (kind == HELD_BOUNDARY_FAIL) s.flip(next.start + WORD_BEATS, 3);
      end
      s.burst(r, hit.start, WORD_BEATS);
    endfunction

    virtual function void check(scoreboard sb, framer_model m);
      int adopted;
      sb.expect_no_record(8);
      case (kind)
        HELD_EARLY, HELD_EARLY_SHORT: begin
          // Frame 10's sync word went out as the failed frame's last beat
          sb.expect_record(9, 1, 1, 1);
          sb.expect_record(10, 1, 1, 0);
          sb.expect_record(11, 1, 0, 0);
          expect_relock(sb, by_seq(8));
        end
        HELD_SAME: begin
          sb.expect_record(9, 1, 1, 1);
          sb.expect_record(10, 1, 0, 0);
          expect_relock(sb, by_seq(8));
        end
        HELD_PROV_PASS: begin
          sb.expect_record(9, 1, 0, 1);
          sb.expect_record(10, 1, 0, 0);
          sb.expect_record(14, 1, 0, 0);
        end
        default: begin
          sb.expect_no_record(9);
          sb.expect_no_record(10);
          sb.expect_record(11, 1, 0, 3);
        end
      endcase
      adopted = 0;
      foreach (sb.got.records[i]) adopted += sb.got.records[i].adopt;
      if (adopted != ((kind inside {HELD_EARLY, HELD_EARLY_SHORT}) ? 2 :
                      (kind == HELD_SAME) ? 1 : 0))
        sb.error($sformatf("%0d adopted records", adopted));
      if (kind inside {HELD_EARLY, HELD_EARLY_SHORT}) begin
        sb.expect_unmatched(9, 0);
        sb.expect_unmatched(10, 1);
      end
      if (sb.lock_losses != 1) sb.error("lock loss count");
      sb.expect_balanced();
      sb.expect_each_once(0, 8'(frames[$].seq));
    endfunction
  endclass

  // A long false frame in the payload of frame 8 holds whole real frames from
  // 9 on and ends on the first beat of the frame after them. The second
  // tracker passes the real frames and holds the last one, which is adopted
  // at the verdict and takes the failed frame's status header. The frame
  // after it began inside the failed frame and is adopted in LOCKED. Its
  // record has no header and is unmatched.
  class sc_long_false_frame extends scenario;
    int inner;

    function new(string test_name, int unsigned seed, int inner_frames);
      super.new(test_name, seed);
      inner = inner_frames;
    endfunction

    virtual function void build();
      frame hit;
      int   inner_length;
      add_run(0, 8, 10);
      hit          = make(8, 1'b1, 1'b1, 1'b0, 10);
      inner_length = 3 * WORD_BEATS + cfg.payload_beats(0, 2);
      plant_ending(hit, hit.length() + inner * inner_length, 8'd9, 1'b1, 1'b0);
      s.add_frame(hit, r);
      frames.push_back(hit);
      add_run(9, inner + 6, 2);
      s.burst(r, hit.start, WORD_BEATS);
    endfunction

    virtual function void check(scoreboard sb, framer_model m);
      bit [7:0] held;
      bit [7:0] after;
      int       adopted;
      int       unmatched;
      held  = 8'(8 + inner);
      after = held + 8'd1;
      sb.expect_no_record(8);
      for (int k = 9; k < held; k++) sb.expect_no_record(8'(k));
      sb.expect_record(held, 1, 1, inner);
      sb.expect_unmatched(held, 0);
      sb.expect_record(after, 1, 1, 0);
      sb.expect_unmatched(after, 1);
      sb.expect_record(after + 8'd1, 1, 0, 0);
      adopted   = 0;
      unmatched = 0;
      foreach (sb.got.records[i]) begin
        adopted += sb.got.records[i].adopt;
        unmatched += sb.got.records[i].unmatched;
      end
      if (adopted != 2 || unmatched != 1)
        sb.error($sformatf("%0d adopted and %0d unmatched records", adopted, unmatched));
      if (sb.lock_losses != 1) sb.error("lock loss count");
      sb.expect_balanced();
      sb.expect_each_once(0, 8'(frames[$].seq));
    endfunction
  endclass

  // A held frame adopted while the HUNT_LIMIT waiver holds has an unknown
  // missing count, although a reference frame exists. The layout is that of
  // HELD_SAME. The limit expires before the provisional frame is accepted
  // (BEFORE_ACCEPT), or after frame 9's header passes in the second tracker
  // and before the provisional verdict (AT_VERDICT). In LOCKED_AGAIN the
  // false frame ends so that the header after frame 9 is checked in the
  // first cycle of LOCKED. That frame has SEQ 100, outside the window, and
  // must not be taken under the waiver that ended with the adoption.
  typedef enum int {
    WAIVER_BEFORE_ACCEPT,
    WAIVER_AT_VERDICT,
    WAIVER_LOCKED_AGAIN
  } waiver_e;

  class sc_held_waiver extends scenario;
    waiver_e kind;

    function new(string test_name, int unsigned seed, waiver_e waiver_kind);
      super.new(test_name, seed);
      kind = waiver_kind;
    endfunction

    virtual function void build();
      frame hit;
      int   length;
      add_run(0, 8, 10);
      hit    = make(8, 1'b1, 1'b1, 1'b0, 10);
      length = hit.length();
      if (kind == WAIVER_LOCKED_AGAIN) begin
        plant_ending(hit, 2 * length + WINDOW_BEATS - 2, 8'd9, 1'b1, 1'b0);
        s.add_frame(hit, r);
        frames.push_back(hit);
        void'(add(9, 1'b1, 1'b1, 1'b0, 10));
        void'(add(100, 1'b1, 1'b1, 1'b0, 10));
        add_run(101, 8, 10);
      end else begin
        plant_ending(hit, 2 * length - 1, 8'd9, 1'b1, 1'b0);
        s.add_frame(hit, r);
        frames.push_back(hit);
        add_run(9, 10, 10);
      end
      s.burst(r, hit.start, WORD_BEATS);
      // Cycles from the loss of lock: frame 9 is accepted after about one
      // frame length and the provisional verdict comes after two
      if (kind != WAIVER_AT_VERDICT) cfg.hunt_limit = 2;
      else cfg.hunt_limit = length + (length - WINDOW_BEATS) / 2 - 1;
    endfunction

    virtual function void check(scoreboard sb, framer_model m);
      sb.expect_no_record(8);
      sb.expect_record(9, 1, 1, -1);
      if (!sb.saw_hunt_expired) sb.error("HUNT_EXPIRED never seen");
      if (kind == WAIVER_LOCKED_AGAIN) begin
        sb.expect_no_record(100);
        sb.expect_record(101, 1, 0, -1);
        if (sb.lock_losses != 2) sb.error("lock loss count");
      end else begin
        sb.expect_record(10, 1, 0, 0);
        if (sb.lock_losses != 1) sb.error("lock loss count");
        sb.expect_each_once(9, 8'(frames[$].seq));
      end
    endfunction
  endclass

  // A provisional frame that spans frames 9 to 11 with SEQ_WINDOW at 2 after
  // reference frame 7. The second tracker passes frame 9, but frame 10 at its
  // boundary lies outside the window, so nothing is held at the verdict and
  // lock returns only once HUNT_LIMIT has expired (REJECTED). While the
  // waiver holds, the window is not applied and frame 11 is adopted with an
  // unknown missing count (WAIVED).
  typedef enum int {
    WINDOW_REJECTED,
    WINDOW_WAIVED
  } window_e;

  class sc_held_window extends scenario;
    window_e kind;

    function new(string test_name, int unsigned seed, window_e window_kind);
      super.new(test_name, seed);
      kind = window_kind;
    endfunction

    virtual function void build();
      frame hit;
      int   length;
      int   short_length;
      cfg.seq_window = 2;
      add_run(0, 8, 10);
      hit    = make(8, 1'b1, 1'b1, 1'b0, 10);
      length = hit.length();
      short_length = make(9, 1'b1, 1'b1, 1'b0, 3).length();
      plant_ending(hit, length + 3 * short_length - 1, 8'd9, 1'b1, 1'b0);
      s.add_frame(hit, r);
      frames.push_back(hit);
      add_run(9, 12, 3);
      s.burst(r, hit.start, WORD_BEATS);
      if (kind == WINDOW_WAIVED) cfg.hunt_limit = 2;
      else cfg.hunt_limit = length + 5 * short_length;
    endfunction

    virtual function void check(scoreboard sb, framer_model m);
      int relock;
      for (bit [7:0] q = 8; q <= 10; q++) sb.expect_no_record(q);
      if (kind == WINDOW_WAIVED) begin
        sb.expect_record(11, 1, 1, -1);
        sb.expect_record(12, 1, 0, 0);
      end else begin
        sb.expect_no_record(11);
        relock = -1;
        foreach (sb.got.records[i])
        if (relock < 0 && sb.got.records[i].seq > 11) relock = i;
        if (relock < 0) begin
          sb.error("lock did not return");
        end else begin
          frecord_t rec;
          rec = sb.got.records[relock];
          if (!rec.miss_unknown || rec.adopt || !rec.crc_ok)
            sb.error($sformatf("first record after the hunt is SEQ %0d %s", rec.seq,
                               record_text(rec)));
          if (rec.seq < 14) sb.error("the window was not applied");
        end
      end
      if (!sb.saw_hunt_expired) sb.error("HUNT_EXPIRED never seen");
      if (sb.lock_losses != 1) sb.error("lock loss count");
    endfunction
  endclass

  // Lock is lost at a boundary whose candidate is in the HUNT window but not
  // the next SEQ (outer frames 10, 12 and so on), so it starts a provisional
  // frame at once. That frame ends with a whole real frame of COUNT zero,
  // whose CRC it carries, so the real frame (9, 11 and so on) is held. The
  // first is adopted at the failed verdict. Its record stalls the output two
  // cycles, and with no idle beat or hunting beat after it the next held
  // frame is not adopted. Idle cycles can be put ahead of one round.
  class sc_held_back_to_back extends scenario;
    int rounds;
    int idle_round;
    int idle_cycles;
    int last_seq;
    bit mixed;

    // With mixed set, every round draws up to three idle cycles ahead of it
    // and, half the time, an inner frame that ends one beat after the outer
    // frame, so that it is still in flight at the failed verdict
    function new(string test_name, int unsigned seed, int round_count, int idle_before = -1,
                 int idle_count = 0, bit mixed_rounds = 0);
      super.new(test_name, seed);
      rounds      = round_count;
      idle_round  = idle_before;
      idle_cycles = idle_count;
      mixed       = mixed_rounds;
    endfunction

    virtual function void build();
      bit [7:0] ref_seq;
      int       count;
      add_run(0, 8, 10);
      ref_seq = 7;
      count   = 0;
      while (cfg.payload_beats(0, count) < WINDOW_BEATS) count++;
      for (int k = 0; k < rounds; k++) begin
        frame inner;
        frame outer;
        int   late;
        int   overlap;
        if (k == idle_round) s.idle(idle_cycles);
        if (mixed && r.chance(50)) s.idle(r.range(1, 3));
        late    = mixed && r.chance(50);
        inner   = make(ref_seq + 8'd2, 1'b1, 1'b1, 1'b0, 0);
        outer   = make(ref_seq + 8'd3, 1'b1, 1'b1, 1'b0, count);
        overlap = inner.length() - late;
        for (int b = 0; b < overlap; b++) outer.beats[outer.length()-overlap+b] = inner.beats[b];
        s.add_frame(outer, r);
        frames.push_back(outer);
        if (late) s.beat(inner.beats[inner.length()-1]);
        inner.start = outer.start + outer.length() - overlap;
        frames.push_back(inner);
        ref_seq = inner.seq;
      end
      add_run(ref_seq + 8'd1, 10, 10);
      last_seq = ref_seq + 10;
    endfunction

    virtual function void check(scoreboard sb, framer_model m);
      if (!mixed) begin
        sb.expect_record(9, 1, 1, 1);
        sb.expect_no_record(11);
      end
      for (int k = 0; k < rounds; k++) begin
        int i;
        if (k < rounds - 1) sb.expect_no_record(8'(10 + 2 * k));
        i = sb.record_index(8'(9 + 2 * k));
        if (i >= 0 && !sb.got.records[i].crc_ok) sb.error($sformatf("SEQ %0d failed", 9 + 2 * k));
      end
      sb.expect_each_once(0, 8'(last_seq));
    endfunction
  endclass

  // Held frame 9 is adopted. Beats that hold no sync word follow it, so
  // lock is lost at its boundary and the hunt passes over them before frame
  // 12 starts a provisional frame. Two of them make up the stall, so frame 11
  // is adopted, and one does not.
  class sc_held_gate_hunt extends sc_held_back_to_back;
    int gap_beats;

    function new(string test_name, int unsigned seed, int gap_count);
      super.new(test_name, seed, 2);
      gap_beats = gap_count;
    endfunction

    virtual function void build();
      bit [7:0] ref_seq;
      int       count;
      add_run(0, 8, 10);
      ref_seq = 7;
      count   = 0;
      while (cfg.payload_beats(0, count) < WINDOW_BEATS) count++;
      for (int k = 0; k < rounds; k++) begin
        frame inner;
        frame outer;
        int   overlap;
        if (k == 1) for (int b = 0; b < gap_beats; b++) s.beat(beat_t'(8'hA5));
        inner   = make(ref_seq + 8'd2, 1'b1, 1'b1, 1'b0, 0);
        outer   = make(ref_seq + 8'd3, 1'b1, 1'b1, 1'b0, count);
        overlap = inner.length();
        for (int b = 0; b < overlap; b++) outer.beats[outer.length()-overlap+b] = inner.beats[b];
        s.add_frame(outer, r);
        frames.push_back(outer);
        inner.start = outer.start + outer.length() - overlap;
        frames.push_back(inner);
        ref_seq = inner.seq;
      end
      add_run(ref_seq + 8'd1, 10, 10);
      last_seq = ref_seq + 10;
    endfunction

    virtual function void check(scoreboard sb, framer_model m);
      sb.expect_record(9, 1, 1, 1);
      if (gap_beats >= 2) sb.expect_record(11, 1, 1, 1);
      else sb.expect_no_record(11);
      sb.expect_no_record(10);
      sb.expect_each_once(0, 8'(last_seq));
    endfunction
  endclass

  // Held frame 9 is adopted and held frame 11 is not, as above. Idle cycles
  // ahead of the third round make up the stall, so frame 13 is adopted again
  // when there are at least two of them.
  class sc_held_gate_reopens extends sc_held_back_to_back;
    function new(string test_name, int unsigned seed, int idle_count);
      super.new(test_name, seed, 3, 2, idle_count);
    endfunction

    virtual function void check(scoreboard sb, framer_model m);
      super.check(sb, m);
      if (idle_cycles >= 2) sb.expect_record(13, 1, 1, 3);
      else sb.expect_no_record(13);
    endfunction
  endclass

  // Packets of one beat. Held frame 24 is adopted from inside false frame 23
  // and owes two cycles. False frame 26 follows at once around real frame
  // 27, which is refused at the verdict because nothing is made up yet. Two
  // cycles follow that make up the delay, so real frame 30 inside false
  // frame 29 is adopted: two hunted beats, an idle cycle and a hunted beat,
  // or two idle cycles.
  typedef enum int {
    MAKEUP_TWO_HUNTED,
    MAKEUP_IDLE_AND_HUNTED,
    MAKEUP_TWO_IDLE
  } makeup_e;

  class sc_refused_adoption_makeup extends scenario;
    makeup_e kind;

    function new(string test_name, int unsigned seed, makeup_e makeup_kind);
      super.new(test_name, seed);
      kind = makeup_kind;
    endfunction

    // Sync word and header of a false frame, two beats that form no frame,
    // and a real frame of two packets that ends on the false frame's last beat
    function void false_around(bit [7:0] false_seq, bit [7:0] real_seq);
      frame  inner;
      beat_t fake [$];
      inner = make(real_seq, 1'b1, 1'b1, 1'b0, 2);
      word_beats(SW_SYNC_WORD, fake);
      word_beats(make_header(false_seq, 1'b1, 1'b1, 1'b0, 2 + inner.length() - WORD_BEATS), fake);
      foreach (fake[k]) s.beat(fake[k]);
      filler(2);
      s.add_frame(inner, r);
      frames.push_back(inner);
    endfunction

    function void filler(int beats);
      repeat (beats) s.beat(beat_t'(32'hA5A5_A5A5));
    endfunction

    virtual function void build();
      cfg.plen[0]    = BUS_W;
      cfg.limit[0]   = 64;
      cfg.seq_window = 40;
      void'(add(20, 1'b1, 1'b1, 1'b0, 4));
      void'(add(21, 1'b1, 1'b1, 1'b0, 4));
      s.idle(30);
      false_around(23, 24);
      false_around(26, 27);
      case (kind)
        MAKEUP_TWO_HUNTED: filler(2);
        MAKEUP_IDLE_AND_HUNTED: begin
          s.idle(1);
          filler(1);
        end
        default: s.idle(2);
      endcase
      false_around(29, 30);
      for (int k = 31; k <= 34; k++) void'(add(8'(k), 1'b1, 1'b1, 1'b0, 4));
    endfunction

    virtual function void check(scoreboard sb, framer_model m);
      int adopted;
      sb.expect_record(24, 1, 1, 2);
      sb.expect_no_record(26);
      sb.expect_no_record(27);
      sb.expect_no_record(29);
      sb.expect_record(30, 1, 1, 5);
      sb.expect_record(31, 1, 0, 0);
      adopted = 0;
      foreach (sb.got.records[i]) adopted += sb.got.records[i].adopt;
      if (adopted != 2) sb.error($sformatf("%0d adopted records, expected 2", adopted));
      sb.expect_each_once(20, 34);
    endfunction
  endclass

  // Frame 19 is adopted from inside false frame 5 while it runs, with
  // reference frame 3 and SEQ_WINDOW 40. SEQ_WINDOW is written with a value
  // of 0 to 3 in its body, after the adoption and before its record, which
  // keeps the missing count of 15 that the frame was accepted with.
  class sc_window_write_in_adoption extends scenario;
    int value;

    function new(string test_name, int unsigned seed, int window_value);
      super.new(test_name, seed);
      value = window_value;
    endfunction

    virtual function void build();
      frame  inner;
      beat_t fake     [$];
      int    count;
      int    overlap;
      cfg.seq_window = 40;
      for (int k = 0; k <= 3; k++) void'(add(8'(k), 1'b1, 1'b1, 1'b0, 10));
      inner = make(19, 1'b1, 1'b1, 1'b0, 20);

      // False frame ending a few beats into the payload of frame 19
      count = 0;
      do begin
        count++;
        overlap = 3 * WORD_BEATS + cfg.payload_beats(0, count) - 2 * WINDOW_BEATS - 2;
      end while (overlap < 4);
      word_beats(SW_SYNC_WORD, fake);
      word_beats(make_header(5, 1'b1, 1'b1, 1'b0, count), fake);
      foreach (fake[k]) s.beat(fake[k]);
      repeat (2) s.beat(beat_t'(32'hA5A5_A5A5));

      // The write lands once the verdict has passed stage 3
      inner.start = s.beats();
      foreach (inner.beats[k]) begin
        s.beat(inner.beats[k]);
        if (k == WINDOW_BEATS + overlap + 6) s.write_window(value);
      end
      frames.push_back(inner);
      for (int k = 20; k <= 23; k++) void'(add(8'(k), 1'b1, 1'b1, 1'b0, 10));
    endfunction

    virtual function void check(scoreboard sb, framer_model m);
      sb.expect_no_record(5);
      sb.expect_record(19, 1, 1, 15);
      sb.expect_record(20, 1, 0, 0);
      sb.expect_each_once(0, 23);
    endfunction
  endclass

  // The last header byte of a false frame is the first byte of the real sync
  // that follows, so the second tracker must look from the beat after the
  // false sync. Only the 8-bit bus can split a word this way.
  class sc_sync_in_false_header extends scenario;
    function new(string test_name, int unsigned seed);
      super.new(test_name, seed);
    endfunction

    virtual function void build();
      beat_t        fake   [$];
      bit    [31:0] header;
      add_run(8'hC0, 20, 10);
      // Bits 31:24 are the sync's first byte, so SEQ is 0xD4 and FIRST is set
      header = {8'h1D, 4'h4, 4'h0, 8'(6), 8'h00};
      header[7:0] = ref_crc::hcrc(header);
      s.garbage(r, 1);
      word_beats(SW_SYNC_WORD, fake);
      word_beats(header, fake);
      for (int k = 0; k < WINDOW_BEATS - 1; k++) s.beat(fake[k]);
      add_run(8'hD4, 10, 10);
    endfunction

    virtual function void check(scoreboard sb, framer_model m);
      sb.expect_record(8'hD4, 1, 1, 0);
      sb.expect_each_once(8'hC0, 8'hDD);
    endfunction
  endclass

  // A burst over frame 20's CRC and frame 21's sync
  class sc_crc_and_sync extends scenario;
    function new(string test_name, int unsigned seed);
      super.new(test_name, seed);
    endfunction

    virtual function void build();
      add_run(0, 30, 10);
      s.burst(r, by_seq(21).start - WORD_BEATS, 2 * WORD_BEATS);
    endfunction

    virtual function void check(scoreboard sb, framer_model m);
      sb.expect_record(20, 0, 0, 0);
      sb.expect_no_record(21);
      sb.expect_record(22, 1, 0, 1);
      sb.expect_each_once(0, 29);
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Header check
  // --------------------------------------------------------------------------

  // SEQ restarts far outside the window, so only the hunt limit lets it in
  class sc_hunt_limit extends scenario;
    function new(string test_name, int unsigned seed);
      super.new(test_name, seed);
    endfunction

    virtual function void build();
      add_run(0, 10, 8);
      add_run(100, 30, 8);
      // Expiry falls halfway between two candidates
      cfg.hunt_limit = 8 * frame_length + frame_length / 2;
    endfunction

    virtual function void check(scoreboard sb, framer_model m);
      int at;
      at = -1;
      foreach (sb.got.records[i]) if (sb.got.records[i].miss_unknown && i > 0) at = i;
      if (at < 0) begin
        sb.error("no record with an unknown missing count");
        return;
      end
      if (sb.got.records[at].seq < 108) sb.error("hunt limit waived too early");
      if (!sb.saw_hunt_expired) sb.error("HUNT_EXPIRED never seen");
      if (sb.lock_losses != 1 || sb.header_rejects != 1) sb.error("lock loss count");
      for (int k = at + 1; k < sb.got.records.size(); k++)
      if (sb.got.records[k].miss != 0 || !sb.got.records[k].crc_ok) sb.error("after relock");
    endfunction
  endclass

  typedef enum int {
    BAD_BANK_INVALID,
    BAD_COUNT,
    BAD_PATTERN_BANK
  } bad_header_e;

  class sc_bad_header extends scenario;
    bad_header_e what;

    function new(string test_name, int unsigned seed, bad_header_e bad);
      super.new(test_name, seed);
      what = bad;
    endfunction

    virtual function void build();
      add_run(0, 10, 6);
      case (what)
        BAD_BANK_INVALID: begin
          cfg.valid[1] = 0;
          void'(add(10, 1'b1, 1'b1, 1'b1, 4));
          add_run(11, 10, 6);
        end
        BAD_COUNT: begin
          void'(add(10, 1'b1, 1'b1, 1'b0, cfg.limit[0] + 1));
          add_run(11, 10, 6);
        end
        default: begin
          void'(add(10, 1'b1, 1'b0, 1'b0, 3));
          void'(add(11, 1'b0, 1'b0, 1'b0, 3));
          void'(add(12, 1'b0, 1'b0, 1'b1, 3));
          void'(add(13, 1'b0, 1'b1, 1'b0, 3));
          add_run(14, 10, 6);
        end
      endcase
    endfunction

    virtual function void check(scoreboard sb, framer_model m);
      bit [7:0] bad;
      bad = (what == BAD_PATTERN_BANK) ? 12 : 10;
      sb.expect_no_record(bad);
      sb.expect_record(bad + 1, 1, 0, 1);
      if (sb.lock_losses != 1 || sb.header_rejects != 1) sb.error("rejection not seen once");
      if (what == BAD_BANK_INVALID)
        foreach (sb.accepts_got[i])
        if (sb.accepts_got[i]) sb.error("header naming an invalid bank accepted");
      sb.expect_each_once(0, 8'(bad + 10));
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // CRC errors of one to three bits in long frames
  // --------------------------------------------------------------------------

  class sc_multi_bit extends scenario;
    int hit[$];

    function new(string test_name, int unsigned seed);
      super.new(test_name, seed);
    endfunction

    virtual function void build();
      add_run(0, 24, cfg.limit[0]);
      for (int k = 1; k < 24; k += 2) begin
        frame f;
        int   span;
        f    = by_seq(8'(k));
        span = f.length() - WINDOW_BEATS;
        hit.push_back(k);
        for (int e = r.range(1, 3); e > 0; e--)
        s.flip(f.start + WINDOW_BEATS + r.range(0, span - 1), r.range(0, BUS_W - 1));
      end
    endfunction

    virtual function void check(scoreboard sb, framer_model m);
      foreach (sb.got.records[i]) begin
        bit bad;
        bad = 0;
        foreach (hit[h]) if (8'(hit[h]) == sb.got.records[i].seq) bad = 1;
        if (sb.got.records[i].crc_ok == bad)
          sb.error($sformatf("SEQ %0d verdict %0b", sb.got.records[i].seq, sb.got.records[i].crc_ok
                   ));
      end
      sb.expect_each_once(0, 23);
      if (sb.lock_losses != 0) sb.error("lock lost");
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Reset inside a frame
  // --------------------------------------------------------------------------

  class sc_reset_mid_frame extends scenario;
    function new(string test_name, int unsigned seed);
      super.new(test_name, seed);
      after_reset = new();
    endfunction

    virtual function void build();
      frame f;
      add_run(0, 10, 9);
      f = make(10, 1'b1, 1'b0, 1'b0, 9);
      for (int k = 0; k < f.length() / 2; k++) s.beat(f.beats[k]);
      add_run(50, 12, 7, after_reset);
    endfunction

    virtual function void check(scoreboard sb, framer_model m);
      if (sb.got.records.size() != 12) sb.error("records after reset");
      else if (!sb.got.records[0].miss_unknown) sb.error("reference survived the reset");
      sb.expect_each_once(50, 61);
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // No beat after reset
  // --------------------------------------------------------------------------

  // A framer that has taken no beat since reset holds no frame and no sync
  // word, so idle is high and pin_state low in every cycle from the release,
  // the first one included. Three frames follow the quiet cycles.
  class sc_quiet_after_reset extends scenario;
    int quiet_cycles;

    function new(string test_name, int unsigned seed, int quiet);
      super.new(test_name, seed);
      quiet_cycles = quiet;
    endfunction

    virtual function void build();
      s.idle(quiet_cycles);
      for (int k = 0; k < 3; k++) void'(add(8'(k + 40), 1'b1, 1'b1, 1'b0, 6));
      s.idle(10);
    endfunction

    virtual function void check(scoreboard sb, framer_model m);
      int quiet;
      int mismatches;

      // Beat-free cycles from the release
      quiet = 0;
      while (quiet < sb.in_at.size() && !sb.in_at[quiet]) quiet++;
      if (quiet != quiet_cycles)
        sb.error($sformatf("%0d cycles without a beat after reset, expected %0d", quiet,
                           quiet_cycles));

      mismatches = 0;
      for (int c = 0; c < quiet; c++) begin
        if (sb.idle_at[c] !== 1'b1 || sb.pin_state_at[c] !== 1'b0) begin
          mismatches++;
          if (mismatches <= 4)
            sb.error($sformatf("cycle %0d after reset, no beat taken: idle %b, pin_state %b", c,
                               sb.idle_at[c], sb.pin_state_at[c]));
        end
      end
      if (mismatches > 4) sb.error($sformatf("%0d quiet cycles in all are wrong", mismatches));

      // Frames after the quiet cycles
      if (sb.got.records.size() != 3)
        sb.error($sformatf("%0d records, expected 3", sb.got.records.size()));
      foreach (sb.got.records[i])
      if (!sb.got.records[i].crc_ok) sb.error($sformatf("SEQ %0d failed its CRC",
                                                         sb.got.records[i].seq));
      sb.expect_each_once(40, 42);
      if (sb.lock_losses != 0) sb.error("lock lost");
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Constrained random
  // --------------------------------------------------------------------------

  class frame_knobs;
    rand int unsigned count_pick;
    rand int unsigned fault;
    rand int unsigned idle_percent;
    rand int unsigned gap;

    constraint c_count {count_pick inside {[0 : 100]};}
    constraint c_fault {
      fault dist {
        0 := 70,
        [1 : 12] :/ 30
      };
    }
    constraint c_idle {
      idle_percent dist {
        0 := 60,
        [5 : 30] :/ 40
      };
    }
    constraint c_gap {
      gap dist {
        0 := 80,
        [1 : 8] :/ 20
      };
    }
  endclass

  class sc_random extends scenario;
    int               n;
    frame_knobs       knobs;
    bit         [7:0] corrupted_seq[$];

    function new(string test_name, int unsigned seed, int frames_n);
      super.new(test_name, seed);
      n     = frames_n;
      knobs = new();
      knobs.srandom(seed);
    endfunction

    virtual function void build();
      bit [7:0] seq;
      int       left;
      bit       bank;
      seq  = 8'(r.range(0, 255));
      left = 0;
      bank = 0;
      for (int k = 0; k < n; k++) begin
        frame f;
        bit   first;
        bit   fbank;
        int   count;
        if (knobs.randomize() == 0) $fatal(1, "randomize failed");
        first = (left == 0);
        if (first) begin
          left = r.range(1, 4);
          bank = r.chance(50);
        end
        left--;
        fbank = bank;
        count = knobs.count_pick < 20 ? 0 : int'(knobs.count_pick) * cfg.limit[bank] / 100;

        case (knobs.fault)
          8: seq++;
          9: fbank = !bank;
          10: count = cfg.limit[fbank] + 1;
          default: ;
        endcase

        f = make(seq, first, left == 0, fbank, count);
        if (knobs.fault inside {6, 12} && f.payload.size() >= WINDOW_BEATS)
          f.plant(r.range(0, f.payload.size() - WINDOW_BEATS), make_header(
                  seq + 8'(r.range(1, 3)), r.chance(30), r.chance(30), r.chance(50), r.range(0, 30)
                  ));
        if (knobs.fault == 7) s.garbage(r, r.range(1, 9));
        if (knobs.gap > 0) s.idle(knobs.gap);
        s.add_frame(f, r, knobs.idle_percent);
        frames.push_back(f);

        case (knobs.fault)
          1: s.flip(f.start + r.range(WINDOW_BEATS, f.length() - 1), r.range(0, BUS_W - 1));
          2: s.flip(f.start + r.range(0, WORD_BEATS - 1), r.range(0, BUS_W - 1));
          3: s.flip(f.start + r.range(WORD_BEATS, WINDOW_BEATS - 1), r.range(0, BUS_W - 1));
          4: s.burst(r, f.start + r.range(0, f.length() - 1), r.range(1, 3 * WORD_BEATS));
          5: s.burst(r, f.start + f.length() - WORD_BEATS, WORD_BEATS);
          11: s.burst(r, f.start + f.length() - WORD_BEATS, 2 * WORD_BEATS);
          12: s.burst(r, f.start, WORD_BEATS);
          default: ;
        endcase
        if (knobs.fault inside {[1 : 5], 11, 12}) begin
          f.corrupted = 1;
          corrupted_seq.push_back(seq);
        end
        seq++;
      end
      s.idle(10);
    endfunction

    // A passing record never belongs to a corrupted frame
    virtual function void check(scoreboard sb, framer_model m);
      foreach (sb.got.records[i]) begin
        frecord_t rec;
        frame     f;
        rec = sb.got.records[i];
        if (!rec.crc_ok) continue;
        f = by_seq(rec.seq);
        if (f == null) sb.error($sformatf("passing record for SEQ %0d, never sent", rec.seq));
        else if (f.corrupted) sb.error($sformatf("passing record for corrupted SEQ %0d", rec.seq));
      end
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Inside a frame
  // --------------------------------------------------------------------------

  // Frames with idle cycles inside them, and idle gaps and beats of zero
  // between them, which form no frame. A beat taken from the first beat after a frame's header to its
  // last CRC beat is inside the frame, and no other beat is. framed marks
  // such a beat in the cycle it is taken, and framed_late, at a header's
  // accept, names the newest such beat already taken behind the header. The
  // newest beat inside a frame known up to each cycle must then be the
  // newest one taken, except in the cycles between a header and its accept.
  class sc_framed extends scenario;
    function new(string test_name, int unsigned seed);
      super.new(test_name, seed);
    endfunction

    virtual function void build();
      frame f;
      for (int k = 0; k < 8; k++) begin
        f = add(8'(k), 1'b1, 1'b1, 1'b0, (k == 3) ? 0 : 12, 30);
        if (k % 2 == 1) s.idle(r.range(1, 6));
        if (k % 3 == 2) repeat (r.range(1, 3 * WORD_BEATS)) s.beat('0);
      end
      s.idle(20);
    endfunction

    virtual function void check(scoreboard sb, framer_model m);
      bit body[];
      bit marked[];
      bit pending[];
      int newest_body;
      int newest_marked;
      int mismatches;
      body    = new[sb.in_at.size()];
      marked  = new[sb.in_at.size()];
      pending = new[sb.in_at.size()];
      foreach (s.items[i])
      if (i < sb.in_at.size() && sb.in_at[i] != s.items[i].valid) begin
        sb.error($sformatf("input sample %0d does not line up with the stream", i));
        return;
      end
      foreach (frames[i])
      for (int k = frames[i].start + WINDOW_BEATS; k < frames[i].start + frames[i].length(); k++)
      if (s.beat_item[k] < body.size()) body[s.beat_item[k]] = 1;
      foreach (sb.framed_at[c]) begin
        if (sb.framed_at[c] && sb.in_at[c]) marked[c] = 1;
        if (sb.framed_late_at[c] != 0) begin
          if (c < sb.framed_late_at[c] || !sb.in_at[c-sb.framed_late_at[c]])
            sb.error($sformatf("framed_late %0d in cycle %0d names no beat", sb.framed_late_at[c], c));
          else marked[c-sb.framed_late_at[c]] = 1;
        end
      end
      foreach (sb.accept_cycles[i])
      for (int c = sb.accept_cycles[i] - 3; c < sb.accept_cycles[i]; c++)
      if (c >= 0) pending[c] = 1;
      if (sb.accept_cycles.size() != 8)
        sb.error($sformatf("%0d headers accepted, expected 8", sb.accept_cycles.size()));
      newest_body   = -1;
      newest_marked = -1;
      mismatches    = 0;
      foreach (body[c]) begin
        if (body[c]) newest_body = c;
        if (marked[c]) newest_marked = c;
        if (!pending[c] && newest_body != newest_marked) begin
          mismatches++;
          if (mismatches <= 4)
            sb.error($sformatf("cycle %0d: newest beat inside a frame %0d, marked %0d", c,
                               newest_body, newest_marked));
        end
      end
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Pins given up
  // --------------------------------------------------------------------------

  // The pins stop and the in-system source gives them up with pins_cut after
  // more than eight quiet cycles, inside a LOCKED frame (LOCKED), inside a
  // provisional frame while the second tracker is inside frame 7 (PROV),
  // after the first beats of a sync word (SYNC), inside a header (HEADER),
  // inside a frame being adopted (ADOPT) or between frames (NONE). Frames
  // from the source follow once the framer has settled. PROV and ADOPT
  // take frame 6's false sync of sc_burst_false_sync, so the false frame
  // ends 4 + WINDOW_BEATS beats into frame 7. The LOCKED and adopted frames
  // stop before a CRC field of zero, and the header lacks a last beat of
  // zero, so that the fill beats alone would complete a passing frame or
  // header.
  typedef enum int {
    CUT_LOCKED,
    CUT_PROV,
    CUT_SYNC,
    CUT_HEADER,
    CUT_ADOPT,
    CUT_NONE
  } cut_e;

  class sc_cut extends scenario;
    cut_e     kind;
    bit [7:0] next_seq;

    function new(string test_name, int unsigned seed, cut_e cut_kind);
      super.new(test_name, seed);
      kind = cut_kind;
    endfunction

    virtual function void build();
      frame f;
      case (kind)
        CUT_LOCKED: begin
          add_run(0, 10, 12);
          f = make(10, 1'b0, 1'b1, 1'b0, 12);
          f.zero_crc();
          s.add_partial(f, f.length() - WORD_BEATS);
          frames.push_back(f);
          next_seq = 11;
        end
        CUT_PROV, CUT_ADOPT: begin
          for (int k = 0; k < 7; k++) begin
            f = make(8'(k), 1'b1, 1'b1, 1'b0, 20);
            if (k == 6) f.plant(4, make_header(8'd7, 1'b0, 1'b0, 1'b0, 20));
            s.add_frame(f, r);
            frames.push_back(f);
          end
          s.burst(r, by_seq(6).start, WORD_BEATS);
          f = make(7, 1'b1, 1'b1, 1'b0, 20);
          f.zero_crc();
          // Frame 7's header is checked before the false frame ends, which
          // ends 4 + WINDOW_BEATS beats into frame 7
          s.add_partial(f, (kind == CUT_PROV) ? WINDOW_BEATS + 2 : f.length() - WORD_BEATS);
          frames.push_back(f);
          next_seq = 8;
        end
        CUT_SYNC, CUT_HEADER: begin
          add_run(0, 10, 12);
          // A whole sync word on the 32-bit bus, where no part of one exists.
          // The header lacks its last beat, which is zero, so fill beats
          // would complete a header that passes every check.
          f = make(10, 1'b0, 1'b0, 1'b0, 12);
          if (f.header[31:24] != 8'h00) $fatal(1, "header's last byte is not zero");
          if (kind == CUT_SYNC) s.add_partial(f, (WORD_BEATS > 1) ? WORD_BEATS / 2 : 1);
          else s.add_partial(f, WINDOW_BEATS - 1);
          next_seq = 10;
        end
        default: begin
          add_run(0, 10, 12);
          next_seq = 10;
        end
      endcase
      s.idle(12);
      s.cut();
      s.idle(160);
      for (int k = 0; k < 6; k++) begin
        void'(add(next_seq + 8'(k), 1'b1, 1'b1, 1'b0, 12));
      end
      s.idle(10);
    endfunction

    function int cut_records(scoreboard sb);
      int count;
      count = 0;
      foreach (sb.got.records[i]) count += sb.got.records[i].cut;
      return count;
    endfunction

    function void expect_cut(scoreboard sb, int i, bit [7:0] seq, bit crc_ok);
      if (i < 0 || i >= sb.got.records.size()) begin
        sb.error($sformatf("no record at %0d", i));
        return;
      end
      if (!sb.got.records[i].cut || sb.got.records[i].seq != seq ||
          sb.got.records[i].crc_ok != crc_ok || sb.got.records[i].adopt)
        sb.error($sformatf(
                 "record %0d is %s, expected CUT with SEQ %0d and crc_ok %0b",
                 i,
                 record_text(
                     sb.got.records[i]
                 ),
                 seq,
                 crc_ok
                 ));
    endfunction

    virtual function void check(scoreboard sb, framer_model m);
      int at;
      case (kind)
        CUT_LOCKED: begin
          // The cut frame fails, lock holds and the next frame follows it
          at = sb.record_index(10);
          expect_cut(sb, at, 10, 0);
          sb.expect_record(11, 1, 0, 0);
          if (sb.lock_losses != 0) sb.error("lock lost at the cut");
          sb.expect_each_once(0, 16);
        end
        CUT_PROV: begin
          // A false sync with one CUT record whose missing count is zero.
          // Nothing is adopted, the reference frame stays at frame 5, so
          // frame 8 reports frames 6 and 7 missing.
          at = sb.record_index(7);
          expect_cut(sb, at, 7, 0);
          if (at >= 0 && at < sb.got.records.size() &&
              (sb.got.records[at].miss != 0 || sb.got.records[at].miss_unknown))
            sb.error("cut provisional frame has a missing count");
          foreach (sb.got.records[i])
          if (sb.got.records[i].adopt) sb.error("ADOPT record after a cut provisional frame");
          sb.expect_record(8, 1, 0, 2);
          if (sb.lock_losses != 1) sb.error("lock loss count");
          sb.expect_no_record(6);
        end
        CUT_ADOPT: begin
          // One CUT record for the adoption, no ADOPT record, then a hunt
          at = sb.record_index(7);
          expect_cut(sb, at, 7, 1);
          foreach (sb.got.records[i])
          if (sb.got.records[i].adopt) sb.error("ADOPT record for a cut adoption");
          sb.expect_record(8, 1, 0, 2);
          if (sb.lock_losses != 1) sb.error("lock loss count");
        end
        CUT_SYNC, CUT_HEADER: begin
          at = sb.record_index(9) + 1;
          expect_cut(sb, at, 0, 1);
          sb.expect_record(10, 1, 0, 0);
          if (sb.lock_losses != 1) sb.error("lock loss count");
          if (sb.header_rejects != ((kind == CUT_HEADER || WORD_BEATS == 1) ? 1 : 0))
            sb.error($sformatf("%0d header rejects", sb.header_rejects));
        end
        default: begin
          if (sb.lock_losses != 0) sb.error("lock lost");
          sb.expect_each_once(0, 15);
        end
      endcase
      if (cut_records(sb) != ((kind == CUT_NONE) ? 0 : 1))
        sb.error($sformatf("%0d CUT records", cut_records(sb)));
    endfunction
  endclass

endpackage
