// ============================================================================
// tb_compress_random_tests.svh : constrained-random scan compression traffic
// ============================================================================

class tb_compress_random_tests extends tb_test_base;

  localparam int TOP_EXPONENT = $clog2(CH_MAX);
  localparam int MODES        = 4;
  localparam int POOL_SIZE    = (NODES < 8) ? NODES : 8;
  // Every fourth epoch from the second forces overruns
  localparam int EPOCHS       = (W == 32) ? 10 : 64;
  localparam int SEGMENTS     = 5;
  // Driver beats still queued on the bank in use before the other bank is written
  localparam int MARGIN       = 600;
  localparam int STORM        = (W == 32) ? 30 : 40;
  localparam int CORRUPT_PCT  = 6;
  localparam int DROP_PCT     = 3;

  int pool[$];
  int written_length[NODES][CHAINS];
  int floor_length;
  bit current;

  // Draw counts, node patterns by mode (stream, compare, compressed stream, compressed
  // compare), compressed node patterns by q exponent and by m
  int mode_patterns[MODES];
  int q_patterns[TOP_EXPONENT+1];
  int m_patterns[CH_MAX+1];
  int ack_draws[ACK_MAX+1];
  int patterns_sent;
  int joins;
  int leaves;
  int commits;
  int commits_in_use;
  int in_use_probes;
  int broken_commits;
  int corrupted_frames;
  int dropped_frames;
  int overruns;
  int output_fails;
  int chain_fails;

  bit after_drop;

  // Newest frame queued on each bank
  int newest_frame[2] = '{-1, -1};

  // LAST frames whose capture outcome follows from the stimulus alone, and whether their
  // pattern holds a bit error or lost a frame
  tb_frame last_frames[$];
  bit last_broken[$];

  function new(tb_env env);
    super.new(env);
  endfunction

  task automatic run(string name);
    case (name)
      "compress_random": compress_random();
      default: log.error($sformatf("test %s is not a random compression test", name));
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Draws
  // --------------------------------------------------------------------------

  function void shuffle(ref int items[$]);
    for (int i = items.size() - 1; i > 0; i--) begin
      int j = rng.range(0, i);
      int held = items[i];
      items[i] = items[j];
      items[j] = held;
    end
  endfunction

  // Mostly narrow nodes, so that the packets stay short
  function int draw_count(int least, int most);
    int roll = rng.range(0, 9);
    int top = (roll < 6) ? 12 : (roll < 9) ? 24 : CHAINS;
    if (top > most) top = most;
    if (top < least) top = least;
    return rng.range(least, top);
  endfunction

  function chains_t draw_mask(int chance);
    chains_t mask = '0;
    for (int c = 0; c < CHAINS; c++) mask[c] = rng.percent(chance);
    return mask;
  endfunction

  // Chains of length zero, of L and in between
  function int draw_length(int length);
    int roll = rng.range(0, 99);
    if (roll < 15) return 0;
    if (roll < 40) return length;
    return rng.range(1, length - 1);
  endfunction

  // Mode 0 stream, 1 compare, 2 compressed stream, 3 compressed compare. An uncompressed
  // node sometimes carries random M, Q and X-mask fields, which the map must ignore.
  function void draw_node(tb_bank bank, int node, int mode, int gap, int mask_pct,
                          int most = CHAINS);
    bit compare_mode = (mode % 2) == 1;
    if (mode >= 2) begin
      int exponent = rng.range(0, TOP_EXPONENT);
      int chains = draw_count(1 << exponent, most);
      bank.place(node, chains, compare_mode, rng.range(1, CH_MAX), exponent, gap);
      bank.xmask[node] = draw_mask(mask_pct);
    end else begin
      bank.place(node, draw_count(1, most), compare_mode, 0, -1, gap);
      if (rng.percent(30)) begin
        bank.channels[node] = rng.range(0, 15);
        bank.qlog[node] = rng.range(0, 3);
        bank.xmask[node] = draw_mask(50);
      end
    end
  endfunction

  function tb_bank draw_bank();
    tb_bank bank = new();
    int order[$] = pool;
    int mask_pct = rng.range(0, 30);
    int enable_pct = rng.range(50, 90);
    shuffle(order);
    foreach (order[i])
      if (rng.percent(enable_pct))
        draw_node(bank, order[i], rng.range(0, 3), rng.range(0, 3), mask_pct);
    if (bank.used_bits() == 0) draw_node(bank, order[0], rng.range(0, 3), 0, mask_pct);
    bank.pattern_length = floor_length + rng.range(0, 6);
    bank.packet_width = bank.used_bits() + rng.range(0, W);
    if (bank.packet_width < W) bank.packet_width = W;
    bank.limit = rng.percent(50) ? rng.range(bank.pattern_length, 2 * bank.pattern_length) : 4095;
    return bank;
  endfunction

  // P = W with node 0 uncompressed, as its marker chain shows the shifted packets. Wider
  // packets drain the backlog fast enough that some draws never overrun.
  function tb_bank draw_tight_bank(int length);
    tb_bank bank = new();
    int width = W;
    int order[$];
    draw_node(bank, 0, rng.range(0, 1), 0, 0, 2);
    foreach (pool[i]) if (pool[i] != 0) order.push_back(pool[i]);
    shuffle(order);
    foreach (order[i])
      for (int attempt = 0; attempt < 6; attempt++) begin
        tb_bank trial = bank.copy();
        draw_node(trial, order[i], rng.range(0, 3), rng.range(0, 1), rng.range(0, 40), 4);
        if (trial.used_bits() <= width) begin
          bank = trial;
          break;
        end
      end
    bank.packet_width = width;
    bank.pattern_length = length;
    bank.limit = 4095;
    return bank;
  endfunction

  function void draw_acks();
    foreach (pool[i]) begin
      int n = pool[i];
      if (rng.percent(40)) begin
        env.cores.mode[n] = ACK_RANDOM;
        ack_draws[0]++;
      end else begin
        env.cores.mode[n] = ACK_FIXED;
        env.cores.fixed_latency[n] = rng.range(1, ACK_MAX);
        ack_draws[env.cores.fixed_latency[n]]++;
      end
      env.model.core_mode[n] = env.cores.mode[n];
    end
  endfunction

  // --------------------------------------------------------------------------
  // Traffic
  // --------------------------------------------------------------------------

  function void tally(tb_bank cfg);
    patterns_sent++;
    for (int n = 0; n < NODES; n++) begin
      if (!cfg.enable[n]) continue;
      mode_patterns[2*cfg.compress[n]+cfg.compare[n]]++;
      if (cfg.compress[n]) begin
        q_patterns[cfg.qlog[n]]++;
        m_patterns[cfg.channels[n]]++;
      end
    end
  endfunction

  // A frame taken out of the stream before it is sent, as a lost frame
  function void drop(tb_frame frame);
    int start = env.stream.frame_start[frame.id];
    int length = env.stream.frame_length[frame.id];
    int idle = env.stream.items[start].idle;
    for (int i = 0; i < length; i++) env.stream.items.delete(start);
    if (start < env.stream.items.size()) env.stream.items[start].idle += idle;
    foreach (env.stream.frame_start[id])
      if (env.stream.frame_start[id] > start) env.stream.frame_start[id] -= length;
    env.stream.frame_start.delete(frame.id);
  endfunction

  // One pattern in random frames. With `marked` node 0 chain 0 is fed ones, and with
  // `known` the pattern's outcome is checked from the stimulus.
  function void queue_random(bit index, bit marked, bit known, int corrupt_pct,
                             int idle_after = CAPTURE_BUDGET, int drop_pct = 0);
    tb_bank cfg = env.shadow[index];
    tb_pattern item = make_mixed(index);
    tb_frame frames[$];
    int counts[$];
    bit hit = 0;
    if (marked)
      for (int k = 0; k < item.packets; k++) item.bits[k*cfg.packet_width+cfg.offset[0]] = 1'b1;
    if (idle_after == 0) counts.push_back(cfg.pattern_length);
    else env.gen.random_counts(cfg.pattern_length, rng.range(1, cfg.pattern_length), counts);
    env.gen.split(item, counts, frames);
    env.queue_frames(frames, rng.percent(30) ? rng.range(1, 10) : 0, idle_after);
    foreach (frames[i]) sent[frames[i].id] = frames[i];
    newest_frame[index] = frames[frames.size()-1].id;
    tally(cfg);

    // Payload or CRC bit error or a lost frame. Neither comes in the first pattern of the
    // run or the one after a lost frame, so that it never hits a provisional frame. A
    // pattern that loses its LAST frame has no outcome of its own.
    if (patterns_sent == 1 || after_drop) begin
      after_drop = 0;
    end else if (rng.percent(corrupt_pct)) begin
      tb_frame target = frames[rng.range(0, frames.size() - 1)];
      int first_bit = 2 * FIELD_BEATS * W;
      env.stream.flip(env.stream.bit_of_frame(target.id,
                                              rng.range(first_bit, target.beats.size() * W - 1)));
      corrupted_frames++;
      hit = 1;
    end else if (rng.percent(drop_pct)) begin
      int lost = rng.range(0, frames.size() - 1);
      drop(frames[lost]);
      dropped_frames++;
      after_drop = 1;
      hit = 1;
      if (lost == frames.size() - 1) known = 0;
    end
    if (known) begin
      last_frames.push_back(frames[frames.size()-1]);
      last_broken.push_back(hit);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Epochs
  // --------------------------------------------------------------------------

  // New chain lengths, faults and acknowledge latencies, with both banks out of use.
  // CHAIN_LEN is written wherever it changes, zero included.
  task automatic open_epoch(int length, bit marked);
    env.cores.marker = marked;
    env.gen.marker = marked;
    env.board.overrun_allowed = marked;
    floor_length = length;
    foreach (pool[i])
      for (int c = 0; c < CHAINS; c++)
        env.set_chain(pool[i], c,
                      (marked && pool[i] == 0 && c == 0) ? length : draw_length(length));
    foreach (pool[i]) inject_faults(pool[i], CHAINS, rng.range(0, 3));
    // A fault in the marker chain would read as an overrun
    if (marked) foreach (env.cores.fault[0][0][i]) env.cores.fault[0][0][i] = 0;
    foreach (pool[i])
      for (int c = 0; c < CHAINS; c++)
        if (written_length[pool[i]][c] != env.gen.chain_length[pool[i]][c]) begin
          env.apb.write(node_reg(pool[i], 'h100 + 4 * c), env.gen.chain_length[pool[i]][c]);
          written_length[pool[i]][c] = env.gen.chain_length[pool[i]][c];
        end
    env.model.invalidate_banks();
    draw_acks();
    env.model.load_chains(env.cores);
    env.gen.mask_pct = rng.range(60, 100);
    expect_flip_pct = rng.range(0, 2);
  endtask

  function int overrun_count();
    int total = 0;
    foreach (env.board.matched[i]) if (env.board.matched[i].overrun) total++;
    return total;
  endfunction

  function void check_outcomes(string what);
    foreach (last_frames[i]) begin
      tb_record record = record_of(last_frames[i].id);
      int expected = last_broken[i] ? int'(SW_CAP_SUPPRESSED) : int'(SW_CAP_CAPTURED);
      if (record == null)
        log.error($sformatf("%s: no record for LAST frame SEQ %0d", what, last_frames[i].seq));
      else if (record.capture != expected)
        log.error($sformatf("%s: LAST frame SEQ %0d outcome %0d, expected %0d", what,
                            last_frames[i].seq, record.capture, expected));
    end
    last_frames.delete();
    last_broken.delete();
  endfunction

  // Traffic out, then counts, log and registers against the model, then a clear
  task automatic close_epoch(string what);
    env.send();
    env.drain();
    env.flush(current);
    check_fails_drained(what);
    env.check_registers();
    check_outcomes(what);
    foreach (pool[i]) begin
      int n = pool[i];
      for (int c = 0; c < CHAINS; c++) chain_fails += env.model.fail_count[n][c];
      for (int j = 0; j < CH_MAX; j++) output_fails += env.model.out_fail_count[n][j];
      env.apb.write(node_reg(n, 'h004), 1);
      env.model.clear_node(n);
    end
  endtask

  // A copy of the map with one compressed node that breaks rule 7 or 8, committed first so
  // that validation runs while the other bank is in use; the model gives the error code
  task automatic program_broken(bit index, tb_bank bank);
    tb_bank broken = bank.copy();
    int nodes[$];
    int node;
    for (int n = 0; n < NODES; n++) if (bank.enable[n] && bank.compress[n]) nodes.push_back(n);
    if (nodes.size() == 0) return;
    node = nodes[rng.range(0, nodes.size() - 1)];
    case (rng.range(0, 2))
      0: broken.channels[node] = 0;
      1: broken.channels[node] = rng.range(CH_MAX + 1, 15);
      default:
      if (bank.count[node] < CH_MAX) broken.qlog[node] = $clog2(bank.count[node] + 1);
      else if (CH_MAX < 8) broken.qlog[node] = 3;
      else broken.channels[node] = 0;
    endcase
    env.program_bank(index, broken, 0);
    broken_commits++;
  endtask

  function bit driven(int frame_id);
    return env.driver.queue.size() == 0 || env.driver.queue[0].frame_id > frame_id;
  endfunction

  // Until every frame of the other bank has been driven and the bank is out of use, with
  // traffic kept queued on the bank in use. IN_USE alone is not enough, because it is set
  // only once a header has been accepted. Then the other bank gets a new map most times,
  // and the traffic moves to it.
  task automatic switch_bank(int epoch);
    bit other = !current;
    bit [31:0] status;
    int polls = 0;
    do begin
      while (env.driver.queue.size() < MARGIN) begin
        queue_random(current, 0, 1, CORRUPT_PCT, CAPTURE_BUDGET, DROP_PCT);
        env.send();
      end
      env.apb.read(REG_BANK_STATUS, status);
      polls++;
    end while ((status[4+other] || !driven(newest_frame[other])) && polls < 4000);
    if (status[4+other] || !driven(newest_frame[other]))
      log.error($sformatf("compress_random: bank %0d stayed in use", other));
    if (rng.percent(80)) begin
      tb_bank next = draw_bank();
      for (int n = 0; n < NODES; n++) begin
        if (next.enable[n] && !env.shadow[current].enable[n]) joins++;
        if (!next.enable[n] && env.shadow[current].enable[n]) leaves++;
      end
      if (rng.percent(25)) program_broken(other, next);
      env.program_bank(other, next);
      env.apb.read(REG_BANK_STATUS, status);
      commits++;
      if (status[4+current]) commits_in_use++;
      probe_in_use();
      $display("COMPRESS_RANDOM: epoch %0d bank %0d %s", epoch, other, next.describe());
    end
    current = other;
  endtask

  // Frame of the bank in use whose header went in at least 8 beats ago and which has 24
  // beats or more to go, or -1
  function int frame_inside();
    int frame_id;
    int index;
    if (env.driver.queue.size() == 0) return -1;
    frame_id = env.driver.queue[0].frame_id;
    index = env.driver.queue[0].index;
    if (!sent.exists(frame_id) || sent[frame_id].bank != current) return -1;
    if (index < 2 * FIELD_BEATS + 8 || sent[frame_id].beats.size() - index < 24) return -1;
    return frame_id;
  endfunction

  // Once the driver is well inside a frame of the bank in use, with enough beats to go that
  // the bank stays in use through the transfers: IN_USE set, and a write to its X-mask,
  // its map or a CHAIN_LEN register refused without effect
  task automatic probe_in_use();
    bit [31:0] status;
    bit [19:0] address;
    bit [31:0] held;
    int frame_id = frame_inside();
    int node = pool[rng.range(0, pool.size() - 1)];
    int kind = rng.range(0, 2);
    int chain = rng.range(0, CHAINS - 1);
    int waited = 0;
    while (frame_id < 0 && waited < 400) begin
      @(negedge env.vif.clk);
      frame_id = frame_inside();
      waited++;
    end
    if (frame_id < 0) return;
    in_use_probes++;
    env.apb.read(REG_BANK_STATUS, status);
    if (!status[4+current])
      log.error($sformatf("compress_random: IN_USE%0d clear inside frame SEQ %0d", current,
                          sent[frame_id].seq));
    case (kind)
      0: begin
        address = bank_reg(current, 'h200 + 8 * node);
        held = 32'(env.shadow[current].xmask[node]);
      end
      1: begin
        address = bank_reg(current, 'h100 + 4 * node);
        held = env.node_map_value(env.shadow[current], node);
      end
      default: begin
        address = node_reg(node, 'h100 + 4 * chain);
        held = written_length[node][chain];
      end
    endcase
    env.apb.write(address, held ^ 32'h0000_0005, 1);
    env.apb.check(address, held, "compress_random: register after a refused write");
    env.apb.read(REG_BANK_STATUS, status);
    if (!status[0] || !status[1])
      log.error($sformatf("compress_random: BANK_STATUS 0x%08h after a refused write", status));
  endtask

  task automatic random_epoch(int epoch);
    int segments = SEGMENTS + rng.range(-1, 1);
    int forced = rng.range(1, segments - 1);
    open_epoch(rng.range(12, 40), 0);
    current = rng.flip();
    env.program_bank(0, draw_bank());
    env.program_bank(1, draw_bank());
    $display("COMPRESS_RANDOM: epoch %0d bank 0 %s", epoch, env.shadow[0].describe());
    $display("COMPRESS_RANDOM: epoch %0d bank 1 %s", epoch, env.shadow[1].describe());
    // One bit error in a drawn segment at least, besides the random ones
    for (int s = 0; s < segments; s++) begin
      int patterns = rng.range(1, 3);
      draw_acks();
      for (int p = 0; p < patterns; p++)
        queue_random(current, 0, 1, (s == forced && p == 0) ? 100 : CORRUPT_PCT, CAPTURE_BUDGET,
                     DROP_PCT);
      env.send();
      if (s < segments - 1) switch_bank(epoch);
    end
    close_epoch($sformatf("compress_random epoch %0d", epoch));
  endtask

  // Single-frame patterns without idle beats until frames overrun, then clean patterns
  task automatic overrun_epoch(int epoch);
    int length = (W == 32) ? rng.range(16, 32) : rng.range(8, 14);
    int prior = overrun_count();
    open_epoch(length, 1);
    current = rng.flip();
    env.program_bank(current, draw_tight_bank(length));
    $display("COMPRESS_RANDOM: epoch %0d bank %0d %s, overrun", epoch, current,
             env.shadow[current].describe());
    // Slowest acknowledge, for the longest capture windows
    foreach (pool[i]) begin
      env.cores.mode[pool[i]] = ACK_FIXED;
      env.cores.fixed_latency[pool[i]] = ACK_MAX;
    end
    for (int p = 0; p < STORM; p++) queue_random(current, 1, 0, 0, 0);
    env.send();
    env.drain();
    draw_acks();
    overruns += overrun_count() - prior;
    if (overrun_count() == prior)
      log.error($sformatf("compress_random epoch %0d: no overrun was forced", epoch));
    for (int p = 0; p < 3; p++) queue_random(current, 1, 1, 0);
    close_epoch($sformatf("compress_random epoch %0d after the overrun", epoch));
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------

  task automatic compress_random();
    string q_text;
    string m_text;
    string ack_text;
    string summary;
    int others[$];
    power_up();
    env.model.check_truth = 1;

    // Node 0 always, as the overrun epoch needs its marker chain
    pool.push_back(0);
    for (int n = 1; n < NODES; n++) others.push_back(n);
    shuffle(others);
    for (int i = 0; i < POOL_SIZE - 1; i++) pool.push_back(others[i]);
    pool.sort();

    for (int e = 0; e < EPOCHS; e++)
      if (e % 4 == 1) overrun_epoch(e);
      else random_epoch(e);
    finish_traffic(current);

    // Summary and draw coverage
    for (int e = 0; e <= TOP_EXPONENT; e++)
      q_text = {q_text, $sformatf(" q%0d %0d", 1 << e, q_patterns[e])};
    for (int m = 1; m <= CH_MAX; m++) m_text = {m_text, $sformatf(" m%0d %0d", m, m_patterns[m])};
    ack_text = $sformatf(" random %0d", ack_draws[0]);
    for (int a = 1; a <= ACK_MAX; a++)
      ack_text = {ack_text, $sformatf(" %0d:%0d", a, ack_draws[a])};
    summary = $sformatf("COMPRESS_RANDOM: %0d patterns, node patterns stream %0d compare %0d",
                        patterns_sent, mode_patterns[0], mode_patterns[1]);
    summary = {summary, $sformatf(" compressed stream %0d compressed compare %0d,%s,%s,",
                                  mode_patterns[2], mode_patterns[3], q_text, m_text)};
    summary = {summary, $sformatf(" joins %0d leaves %0d,", joins, leaves)};
    summary = {summary, $sformatf(" %0d of %0d commits with the other bank in use,",
                                  commits_in_use, commits)};
    summary = {summary, $sformatf(" %0d refused writes, %0d maps breaking rule 7 or 8,",
                                  in_use_probes, broken_commits)};
    summary = {summary, $sformatf(" %0d corrupted and %0d lost frames, %0d overruns,",
                                  corrupted_frames, dropped_frames, overruns)};
    summary = {summary, $sformatf(" %0d captures, %0d lock losses,", env.model.counter[CNT_CAPTURES],
                                  env.model.counter[CNT_LOCK_LOSS])};
    summary = {summary, $sformatf(" %0d chain fails, %0d output fails, acks%s", chain_fails,
                                  output_fails, ack_text)};
    $display("%s", summary);
    for (int mode = 0; mode < MODES; mode++)
      if (mode_patterns[mode] == 0)
        log.error($sformatf("compress_random: mode %0d was never drawn", mode));
    for (int e = 0; e <= TOP_EXPONENT; e++)
      if (q_patterns[e] == 0)
        log.error($sformatf("compress_random: q = %0d was never drawn", 1 << e));
    if (joins == 0 || leaves == 0)
      log.error($sformatf("compress_random: %0d joins and %0d leaves", joins, leaves));
    if (commits_in_use == 0)
      log.error("compress_random: no bank was committed while the other was in use");
    if (in_use_probes == 0) log.error("compress_random: no write was tried on a bank in use");
    if (corrupted_frames == 0 || env.model.counter[CNT_CRC_ERR] == 0)
      log.error("compress_random: no frame failed its CRC");
    if (chain_fails == 0 || output_fails == 0)
      log.error($sformatf("compress_random: %0d chain fails and %0d output fails committed",
                          chain_fails, output_fails));
  endtask
endclass
