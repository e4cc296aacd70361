// ============================================================================
// tb_seq.sv : shift sequencer unit testbench
// ============================================================================

module tb_seq;

  import sw_pkg::*;
  import sw_build_pkg::*;
  import tb_seq_pkg::*;

  localparam sw_cfg_t CFG = SW_CFG;
  localparam int TL = CFG.tree_levels;
  localparam int WAIT = 2 * TL + 3;
  localparam int VRD_LAT = SW_NODE_VRD_LAT;
  localparam int OUT_DEPTH = CFG.out_depth;
  localparam int REPLY_LAT = sw_reply_lat(CFG.tree_levels);
  localparam int REPLAY_DEPTH = CFG.egress_depth;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------

  logic             clk;
  logic             rst_n;
  fstream_t         in;
  bank_t      [1:0] bank;
  cmd_t             cmd;
  nstat_t           stat;
  ebeat_t           ebeat;
  eunload_t         eunload;
  ecredit_t         ecredit;
  logic       [1:0] egress_in_use;
  logic             rec_valid;
  sw_record_t       rec;
  logic       [1:0] in_use;
  logic             pattern_open;
  logic             capture_active;
  sw_events_t       events;

  initial clk = 1'b0;
  always #5 clk = !clk;

  sw_shift_seq #(
      .CFG      (CFG),
      .bank_t   (bank_t),
      .fstream_t(fstream_t),
      .cmd_t    (cmd_t),
      .unload_t (unload_t),
      .nstat_t  (nstat_t),
      .ebeat_t  (ebeat_t),
      .eunload_t(eunload_t),
      .ecredit_t(ecredit_t)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .in            (in),
      .bank          (bank),
      .cmd           (cmd),
      .stat          (stat),
      .ebeat         (ebeat),
      .eunload       (eunload),
      .ecredit       (ecredit),
      .egress_in_use (egress_in_use),
      .rec_valid     (rec_valid),
      .rec           (rec),
      .in_use        (in_use),
      .pattern_open  (pattern_open),
      .capture_active(capture_active),
      .events        (events)
  );

  // --------------------------------------------------------------------------
  // Scenario state
  // --------------------------------------------------------------------------

  typedef struct {
    sw_record_t rec;
    int         vidx;
    bit         capture;
    int         capidx;
    bit         ovr_either;
  } exp_rec_t;

  // One payload beat of a delivered frame, in the order of its unload
  typedef struct {
    bit bank;
    int phase;
    int psn;
    bit has_next;
    bit done;
    int drive;
    int frame;
  } exp_unload_t;

  typedef struct packed {
    int frame_ok;
    int crc_err;
    int overrun;
    int adopted;
    int missing;
    int miss_add;
    int capture;
    int timeout;
    int suppressed;
    int abandoned;
  } ev_count_t;

  tb_scenario_t       sc;
  tb_generator        gen;
  tb_tracker          trk;
  tb_rng              node_rng;
  tb_rng              egress_rng;
  bit                 running;
  int                 cyc;
  int                 drive_idx;
  int                 errors;
  int                 passed;
  int                 failed;

  // Command scoreboard
  int                 fi;
  bit                 started;
  int                 sent;
  bit                 start_inv_exp;
  bit                 start_inv_seen;
  int                 vcount;
  int                 capcount;
  bit                 window_open;
  int                 window_start;
  int                 last_capture_cyc;
  int                 overrun_frames;
  int                 refused_frames;
  int                 conflict_frames;
  int                 pair_cmds;
  int                 unload_pairs;
  exp_rec_t           exp_recs         [      $];
  ev_count_t          ev_exp;
  ev_count_t          ev_got;
  int                 shift_cyc        [int];
  bit                 skip_claim       [int];
  int                 held             [      $];
  int                 first_unload     [int];

  // Node model
  cmd_t               cmd_pipe         [     TL];
  nstat_t             stat_pipe        [     TL];
  bit                 cmp_q            [VRD_LAT];
  bit                 busy_o;
  bit                 timeout_o;
  int                 hs_wait;
  int                 hs_len;
  bit                 hs_timeout;
  bit                 unload_valid;
  int                 node_frames;
  int                 node_vcount;
  int                 node_capcount;
  bit                 cmp_by_v         [int];
  bit                 cap_to           [int];

  // Egress model
  ebeat_t             exp_ebeats       [      $];
  exp_unload_t        exp_unloads      [      $];
  int                 unload_seen;
  int                 issued_total;
  int                 credit_total;
  int                 out_fill;
  int                 out_pipe         [      $];
  int                 ebeat_payload;
  int                 unload_hist      [      $];
  int                 replay_peak;
  int                 beat_peak;
  int                 egress_fi;
  int                 seq_frames       [      2];
  int                 seq_frames_hist  [      2] [2];
  logic         [1:0] in_use_drive_hist[      2];

  task automatic fail(string msg);
    errors++;
    if (errors <= 10) $display("[%0t] %s: ERROR %s", $time, sc.name, msg);
  endtask

  function automatic int psn_diff(int a, int b);
    return (a - b + PSN_MOD) % PSN_MOD;
  endfunction

  function automatic bit frame_fails(int index);
    int unsigned h;
    h = int'(index) * 32'h9E37_79B1 + sc.seed;
    return (h[15:8] % 100) < sc.fail_pct;
  endfunction

  // --------------------------------------------------------------------------
  // Driver
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    if (running && drive_idx < gen.cycles.size()) begin
      in <= gen.cycles[drive_idx];
      drive_idx <= drive_idx + 1;
    end else begin
      in <= '0;
    end
  end

  // --------------------------------------------------------------------------
  // Command scoreboard
  // --------------------------------------------------------------------------

  function automatic sw_record_t make_rec(tb_frame f, bit overrun, sw_cap_e cap);
    sw_record_t r;
    r           = '0;
    r.seq       = f.seq;
    r.crc_error = !f.crc_ok;
    r.overrun   = overrun;
    r.adopt     = f.adopt;
    r.miss      = (f.miss_unknown || f.miss > 15) ? 4'd15 : f.miss[3:0];
    r.cap       = cap;
    return r;
  endfunction

  task automatic count_record(tb_frame f);
    ev_exp.frame_ok += f.crc_ok ? 1 : 0;
    ev_exp.crc_err += f.crc_ok ? 0 : 1;
    ev_exp.adopted += f.adopt ? 1 : 0;
    ev_exp.missing += ((f.miss != 0) || f.miss_unknown) ? 1 : 0;
    ev_exp.miss_add += f.miss_unknown ? 1 : int'(f.miss);
  endtask

  function automatic bit end_matches(cmd_t c, end_result_t er);
    return c.commit == er.commit && c.invalidate == er.invalidate && c.capture == er.capture;
  endfunction

  // The end of a frame. The overrun of a frame whose beats were all sent is
  // not visible in the command, so the verdict fields tell it apart, and the
  // record decides where both readings give the same fields.
  task automatic check_verdict(cmd_t c, tb_frame f);
    tb_tracker   t0;
    tb_tracker   t1;
    end_result_t er0;
    end_result_t er1;
    end_result_t er;
    exp_rec_t    e;
    bit          ovr;
    bit          either;
    bit          m0;
    bit          m1;
    t0 = trk.copy();
    t1 = trk.copy();
    er0 = t0.finish(f, 0);
    er1 = t1.finish(f, 1);
    m0 = end_matches(c, er0);
    m1 = end_matches(c, er1);
    either = 0;
    if (sent < f.nbeats) begin
      ovr = 1;
      if (!m1) fail($sformatf("verdict fields of overrun seq %0d", f.seq));
    end else if (m0 && m1) begin
      ovr    = 0;
      either = 1;
    end else if (m0) begin
      ovr = 0;
    end else if (m1) begin
      ovr = 1;
    end else begin
      ovr = 0;
      fail($sformatf("verdict fields of seq %0d", f.seq));
    end
    trk = ovr ? t1 : t0;
    er  = ovr ? er1 : er0;

    // A refused frame takes its frame start with the verdict. An overrun
    // with every beat sent after an earlier frame start is a second capture,
    // and so is a LAST frame whose last payload beat alone overran.
    if (ovr && f.last && f.nbeats > 0 && sent == f.nbeats - 1 && !c.frame && er0.capture &&
        last_capture_cyc >= f.eof_idx - 16) begin
      conflict_frames++;
    end else if (ovr && c.frame) begin
      if (er0.capture && last_capture_cyc >= f.eof_idx + 3) begin
        conflict_frames++;
      end else begin
        refused_frames++;
        if (sent != 0) fail($sformatf("refused seq %0d sent beats", f.seq));
        if (sc.check_early_run && f.nbeats > 2 * OUT_DEPTH && !(first_unload.exists(
                fi
            ) && first_unload[fi] < cyc))
          fail($sformatf(
               "run of refused seq %0d waited for its control item (eof %0d, verdict %0d, first unload %0d)",
               f.seq,
               f.eof_idx,
               cyc,
               first_unload.exists(
                   fi
               ) ? first_unload[fi] : -1
               ));
      end
    end else if (ovr && sent == f.nbeats) begin
      if (!er0.capture) fail($sformatf("overrun of seq %0d without cause", f.seq));
      if (last_capture_cyc < f.eof_idx + 3)
        fail($sformatf("capture of seq %0d suppressed with no capture waiting", f.seq));
      conflict_frames++;
    end
    if (!ovr && er0.capture && last_capture_cyc >= f.eof_idx + 14)
      fail($sformatf("seq %0d queued a second capture", f.seq));

    ev_exp.suppressed += er.suppress ? 1 : 0;
    if (er.record) begin
      e.rec        = make_rec(f, ovr, er.cap);
      e.vidx       = vcount;
      e.capture    = er.capture;
      e.capidx     = capcount;
      e.ovr_either = either;
      exp_recs.push_back(e);
      count_record(f);
      if (!either) ev_exp.overrun += ovr ? 1 : 0;
    end
    overrun_frames += ovr ? 1 : 0;
  endtask

  task automatic check_cmd(cmd_t c);
    tb_frame       f;
    start_result_t sr;
    exp_rec_t      e;
    bit            shift_part;
    shift_part = c.frame || (c.nbeats != 0) || c.verdict || c.invalidate || c.capture;
    if (!shift_part) return;
    if (window_open) fail("shift part during the capture window");
    f = (fi < gen.frames.size()) ? gen.frames[fi] : null;

    // Frame start
    if (c.frame) begin
      if (f == null || f.adopt || started) begin
        fail("unexpected frame start");
        return;
      end
      if (c.first != f.first || c.bank != f.bank) fail("frame start fields");
      sr = trk.start(f);
      ev_exp.abandoned += sr.abandon ? 1 : 0;
      start_inv_exp  = sr.invalidate;
      start_inv_seen = 0;
      started        = 1;
      sent           = 0;
    end

    // Beats
    if (c.nbeats != 0) begin
      int n;
      bit ends_ref;
      bit next_ref;
      n = int'(c.nbeats);
      if (!started || f == null) begin
        fail("beat outside a frame");
        return;
      end
      if (start_inv_exp && !start_inv_seen) fail("beat before the frame start invalidate");
      if (sent + n > f.nbeats) begin
        fail("more beats than the frame holds");
        return;
      end
      for (int b = 0; b < n; b++) begin
        if (c.data[b*BUS_W+:BUS_W] != f.payload[sent+b])
          fail($sformatf("beat %0d of seq %0d data", sent + b, f.seq));
      end
      if (n == 2) begin
        pair_cmds++;
        if (f.ends[sent] && f.ends[sent+1]) fail("two packet ends in one command");
        ends_ref = f.ends[sent] || f.ends[sent+1];
        next_ref = f.ends[sent] ? 1'b1 : f.has_next[sent+1];
      end else begin
        ends_ref = f.ends[sent];
        next_ref = f.has_next[sent];
      end
      if (int'(c.phase) != f.phase[sent] || int'(c.psn) != f.psn[sent])
        fail($sformatf(
             "phase/psn %0d/%0d, expected %0d/%0d", c.phase, c.psn, f.phase[sent], f.psn[sent]));
      if (c.ends != ends_ref) fail("ends flag");
      if (ends_ref && c.has_next != next_ref) fail("has_next flag");
      if (c.ends) begin
        int p;
        p = int'(c.psn);
        foreach (held[i])
        if (psn_diff(p, held[i]) >= SW_WINDOW)
          fail($sformatf("packet %0d shifted while packet %0d is held", p, held[i]));
        if (skip_claim.exists(p)) fail($sformatf("packet %0d shifted after a skipped unload", p));
        shift_cyc[p] = cyc;
        held.push_back(p);
      end
      sent += n;
    end

    // Verdict
    if (c.verdict) begin
      if (!started) begin
        fail("verdict outside a frame");
        return;
      end
      if (start_inv_exp && !start_inv_seen && !(c.frame && c.invalidate))
        fail("frame start invalidate missing");
      check_verdict(c, f);
      vcount++;
      if (c.capture) begin
        capcount++;
        window_open      = 1;
        window_start     = cyc;
        last_capture_cyc = cyc;
      end
      started = 0;
      fi++;
    end else if (c.invalidate) begin
      if (c.frame && c.nbeats == 0) begin
        if (!start_inv_exp) fail("unexpected frame start invalidate");
        start_inv_seen = 1;
      end else if (!c.frame && !started && c.nbeats == 0 && f != null && f.adopt) begin
        end_result_t er;
        sr = trk.start(f);
        er = trk.finish(f, 0);
        ev_exp.abandoned += sr.abandon ? 1 : 0;
        ev_exp.suppressed += er.suppress ? 1 : 0;
        e.rec        = make_rec(f, 0, er.cap);
        e.vidx       = -1;
        e.capture    = 0;
        e.capidx     = 0;
        e.ovr_either = 0;
        exp_recs.push_back(e);
        count_record(f);
        fi++;
      end else begin
        fail("unexpected invalidate");
      end
    end
    if (c.capture && !c.verdict) fail("capture without verdict");
  endtask

  // Unload beats of a command, in order, against the delivered payload
  task automatic check_unloads(cmd_t c);
    int n;
    n = 0;
    for (int i = 0; i < 2; i++) begin
      unload_t     u;
      exp_unload_t x;
      u = c.unload[i];
      if (!u.valid) continue;
      n++;
      if (exp_unloads.size() == 0) begin
        fail("unload beyond the delivered payload");
        continue;
      end
      x = exp_unloads.pop_front();
      unload_seen++;
      if (!first_unload.exists(x.frame)) first_unload[x.frame] = cyc;
      if (u.bank != x.bank || int'(u.phase) != x.phase || int'(u.psn) != x.psn ||
          u.has_next != x.has_next || u.done != x.done)
        fail($sformatf(
             "unload %0d bank/phase/psn/next/done %0d/%0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d/%0d",
             unload_seen,
             u.bank,
             u.phase,
             u.psn,
             u.has_next,
             u.done,
             x.bank,
             x.phase,
             x.psn,
             x.has_next,
             x.done
             ));
      if (cyc <= x.drive + 4)
        fail($sformatf("unload of packet %0d before its beat arrived", x.psn));
      for (int k = 0; k < (x.has_next ? 2 : 1); k++) begin
        int q;
        q = (x.psn + k) % PSN_MOD;
        if (u.shifted[k]) begin
          if (!shift_cyc.exists(q)) fail($sformatf("unload of packet %0d before its shift", q));
        end else begin
          if (shift_cyc.exists(q)) fail($sformatf("shifted packet %0d unloaded as skipped", q));
          skip_claim[q] = 1;
        end
      end
      if (u.done && u.shifted[0]) begin
        if (held.size() == 0 || held[0] != x.psn)
          fail($sformatf("done of packet %0d out of order", x.psn));
        else void'(held.pop_front());
      end
    end
    if (n == 2) unload_pairs++;
    if (c.unload[1].valid && !c.unload[0].valid) fail("unload 1 without unload 0");
    if (int'(eunload.count) != n)
      fail($sformatf("eunload.count %0d for %0d beats", eunload.count, n));
    issued_total += n;
  endtask

  always @(posedge clk) begin
    if (running) begin
      cyc <= cyc + 1;
      check_cmd(cmd);
      check_unloads(cmd);
      if (held.size() > SW_WINDOW) fail("more than four packets held");
      if (capture_active != window_open) fail("capture_active differs from the window");
      if (window_open && (cyc >= window_start + WAIT) && !stat.busy) window_open = 0;
    end
  end

  // --------------------------------------------------------------------------
  // Node model and status merge
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    cmd_t n;
    bit   busy_next;
    if (!running) begin
      for (int i = 0; i < TL; i++) begin
        cmd_pipe[i]  <= '0;
        stat_pipe[i] <= '0;
      end
      for (int i = 0; i < VRD_LAT; i++) cmp_q[i] <= 0;
      busy_o    <= 0;
      timeout_o <= 0;
    end else begin
      n = cmd_pipe[TL-1];
      for (int i = TL - 1; i > 0; i--) cmd_pipe[i] <= cmd_pipe[i-1];
      cmd_pipe[0] <= cmd;

      if (n.frame) node_frames++;
      if (n.nbeats != 0 && n.ends && (hs_wait > 0 || hs_len > 0))
        fail("node shifted during its capture handshake");
      for (int i = VRD_LAT - 1; i > 0; i--) cmp_q[i] <= cmp_q[i-1];
      cmp_q[0] <= 0;
      if (n.verdict) begin
        bit cmp;
        cmp = n.commit && unload_valid && frame_fails(node_frames);
        cmp_by_v[node_vcount] = cmp;
        node_vcount++;
        cmp_q[0] <= cmp;
      end
      if (n.invalidate) unload_valid = 0;
      if (n.capture) begin
        hs_wait               = node_rng.range(1, 2) - 1;
        hs_timeout            = node_rng.chance(sc.timeout_pct);
        hs_len                = hs_timeout ? node_rng.range(12, 19) : node_rng.range(3, 11);
        cap_to[node_capcount] = hs_timeout;
        node_capcount++;
        timeout_o <= 0;
      end
      busy_next = 0;
      if (hs_wait > 0) hs_wait--;
      else if (hs_len > 0) begin
        busy_next = 1;
        hs_len--;
        if (hs_len == 0) begin
          if (hs_timeout) timeout_o <= 1;
          else unload_valid = 1;
        end
      end
      busy_o                <= busy_next;

      stat_pipe[0].busy     <= busy_o;
      stat_pipe[0].timeout  <= timeout_o;
      stat_pipe[0].cmp_fail <= cmp_q[VRD_LAT-1];
      for (int i = 1; i < TL; i++) stat_pipe[i] <= stat_pipe[i-1];
    end
  end

  assign stat = stat_pipe[TL-1];

  // --------------------------------------------------------------------------
  // Egress model
  // --------------------------------------------------------------------------

  // The send side drains the output queue at one beat per cycle while it is
  // ready. The stall modes stand in for a send side that waits, which the
  // real egress does only for a record or a frame end.
  function automatic bit egress_ready();
    case (sc.egress_mode)
      1: return egress_rng.chance(75);
      2: return (cyc % 400) >= 150;
      4: return (cyc % 700) >= 350;
      5: return cyc < sc.stall_from || cyc >= sc.stall_from + sc.stall_len;
      default: return 1;
    endcase
  endfunction

  always @(posedge clk) begin
    if (!running) begin
      ecredit       <= '0;
      egress_in_use <= '0;
    end else begin
      int arrived;
      int replay;

      // Stream from the ingest
      if (ebeat.beat) begin
        ebeat_t x;
        if (exp_ebeats.size() == 0) begin
          fail("egress beat not expected");
        end else begin
          x = exp_ebeats.pop_front();
          if (ebeat.kind != x.kind || ebeat.sof != x.sof || ebeat.eof != x.eof ||
              ebeat.data != x.data)
            fail("egress beat content");
          if (ebeat.sof && (ebeat.seq != x.seq || ebeat.prov != x.prov || ebeat.empty != x.empty))
            fail("egress frame fields");
          if (ebeat.last_payload != x.last_payload) fail("egress last_payload flag");
          if (x.kind == SW_KIND_PAYLOAD) ebeat_payload++;
          if (ebeat.sof) seq_frames[gen_bank_of()]--;
        end
      end

      // Output queue and credit
      out_pipe.push_back(int'(eunload.count));
      arrived = 0;
      if (out_pipe.size() > REPLY_LAT + SW_EGRESS_MERGE_LAT) arrived = out_pipe.pop_front();
      out_fill += arrived;
      if (issued_total - credit_total > OUT_DEPTH)
        fail($sformatf(
             "%0d unload beats hold credit, above %0d", issued_total - credit_total, OUT_DEPTH));
      ecredit.credit <= 0;
      if (out_fill > 0 && egress_ready()) begin
        out_fill--;
        credit_total++;
        ecredit.credit <= 1;
      end

      // Replay queue, freed by the merge
      unload_hist.push_back(issued_total);
      if (unload_hist.size() > REPLY_LAT) void'(unload_hist.pop_front());
      replay = ebeat_payload - unload_hist[0];
      if (replay > replay_peak) replay_peak = replay;
      if (sc.check_replay && replay > REPLAY_DEPTH)
        fail($sformatf("replay queue holds %0d beats, above %0d", replay, REPLAY_DEPTH));
      if (dut.beat_count > beat_peak) beat_peak = dut.beat_count;

      // Queue depths, read at the queues against the configuration
      if (int'(dut.beat_count) > int'(CFG.beat_fifo_depth)) fail("stimulus FIFO overflow");
      if (int'(dut.ctrl_count) > int'(CFG.ctrl_depth)) fail("control queue overflow");
      if (int'(dut.unload_count) > int'(CFG.unload_depth)) fail("unload queue overflow");

      // Banks in use
      for (int b = 0; b < 2; b++) begin
        if (in_use_drive_hist[1][b] && !in_use[b]) fail("egress in_use not passed on");
        if (seq_frames_hist[0][b] > 0 && seq_frames_hist[1][b] > 0 && !in_use[b])
          fail("bank not in use while its frame is in the sequencer");
        seq_frames_hist[1][b] = seq_frames_hist[0][b];
        seq_frames_hist[0][b] = seq_frames[b];
      end
      in_use_drive_hist[1] = in_use_drive_hist[0];
      in_use_drive_hist[0] = {egress_rng.chance(5), egress_rng.chance(5)};
      egress_in_use <= in_use_drive_hist[0];
    end
  end

  // Frames driven and not yet at the egress, per bank
  function automatic int gen_bank_of();
    while (egress_fi < gen.frames.size() && gen.frames[egress_fi].adopt) egress_fi++;
    if (egress_fi >= gen.frames.size()) return 0;
    egress_fi++;
    return gen.frames[egress_fi-1].bank;
  endfunction

  always @(posedge clk) begin
    if (running && in.desc_valid && !in.desc.adopt) seq_frames[in.desc.bank]++;
  end

  // --------------------------------------------------------------------------
  // Records and events
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    if (running) begin
      if (rec_valid) begin
        exp_rec_t   e;
        sw_record_t r;
        if (exp_recs.size() == 0) begin
          fail("record not expected");
        end else begin
          e = exp_recs.pop_front();
          r = e.rec;
          if (e.vidx >= 0 && cmp_by_v.exists(e.vidx)) r.cmp_fail = cmp_by_v[e.vidx];
          if (e.capture)
            r.cap = (cap_to.exists(
              e.capidx
            ) && cap_to[e.capidx]) ? SW_CAP_TIMEOUT : SW_CAP_CAPTURED;
          if (e.ovr_either) begin
            r.overrun = rec.overrun;
            ev_exp.overrun += rec.overrun ? 1 : 0;
            if (rec.overrun) begin
              refused_frames++;
              overrun_frames++;
            end
          end
          if (rec != r) fail($sformatf("record %h, expected %h", rec, r));
        end
      end
      ev_got.frame_ok += events.frame_ok;
      ev_got.crc_err += events.crc_err;
      ev_got.overrun += events.overrun;
      ev_got.adopted += events.adopted;
      ev_got.missing += events.missing;
      ev_got.miss_add += int'(events.miss_add);
      ev_got.capture += events.capture;
      ev_got.timeout += events.timeout;
      ev_got.suppressed += events.suppressed;
      ev_got.abandoned += events.abandoned;
      if (events.lock_loss || events.hdr_reject || events.rec_ovf || events.bank_done)
        fail("event the sequencer does not own");
    end
  end

  // --------------------------------------------------------------------------
  // Scenario run
  // --------------------------------------------------------------------------

  task automatic build_expected();
    int bi;
    int pi;
    int payload_drive[$];
    bi = 0;
    exp_ebeats.delete();
    exp_unloads.delete();

    // Drive cycle of every payload beat, in order
    foreach (gen.cycles[i])
      if (gen.cycles[i].beat && gen.cycles[i].kind == SW_KIND_PAYLOAD) payload_drive.push_back(i);
    pi = 0;

    foreach (gen.frames[i]) begin
      tb_frame f;
      f = gen.frames[i];
      if (f.adopt) continue;
      for (int b = 0; b < 3 * int'(FIELD_BEATS) + f.nbeats; b++) begin
        ebeat_t x;
        x      = '0;
        x.beat = 1;
        x.seq  = f.seq;
        x.prov = f.prov;
        if (b < 2 * int'(FIELD_BEATS)) begin
          x.kind  = (b < int'(FIELD_BEATS)) ? SW_KIND_SYNC : SW_KIND_HEADER;
          x.sof   = (b == 0);
          x.empty = (b == 0) && (f.count == 0);
        end else if (b < 2 * int'(FIELD_BEATS) + f.nbeats) begin
          int          k;
          exp_unload_t u;
          k              = b - 2 * int'(FIELD_BEATS);
          x.kind         = SW_KIND_PAYLOAD;
          x.data         = f.payload[k];
          x.last_payload = (k == f.nbeats - 1);
          u.bank         = f.bank;
          u.phase        = f.phase[k];
          u.psn          = f.psn[k];
          u.has_next     = f.has_next[k];
          u.done         = f.ends[k];
          u.drive        = payload_drive[pi];
          u.frame        = i;
          pi++;
          exp_unloads.push_back(u);
        end else begin
          x.kind = SW_KIND_CRC;
          x.eof  = (b == 3 * int'(FIELD_BEATS) + f.nbeats - 1);
        end
        exp_ebeats.push_back(x);
      end
    end

    // Data of sync, header and CRC beats come from the schedule
    foreach (gen.cycles[i]) begin
      if (gen.cycles[i].beat) begin
        exp_ebeats[bi].data = gen.cycles[i].data;
        bi++;
      end
    end
  endtask

  task automatic run_scenario(tb_scenario_t s);
    int limit;
    bit done;
    sc  = s;
    gen = new(s);
    gen.make_frames();
    gen.make_cycles();
    trk = new();
    trk.reset();
    trk.patlen[0] = s.patlen[0];
    trk.patlen[1] = s.patlen[1];
    node_rng      = new(s.seed * 7 + 1);
    egress_rng    = new(s.seed * 13 + 5);
    build_expected();

    errors           = 0;
    cyc              = 0;
    drive_idx        = 0;
    fi               = 0;
    started          = 0;
    vcount           = 0;
    capcount         = 0;
    window_open      = 0;
    window_start     = -100;
    last_capture_cyc = -100;
    overrun_frames   = 0;
    refused_frames   = 0;
    conflict_frames  = 0;
    pair_cmds        = 0;
    unload_pairs     = 0;
    exp_recs.delete();
    ev_exp = '{default: 0};
    ev_got = '{default: 0};
    shift_cyc.delete();
    skip_claim.delete();
    held.delete();
    first_unload.delete();
    hs_wait       = 0;
    hs_len        = 0;
    hs_timeout    = 0;
    unload_valid  = 0;
    node_frames   = 0;
    node_vcount   = 0;
    node_capcount = 0;
    cmp_by_v.delete();
    cap_to.delete();
    unload_seen  = 0;
    issued_total = 0;
    credit_total = 0;
    out_fill     = 0;
    out_pipe.delete();
    ebeat_payload = 0;
    unload_hist.delete();
    replay_peak = 0;
    beat_peak   = 0;
    egress_fi   = 0;
    for (int b = 0; b < 2; b++) begin
      seq_frames[b]         = 0;
      seq_frames_hist[0][b] = 0;
      seq_frames_hist[1][b] = 0;
    end
    in_use_drive_hist[0] = '0;
    in_use_drive_hist[1] = '0;

    bank                 = '0;
    bank[0].valid        = 1;
    bank[0].plen         = PLEN_W'(s.plen[0]);
    bank[0].patlen       = 16'(s.patlen[0]);
    bank[0].limit        = 12'd4095;
    bank[1].valid        = 1;
    bank[1].plen         = PLEN_W'(s.plen[1]);
    bank[1].patlen       = 16'(s.patlen[1]);
    bank[1].limit        = 12'd4095;

    rst_n                = 1'b0;
    running              = 0;
    repeat (4) @(posedge clk);

    // The first beat can meet the first clock edge after reset
    if (s.first_cycle) begin
      #1 rst_n = 1'b1;
      running   = 1;
      in        = gen.cycles[0];
      drive_idx = 1;
    end else begin
      #1 rst_n = 1'b1;
      @(posedge clk);
      #1 running = 1;
    end

    limit = gen.cycles.size() + 20000;
    done  = 0;
    while (!done && cyc < limit && !(s.abort_at > 0 && cyc >= s.abort_at)) begin
      @(posedge clk);
      done = (drive_idx >= gen.cycles.size()) && (fi == gen.frames.size()) &&
          (exp_recs.size() == 0) && (exp_ebeats.size() == 0) && (exp_unloads.size() == 0) &&
          (issued_total == credit_total) && !window_open;
    end

    // Reset in mid-traffic, between clock edges, with the queues full
    if (s.abort_at > 0 && !done) begin
      #3 rst_n = 1'b0;
      running = 0;
      repeat (2) @(posedge clk);
      #1;
      if (cmd != '0 || ebeat.beat || eunload.count != '0 || rec_valid || in_use != '0 ||
          capture_active || pattern_open || events != '0)
        fail("outputs not idle in reset");
      if (dut.beat_count != '0 || dut.ctrl_count != '0 || dut.unload_count != '0)
        fail("queues not empty in reset");
      $display("%s: reset at cycle %0d after %0d frames, %0d overruns, %0d unloads, %0d errors",
               s.name, cyc, fi, overrun_frames, unload_seen, errors);
      if (errors == 0 && overrun_frames != 0 && unload_seen != 0) passed++;
      else failed++;
      return;
    end

    repeat (20) @(posedge clk);
    #1 running = 0;

    if (!done)
      fail($sformatf(
           "watchdog: frame %0d of %0d, %0d records, %0d unloads and %0d credits left",
           fi,
           gen.frames.size(),
           exp_recs.size(),
           exp_unloads.size(),
           issued_total - credit_total
           ));
    ev_exp.capture = capcount;
    foreach (cap_to[i]) ev_exp.timeout += cap_to[i] ? 1 : 0;
    if (ev_got != ev_exp) begin
      fail($sformatf(
           "events ok %0d/%0d crc %0d/%0d ovr %0d/%0d adopt %0d/%0d miss %0d/%0d",
           ev_got.frame_ok,
           ev_exp.frame_ok,
           ev_got.crc_err,
           ev_exp.crc_err,
           ev_got.overrun,
           ev_exp.overrun,
           ev_got.adopted,
           ev_exp.adopted,
           ev_got.missing,
           ev_exp.missing
           ));
      fail($sformatf(
           "events add %0d/%0d cap %0d/%0d to %0d/%0d sup %0d/%0d aband %0d/%0d",
           ev_got.miss_add,
           ev_exp.miss_add,
           ev_got.capture,
           capcount,
           ev_got.timeout,
           ev_exp.timeout,
           ev_got.suppressed,
           ev_exp.suppressed,
           ev_got.abandoned,
           ev_exp.abandoned
           ));
    end
    if (s.expect_overrun && overrun_frames == 0) fail("no overrun although the egress stalled");
    if (s.expect_no_overrun && overrun_frames != 0)
      fail($sformatf("%0d overruns at full rate", overrun_frames));
    if (!s.expect_overrun && !s.allow_overrun && refused_frames != 0)
      fail($sformatf("%0d frames refused", refused_frames));
    if (s.expect_conflict && (conflict_frames == 0 || capcount < 2))
      fail("no capture suppressed behind a waiting one, or none captured after it");
    if (s.expect_pairs && pair_cmds == 0) fail("no two-beat command seen");
    if (s.expect_pairs && unload_pairs == 0) fail("no two-beat unload seen");

    $display(
        "%s: %0d frames, %0d captures, %0d overruns (%0d refused, %0d second captures), %0d pairs, %0d unload pairs, FIFO peak %0d, replay peak %0d, %0d cycles, %0d errors",
        s.name, gen.frames.size(), capcount, overrun_frames, refused_frames, conflict_frames,
        pair_cmds, unload_pairs, beat_peak, replay_peak, cyc, errors);
    if (errors == 0) passed++;
    else failed++;
  endtask

  function automatic tb_scenario_t base(string name, int seed);
    tb_scenario_t s;
    s.name              = name;
    s.seed              = seed;
    s.frames            = 40;
    s.plen[0]           = BUS_W + 3;
    s.plen[1]           = 2 * BUS_W;
    s.patlen[0]         = 6;
    s.patlen[1]         = 9;
    s.max_gap           = 3;
    s.max_frame_packets = 8;
    return s;
  endfunction

  initial begin
    tb_scenario_t s;
    rst_n = 1'b0;
    running = 0;
    passed = 0;
    failed = 0;

    s = base("single_frames", 11);
    run_scenario(s);

    s               = base("idle_gaps", 12);
    s.plen[0]       = 3 * BUS_W / 2 + 1;
    s.plen[1]       = 5 * BUS_W;
    s.patlen[0]     = 20;
    s.inner_gap_pct = 20;
    s.max_gap       = 6;
    run_scenario(s);

    s             = base("crc_errors", 13);
    s.crc_err_pct = 25;
    s.fail_pct    = 50;
    run_scenario(s);

    s          = base("missing_frames", 14);
    s.miss_pct = 25;
    s.fail_pct = 50;
    run_scenario(s);

    s               = base("false_sync_adopt", 15);
    s.prov_fail_pct = 25;
    s.orphan_pct    = 10;
    run_scenario(s);

    s               = base("bad_totals_orphans", 16);
    s.bad_total_pct = 40;
    s.orphan_pct    = 25;
    s.cut_pct       = 30;
    run_scenario(s);

    s                   = base("overrun", 17);
    s.frames            = 30;
    s.plen[0]           = 2 * BUS_W + 5;
    s.plen[1]           = BUS_W;
    s.patlen[0]         = 300;
    s.patlen[1]         = 200;
    s.egress_mode       = 2;
    s.expect_overrun    = 1;
    s.expect_pairs      = 1;
    s.fail_pct          = 30;
    s.min_frame_packets = 40;
    run_scenario(s);

    s             = base("capture_timeouts", 18);
    s.timeout_pct = 50;
    s.fail_pct    = 50;
    run_scenario(s);

    s                 = base("p_equals_w", 19);
    s.plen[0]         = BUS_W;
    s.plen[1]         = BUS_W;
    s.patlen[0]       = 5;
    s.patlen[1]       = 12;
    s.max_gap         = 0;

    // The tester leaves the capture window budget idle after every LAST
    // frame when P is below 3W/2
    s.idle_after_last = 32;
    run_scenario(s);

    s                   = base("full_rate", 20);
    s.frames            = 12;
    s.plen[0]           = 3 * BUS_W / 2;
    s.plen[1]           = 2 * BUS_W;
    s.patlen[0]         = 180;
    s.patlen[1]         = 140;
    s.max_gap           = 0;
    s.egress_mode       = 3;
    s.expect_no_overrun = 1;
    s.expect_pairs      = 1;
    run_scenario(s);

    s                 = base("random_mix", 21);
    s.frames          = 80;
    s.plen[0]         = BUS_W + 1;
    s.plen[1]         = 3 * BUS_W;
    s.patlen[0]       = 15;
    s.patlen[1]       = 7;
    s.crc_err_pct     = 8;
    s.miss_pct        = 8;
    s.prov_fail_pct   = 6;
    s.bad_total_pct   = 10;
    s.orphan_pct      = 8;
    s.cut_pct         = 10;
    s.inner_gap_pct   = 10;
    s.timeout_pct     = 20;
    s.fail_pct        = 40;
    s.egress_mode     = 1;
    s.idle_after_last = 32;
    run_scenario(s);

    s                = base("short_frames_long_stall", 22);
    s.frames         = 60;
    s.patlen[0]      = 120;
    s.patlen[1]      = 80;
    s.egress_mode    = 4;
    s.expect_overrun = 1;
    run_scenario(s);

    // A skip inside the second packet of P_MAX frames, with beats of the
    // skipped packet already queued
    s                = base("skip_after_queued_beats", 23);
    s.plen[0]        = int'(CFG.packet_max);
    s.patlen[0]      = 2;
    s.egress_mode    = 5;
    s.stall_from     = 100;
    s.stall_len      = 900;
    s.expect_overrun = 1;
    for (int i = 0; i < 8; i++) s.fixed.push_back('{1, 1, 0, 2, 0, -1, 0});
    run_scenario(s);

    // The tester idles inside a frame after its overrun, while its run is
    // already at the head of the unload queue
    s                = base("idle_after_overrun", 24);
    s.plen[0]        = BUS_W;
    s.patlen[0]      = 1000;
    s.egress_mode    = 5;
    s.stall_from     = 0;
    s.stall_len      = 500;
    s.expect_overrun = 1;
    // The output credit and the stimulus FIFO fill after about 256 beats,
    // so the idle stretch starts after the overrun
    s.fixed.push_back('{1, 1, 0, 1000, 0, 400, 300});
    run_scenario(s);

    // Short frames fill the control queue behind a stall, so a long frame is
    // refused and its run must leave before its control item
    s                 = base("refused_long_frame", 25);
    s.plen[0]         = BUS_W;
    s.patlen[0]       = (BUS_W == 32) ? 500 : 385;
    s.patlen[1]       = 150;
    s.egress_mode     = 5;
    s.stall_from      = 20;
    s.stall_len       = (BUS_W == 32) ? 1680 : 1180;
    s.expect_overrun  = 1;
    s.check_replay    = 1;
    s.check_early_run = 1;
    s.fixed.push_back('{1, 1, 1, 150, 0, -1, 0});
    for (int i = 0; i < ((BUS_W == 32) ? 220 : 60); i++) s.fixed.push_back('{0, 0, 0, 0, 0, -1, 0});
    s.fixed.push_back('{1, 1, 0, s.patlen[0], 0, -1, 0});
    run_scenario(s);

    // A capture after a P_MAX pattern, then a FIRST frame of short packets in
    // the other bank back to back
    s                   = base("bank_switch_backlog", 26);
    s.plen[0]           = int'(CFG.packet_max);
    s.plen[1]           = (BUS_W == 32) ? 48 : 12;
    s.patlen[0]         = 2;
    s.patlen[1]         = 400;
    s.expect_no_overrun = 1;
    s.check_replay      = 1;
    s.fixed.push_back('{1, 1, 0, 2, 0, -1, 0});
    s.fixed.push_back('{1, 1, 1, 400, 0, -1, 0});
    run_scenario(s);

    // Reset with full queues and an egress that holds its credit, then a
    // scenario whose first beat meets the first clock edge after reset
    s                   = base("reset_mid_traffic", 28);
    s.frames            = 30;
    s.plen[0]           = 2 * BUS_W + 5;
    s.plen[1]           = BUS_W;
    s.patlen[0]         = 300;
    s.patlen[1]         = 200;
    s.egress_mode       = 2;
    s.min_frame_packets = 40;
    s.abort_at          = 3000;
    run_scenario(s);

    s             = base("first_cycle_after_reset", 29);
    s.first_cycle = 1;
    s.max_gap     = 0;
    run_scenario(s);

    // One-frame patterns back to back, so a capture meets one that waits
    s                 = base("captures_back_to_back", 27);
    s.plen[0]         = 2 * BUS_W;
    s.patlen[0]       = 2;
    s.timeout_pct     = 100;
    s.expect_conflict = 1;
    for (int i = 0; i < 30; i++) s.fixed.push_back('{1, 1, 0, 2, 0, -1, 0});
    run_scenario(s);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "sequencer unit test failed");
    $finish;
  end

endmodule
