// ============================================================================
// tb_node_pkg.sv : scan node testbench core model, reference and tests
// ============================================================================

package tb_node_pkg;

  import sw_pkg::*;
  import sw_build_pkg::*;

  // --------------------------------------------------------------------------
  // Constants and records
  // --------------------------------------------------------------------------

  localparam int unsigned NODE_INDEX = 1;
  localparam int unsigned NODE_BASE = 32'h10000 + 32'h1000 * NODE_INDEX;
  localparam int unsigned LOG_DEPTH = 32;
  localparam int unsigned T_TO = SW_CFG.ack_timeout;
  localparam int unsigned P_MAX = SW_CFG.packet_max;
  localparam int unsigned CMD_LAT = SW_NODE_CMD_LAT;
  localparam int unsigned UNL_LAT = SW_NODE_UNL_LAT;
  localparam int unsigned WINDOW = SW_WINDOW;
  localparam int unsigned VRD_LAT = SW_NODE_VRD_LAT;
  localparam int unsigned NEVER = 1000;

  localparam int unsigned OFF_STATUS = 'h000;
  localparam int unsigned OFF_CTRL = 'h004;
  localparam int unsigned OFF_CHAIN_LEN = 'h100;
  localparam int unsigned OFF_FAIL_COUNT = 'h400;
  localparam int unsigned OFF_OUT_FAIL_COUNT = 'h500;
  localparam int unsigned OFF_LOG = 'h800;

  // X-mask registers of this node in the slot scheduler's window
  localparam int unsigned XMASK_BASE = 32'h01200 + 8 * NODE_INDEX;
  localparam int unsigned XMASK_BANK_STRIDE = 'h400;

  // Decompressor constants, tables 8.6a and 8.6b of the interface
  // specification in its row order
  localparam int unsigned RING_BITS = 32;
  localparam int RING_POLY_TERMS[3] = '{1, 2, 22};
  localparam int RING_INJECT[8][2] = '{
      '{1, 18},
      '{5, 22},
      '{9, 26},
      '{13, 30},
      '{17, 2},
      '{21, 6},
      '{25, 10},
      '{29, 14}
  };
  localparam int RING_TAPS[64][3] = '{
      '{4, 10, 23},
      '{9, 10, 28},
      '{1, 6, 29},
      '{1, 10, 23},
      '{0, 4, 10},
      '{13, 16, 29},
      '{9, 22, 24},
      '{6, 11, 27},
      '{21, 29, 30},
      '{8, 12, 29},
      '{10, 20, 24},
      '{16, 18, 31},
      '{4, 18, 25},
      '{1, 4, 18},
      '{12, 19, 29},
      '{4, 6, 26},
      '{16, 26, 28},
      '{1, 13, 21},
      '{6, 16, 31},
      '{1, 14, 21},
      '{24, 26, 29},
      '{8, 20, 28},
      '{1, 4, 13},
      '{11, 19, 24},
      '{6, 8, 11},
      '{4, 15, 29},
      '{11, 18, 20},
      '{2, 7, 27},
      '{14, 20, 29},
      '{3, 15, 30},
      '{7, 8, 20},
      '{5, 10, 30},
      '{4, 9, 25},
      '{8, 17, 19},
      '{15, 22, 31},
      '{3, 4, 25},
      '{6, 20, 22},
      '{5, 24, 31},
      '{9, 14, 16},
      '{16, 22, 25},
      '{4, 26, 27},
      '{8, 18, 31},
      '{14, 16, 26},
      '{10, 19, 28},
      '{0, 7, 9},
      '{17, 18, 21},
      '{7, 10, 20},
      '{9, 17, 26},
      '{6, 8, 10},
      '{3, 10, 14},
      '{3, 14, 23},
      '{5, 8, 21},
      '{10, 15, 18},
      '{0, 1, 10},
      '{3, 7, 20},
      '{4, 14, 22},
      '{13, 15, 31},
      '{4, 15, 31},
      '{4, 20, 25},
      '{6, 22, 23},
      '{11, 15, 17},
      '{11, 23, 26},
      '{8, 13, 26},
      '{5, 10, 13}
  };

  typedef bit [CHAINS-1:0] vec_t;
  typedef bit [CH_MAX-1:0] out_t;
  typedef bit [P_MAX-1:0] packet_t;
  typedef vec_t mask_pair_t[2];

  typedef struct {
    int   pattern;
    int   index;
    vec_t fail;
    bit   outputs;
  } log_entry_t;

  typedef struct {
    cmd_t cmd;
    int   ends_psn;
    int   resolve_first;
    int   resolve_count;
  } item_t;

  typedef struct {
    int bank;
    int phase;
    int psn;
    bit has_next;
    int psn_last;
    bit done;
  } beat_t;

  typedef struct {
    int   t;
    cmd_t cmd;
    int   psn;
    int   bank;
    bit   enabled;
    bit   shift;
    int   index;
    bit   compress;
    vec_t scan_in;
    vec_t expected;
    vec_t mask;
    vec_t scan_out;
    bit   seen;
    bit   cap_timeout;
  } record_t;

  // Replies are predicted when due, after the compare stage has run
  typedef struct {
    int    due;
    int    lanes;
    beat_t beat[2];
  } expect_t;

  // --------------------------------------------------------------------------
  // Core model
  // --------------------------------------------------------------------------

  class tb_core;
    virtual tb_node_if vif;
    int                len             [CHAINS];
    bit                chain           [CHAINS] [$];
    bit                loaded          [CHAINS] [$];
    bit                unknown         [CHAINS];
    int                ack_latency;
    int                release_latency;
    bit                ack;
    bit                req_seen;
    int                wait_count;
    int                captures;
    bit                capture_event;
    bit                shift_violation;

    function new(virtual tb_node_if vif);
      this.vif = vif;
      ack_latency = 1;
      release_latency = 1;
      for (int c = 0; c < CHAINS; c++) len[c] = 0;
      for (int c = 0; c < CHAINS; c++) unknown[c] = 0;
    endfunction

    function void set_length(int c, int length);
      len[c] = length;
      chain[c].delete();
      for (int j = 0; j < length; j++) chain[c].push_back(1'($urandom_range(1, 0)));
    endfunction

    function void reset();
      ack = 0;
      req_seen = 0;
      wait_count = 0;
    endfunction

    // Runs at the falling edge; outputs hold until the next falling edge
    function void step();
      core_req_t req;
      core_rsp_t rsp;
      req = vif.core_req;
      rsp = '0;
      capture_event = 0;

      if (req.capture_req) begin
        wait_count = req_seen ? wait_count + 1 : 0;
        req_seen   = 1;
        if (!ack && wait_count == ack_latency) begin
          ack = 1;
          capture();
        end
      end else begin
        wait_count = req_seen ? 0 : wait_count + 1;
        req_seen   = 0;
        if (ack && wait_count >= release_latency) ack = 0;
      end

      for (int c = 0; c < CHAINS; c++) begin
        if (unknown[c]) rsp.scan_out[c] = 1'bx;
        else rsp.scan_out[c] = (len[c] > 0) ? chain[c][len[c]-1] : 1'b0;
      end
      rsp.capture_ack = ack;
      shift_violation = req.shift && (req.capture_req || (ack && !vif.stat.timeout));

      if (req.shift) begin
        for (int c = 0; c < CHAINS; c++) begin
          if (len[c] > 0) begin
            chain[c].push_front(req.scan_in[c]);
            void'(chain[c].pop_back());
          end
        end
      end
      vif.core_rsp = rsp;
    endfunction

    function void capture();
      for (int c = 0; c < CHAINS; c++) begin
        loaded[c] = chain[c];
        for (int j = 0; j < len[c]; j++) chain[c][j] = 1'($urandom_range(1, 0));
      end
      captures++;
      capture_event = 1;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Environment, reference model and checks
  // --------------------------------------------------------------------------

  class tb_env;
    virtual tb_node_if                 vif;
    tb_core                            core;

    // Configuration
    bank_t                             bank                 [     2];
    nmap_t                             nmap                 [     2];
    vec_t                              xmask                [     2];
    vec_t                              node_xmask           [     2];
    xmask_wr_t                         xmask_writes         [     $];
    int                                len                  [CHAINS];
    bit                                any_in_use;

    // Stimulus queues
    item_t                             items                [     $];
    beat_t                             beats                [     $];
    packet_t                           packets[int];
    int                                resolved[int];
    bit                                shifted[int];
    int                                next_psn;
    int                                block_until;
    bit                                traffic;
    int                                idle_percent;
    int                                request_idle_percent;
    int                                mask_percent;

    // Issue-order state
    int                                issue_bank;
    int                                issue_index;
    int                                first_issued_at;
    record_t                           records              [     $];

    // Reference state, updated at the compare stage
    int                                pattern;
    bit                                unload_valid;
    vec_t                              pending;
    vec_t                              counted;
    int                                fail_count           [CHAINS];
    out_t                              out_pending;
    out_t                              out_counted;
    int                                out_fail_count       [CH_MAX];
    bit                [RING_BITS-1:0] ring;
    log_entry_t                        log_committed        [     $];
    log_entry_t                        log_pending          [     $];
    vec_t                              resp_store[int];
    vec_t                              fail_store[int];
    vec_t                              unknown_store[int];
    bit                                timeout_sticky;
    bit                                mirror               [CHAINS] [$];
    bit                                start_content        [CHAINS] [$];

    // Expected outputs
    int                                cmp_fail_at          [     $];
    expect_t                           replies              [     $];
    int                                busy_from;
    int                                busy_until;
    int                                timeout_set_at;
    int                                timeout_clear_at;
    bit                                timeout_now;
    int                                clear_at;
    int                                clear_timeout_at;
    int                                len_written_at       [     $];

    // Configuration bus
    sw_cfg_req_t                       cfg_drive;
    sw_cfg_rsp_t                       cfg_seen;
    bit                                lencheck_start;
    bit                                lencheck_bank;

    // Results
    int                                errors;
    int                                checks;
    int                                passed;
    int                                failed;
    string                             test_name;
    int                                test_errors;
    int                                stat_shifts;
    int                                stat_fails;
    int                                stat_commits;
    int                                stat_replies;
    int                                stat_captures;
    int                                stat_timeouts;

    function new(virtual tb_node_if vif);
      this.vif = vif;
      core = new(vif);
      for (int b = 0; b < 2; b++) begin
        bank[b] = '0;
        nmap[b] = '0;
        xmask[b] = '0;
        node_xmask[b] = '0;
      end
      for (int c = 0; c < CHAINS; c++) len[c] = 0;
      clear_at = -1;
      clear_timeout_at = -1;
      timeout_set_at = -1;
      timeout_clear_at = -1;
      busy_from = -1;
      busy_until = -1;
      idle_percent = 30;
      request_idle_percent = 30;
      mask_percent = 85;
    endfunction

    // ------------------------------------------------------------------------
    // Helpers
    // ------------------------------------------------------------------------

    function int random(int low, int high);
      return int'($urandom_range(high, low));
    endfunction

    function void error(string text);
      errors++;
      if (errors < 40) $display("[%0d] ERROR %s: %s", vif.cycle, test_name, text);
    endfunction

    function void check(bit condition, string text);
      checks++;
      if (!condition) error(text);
    endfunction

    function int slot_width(int b);
      int m;
      int q;
      m = int'(nmap[b].channels);
      q = 1 << nmap[b].qlog;
      if (nmap[b].compress) return nmap[b].compare ? m + 2 * q : ((m > q) ? m : q);
      return nmap[b].compare ? 3 * int'(nmap[b].count) : int'(nmap[b].count);
    endfunction

    // Compacted output j of one shift, from the chain responses of the shift
    function out_t compact(int b, vec_t resp);
      out_t outputs;
      int   q;
      outputs = '0;
      q = 1 << nmap[b].qlog;
      for (int c = 0; c < int'(nmap[b].count); c++) begin
        if (!xmask[b][c]) outputs[c%q] ^= resp[c];
      end
      return outputs;
    endfunction

    function void begin_test(string name);
      test_name   = name;
      test_errors = errors;
    endfunction

    function void end_test();
      if (errors == test_errors) begin
        passed++;
        $display("PASS %s", test_name);
      end else begin
        failed++;
        $display("FAIL %s (%0d errors)", test_name, errors - test_errors);
      end
    endfunction

    function void reset_model();
      pattern = 0;
      unload_valid = 0;
      pending = '0;
      counted = '0;
      for (int c = 0; c < CHAINS; c++) fail_count[c] = 0;
      out_pending = '0;
      out_counted = '0;
      for (int j = 0; j < CH_MAX; j++) out_fail_count[j] = 0;
      ring = '0;
      log_committed.delete();
      log_pending.delete();
      resp_store.delete();
      fail_store.delete();
      unknown_store.delete();
      timeout_sticky = 0;
      timeout_now = 0;
      issue_bank = 0;
      issue_index = 0;
      records.delete();
      cmp_fail_at.delete();
      replies.delete();
      items.delete();
      beats.delete();
      packets.delete();
      resolved.delete();
      shifted.delete();
      len_written_at.delete();
      for (int c = 0; c < CHAINS; c++) begin
        len[c] = 0;
        core.set_length(c, 0);
        mirror[c] = core.chain[c];
      end
    endfunction

    // ------------------------------------------------------------------------
    // Cycle step
    // ------------------------------------------------------------------------

    task automatic tick();
      @(negedge vif.clk);
      core.step();
      check_outputs();
      process_records();
      apply_register_effects();
      drive_inputs();
    endtask

    task automatic ticks(int count);
      repeat (count) tick();
    endtask

    task automatic do_reset();
      vif.rst_n = 0;
      vif.cmd = '0;
      vif.cfg_req = '0;
      vif.xmask_wr = '0;
      xmask_writes.delete();
      for (int b = 0; b < 2; b++) node_xmask[b] = '0;
      vif.lencheck_start = 0;
      vif.lencheck_bank = 0;
      vif.any_in_use = 0;
      vif.core_rsp = '0;
      core.reset();
      reset_model();
      cfg_drive = '0;
      traffic = 0;
      block_until = 0;
      busy_from = -1;
      busy_until = -1;
      timeout_set_at = -1;
      timeout_clear_at = -1;
      repeat (3) @(negedge vif.clk);
      vif.rst_n = 1;
      tick();
    endtask

    function void check_outputs();
      int now;
      bit reply_due;
      now = vif.cycle;
      cfg_seen = vif.cfg_rsp;

      // Shift and scan-in
      check(!core.shift_violation, "shift while capture_req or capture_ack is high");
      begin
        bit expect_shift;
        expect_shift = 0;
        foreach (records[i]) begin
          if (records[i].t + 2 == now && records[i].shift) begin
            expect_shift = 1;
            check(vif.core_req.shift === 1'b1, $sformatf("missing shift for psn %0d", records[i].psn
                  ));
            check(vif.core_req.scan_in === records[i].scan_in, $sformatf(
                  "scan_in psn %0d k %0d got %h exp %h",
                  records[i].psn,
                  records[i].index,
                  vif.core_req.scan_in,
                  records[i].scan_in
                  ));
            records[i].scan_out = vif.core_rsp.scan_out;
            records[i].seen = 1;
            stat_shifts++;
          end
        end
        if (!expect_shift) check(vif.core_req.shift === 1'b0, "unexpected shift");
      end

      // Compare fail pulse
      begin
        bit expect_fail;
        expect_fail = 0;
        while (cmp_fail_at.size() > 0 && cmp_fail_at[0] < now) void'(cmp_fail_at.pop_front());
        if (cmp_fail_at.size() > 0 && cmp_fail_at[0] == now) begin
          expect_fail = 1;
          void'(cmp_fail_at.pop_front());
        end
        check(vif.stat.cmp_fail === expect_fail, $sformatf(
              "cmp_fail %b expected %b", vif.stat.cmp_fail, expect_fail));
      end

      // Busy and timeout
      if (now == timeout_clear_at) timeout_now = 0;
      if (now == timeout_set_at) timeout_now = 1;
      check(vif.stat.busy === (now >= busy_from && now < busy_until), $sformatf(
            "busy %b window %0d..%0d", vif.stat.busy, busy_from, busy_until));
      check(vif.stat.timeout === timeout_now, $sformatf(
            "timeout %b expected %b", vif.stat.timeout, timeout_now));

      // Chain loads at capture
      if (core.capture_event) begin
        for (int c = 0; c < CHAINS; c++) begin
          check(core.loaded[c] == mirror[c], $sformatf("chain %0d load at capture", c));
          mirror[c] = core.chain[c];
        end
        stat_captures++;
      end

      // Unload replies
      reply_due = 0;
      while (replies.size() > 0 && replies[0].due == now) begin
        expect_t           reply;
        logic    [2*W-1:0] data;
        logic    [2*W-1:0] own;
        logic    [2*W-1:0] loose;
        reply = replies.pop_front();
        data  = '0;
        own   = '0;
        loose = '0;
        for (int lane = 0; lane < reply.lanes; lane++) begin
          predict(reply.beat[lane], lane, data, own, loose);
        end
        check(vif.reply.own === own, $sformatf("reply own %h expected %h", vif.reply.own, own));
        // A lane that carries an unknown scan_out, from a chain that the X-mask
        // leaves in, may hold any value, because a two-state run reads the
        // unknown as a bit. Every other lane must match exactly.
        check((vif.reply.data & ~loose) === (data & ~loose), $sformatf(
              "reply data %h expected %h (psn %0d phase %0d next %b)",
              vif.reply.data,
              data,
              reply.beat[0].psn,
              reply.beat[0].phase,
              reply.beat[0].has_next
              ));
        stat_replies++;
        reply_due = 1;
      end
      if (!reply_due) check(vif.reply === '0, "reply without unload");

      // Length write pulse
      begin
        bit expect_pulse;
        expect_pulse = 0;
        while (len_written_at.size() > 0 && len_written_at[0] < now) begin
          void'(len_written_at.pop_front());
        end
        if (len_written_at.size() > 0 && len_written_at[0] == now) begin
          expect_pulse = 1;
          void'(len_written_at.pop_front());
        end
        check(vif.len_written === expect_pulse, "len_written pulse");
      end
    endfunction

    // ------------------------------------------------------------------------
    // Reference model at the compare stage
    // ------------------------------------------------------------------------

    function void process_records();
      int now;
      now = vif.cycle;
      while (records.size() > 0 && records[0].t + 3 <= now) begin
        record_t record;
        record = records.pop_front();
        process(record, now);
      end
    endfunction

    function void process(record_t record, int now);
      cmd_t cmd;
      cmd = record.cmd;

      if (cmd.frame && cmd.first) begin
        pattern = (pattern + 1) % 65536;
        counted = '0;
        out_counted = '0;
      end

      if (record.shift) begin
        vec_t resp;
        vec_t fail;
        vec_t unknown;
        resp = '0;
        fail = '0;
        unknown = '0;
        if (!record.seen) error($sformatf("shift of psn %0d never seen", record.psn));
        for (int c = 0; c < int'(nmap[record.bank].count); c++) begin
          if (record.index < len[c]) begin
            resp[c] = record.scan_out[c];
            unknown[c] = core.unknown[c];
            fail[c] = unload_valid && nmap[record.bank].compare && record.mask[c] &&
                (resp[c] != record.expected[c]);
          end
        end
        if (record.compress) begin
          out_t outputs;
          out_t out_fail;
          out_t out_unknown;
          vec_t image;
          vec_t image_unknown;
          int   m;
          int   q;
          m = int'(nmap[record.bank].channels);
          q = 1 << nmap[record.bank].qlog;
          outputs = compact(record.bank, resp);
          out_fail = '0;
          out_unknown = '0;
          image = '0;
          image_unknown = '0;
          for (int c = 0; c < CHAINS; c++) begin
            if (unknown[c] && !xmask[record.bank][c]) out_unknown[c%q] = 1'b1;
          end
          for (int j = 0; j < q; j++) begin
            out_fail[j] = unload_valid && nmap[record.bank].compare && record.mask[j] &&
                (outputs[j] != record.expected[j]);
            if (out_unknown[j] && unload_valid && nmap[record.bank].compare && record.mask[j])
              error($sformatf("output %0d of psn %0d is unknown and compared", j, record.psn));
            if (nmap[record.bank].compare) begin
              image[m+2*j]   = outputs[j];
              image[m+2*j+1] = out_fail[j];
              image_unknown[m+2*j] = out_unknown[j];
            end else begin
              image[j] = outputs[j];
              image_unknown[j] = out_unknown[j];
            end
          end
          resp_store[record.psn] = image;
          fail_store[record.psn] = '0;
          unknown_store[record.psn] = image_unknown;
          out_pending |= out_fail;
          if (out_fail != '0) begin
            stat_fails++;
            if (log_committed.size() + log_pending.size() < LOG_DEPTH) begin
              log_entry_t entry;
              entry.pattern = pattern;
              entry.index = record.index;
              entry.fail = vec_t'(out_fail);
              entry.outputs = 1;
              log_pending.push_back(entry);
            end
          end
        end else begin
          if (unload_valid && nmap[record.bank].compare && (unknown & record.mask) != '0)
            error($sformatf("unknown response of psn %0d compared", record.psn));
          resp_store[record.psn] = resp;
          fail_store[record.psn] = fail;
          unknown_store[record.psn] = unknown;
          pending |= fail;
          if (fail != '0) begin
            stat_fails++;
            if (log_committed.size() + log_pending.size() < LOG_DEPTH) begin
              log_entry_t entry;
              entry.pattern = pattern;
              entry.index = record.index;
              entry.fail = fail;
              entry.outputs = 0;
              log_pending.push_back(entry);
            end
          end
        end
        for (int c = 0; c < CHAINS; c++) begin
          if (len[c] > 0) begin
            mirror[c].push_front(record.scan_in[c]);
            void'(mirror[c].pop_back());
          end
        end
      end

      if (cmd.verdict) begin
        if (cmd.commit && unload_valid) begin
          stat_commits++;
          for (int c = 0; c < CHAINS; c++) begin
            if (pending[c] && !counted[c] && fail_count[c] < 255) fail_count[c]++;
          end
          counted |= pending;
          for (int j = 0; j < CH_MAX; j++) begin
            if (out_pending[j] && !out_counted[j] && out_fail_count[j] < 255) out_fail_count[j]++;
          end
          out_counted |= out_pending;
          foreach (log_pending[i]) log_committed.push_back(log_pending[i]);
          if (pending != '0 || out_pending != '0) cmp_fail_at.push_back(record.t + VRD_LAT);
        end
        pending = '0;
        out_pending = '0;
        log_pending.delete();
      end

      if (cmd.invalidate) unload_valid = 0;

      if (cmd.capture) begin
        if (record.enabled) begin
          unload_valid = !record.cap_timeout;
          if (record.cap_timeout) timeout_sticky = 1;
        end else begin
          unload_valid = 0;
        end
      end
    endfunction

    function void apply_register_effects();
      int now;
      now = vif.cycle;
      if (now == clear_at) begin
        pattern = 0;
        pending = '0;
        counted = '0;
        for (int c = 0; c < CHAINS; c++) fail_count[c] = 0;
        out_pending = '0;
        out_counted = '0;
        for (int j = 0; j < CH_MAX; j++) out_fail_count[j] = 0;
        log_committed.delete();
        log_pending.delete();
        while (cmp_fail_at.size() > 0 && cmp_fail_at[cmp_fail_at.size()-1] == now + 1) begin
          void'(cmp_fail_at.pop_back());
        end
      end
      if (now == clear_timeout_at) timeout_sticky = 0;
    endfunction

    // ------------------------------------------------------------------------
    // Input drive
    // ------------------------------------------------------------------------

    function void drive_inputs();
      int now;
      now = vif.cycle;
      vif.cmd = '0;
      vif.cfg_req = cfg_drive;
      vif.any_in_use = any_in_use;
      vif.lencheck_start = lencheck_start;
      vif.lencheck_bank = lencheck_bank;
      for (int b = 0; b < 2; b++) begin
        vif.bank[b] = bank[b];
        vif.nmap[b] = nmap[b];
      end
      drive_xmask();
      if (!traffic) return;

      if (items.size() > 0 && now >= block_until && random(0, 99) >= idle_percent) begin
        item_t item;
        bit gate;
        item = items[0];
        gate = 1;
        // Window credit: the oldest beat not yet unloaded holds its entry
        if (item.ends_psn >= 0 && beats.size() > 0 && item.ends_psn - beats[0].psn >= int'(WINDOW))
          gate = 0;
        if (gate) begin
          void'(items.pop_front());
          issue(item, now);
        end
      end

      // Up to two unload beats ride in the command of this cycle
      if (random(0, 99) >= request_idle_percent) begin
        expect_t reply;
        reply.due   = now + int'(UNL_LAT);
        reply.lanes = 0;
        while (reply.lanes < 2 && beats.size() > 0 && resolved.exists(
            beats[0].psn_last
        ) && resolved[beats[0].psn_last] <= now && (reply.lanes == 0 || random(
            0, 1
        ) == 1)) begin
          reply.beat[reply.lanes] = beats.pop_front();
          request(reply.beat[reply.lanes], reply.lanes);
          reply.lanes++;
        end
        if (reply.lanes > 0) replies.push_back(reply);
      end
    endfunction

    // X-mask write bus. Queued beats go first, one per cycle. Otherwise a
    // half that the node does not hold as the tests set it is written whole.
    function void drive_xmask();
      xmask_wr_t write;
      write = '0;
      if (xmask_writes.size() > 0) begin
        write = xmask_writes.pop_front();
      end else begin
        for (int b = 0; b < 2 && !write.valid; b++) begin
          for (int half = 0; half < 2 && !write.valid; half++) begin
            bit [63:0] wanted;
            bit [63:0] held;
            wanted = 64'(xmask[b]);
            held   = 64'(node_xmask[b]);
            if (wanted[32*half+:32] != held[32*half+:32]) begin
              write.valid = 1'b1;
              write.node  = NODE_INDEX_W'(NODE_INDEX);
              write.bank  = 1'(b);
              write.half  = 1'(half);
              write.strb  = 4'hF;
              write.data  = wanted[32*half+:32];
            end
          end
        end
      end
      if (write.valid) node_xmask = apply_xmask_write(node_xmask, write);
      vif.xmask_wr = write;
    endfunction

    // X-masks after one write bus beat, for this node only
    function automatic mask_pair_t apply_xmask_write(mask_pair_t masks, xmask_wr_t write);
      bit [63:0] wide;
      if (!write.valid || int'(write.node) != NODE_INDEX) return masks;
      wide = 64'(masks[write.bank]);
      for (int i = 0; i < 4; i++) begin
        if (write.strb[i]) wide[32*write.half+8*i+:8] = write.data[8*i+:8];
      end
      masks[write.bank] = vec_t'(wide);
      return masks;
    endfunction

    function void issue(item_t item, int now);
      record_t record;
      cmd_t cmd;
      cmd = item.cmd;
      record = '{default: 0};
      record.t = now;
      record.cmd = cmd;
      record.psn = (item.ends_psn >= 0) ? item.ends_psn : item.resolve_first;
      if (cmd.frame) issue_bank = int'(cmd.bank);
      if (cmd.frame && cmd.first) begin
        issue_index = 0;
        first_issued_at = now;
      end
      record.bank = issue_bank;
      record.enabled = nmap[issue_bank].enable;
      record.shift = cmd.ends && record.enabled;

      if (record.shift) begin
        packet_t bits;
        int offset;
        int count;
        bit compare;
        bits = packets[item.ends_psn];
        offset = int'(nmap[issue_bank].offset);
        count = int'(nmap[issue_bank].count);
        compare = nmap[issue_bank].compare;
        record.index = issue_index;
        record.compress = nmap[issue_bank].compress;
        if (record.compress) begin
          bit [RING_BITS-1:0] next;
          int m;
          m = int'(nmap[issue_bank].channels);
          if (issue_index == 0) ring = '0;
          next = '0;
          next[0] = ring[RING_BITS-1];
          for (int i = 1; i < RING_BITS; i++) next[i] = ring[i-1];
          foreach (RING_POLY_TERMS[i]) next[RING_POLY_TERMS[i]] ^= ring[RING_BITS-1];
          for (int i = 0; i < m; i++) begin
            next[RING_INJECT[i][0]] ^= bits[offset+i];
            next[RING_INJECT[i][1]] ^= bits[offset+i];
          end
          ring = next;
          for (int c = 0; c < count; c++) begin
            if (issue_index + len[c] >= int'(bank[issue_bank].patlen)) begin
              record.scan_in[c] = ring[RING_TAPS[c][0]] ^ ring[RING_TAPS[c][1]] ^
                  ring[RING_TAPS[c][2]];
            end
          end
          for (int j = 0; j < (1 << nmap[issue_bank].qlog); j++) begin
            record.expected[j] = bits[offset+m+2*j];
            record.mask[j] = bits[offset+m+2*j+1];
          end
        end else begin
          for (int c = 0; c < count; c++) begin
            bit stimulus;
            stimulus = compare ? bits[offset+3*c] : bits[offset+c];
            if (issue_index + len[c] >= int'(bank[issue_bank].patlen)) begin
              record.scan_in[c] = stimulus;
            end
            if (compare) begin
              record.expected[c] = bits[offset+3*c+1];
              record.mask[c] = bits[offset+3*c+2];
            end
          end
        end
        issue_index++;
      end

      if (item.ends_psn >= 0) begin
        resolved[item.ends_psn] = now;
        shifted[item.ends_psn]  = 1;
      end
      for (int i = 0; i < item.resolve_count; i++) resolved[item.resolve_first+i] = now;

      if (cmd.capture) begin
        if (record.enabled) begin
          int request_at;
          int release_at;
          request_at = now + 3;
          busy_from  = now + 1;
          if (core.ack_latency > int'(T_TO)) begin
            busy_until = request_at + T_TO + 1;
            record.cap_timeout = 1;
          end else begin
            release_at = request_at + core.ack_latency + 1;
            if (core.release_latency > int'(T_TO)) begin
              busy_until = release_at + T_TO + 1;
              record.cap_timeout = 1;
            end else begin
              busy_until = release_at + core.release_latency + 1;
            end
          end
          block_until = busy_until + random(0, 2);
          if (record.cap_timeout) stat_timeouts++;
        end else begin
          block_until = now + 4;
        end
        timeout_clear_at = now + 1;
        timeout_set_at   = record.cap_timeout ? busy_until : -1;
      end

      records.push_back(record);
      vif.cmd = cmd;
    endfunction

    function void request(beat_t beat, int lane);
      unload_t unload;
      unload = '0;
      unload.valid = 1'b1;
      unload.bank = 1'(beat.bank);
      unload.phase = PHASE_W'(beat.phase);
      unload.psn = 16'(beat.psn);
      unload.has_next = beat.has_next;
      unload.shifted = {1'(shifted.exists(beat.psn + 1)), 1'(shifted.exists(beat.psn))};
      unload.done = beat.done;
      vif.cmd.unload[lane] = unload;
    endfunction

    function void predict(beat_t beat, int lane, ref logic [2*W-1:0] data, ref logic [2*W-1:0] own,
                          ref logic [2*W-1:0] loose);
      int plen;
      int offset;
      int width;
      plen   = int'(bank[beat.bank].plen);
      offset = int'(nmap[beat.bank].offset);
      width  = slot_width(beat.bank);
      for (int j = 0; j < W; j++) begin
        int position;
        int psn;
        int slot_bit;
        position = beat.phase + j;
        if (position < plen) begin
          psn = beat.psn;
          slot_bit = position - offset;
        end else if (beat.has_next) begin
          psn = beat.psn + 1;
          slot_bit = position - plen - offset;
        end else begin
          continue;
        end
        if (!nmap[beat.bank].enable || slot_bit < 0 || slot_bit >= width) continue;
        own[lane*W+j] = 1'b1;
        data[lane*W+j] = shifted.exists(psn) &&
            response_bit(psn, slot_bit, nmap[beat.bank].compare && !nmap[beat.bank].compress);
        loose[lane*W+j] = shifted.exists(psn) &&
            unknown_bit(psn, slot_bit, nmap[beat.bank].compare && !nmap[beat.bank].compress);
      end
    endfunction

    function bit response_bit(int psn, int slot_bit, bit compare);
      if (!resp_store.exists(psn)) return 0;
      if (!compare) return resp_store[psn][slot_bit];
      case (slot_bit % 3)
        0: return resp_store[psn][slot_bit/3];
        1: return fail_store[psn][slot_bit/3];
        default: return 0;
      endcase
    endfunction

    // Returned slot bit that carries an unknown scan_out
    function bit unknown_bit(int psn, int slot_bit, bit compare);
      if (!unknown_store.exists(psn)) return 0;
      if (!compare) return unknown_store[psn][slot_bit];
      return (slot_bit % 3 == 0) && unknown_store[psn][slot_bit/3];
    endfunction

    // ------------------------------------------------------------------------
    // Frame generation
    // ------------------------------------------------------------------------

    function void snapshot_cores();
      for (int c = 0; c < CHAINS; c++) start_content[c] = core.chain[c];
    endfunction

    function packet_t make_packet(int b, int index, int fail_percent);
      packet_t bits;
      int offset;
      bits = '0;
      for (int i = 0; i < int'(bank[b].plen); i++) bits[i] = 1'($urandom_range(1, 0));
      offset = int'(nmap[b].offset);
      if (nmap[b].enable && nmap[b].compare && nmap[b].compress) begin
        vec_t predicted;
        out_t outputs;
        int   m;
        m = int'(nmap[b].channels);
        predicted = '0;
        for (int c = 0; c < int'(nmap[b].count); c++) begin
          predicted[c] = (index < len[c]) ? start_content[c][len[c]-1-index] : 1'b0;
        end
        outputs = compact(b, predicted);
        for (int j = 0; j < (1 << nmap[b].qlog); j++) begin
          bits[offset+m+2*j]   = outputs[j] ^ (random(0, 99) < fail_percent);
          bits[offset+m+2*j+1] = (random(0, 99) < mask_percent);
        end
      end else if (nmap[b].enable && nmap[b].compare) begin
        for (int c = 0; c < int'(nmap[b].count); c++) begin
          bit predicted;
          predicted = (index < len[c]) ? start_content[c][len[c]-1-index] : 1'b0;
          bits[offset+3*c+1] = predicted ^ (random(0, 99) < fail_percent);
          bits[offset+3*c+2] = (random(0, 99) < mask_percent);
        end
      end
      return bits;
    endfunction

    function bit packet_bit(int base, int count, int plen, int position);
      if (position >= count * plen) return 0;
      return packets[base+position/plen][position%plen];
    endfunction

    // Adds one frame: start, payload commands, optional overrun skip, verdict
    function void add_frame(int b, bit first, int count, int first_index, bit commit,
                            bit invalidate, bit capture, int drop_beat, int fail_percent);
      int plen;
      int total;
      int beat_count;
      int base;
      int sent_beats;
      bit merge_frame;
      item_t item;
      plen = int'(bank[b].plen);
      total = count * plen;
      beat_count = (total + W - 1) / W;
      base = next_psn;
      for (int k = 0; k < count; k++)
      packets[base+k] = make_packet(b, first_index + k, fail_percent);
      sent_beats  = (drop_beat >= 0 && drop_beat < beat_count) ? drop_beat : beat_count;
      merge_frame = (random(0, 1) == 1) && sent_beats > 0;

      if (!merge_frame) begin
        item = '{default: 0};
        item.ends_psn = -1;
        item.cmd.frame = 1'b1;
        item.cmd.first = first;
        item.cmd.bank = 1'(b);
        items.push_back(item);
      end

      for (int beat = 0; beat < sent_beats;) begin
        int phase;
        int psn;
        int nbeats;
        int ends;
        phase = (beat * W) % plen;
        psn = base + (beat * W) / plen;
        ends = (phase + W >= plen) ? 1 : 0;
        nbeats = 1;
        if (beat + 1 < sent_beats && random(0, 1) == 1) begin
          int second_phase;
          second_phase = ((beat + 1) * W) % plen;
          if (ends + ((second_phase + W >= plen) ? 1 : 0) <= 1) begin
            nbeats = 2;
            ends   = ends + ((second_phase + W >= plen) ? 1 : 0);
          end
        end
        item = '{default: 0};
        item.ends_psn = (ends != 0) ? psn : -1;
        if (merge_frame && beat == 0) begin
          item.cmd.frame = 1'b1;
          item.cmd.first = first;
          item.cmd.bank  = 1'(b);
        end
        item.cmd.nbeats = 2'(nbeats);
        for (int i = 0; i < nbeats * W; i++) begin
          item.cmd.data[i] = packet_bit(base, count, plen, beat * W + i);
        end
        item.cmd.phase = PHASE_W'(phase);
        item.cmd.psn = 16'(psn);
        item.cmd.ends = 1'(ends);
        item.cmd.has_next = (ends != 0) && (psn + 1 < base + count) && (phase + nbeats * W > plen);
        items.push_back(item);
        beat += nbeats;
      end

      for (int beat = 0; beat < beat_count; beat++) begin
        beat_t entry;
        entry.bank = b;
        entry.phase = (beat * W) % plen;
        entry.psn = base + (beat * W) / plen;
        entry.has_next = (entry.phase + W > plen) && (entry.psn + 1 < base + count);
        entry.psn_last = entry.has_next ? entry.psn + 1 : entry.psn;
        entry.done = (entry.phase + W >= plen);
        beats.push_back(entry);
      end

      item = '{default: 0};
      item.ends_psn = -1;
      if (sent_beats < beat_count) begin
        int skip_first;
        skip_first = base + (sent_beats * W) / plen;
        item.resolve_first = skip_first;
        item.resolve_count = base + count - skip_first;
        if (random(0, 1) == 1) begin
          items.push_back(item);
          item = '{default: 0};
          item.ends_psn = -1;
        end
      end
      item.cmd.verdict = 1'b1;
      item.cmd.commit = commit;
      item.cmd.invalidate = invalidate;
      item.cmd.capture = capture;
      if (item.resolve_count == 0 && sent_beats == beat_count && sent_beats > 0 && random(
              0, 2
          ) == 0 && items.size() > 0 && items[items.size()-1].cmd.verdict == 1'b0 &&
              items[items.size()-1].cmd.nbeats != 0) begin
        items[items.size()-1].cmd.verdict = 1'b1;
        items[items.size()-1].cmd.commit = commit;
        items[items.size()-1].cmd.invalidate = invalidate;
        items[items.size()-1].cmd.capture = capture;
      end else begin
        items.push_back(item);
      end
      next_psn = base + count;
    endfunction

    // One pattern of L packets over a few frames
    function void add_pattern(int b, int frames, bit clean, int overrun_frame, int fail_percent,
                              int bad_crc_frame);
      int length;
      int left;
      int index;
      bit broken;
      length = int'(bank[b].patlen);
      left   = length;
      index  = 0;
      broken = !clean;
      snapshot_cores();
      for (int f = 0; f < frames; f++) begin
        int count;
        bit last;
        bit commit;
        bit invalidate;
        int drop;
        last   = (f == frames - 1);
        count  = last ? left : random(1, left - (frames - 1 - f));
        commit = (f != bad_crc_frame);
        drop   = -1;
        if (f == overrun_frame) begin
          int plen;
          plen = int'(bank[b].plen);
          drop = random(0, (count * plen + W - 1) / W - 1);
        end
        if (!commit || drop >= 0) broken = 1;
        invalidate = (drop >= 0) || (last && broken) || (!commit && random(0, 1) == 1);
        add_frame(b, f == 0, count, index, commit, invalidate, last && !broken, drop, fail_percent);
        left -= count;
        index += count;
      end
    endfunction

    task automatic wait_commands();
      int guard;
      guard = 0;
      while (items.size() > 0 || records.size() > 0 || vif.cycle < block_until ||
             vif.stat.busy) begin
        tick();
        guard++;
        if (guard > 200000) $fatal(1, "watchdog: command queue stuck");
      end
    endtask

    task automatic wait_quiet();
      int guard;
      wait_commands();
      guard = 0;
      while (beats.size() > 0 || replies.size() > 0) begin
        tick();
        guard++;
        if (guard > 200000) $fatal(1, "watchdog: egress queue stuck");
      end
      tick();
    endtask

    // ------------------------------------------------------------------------
    // Register access
    // ------------------------------------------------------------------------

    task automatic reg_access(bit write, int unsigned address, int unsigned wdata, bit [3:0] strb,
                              output int unsigned rdata, output bit err, input bit answered = 1);
      int start;
      int waited;
      bit done;
      cfg_drive = '0;
      cfg_drive.valid = 1'b1;
      cfg_drive.write = write;
      cfg_drive.addr = 20'(address);
      cfg_drive.wdata = wdata;
      cfg_drive.strb = strb;
      tick();
      start = vif.cycle;
      if (write && address == NODE_BASE + OFF_CTRL) begin
        if (wdata[0]) clear_at = start + 2;
        if (wdata[1]) clear_timeout_at = start + 2;
      end
      done = 0;
      waited = 0;
      rdata = 0;
      err = 0;
      while (!done && waited < 12) begin
        tick();
        waited++;
        if (cfg_seen.ready) begin
          done  = 1;
          rdata = cfg_seen.rdata;
          err   = cfg_seen.err;
        end
      end

      // The request tree keeps valid high for a few cycles after the answer
      repeat (random(
          0, 5
      )) begin
        tick();
        check(!cfg_seen.ready, "second answer to one request");
      end
      cfg_drive = '0;
      tick();
      check(!cfg_seen.ready, "ready longer than one cycle");
      if (answered) check(done, $sformatf("no answer at %h", address));
      else check(!done, $sformatf("answer outside the window at %h", address));
      tick();
    endtask

    task automatic reg_read(int unsigned offset, output int unsigned rdata);
      bit err;
      reg_access(0, NODE_BASE + offset, 0, 4'hF, rdata, err);
      check(!err, $sformatf("read error at offset %h", offset));
    endtask

    task automatic reg_write(int unsigned offset, int unsigned wdata, bit expect_err = 0,
                             bit [3:0] strb = 4'hF);
      int unsigned rdata;
      bit err;
      reg_access(1, NODE_BASE + offset, wdata, strb, rdata, err);
      check(err == expect_err, $sformatf(
            "write at offset %h err %b expected %b", offset, err, expect_err));
    endtask

    // Chain length write; the pulse comes two cycles after the request
    task automatic write_length(int c, int length);
      int unsigned rdata;
      bit err;
      cfg_drive = '0;
      len_written_at.push_back(vif.cycle + 1 + 2);
      reg_access(1, NODE_BASE + OFF_CHAIN_LEN + 4 * c, length, 4'hF, rdata, err);
      check(!err, "chain length write refused");
      len[c] = length % 65536;
      core.set_length(c, len[c]);
      mirror[c] = core.chain[c];
    endtask

    task automatic check_registers();
      int unsigned value;
      int unsigned expected;
      reg_read(OFF_STATUS, value);
      expected = 32'(unload_valid) | (32'(timeout_sticky) << 1) |
          (32'(log_committed.size() == LOG_DEPTH) << 2) |
          (log_committed.size() << 8);
      check(value == expected, $sformatf("NODE_STATUS %h expected %h", value, expected));
      for (int c = 0; c < CHAINS; c++) begin
        reg_read(OFF_FAIL_COUNT + 4 * c, value);
        check(value == fail_count[c], $sformatf(
              "FAIL_COUNT[%0d] %0d expected %0d", c, value, fail_count[c]));
      end
      for (int j = 0; j < CH_MAX; j++) begin
        reg_read(OFF_OUT_FAIL_COUNT + 4 * j, value);
        check(value == out_fail_count[j], $sformatf(
              "OUT_FAIL_COUNT[%0d] %0d expected %0d", j, value, out_fail_count[j]));
      end
      for (int e = 0; e < LOG_DEPTH; e++) begin
        bit live;
        log_entry_t entry;
        bit [63:0] wide;
        live  = (e < log_committed.size());
        entry = live ? log_committed[e] : '{default: 0};
        wide  = 64'(entry.fail);
        reg_read(OFF_LOG + 16 * e, value);
        expected = live ? ((entry.pattern << 16) | entry.index) : 0;
        check(value == expected, $sformatf("LOG_INFO[%0d] %h expected %h", e, value, expected));
        reg_read(OFF_LOG + 16 * e + 4, value);
        check(value == wide[31:0], $sformatf("LOG_FAIL_LO[%0d] %h expected %h", e, value, wide[31:0]
              ));
        if (live || e < 2) begin
          reg_read(OFF_LOG + 16 * e + 8, value);
          check(value == wide[63:32], $sformatf("LOG_FAIL_HI[%0d]", e));
          reg_read(OFF_LOG + 16 * e + 12, value);
          check(value == 32'(entry.outputs), $sformatf(
                "LOG_KIND[%0d] %h expected %0d", e, value, entry.outputs));
        end
      end
    endtask

    // ------------------------------------------------------------------------
    // Configuration
    // ------------------------------------------------------------------------

    function void set_bank(int b, int plen, int patlen);
      bank[b] = '0;
      bank[b].valid = 1'b1;
      bank[b].plen = PLEN_W'(plen);
      bank[b].patlen = 16'(patlen);
      bank[b].limit = 12'hFFF;
    endfunction

    function void set_map(int b, bit enable, bit compare, int count, int offset);
      nmap[b] = '0;
      xmask[b] = '0;
      nmap[b].enable = enable;
      nmap[b].compare = compare;
      nmap[b].count = CCOUNT_W'(count);
      nmap[b].offset = PHASE_W'(offset);
    endfunction

    // Random map of one bank with P from W up to about 3 slots
    function void random_bank(int b, bit compare, int patlen);
      int count;
      int width;
      int offset;
      int plen;
      count = random(1, CHAINS);
      width = compare ? 3 * count : count;
      if (random(0, 3) == 0) plen = W + random(0, 1);
      else plen = width + random(0, 3 * W);
      if (plen < W) plen = W;
      if (plen < width) plen = width;
      if (plen > int'(P_MAX)) plen = P_MAX;
      offset = random(0, plen - width);
      set_bank(b, plen, patlen);
      set_map(b, 1'b1, compare, count, offset);
    endfunction

    // Random compressed map: m, q <= n and an X-mask that often takes some
    // chains out
    function void random_compressed_bank(int b, bit compare, int patlen);
      int count;
      int qlog;
      int m;
      int width;
      int offset;
      int plen;
      count = random(1, CHAINS);
      qlog  = random(0, $clog2(CH_MAX));
      while ((1 << qlog) > count) qlog--;
      m = random(1, CH_MAX);
      width = compare ? m + 2 * (1 << qlog) : ((m > (1 << qlog)) ? m : (1 << qlog));
      plen = width + random(0, 3 * W);
      if (plen < W) plen = W;
      if (plen > int'(P_MAX)) plen = P_MAX;
      offset = random(0, plen - width);
      set_bank(b, plen, patlen);
      set_map(b, 1'b1, compare, count, offset);
      nmap[b].compress = 1'b1;
      nmap[b].channels = 4'(m);
      nmap[b].qlog = 2'(qlog);
      for (int c = 0; c < CHAINS; c++) xmask[b][c] = (random(0, 3) == 0);
      if (random(0, 2) == 0) xmask[b] = '0;
    endfunction

    task automatic program_lengths(int b, bit short_unused);
      int patlen;
      patlen = int'(bank[b].patlen);
      any_in_use = 0;
      for (int c = 0; c < CHAINS; c++) begin
        int length;
        if (c < int'(nmap[b].count)) begin
          case (random(
              0, 5
          ))
            0: length = 0;
            1: length = patlen;
            default: length = random(1, patlen);
          endcase
        end else begin
          length = short_unused ? random(0, 3) : random(patlen, patlen + 40);
        end
        write_length(c, length);
      end
    endtask

  endclass

endpackage
