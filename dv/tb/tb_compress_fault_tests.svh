// ============================================================================
// tb_compress_fault_tests.svh : X-masked join, faults and bit errors, compressed
// ============================================================================

class tb_compress_fault_tests extends tb_test_base;

  function new(tb_env env);
    super.new(env);
  endfunction

  task automatic run(string name);
    case (name)
      "compress_xmask_join": xmask_join();
      "compress_faults": faults();
      "campaign_compress": campaign_compress();
      default: log.error($sformatf("test %s is not a compressed fault test", name));
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Common steps
  // --------------------------------------------------------------------------

  // Output exponent of a compressed compare node: q = 4, or 2 where CH_MAX is 4
  function int compare_qlog();
    return (CH_MAX >= 8) ? 2 : 1;
  endfunction

  function int fit_width(tb_bank bank);
    return (bank.used_bits() > W) ? bank.used_bits() : W;
  endfunction

  // Chain lengths of the enabled chains from L down, zero above the chain count
  task automatic set_node_chains(int node, int count, int length, int spread);
    for (int c = 0; c < CHAINS; c++) begin
      int chain_len = (c < count) ? length - (c * 7 + node * 3) % (spread + 1) : 0;
      env.set_chain(node, c, chain_len);
    end
  endtask

  task automatic clear_nodes(int nodes[$]);
    foreach (nodes[i]) begin
      env.apb.write(node_reg(nodes[i], 'h004), 1);
      env.model.clear_node(nodes[i]);
    end
  endtask

  function int overrun_count();
    int total = 0;
    foreach (env.board.matched[i]) if (env.board.matched[i].overrun) total++;
    return total;
  endfunction

  // Every LAST frame of the list ended in a capture without timeout
  function void expect_captured(tb_frame frames[$], string what);
    foreach (frames[i]) begin
      tb_record record;
      if (!frames[i].last) continue;
      record = record_of(frames[i].id);
      if (record == null)
        log.error($sformatf("%s: no record for frame SEQ %0d", what, frames[i].seq));
      else if (record.capture != SW_CAP_CAPTURED)
        log.error($sformatf("%s: frame SEQ %0d outcome %0d, expected captured", what,
                            frames[i].seq, record.capture));
    end
  endfunction

  function int out_fail_total(int node);
    int total = 0;
    for (int j = 0; j < CH_MAX; j++) total += env.model.out_fail_count[node][j];
    return total;
  endfunction

  // --------------------------------------------------------------------------
  // X-masked join through the idle bank (design review RC-4)
  // --------------------------------------------------------------------------

  // Node 0 keeps bank 0 in use with multi-frame patterns. Node 1 joins through bank 1 in
  // compressed compare mode, with chain 5 driving X and masked. The bank 0 X-mask write
  // lands while a middle frame of a bank 0 pattern is sent, so the bank is surely in use.
  task automatic xmask_join();
    int length = 48;
    int joiner = 1;
    int x_chain = 5;
    tb_bank bank_a = new();
    tb_bank bank_b = new();
    tb_bank bank_c = new();
    tb_frame frames[$];
    tb_frame after_join[$];
    tb_frame target;
    int counts[$];
    int polls;
    int captures;
    bit [31:0] status;

    if (!$test$plusargs("FOUR_STATE"))
      log.error("compress_xmask_join: the run must keep the design four-state (+FOUR_STATE)");
    power_up();
    expect_flip_pct = 3;
    env.cores.drive_x(joiner, chains_t'(1) << x_chain);

    // Bank 0: node 0 compressed stream, node 2 stream
    bank_a.place(0, 6, 0, CH_MAX, 0);
    bank_a.place(2, 5, 0, 0, -1, 1);
    bank_a.packet_width = fit_width(bank_a);
    bank_a.pattern_length = length;
    bank_a.limit = 4095;

    // Bank 1 before the join: node 0 compressed compare, node 2 stream
    bank_b.place(0, 6, 1, 1, 1);
    bank_b.place(2, 5, 0);
    bank_b.packet_width = fit_width(bank_b);
    bank_b.pattern_length = length;
    bank_b.limit = 4095;

    // Bank 1 after the join: node 1 in compressed compare with its X chain masked
    bank_c.place(0, 6, 0, 2, 1);
    bank_c.place(joiner, 8, 1, 2, compare_qlog(), 2);
    bank_c.place(2, 5, 1);
    bank_c.xmask[joiner] = chains_t'(1) << x_chain;
    bank_c.packet_width = fit_width(bank_c) + 3;
    bank_c.pattern_length = length;
    bank_c.limit = 4095;

    set_node_chains(0, 6, length, 20);
    set_node_chains(joiner, 8, length, 12);
    set_node_chains(2, 5, length, 30);
    inject_faults(joiner, 8, 6);
    inject_faults(0, 6, 4);
    for (int n = 0; n < 3; n++) env.write_chain_lengths(n);
    env.model.load_chains(env.cores);
    env.program_bank(0, bank_a);
    env.program_bank(1, bank_b);

    // Bank 1 traffic, then bank 0 patterns of five frames back to back
    for (int p = 0; p < 2; p++) mixed_split(1, 20);
    captures = 2;
    for (int p = 0; p < 6; p++) begin
      counts = '{10, 10, 10, 10, 8};
      mixed_pattern(0, counts, CAPTURE_BUDGET, frames);
      if (p == 1) target = frames[2];
      captures++;
    end
    env.send();
    polls = 0;
    do begin
      env.apb.read(REG_BANK_STATUS, status);
      polls++;
    end while (status[5] && polls < 2000);
    if (status[5]) log.error("compress_xmask_join: bank 1 stayed in use");
    while (!env.driver.first_cycle.exists(target.id)) @(negedge env.vif.clk);

    // Refused X-mask write to bank 0 while its pattern is open
    env.apb.read(REG_BANK_STATUS, status);
    if (!status[4]) log.error("compress_xmask_join: bank 0 not in use inside its pattern");
    env.apb.write(bank_reg(0, 'h200 + 8 * 0), 32'h0000_0015, 1);
    env.apb.write(bank_reg(0, 'h200 + 8 * joiner), 32'hFFFF_FFFF, 1);
    env.apb.read(REG_BANK_STATUS, status);
    if (!status[0]) log.error("compress_xmask_join: the refused X-mask write cleared VALID0");

    // Join through bank 1 while bank 0 is still in use
    env.program_bank(1, bank_c);
    if (!env.driver.busy())
      log.error("compress_xmask_join: bank 0 traffic ended before the join was committed");
    env.apb.check(bank_reg(1, 'h200 + 8 * joiner), 32'(bank_c.xmask[joiner]),
                  "X-mask of the joining node in bank 1");

    // Both banks after the join, with node 1 driving X throughout
    for (int p = 0; p < 6; p++) begin
      counts.delete();
      env.gen.random_counts(length, 25, counts);
      mixed_pattern(1, counts, CAPTURE_BUDGET, frames);
      foreach (frames[i]) after_join.push_back(frames[i]);
      captures++;
      if (p % 2 == 1) begin
        counts = '{24, 24};
        mixed_pattern(0, counts, CAPTURE_BUDGET, frames);
        captures++;
      end
    end
    finish_traffic(1);

    expect_captures(captures, "compress_xmask_join");
    expect_captured(after_join, "compress_xmask_join after the join");
    env.apb.check(bank_reg(0, 'h200), 0, "bank 0 X-mask of node 0 after the refused write");
    env.apb.check(bank_reg(0, 'h200 + 8 * joiner), 0,
                  "bank 0 X-mask of node 1 after the refused write");
    if (env.cores.x_shifts[joiner] < 6 * length)
      log.error($sformatf("compress_xmask_join: node %0d shifted %0d times while driving X",
                          joiner, env.cores.x_shifts[joiner]));
    if (out_fail_total(joiner) == 0)
      log.error("compress_xmask_join: the joining node committed no output fail");
    $display("XMASK_JOIN: %0d shifts of node %0d with chain %0d unknown, %0d egress frames",
             env.cores.x_shifts[joiner], joiner, x_chain, env.board.frames_checked);
  endtask

  // --------------------------------------------------------------------------
  // Overrun, CRC error and reset inside compressed patterns
  // --------------------------------------------------------------------------

  // One bank at P = W: node 0 in stream mode carries the marker chain that shows which
  // packets were shifted, node 1 compressed compare, node 2 compressed stream with a masked
  // chain, and in the large build node 3 in compare mode.
  function tb_bank fault_bank(int length);
    tb_bank bank = new();
    if (W == 32) begin
      bank.place(0, 4, 0);
      bank.place(1, 8, 1, 2, compare_qlog());
      bank.place(2, 6, 0, 4, 1);
      bank.place(3, 4, 1);
      bank.xmask[2] = 6'b001000;
    end else begin
      bank.place(0, 2, 0);
      bank.place(1, 4, 1, 1, compare_qlog());
      bank.place(2, 3, 0, 1, 0);
      bank.xmask[2] = 3'b010;
    end
    bank.packet_width = W;
    bank.pattern_length = length;
    bank.limit = 4095;
    return bank;
  endfunction

  // Bank 0 pattern of mixed modes with ones fed to node 0 chain 0, so that the model sees
  // from the egress how far each frame was shifted
  function void marked_pattern(int counts[$], int idle_after, output tb_frame frames[$]);
    tb_pattern item = make_mixed(0);
    for (int k = 0; k < item.packets; k++)
      item.bits[k*item.cfg.packet_width+item.cfg.offset[0]] = 1'b1;
    frames.delete();
    env.gen.split(item, counts, frames);
    env.queue_frames(frames, 0, idle_after);
    foreach (frames[i]) sent[frames[i].id] = frames[i];
  endfunction

  task automatic fault_setup(tb_bank bank, int length);
    for (int n = 0; n < NODES; n++)
    if (bank.enable[n]) set_node_chains(n, bank.count[n], length, length / 2);
    env.set_chain(0, 0, length);
    inject_faults(1, bank.count[1], 6);
    if (bank.enable[3]) inject_faults(3, bank.count[3], 4);
    for (int n = 0; n < NODES; n++) if (bank.enable[n]) env.write_chain_lengths(n);
    env.model.load_chains(env.cores);
    env.program_bank(0, bank);
  endtask

  // Clean multi-frame compressed patterns with idle beats, all to be captured
  task automatic clean_patterns(int length, int patterns, string what);
    tb_frame clean[$];
    tb_frame frames[$];
    int counts[$];
    int prior = env.model.counter[CNT_CAPTURES];
    for (int p = 0; p < patterns; p++) begin
      counts = '{length / 4, length / 4, length - 2 * (length / 4)};
      marked_pattern(counts, CAPTURE_BUDGET, frames);
      foreach (frames[i]) clean.push_back(frames[i]);
    end
    env.send();
    env.drain();
    env.flush(0);
    env.check_registers();
    expect_captured(clean, what);
    if (env.model.counter[CNT_CAPTURES] - prior != patterns)
      log.error($sformatf("%s: %0d captures of %0d patterns", what,
                          env.model.counter[CNT_CAPTURES] - prior, patterns));

    // Each core shifted exactly L times between two clean captures
    for (int n = 0; n < NODES; n++) begin
      int size = env.cores.shifts_at_capture[n].size();
      if (!env.shadow[0].enable[n]) continue;
      for (int i = size - patterns + 1; i < size; i++)
      if (i < 0 || env.cores.shifts_at_capture[n][i] != length)
        log.error($sformatf("%s: node %0d shifted %0d times before a capture, L is %0d", what, n,
                            (i < 0) ? -1 : env.cores.shifts_at_capture[n][i], length));
    end
  endtask

  task automatic faults();
    int length = (W == 32) ? 40 : 8;
    int storm = (W == 32) ? 30 : 60;
    int nodes[$] = '{0, 1, 2};
    tb_bank bank = fault_bank(length);
    tb_frame frames[$];
    tb_frame corrupt;
    tb_frame target;
    int counts[$];
    int overruns;
    tb_record record;
    bit [31:0] data;
    bit error;

    if (W == 32) nodes.push_back(3);
    power_up();
    use_marker();
    expect_flip_pct = 3;
    env.model.check_truth = 1;
    fault_setup(bank, length);
    clean_patterns(length, 3, "compress_faults before the faults");
    if (out_fail_total(1) == 0) log.error("compress_faults: no output fail before the faults");
    clear_nodes(nodes);

    // Overrun: single-frame patterns without idle beats
    for (int p = 0; p < storm; p++) begin
      counts = '{length};
      marked_pattern(counts, 0, frames);
    end
    env.send();
    env.drain();
    overruns = overrun_count();
    $display("COMPRESS_OVERRUN: %0d of %0d frames with OVR", overruns, storm);
    if (overruns == 0) log.error("compress_faults: no overrun was forced");
    clean_patterns(length, 3, "compress_faults after the overrun");
    clear_nodes(nodes);

    // CRC error in the middle frame of a compressed pattern
    counts = '{length / 4, length / 4, length - 2 * (length / 4)};
    marked_pattern(counts, CAPTURE_BUDGET, frames);
    corrupt = frames[1];
    env.stream.flip(env.stream.bit_of_frame(corrupt.id, (2 * FIELD_BEATS + 1) * W + 3));
    env.send();
    env.drain();
    clean_patterns(length, 3, "compress_faults after the CRC error");
    record = record_of(corrupt.id);
    if (record == null || !record.crc_error)
      log.error("compress_faults: the corrupted frame has no record with CRCE");
    record = record_of(frames[2].id);
    if (record == null || record.capture != SW_CAP_SUPPRESSED)
      log.error("compress_faults: the pattern with the corrupted frame was not suppressed");
    clear_nodes(nodes);

    // rst_n inside the middle frame of a compressed pattern
    for (int p = 0; p < 3; p++) begin
      counts = '{length / 4, length / 4, length - 2 * (length / 4)};
      marked_pattern(counts, CAPTURE_BUDGET, frames);
      if (p == 1) target = frames[1];
    end
    env.send();
    while (!env.driver.first_cycle.exists(target.id)) @(negedge env.vif.clk);
    env.wait_cycles(2 * FIELD_BEATS + 2);
    if (!env.driver.busy()) log.error("compress_faults: traffic ended before the reset");
    env.reset_dut(10);
    @(negedge env.vif.clk);
    env.release_reset();
    env.apb.transfer(0, REG_ID, 0, data, error, 4'hF, 1);
    env.apb.check(REG_BANK_STATUS, 0, "BANK_STATUS after reset", 32'hFFFF);
    env.apb.check(bank_reg(0, 'h200 + 8 * 2), 0, "X-mask of node 2 after reset");
    env.apb.check(node_reg(1, 'h500), 0, "OUT_FAIL_COUNT[0] of node 1 after reset");
    env.apb.check(node_reg(1, 'h000), 0, "NODE_STATUS of node 1 after reset");
    env.enable_irqs();
    for (int n = 0; n < NODES; n++) if (bank.enable[n]) env.write_chain_lengths(n);
    env.model.load_chains(env.cores);
    env.program_bank(0, bank);
    env.gen.next_seq += 8'd37;
    clean_patterns(length, 4, "compress_faults after the reset");
    if (out_fail_total(1) == 0) log.error("compress_faults: no output fail after the reset");
    finish_traffic();
  endtask

  // --------------------------------------------------------------------------
  // Bit-error campaign with compressed nodes
  // --------------------------------------------------------------------------

  // The stream of the campaign test, shorter, with node 0 in compressed stream mode and
  // node 1 in compressed compare mode beside node 2 in stream mode
  task automatic campaign_compress();
    int length = (W == 32) ? 60 : 24;
    int frame_count = (W == 32) ? 20 : 8;
    int total = (W == 32) ? 120 : 300;
    tb_bank bank = new();
    tb_frame all[$];
    int corrupted[int];
    int recorded[int];
    tb_record by_source[int];
    int flagged = 0;
    int last_hit = -10;
    int captured_corrupt = 0;

    bank.place(0, 13, 0, CH_MAX, 0);
    bank.place(1, 7, 1, 2, compare_qlog());
    bank.place(2, 12, 0);
    bank.xmask[1] = 7'b0100000;
    bank.packet_width = fit_width(bank);
    bank.pattern_length = length;
    bank.limit = 4095;
    power_up();
    expect_flip_pct = 3;
    for (int n = 0; n < 3; n++) set_node_chains(n, bank.count[n], length, length / 2);
    inject_faults(1, 7, 8);
    for (int n = 0; n < 3; n++) env.write_chain_lengths(n);
    env.model.load_chains(env.cores);
    env.program_bank(0, bank);
    env.model.check_truth = 1;
    while (all.size() < total) begin
      tb_frame frames[$];
      int counts[$] = '{frame_count, frame_count, frame_count};
      mixed_pattern(0, counts, CAPTURE_BUDGET, frames);
      foreach (frames[i]) all.push_back(frames[i]);
    end

    // Errors at least three frames apart, bursts also on sync and header
    for (int i = 2; i < all.size() - 4; i++) begin
      int frame_bits = all[i].beats.size() * W;
      int roll = rng.range(0, 99);
      if (i - last_hit < 4) continue;
      if (roll < 6) begin
        int errors = rng.range(1, 3);
        for (int e = 0; e < errors; e++)
        env.stream.flip(env.stream.bit_of_frame(all[i].id, rng.range(0, frame_bits - 1)));
        last_hit = i;
      end else if (roll < 10) begin
        int start = (rng.percent(50)) ? rng.range(0, 2 * 32 - 1) : rng.range(0, frame_bits - 33);
        env.stream.burst(env.stream.bit_of_frame(all[i].id, start), rng.range(2, 32), rng);
        last_hit = i;
      end
    end
    finish_traffic();

    // Every corrupted frame is flagged, and no pattern holding one is captured
    foreach (env.model.frame_corrupted[id]) corrupted[id] = 1;
    foreach (env.board.matched[i]) begin
      tb_record record = env.board.matched[i];
      if (record.source >= 0) begin
        recorded[record.source]  = 1;
        by_source[record.source] = record;
      end
    end
    foreach (corrupted[id]) begin
      if (!recorded.exists(id) || by_source[id].crc_error || by_source[id].adopt) flagged++;
      else log.error($sformatf("campaign_compress: corrupted frame %0d reported clean", id));
    end
    foreach (all[i]) begin
      tb_record record;
      bit hit = 0;
      if (!all[i].last || !recorded.exists(all[i].id)) continue;
      for (int j = i - 2; j <= i; j++) if (corrupted.exists(all[j].id)) hit = 1;
      record = by_source[all[i].id];
      if (hit && record.capture == SW_CAP_CAPTURED) captured_corrupt++;
    end
    $display(
        "CAMPAIGN_COMPRESS: frames %0d, corrupted %0d, flagged %0d, captures %0d, output fails %0d",
        all.size(), corrupted.num(), flagged, env.model.captures_done, out_fail_total(1));
    if (corrupted.num() == 0) log.error("campaign_compress: no frame was corrupted");
    if (flagged != corrupted.num())
      log.error("campaign_compress: not every corrupted frame was flagged");
    if (captured_corrupt != 0)
      log.error($sformatf("campaign_compress: %0d captures on patterns with a corrupted frame",
                          captured_corrupt));
    if (out_fail_total(1) == 0) log.error("campaign_compress: no output fail was committed");
  endtask
endclass
