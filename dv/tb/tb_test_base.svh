// ============================================================================
// tb_test_base.svh : handles and steps shared by the test groups
// ============================================================================

virtual class tb_test_base;
  tb_env      env;
  tb_log      log;
  tb_rng      rng;
  tb_tap_host tap;
  tb_src      source;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------

  // TAP
  localparam bit [31:0]   ID_VALUE        = 32'h5357_0100;
  localparam int          GLOBAL_SEGMENT  = 54;
  localparam int          WINDOW_SEGMENT  = 46;
  localparam realtime     CLK_PERIOD      = 12.5;

  // BIST and fuse registers
  localparam bit [19:0]   BIST_BASE       = 20'h40000;
  localparam bit [19:0]   FUSE_BASE       = 20'h60000;

  localparam bit [11:0]   BIST_CTRL       = 12'h000;
  localparam bit [11:0]   BIST_STATUS     = 12'h004;
  localparam bit [11:0]   BIST_MEM_SELECT = 12'h010;
  localparam bit [11:0]   BIST_RESULT     = 12'h100;

  localparam bit [11:0]   FUSE_STATUS     = 12'h004;
  localparam bit [11:0]   FUSE_ERRORS     = 12'h010;
  localparam bit [11:0]   FUSE_LOAD_INFO  = 12'h014;

  localparam bit [31:0]   CTRL_RESET      = 32'h0000_0130;
  localparam int unsigned CODE_REPAIRED   = 2;
  localparam int unsigned POWERUP_LIMIT   = 12000;
  localparam int unsigned RUN_LIMIT       = 200000;

  // Capture window budget T_W, owed as idle beats after a LAST frame when P < 3W/2
  localparam int          CAPTURE_BUDGET  = 40;

  int          sample_nodes [$];
  int          sample_chains[$];
  int unsigned sib_count;
  tb_frame     sent         [int];

  function new(tb_env env);
    this.env = env;
    this.log = env.log;
    this.rng = env.rng;
    tap = env.tap;
    source = env.source;
    sample_nodes = '{0, 1, 2};
    sample_chains = '{13, 7, 29};
    sib_count = (NODES == 48) ? 57 : 9;
  endfunction

  // Runs one test of the group, and fails on a name that the group does not own
  pure virtual task run(string name);

  // --------------------------------------------------------------------------
  // Bring-up and traffic
  // --------------------------------------------------------------------------

  task automatic power_up();
    env.vif.rst_n = 0;
    env.start();
    env.wait_cycles(8);
    env.release_reset();
    env.wait_cycles(4);
    env.enable_irqs();
  endtask

  function tb_bank make_bank(int nodes[$], int chains[$], bit compare[$], int packet_width,
                             int pattern_length, int limit = 4095, int gap = 0);
    tb_bank bank = new();
    bank.pack(nodes, chains, compare, gap);
    bank.packet_width = (packet_width > 0) ? packet_width : bank.used_bits();
    bank.pattern_length = pattern_length;
    bank.limit = limit;
    return bank;
  endfunction

  // Chain lengths from the pattern length down, so padding is exercised
  task automatic set_lengths(tb_bank bank, int longest, int spread = 0);
    for (int n = 0; n < NODES; n++) begin
      if (!bank.enable[n]) continue;
      for (int c = 0; c < CHAINS; c++) begin
        int chain_len = longest - ((spread > 0) ? (c * 13 + n * 5) % (spread + 1) : 0);
        if (c >= bank.count[n]) chain_len = (c % 3 == 0) ? 0 : longest / 2 + 1;
        if (chain_len < 1 && c < bank.count[n]) chain_len = 1;
        env.set_chain(n, c, chain_len);
      end
    end
  endtask

  task automatic write_lengths(tb_bank bank);
    for (int n = 0; n < NODES; n++) if (bank.enable[n]) env.write_chain_lengths(n);
    env.model.load_chains(env.cores);
  endtask

  task automatic setup(tb_bank bank, int longest = -1, int spread = 0, bit index = 0);
    set_lengths(bank, (longest < 0) ? bank.pattern_length : longest, spread);
    write_lengths(bank);
    env.program_bank(index, bank);
  endtask

  // One pattern, split into frames
  function void pattern(bit index, int counts[$], int idle_inside_pct = 0, int idle_after = -1,
                        output tb_frame frames[$]);
    tb_pattern item = env.gen.make(index, env.shadow[index]);
    frames.delete();
    env.gen.split(item, counts, frames);
    env.queue_frames(frames, idle_inside_pct, idle_after);
  endfunction

  function void single(bit index, int idle_after = -1);
    tb_frame frames[$];
    int counts[$];
    counts.push_back(env.shadow[index].pattern_length);
    pattern(index, counts, 0, idle_after, frames);
  endfunction

  function void random_split(bit index, int max_count, int idle_inside_pct = 0);
    tb_frame frames[$];
    int counts[$];
    env.gen.random_counts(env.shadow[index].pattern_length, max_count, counts);
    pattern(index, counts, idle_inside_pct, -1, frames);
  endfunction

  // Overwrites payload bits at a beat boundary with a sync word and a good header
  function void plant(tb_frame frame, int payload_beat, bit [31:0] header);
    int position = payload_beat * W;
    if (position + 64 > frame.payload.size()) begin
      log.error("planted header does not fit the payload");
      return;
    end
    for (int i = 0; i < 32; i++) begin
      frame.payload[position+i] = SYNC_WORD[i];
      frame.payload[position+32+i] = header[i];
    end
    frame.build();
  endfunction

  function int sync_bit(int frame_id);
    return env.stream.bit_of_frame(frame_id, 0);
  endfunction

  task automatic finish_traffic(bit index = 0);
    env.send();
    env.drain();
    env.flush(index);
    env.board.final_check(2, env.flush_sources);
    env.check_registers();
  endtask

  function tb_record record_of(int source);
    tb_record found = null;
    int hits = 0;
    foreach (env.board.matched[i])
    if (env.board.matched[i].source == source) begin
      found = env.board.matched[i];
      hits++;
    end
    if (hits > 1) log.error($sformatf("frame %0d reported %0d times", source, hits));
    return found;
  endfunction

  function void expect_captures(int count, string what);
    if (env.model.counter[CNT_CAPTURES] != count)
      log.error($sformatf(
                "%s: %0d captures, the stimulus was built for %0d",
                what,
                env.model.counter[CNT_CAPTURES],
                count
                ));
  endfunction

  // Random fault bits in the first chains of a node
  function void inject_faults(int node, int chains, int bits);
    for (int i = 0; i < bits; i++) begin
      int c = rng.range(0, chains - 1);
      int size = env.cores.fault[node][c].size();
      if (size == 0) continue;
      env.cores.fault[node][c][rng.range(0, size-1)] = 1;
    end
  endfunction

  function tb_bank packet_w_bank(bit compare);
    int nodes [$] = '{0, 1, 2};
    int chains[$];
    bit modes [$];
    if (W == 32) begin
      chains = compare ? '{4, 3, 3} : '{13, 7, 12};
      modes  = compare ? '{1, 1, 1} : '{0, 0, 0};
    end else begin
      chains = compare ? '{1, 1, 0} : '{3, 2, 3};
      modes  = compare ? '{1, 0, 0} : '{0, 0, 0};
      if (compare) begin
        nodes  = '{0, 1};
        chains = '{2, 2};
        modes  = '{1, 0};
      end
    end
    return make_bank(nodes, chains, modes, W, 40);
  endfunction

  // Node 0 chain 0 returns ones, so packets left unshifted by an overrun are seen. The model
  // reads this only where node 0 is uncompressed.
  task automatic use_marker();
    env.cores.marker = 1;
    env.gen.marker = 1;
    env.board.overrun_allowed = 1;
  endtask

  function void expect_no_overrun(string what);
    if (env.model.counter[CNT_OVERRUNS] != 0)
      log.error($sformatf(
                "%s: %0d frames report OVR although no idle beats are needed",
                what,
                env.model.counter[CNT_OVERRUNS]
                ));
  endfunction

  // --------------------------------------------------------------------------
  // TAP access
  // --------------------------------------------------------------------------

  function sw_tap_mb_cmd_t op(bit write, bit [19:0] offset, bit [31:0] data = 0);
    sw_tap_mb_cmd_t cmd;
    cmd.go = 1'b1;
    cmd.write = write;
    cmd.offset = offset;
    cmd.data = data;
    return cmd;
  endfunction

  function void check_tap_counters(string what);
    if (tap.counted_errors() != 0)
      log.error($sformatf("%s: TAP host counted %s", what, tap.describe_errors()));
  endfunction

  function int expected_length();
    int length = sib_count;
    foreach (tap.open[i]) if (tap.open[i]) length += (i == 0) ? GLOBAL_SEGMENT : WINDOW_SEGMENT;
    return length;
  endfunction

  function bit [3:0] ir_expected(bit clk_reset, bit busy);
    return {busy, clk_reset, 2'b01};
  endfunction

  // Result of a finished operation
  function void check_result(int unsigned index, sw_tap_mb_cmd_t cmd, sw_tap_mb_status_t result,
                             bit expect_error, string what);
    bit [19:0] address = tap.full_address(index, cmd.offset);
    string name = $sformatf(
        "%s (mailbox %0d, %s 0x%05h)", what, index, cmd.write ? "write" : "read", address
    );
    if (result.busy) begin
      log.error($sformatf("%s: still BUSY", name));
      return;
    end
    if (result.error !== expect_error)
      log.error($sformatf("%s: ERROR %0b, expected %0b", name, result.error, expect_error));
    if (result.lost) log.error($sformatf("%s: LOST set", name));
    if (result.reset) log.error($sformatf("%s: RESET set", name));
    if (!result.spare_zero) log.error($sformatf("%s: unlisted status bits set", name));
    if (result.crc !== readback_crc(address, result.data))
      log.error($sformatf(
                "%s: CRC 0x%02h, expected 0x%02h over data 0x%08h",
                name,
                result.crc,
                readback_crc(
                    address, result.data
                ),
                result.data
                ));
    if (!expect_error && cmd.write && result.data !== cmd.data)
      log.error($sformatf("%s: result data 0x%08h, written 0x%08h", name, result.data, cmd.data));
  endfunction

  // A mailbox after a TAP reset: not busy and no result
  function void check_cleared(sw_tap_mb_status_t status, int unsigned index, string what);
    if (status.busy || status.error || status.lost || status.reset || status.crc != 0 ||
        status.data != 0 || !status.spare_zero)
      log.error($sformatf(
                "%s: mailbox %0d not cleared (BUSY %0b ERROR %0b LOST %0b RESET %0b CRC 0x%02h data 0x%08h)",
                what,
                index,
                status.busy,
                status.error,
                status.lost,
                status.reset,
                status.crc,
                status.data
                ));
  endfunction

  task automatic tap_access(int unsigned index, bit write, bit [19:0] offset, bit [31:0] data,
                            bit expect_error, output sw_tap_mb_status_t result, input string what);
    sw_tap_mb_cmd_t cmd[] = new[tap.mailboxes];
    sw_tap_mb_status_t status[];
    cmd[index] = op(write, offset, data);
    tap.run_ops(cmd, status);
    result = status[index];
    check_result(index, cmd[index], result, expect_error, what);
  endtask

  task automatic tap_read(int unsigned index, bit [19:0] offset, output bit [31:0] data,
                          input bit expect_error = 0);
    sw_tap_mb_status_t result;
    tap_access(index, 0, offset, 0, expect_error, result, "TAP read");
    data = result.data;
  endtask

  task automatic tap_check(int unsigned index, bit [19:0] offset, bit [31:0] expected, string what,
                           bit [31:0] mask = 32'hFFFF_FFFF);
    bit [31:0] data;
    tap_read(index, offset, data);
    if ((data & mask) !== (expected & mask))
      log.error($sformatf(
                "%s over the TAP: read 0x%08h, expected 0x%08h", what, data & mask, expected & mask
                ));
  endtask

  task automatic check_ir(bit [3:0] code, bit clk_reset, bit busy, string what);
    bit [3:0] captured;
    bit length_ok;
    tap.ir_scan_checked(code, captured, length_ok);
    if (!length_ok) log.error($sformatf("%s: IR path is not 4 bits", what));
    if (captured !== ir_expected(clk_reset, busy))
      log.error($sformatf(
                "%s: IR captured %04b, expected %04b", what, captured, ir_expected(clk_reset, busy)
                ));
  endtask

  // Capture of the SIB network in its present state, SIB bits and length checked
  task automatic capture_checked(output sw_tap_mb_status_t status[], input string what);
    bit length_ok;
    int length = expected_length();
    if (tap.path_length() != length)
      log.error($sformatf(
                "%s: host path length %0d, table gives %0d", what, tap.path_length(), length));
    tap.capture(status, length_ok);
    if (!length_ok) log.error($sformatf("%s: CONFIG path is not %0d bits", what, length));
    foreach (status[i])
      if (status[i].sib !== tap.open[i])
        log.error($sformatf(
                  "%s: SIB %0d captured %0b, expected %0b", what, i, status[i].sib, tap.open[i]));
  endtask

  function void open_list(int unsigned indices[$], output bit next_open[]);
    next_open = new[tap.mailboxes];
    foreach (indices[i]) next_open[indices[i]] = 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // In-system source
  // --------------------------------------------------------------------------

  function void add_pattern(bit index, int counts[$], ref tb_frame all[$]);
    tb_frame frames[$];
    tb_pattern item = env.gen.make(index, env.shadow[index]);
    env.gen.split(item, counts, frames);
    foreach (frames[i]) all.push_back(frames[i]);
  endfunction

  function void add_single(bit index, ref tb_frame all[$]);
    int counts[$];
    counts.push_back(env.shadow[index].pattern_length);
    add_pattern(index, counts, all);
  endfunction

  function tb_src_outcome clean_outcome();
    tb_src_outcome outcome = new();
    outcome.frames_sent = source.slots.size();
    return outcome;
  endfunction

  // Outcome of a run stopped by slot index
  function tb_src_outcome stopped_outcome(int index, int code);
    tb_src_outcome outcome = new();
    outcome.done = 0;
    outcome.error = 1;
    outcome.err_code = code;
    outcome.err_addr = source.slots[index].byte_address();
    outcome.frames_sent = index;
    for (int s = index + 1; s < source.slots.size(); s++) source.slots[s].expect_unread();
    return outcome;
  endfunction

  // Runs the placed frames, of which the first `delivered` reach the framer
  task automatic src_run(tb_src_outcome expected, string what, int retry_limit = -1,
                         int delivered = -1);
    bit [31:0] status;
    tb_frame frames[$];
    int count = (delivered < 0) ? source.slots.size() : delivered;
    for (int i = 0; i < count; i++) frames.push_back(source.slots[i].frame);
    source.deliver(frames);
    source.configure(source.slots[0].start, source.slots.size(), retry_limit);
    source.start();
    source.wait_end(status);
    finish_run(expected, what);
  endtask

  task automatic finish_run(tb_src_outcome expected, string what);
    source.check_outcome(expected, what);
    source.check_reads(what);
    source.check_irq(1, what);
    source.check_memory(what);
    env.drain();
  endtask

  // Frames not sent by a stopped run are sent again by the next one, so SEQ stays in step
  function void rewind(int index);
    env.gen.next_seq = source.slots[index].frame.seq;
  endfunction

  function void expect_clean_transport(string what);
    if (env.model.counter[CNT_CRC_ERR] != 0 || env.model.counter[CNT_LOCK_LOSS] != 0 ||
        env.model.counter[CNT_ADOPTED] != 0)
      log.error($sformatf(
                "%s: %0d CRC errors, %0d lock losses and %0d adopted frames at the framer",
                what,
                env.model.counter[CNT_CRC_ERR],
                env.model.counter[CNT_LOCK_LOSS],
                env.model.counter[CNT_ADOPTED]
                ));
  endfunction

  // --------------------------------------------------------------------------
  // BIST and fuse registers
  // --------------------------------------------------------------------------

  function bit [19:0] bist_reg(int group, bit [11:0] offset);
    return BIST_BASE + 20'(32'h1000 * group) + 20'(offset);
  endfunction

  function int geom_rows(int mem);
    return int'(SW_CFG.geom_rows[mem%4]);
  endfunction

  function int geom_cols(int mem);
    return int'(SW_CFG.geom_cols[mem%4]);
  endfunction

  function void check_ports(int faulty, sw_repair_t expected, string what);
    for (int m = 0; m < MEMS; m++) begin
      sw_repair_t want = (m == faulty) ? expected : '0;
      if (env.vif.repair[m] !== want)
        log.error($sformatf(
                  "%s: memory %0d repair port %h, expected %h", what, m, env.vif.repair[m], want));
    end
  endfunction

  task automatic wait_group_idle(int group, int limit, output bit [31:0] status);
    longint begun = env.cycle;
    do
      env.apb.read(bist_reg(group, BIST_STATUS), status);
    while ((status[0] || !status[1]) && env.cycle - begun < limit);
    if (status[0] || !status[1])
      log.error($sformatf("group %0d still busy after %0d cycles", group, limit));
  endtask

  // --------------------------------------------------------------------------
  // Response path
  // --------------------------------------------------------------------------

  // Every enabled core acknowledges at A_MAX in both handshake phases
  function void slowest_ack(tb_bank bank);
    for (int n = 0; n < NODES; n++)
    if (bank.enable[n]) begin
      env.cores.mode[n] = ACK_FIXED;
      env.cores.fixed_latency[n] = ACK_MAX;
    end
  endfunction

  function void queue_pattern(bit index, int counts[$], int idle_after, ref tb_frame frames[$]);
    pattern(index, counts, 0, idle_after, frames);
    foreach (frames[i]) sent[frames[i].id] = frames[i];
  endfunction

  // Every delivered frame left the egress once, and no beat was left over
  function void expect_all_sent(string what);
    int delivered = 0;
    foreach (env.model.events[i]) if (!env.model.events[i].adopt) delivered++;
    if (env.board.frames_checked != delivered)
      log.error($sformatf(
                "%s: %0d egress frames for %0d delivered frames",
                what,
                env.board.frames_checked,
                delivered
                ));
    if (env.monitor.beats.size() != 0)
      log.error($sformatf("%s: %0d egress beats left over", what, env.monitor.beats.size()));
  endfunction

  // Records in status headers seen at pkt_out, one in a partly received frame included
  function int records_sent();
    int total = env.board.matched.size() + env.board.observed_records.size();
    if (env.monitor.beats.size() >= 2 * FIELD_BEATS) begin
      bit [31:0] status = env.board.take_field(env.monitor.beats, FIELD_BEATS);
      if (status[16]) total++;
    end
    return total;
  endfunction

  // Frames whose CRC beat has been driven and whose record has not been sent. This bounds
  // the final records waiting in the egress from above, as no false frame is sent here.
  function int records_waiting();
    return env.model.events.size() - records_sent();
  endfunction

  // --------------------------------------------------------------------------
  // Compressed modes
  // --------------------------------------------------------------------------

  // Chance in percent that an expected bit of a compare slot is flipped
  int expect_flip_pct;

  // Pattern for a bank in any mix of the four modes. The generator's golden chains are
  // advanced as gen.make() does, so the two can be mixed in one test.
  function tb_pattern make_mixed(bit index, tb_gen gen = null, tb_bank cfg = null);
    tb_pattern item = new();
    int length;
    int width;
    if (gen == null) gen = env.gen;
    if (cfg == null) cfg = env.shadow[index];
    length = cfg.pattern_length;
    width = cfg.packet_width;
    item.id = gen.next_pattern_id++;
    item.bank_index = index;
    item.cfg = cfg;
    item.packets = length;
    for (int i = 0; i < length * width; i++) item.bits.push_back(rng.percent(gen.filler_pct));
    for (int n = 0; n < NODES; n++) begin
      bit [RING_BITS-1:0] state = '0;
      if (!cfg.enable[n]) continue;
      for (int k = 0; k < length; k++) begin
        int slot = k * width + cfg.offset[n];
        chains_t stimulus = '0;
        chains_t response = '0;
        for (int c = 0; c < CHAINS; c++)
        if (k < gen.chain_length[n][c] && gen.golden[n][c].size() > 0)
          response[c] = gen.golden[n][c][$];

        if (cfg.compress[n]) begin
          bit [RING_CHANNELS-1:0] inputs = '0;
          bit [CH_MAX-1:0] compacted = '0;
          int m = cfg.channels[n];
          for (int i = 0; i < m; i++) begin
            inputs[i] = rng.flip();
            item.bits[slot+i] = inputs[i];
          end
          state = ring_next(state, k == 0, inputs, m);
          for (int c = 0; c < cfg.count[n]; c++) begin
            if (k >= length - gen.chain_length[n][c]) stimulus[c] = ring_phase(state, c);
            if (!cfg.xmask[n][c]) compacted[c%cfg.outputs(n)] ^= response[c];
          end
          if (cfg.compare[n])
            for (int j = 0; j < cfg.outputs(n); j++) begin
              item.bits[slot+m+2*j] = compacted[j] ^ rng.percent(expect_flip_pct);
              item.bits[slot+m+2*j+1] = rng.percent(gen.mask_pct);
            end
        end else begin
          for (int c = 0; c < cfg.count[n]; c++) begin
            bit data = rng.flip();
            if (k >= length - gen.chain_length[n][c]) stimulus[c] = data;
            if (cfg.compare[n]) begin
              item.bits[slot+3*c] = data;
              item.bits[slot+3*c+1] = (k < gen.chain_length[n][c]) ?
                  response[c] ^ rng.percent(expect_flip_pct) : rng.flip();
              item.bits[slot+3*c+2] = rng.percent(gen.mask_pct);
            end else begin
              item.bits[slot+c] = data;
            end
          end
        end

        for (int c = 0; c < CHAINS; c++)
        if (gen.golden[n][c].size() > 0) begin
          void'(gen.golden[n][c].pop_back());
          gen.golden[n][c].push_front(stimulus[c]);
        end
      end
      for (int c = 0; c < CHAINS; c++) tb_capture(gen.golden[n][c], n, c, gen.marker);
    end
    return item;
  endfunction

  function void mixed_pattern(bit index, int counts[$], int idle_after, output tb_frame frames[$]);
    tb_pattern item = make_mixed(index);
    frames.delete();
    env.gen.split(item, counts, frames);
    env.queue_frames(frames, 0, idle_after);
    foreach (frames[i]) sent[frames[i].id] = frames[i];
  endfunction

  // T_W idle beats after every LAST frame unless told otherwise, as the frames are short
  function void mixed_single(bit index, int idle_after = CAPTURE_BUDGET);
    tb_frame frames[$];
    int counts[$];
    counts.push_back(env.shadow[index].pattern_length);
    mixed_pattern(index, counts, idle_after, frames);
  endfunction

  function void mixed_split(bit index, int max_count);
    tb_frame frames[$];
    int counts[$];
    env.gen.random_counts(env.shadow[index].pattern_length, max_count, counts);
    mixed_pattern(index, counts, CAPTURE_BUDGET, frames);
  endfunction

  // Fail counts and log of every touched node against the model, with the traffic drained
  task automatic check_fails_drained(string what);
    env.drain();
    for (int n = 0; n < NODES; n++) begin
      int counts[CHAINS];
      int outputs[CH_MAX];
      bit [31:0] status;
      if (!env.model.touched[n]) continue;
      env.read_fail_counts(n, counts);
      env.read_output_counts(n, outputs);
      for (int c = 0; c < CHAINS; c++)
      if (counts[c] != env.model.fail_count[n][c])
        log.error($sformatf(
                  "%s: node %0d FAIL_COUNT[%0d] %0d, expected %0d",
                  what,
                  n,
                  c,
                  counts[c],
                  env.model.fail_count[n][c]
                  ));
      for (int j = 0; j < CH_MAX; j++)
      if (outputs[j] != env.model.out_fail_count[n][j])
        log.error($sformatf(
                  "%s: node %0d OUT_FAIL_COUNT[%0d] %0d, expected %0d",
                  what,
                  n,
                  j,
                  outputs[j],
                  env.model.out_fail_count[n][j]
                  ));
      env.apb.read(node_reg(n, 'h000), status);
      if (status[13:8] != env.model.fail_log[n].size())
        log.error($sformatf(
                  "%s: node %0d LOG_COUNT %0d, expected %0d",
                  what,
                  n,
                  status[13:8],
                  env.model.fail_log[n].size()
                  ));
    end
  endtask

  // --------------------------------------------------------------------------
  // Frames outside patterns
  // --------------------------------------------------------------------------

  // Frame outside any pattern with random payload
  function tb_frame orphan_frame(bit index, int count);
    tb_frame frame = new();
    frame.id = env.gen.next_frame_id++;
    frame.pattern_id = 0;
    frame.seq = env.gen.next_seq++;
    frame.bank = index;
    frame.count = count;
    frame.packet_width = env.shadow[index].packet_width;
    for (int b = 0; b < count * frame.packet_width; b++) frame.payload.push_back(rng.flip());
    frame.build();
    return frame;
  endfunction

  // Until the driver has sent every beat of the frame
  task automatic wait_frame_sent(tb_frame frame);
    while (!env.driver.last_cycle.exists(frame.id) ||
           env.driver.last_cycle[frame.id] - env.driver.first_cycle[frame.id] + 1 <
               frame.beats.size())
      @(negedge env.vif.clk);
  endtask
endclass
