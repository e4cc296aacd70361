// ============================================================================
// tb_resp_tests.svh : response path tests at the top level
// ============================================================================

class tb_resp_tests extends tb_test_base;

  function new(tb_env env);
    super.new(env);
  endfunction

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------

  task automatic run(string name);
    case (name)
      "resp_window_3w2": capture_window(3 * W / 2);
      "resp_window_pmax": capture_window(SW_CFG.packet_max);
      "resp_one_packet": one_packet_frames();
      "resp_overrun_stream": overrun_mid_pattern(0);
      "resp_overrun_compare": overrun_mid_pattern(1);
      "resp_join_3w2": join_between_patterns(3 * W / 2);
      "resp_join_pmax": join_between_patterns(SW_CFG.packet_max);
      "resp_short_frames_stall": short_frames_stall();
      "resp_record_queue_full": record_queue_full();
      default: log.error($sformatf("test %s is not a response path test", name));
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Common steps
  // --------------------------------------------------------------------------

  // Fewest packets that give a frame of at least 256 beats
  function int long_count(int packet_width);
    return ((256 - 3 * FIELD_BEATS) * W + packet_width - 1) / packet_width;
  endfunction

  // Chain count of a node, node 1 in compare mode, wider slots at P_MAX
  function int node_chains(int node, bit wide);
    int narrow_large[5] = '{13, 4, 20, 6, 10};
    int narrow_small[5] = '{3, 1, 4, 2, 2};
    int wide_large[5] = '{29, 10, 64, 17, 40};
    int wide_small[5] = '{13, 5, 32, 9, 20};
    if (wide) return (W == 32) ? wide_large[node] : wide_small[node];
    return (W == 32) ? narrow_large[node] : narrow_small[node];
  endfunction

  // Packed with one-bit gaps, or spread over a wide packet with the last slot at its end
  function tb_bank place(int nodes[$], int packet_width, int pattern_length, int shift = 0,
                         int gap = 1);
    bit wide = packet_width >= 1024;
    int chains[$];
    bit modes[$];
    tb_bank bank;
    foreach (nodes[i]) begin
      chains.push_back(node_chains(nodes[i], wide));
      modes.push_back(nodes[i] == 1);
    end
    bank = make_bank(nodes, chains, modes, packet_width, pattern_length, 4095, gap);
    if (wide)
      foreach (nodes[i])
        bank.offset[nodes[i]] = (i == nodes.size() - 1) ?
            packet_width - bank.slot_width(nodes[i]) - shift :
            i * (packet_width / nodes.size()) + shift;
    return bank;
  endfunction

  // Chain lengths of every node in the list, written once for all banks
  task automatic lengths_for(int nodes[$], int packet_width, int longest, int spread);
    tb_bank all = new();
    foreach (nodes[i]) begin
      all.enable[nodes[i]] = 1;
      all.count[nodes[i]]  = node_chains(nodes[i], packet_width >= 1024);
    end
    set_lengths(all, longest, spread);
    write_lengths(all);
  endtask

  function void expect_captured(tb_frame frames[$], string what);
    foreach (frames[i])
    if (frames[i].last && !env.model.captures_of_pattern.exists(frames[i].pattern_id))
      log.error($sformatf("%s: pattern of frame SEQ %0d was not captured", what, frames[i].seq));
  endfunction

  function int overrun_records();
    int total = 0;
    foreach (env.board.matched[i]) if (env.board.matched[i].overrun) total++;
    return total;
  endfunction

  // --------------------------------------------------------------------------
  // 1 Capture window at the slowest acknowledge
  // --------------------------------------------------------------------------

  // Frames of at least 256 beats back to back, so no idle beats are owed
  task automatic capture_window(int packet_width);
    int count = long_count(packet_width);
    bit wide = packet_width >= 1024;
    int length = wide ? 3 * count : 2 * count;
    int nodes[$] = '{0, 1, 2};
    tb_bank bank = place(nodes, packet_width, length);
    string what = $sformatf("capture window at P = %0d", packet_width);
    tb_frame all[$];
    power_up();
    slowest_ack(bank);
    env.model.check_truth = 1;
    lengths_for(nodes, packet_width, length, length / 3);
    env.program_bank(0, bank);
    for (int p = 0; p < 5; p++) begin
      tb_frame frames[$];
      int counts[$];
      case (p)
        0: counts = wide ? '{count, count, count} : '{count, count};
        1: counts = '{length};
        2: counts = '{count + 1, length - count - 1};
        3: counts = '{length - count, count};
        default: counts = wide ? '{count, 2 * count} : '{count, count};
      endcase
      queue_pattern(0, counts, 0, frames);
      foreach (frames[i]) all.push_back(frames[i]);
    end
    finish_traffic();
    expect_all_sent(what);
    expect_no_overrun(what);
    expect_captures(5, what);
    expect_captured(all, what);
  endtask

  // --------------------------------------------------------------------------
  // 2 One-packet frames back to back
  // --------------------------------------------------------------------------

  task automatic one_packet_frames();
    int nodes_a[$] = '{0, 1, 2};
    int nodes_b[$] = '{3, 4};
    tb_bank bank_a = place(nodes_a, 3 * W / 2 - 1, 24, 0, 0);
    tb_bank bank_b = place(nodes_b, W, 1);
    tb_frame all[$];
    string what = "one-packet frames";
    power_up();
    slowest_ack(bank_a);
    slowest_ack(bank_b);
    env.model.check_truth = 1;
    set_lengths(bank_a, 24, 10);
    set_lengths(bank_b, 1, 0);
    write_lengths(bank_a);
    write_lengths(bank_b);
    env.program_bank(0, bank_a);
    env.program_bank(1, bank_b);

    // Patterns of one-packet frames, some with empty frames in between
    for (int round = 0; round < 3; round++) begin
      tb_frame frames[$];
      int counts[$];
      for (int i = 0; i < 24; i++) begin
        counts.push_back(1);
        if (round == 1 && i % 4 == 1) counts.push_back(0);
      end
      queue_pattern(0, counts, CAPTURE_BUDGET, frames);
      foreach (frames[i]) all.push_back(frames[i]);

      // One-packet patterns, each its own capture
      for (int p = 0; p < 5; p++) begin
        int single_count[$] = '{1};
        queue_pattern(1, single_count, CAPTURE_BUDGET, frames);
        foreach (frames[i]) all.push_back(frames[i]);
      end
    end
    finish_traffic();
    expect_all_sent(what);
    expect_no_overrun(what);
    expect_captures(18, what);
    expect_captured(all, what);
  endtask

  // --------------------------------------------------------------------------
  // 3 Overrun inside a pattern, then clean patterns
  // --------------------------------------------------------------------------

  // At P = W the backlog left by a capture window drains only in non-payload cycles, so
  // single-frame patterns without idle beats fill the stimulus FIFO one capture window at a
  // time, and the frame that arrives in the window that fills it is hit. The patterns are
  // longer than the FIFO plus a window, so the capture ahead of each LAST frame has ended
  // when it arrives and every window is taken. Each round sends one more of them ahead of
  // a two-frame pattern, so that one round hits its first frame. One core lowers
  // capture_ack late to lengthen the windows. The input pauses late in that frame until the
  // backlog has drained, so the run of an overrun frame catches up with its input.
  task automatic overrun_mid_pattern(bit compare);
    tb_bank bank = packet_w_bank(compare);
    int length = 200;
    int pause_at = 150;
    int pause = 300;
    int slow_node = compare && W == 8 ? 1 : 2;
    int first_round = (W == 32) ? 1 : 6;
    int last_round = (W == 32) ? 7 : 24;
    tb_frame clean[$];
    tb_frame in_time[$];
    tb_frame frames[$];
    int counts[$];
    int middle = 0;
    string what = compare ? "overrun in compare mode" : "overrun in stream mode";
    bank.pattern_length = length;
    power_up();
    use_marker();
    slowest_ack(bank);
    env.cores.mode[slow_node] = ACK_LATE_FALL;
    env.model.check_truth = 1;
    set_lengths(bank, 40, 15);
    env.set_chain(0, 0, length);
    write_lengths(bank);
    env.program_bank(0, bank);

    // The idle beats after the two-frame pattern drain a full FIFO and a window
    for (int round = first_round; round <= last_round; round++) begin
      counts = '{length};
      for (int p = 0; p < round; p++) queue_pattern(0, counts, 0, frames);
      counts = '{length - 10, 10};
      queue_pattern(0, counts, 128 + 2 * CAPTURE_BUDGET, frames);
      env.stream.items[env.stream.frame_start[frames[0].id] + 2 * FIELD_BEATS + pause_at].idle =
          pause;
      counts = '{length / 2, length / 2};
      queue_pattern(0, counts, CAPTURE_BUDGET, frames);
      foreach (frames[i]) clean.push_back(frames[i]);
    end
    env.send();
    env.drain();

    // Clean patterns with every core in time
    env.cores.mode[slow_node] = ACK_FIXED;
    env.model.core_mode[slow_node] = ACK_FIXED;
    for (int p = 0; p < 3; p++) begin
      counts = '{length / 2, length / 2};
      queue_pattern(0, counts, CAPTURE_BUDGET, frames);
      foreach (frames[i]) in_time.push_back(frames[i]);
    end
    finish_traffic();

    foreach (env.board.matched[i]) begin
      tb_record record = env.board.matched[i];
      if (record.overrun && sent.exists(record.source) && !sent[record.source].last) middle++;
    end
    $display("OVERRUN: %0d frames with OVR, %0d of them not the last of their pattern",
             overrun_records(), middle);
    if (overrun_records() == 0) log.error($sformatf("%s: no overrun was forced", what));
    else if (middle == 0) log.error($sformatf("%s: no overrun hit a frame inside a pattern", what));
    foreach (in_time[i]) begin
      tb_record record = record_of(in_time[i].id);
      if (in_time[i].last && (record == null || record.capture != SW_CAP_CAPTURED))
        log.error($sformatf("%s: frame SEQ %0d did not end in a capture without timeout", what,
                            in_time[i].seq));
    end
    expect_all_sent(what);
    expect_captured(clean, what);
    expect_captured(in_time, what);
  endtask

  // --------------------------------------------------------------------------
  // 4 Join and leave between patterns
  // --------------------------------------------------------------------------

  // Banks alternate without idle beats, then bank 0 is rewritten while bank 1 runs
  task automatic join_between_patterns(int packet_width);
    int count = long_count(packet_width);
    bit wide = packet_width >= 1024;
    int length = wide ? 3 * count : 2 * count;
    int nodes_a[$] = '{0, 1, 2};
    int nodes_b[$] = '{2, 3, 0};
    int nodes_c[$] = '{1, 4, 2};
    int nodes_all[$] = '{0, 1, 2, 3, 4};
    tb_bank bank_a = place(nodes_a, packet_width, length);
    tb_bank bank_b = place(nodes_b, packet_width, length, 7);
    tb_bank bank_c = place(nodes_c, packet_width, length, 3);
    tb_bank all_nodes = place(nodes_all, packet_width, length);
    string what = $sformatf("join and leave at P = %0d", packet_width);
    tb_frame all[$];
    bit [31:0] status;
    int polls = 0;
    int first_id;
    power_up();
    slowest_ack(all_nodes);
    env.model.check_truth = 1;
    lengths_for(nodes_all, packet_width, length, length / 2);
    env.program_bank(0, bank_a);
    env.program_bank(1, bank_b);

    // Alternating banks
    for (int p = 0; p < 6; p++) begin
      tb_frame frames[$];
      int counts[$];
      if (wide) counts = (p % 2) ? '{count, 2 * count} : '{count, count, count};
      else counts = (p % 3 == 2) ? '{length} : '{count, count};
      queue_pattern(p % 2, counts, 0, frames);
      foreach (frames[i]) all.push_back(frames[i]);
    end
    env.send();

    // Bank 1 alone while bank 0 is rewritten
    first_id = env.gen.next_frame_id;
    for (int p = 0; p < 6; p++) begin
      tb_frame frames[$];
      int counts[$];
      counts = wide ? '{count, count, count} : '{count, count};
      queue_pattern(1, counts, 0, frames);
      foreach (frames[i]) all.push_back(frames[i]);
    end
    env.send();
    while (!env.driver.first_cycle.exists(first_id)) @(negedge env.vif.clk);
    do begin
      env.apb.read(REG_BANK_STATUS, status);
      polls++;
    end while (status[4] && polls < 4000);
    if (status[4]) log.error($sformatf("%s: bank 0 stayed in use", what));
    if (!env.driver.busy()) log.error($sformatf("%s: bank 1 traffic ended prior the rewrite", what));
    env.program_bank(0, bank_c);

    // Node 1 returns at another offset, node 4 joins, node 0 leaves
    for (int p = 0; p < 6; p++) begin
      tb_frame frames[$];
      int counts[$];
      counts = wide ? '{2 * count, count} : '{count, count};
      queue_pattern(p % 2, counts, 0, frames);
      foreach (frames[i]) all.push_back(frames[i]);
    end
    finish_traffic();
    expect_all_sent(what);
    expect_no_overrun(what);
    expect_captures(18, what);
    expect_captured(all, what);
  endtask

  // --------------------------------------------------------------------------
  // 5 Short frames behind a long stall
  // --------------------------------------------------------------------------

  // One-packet patterns back to back, each a capture window, break the idle-beat rule
  task automatic short_frames_stall();
    tb_bank bank = packet_w_bank(0);
    tb_frame burst[$];
    tb_frame clean[$];
    tb_frame frames[$];
    int counts[$] = '{1};
    int hit = 0;
    int captured = 0;
    string what = "short frames behind a stall";
    bank.pattern_length = 1;
    power_up();
    use_marker();
    slowest_ack(bank);
    env.model.check_truth = 1;
    set_lengths(bank, 1, 0);
    env.set_chain(0, 0, 1);
    write_lengths(bank);
    env.program_bank(0, bank);
    for (int p = 0; p < 3; p++) queue_pattern(0, counts, CAPTURE_BUDGET, frames);
    for (int p = 0; p < 60; p++) begin
      queue_pattern(0, counts, 0, frames);
      burst.push_back(frames[0]);
    end

    // The idle beats owed for the whole burst, then patterns that keep the rule
    env.stream.add_idle(60 * CAPTURE_BUDGET);
    for (int p = 0; p < 8; p++) begin
      queue_pattern(0, counts, CAPTURE_BUDGET, frames);
      clean.push_back(frames[0]);
    end
    finish_traffic();

    foreach (burst[i]) begin
      tb_record record = record_of(burst[i].id);
      if (record == null) log.error($sformatf("%s: burst frame SEQ %0d has no record", what,
                                              burst[i].seq));
      else if (record.overrun) hit++;
      else if (record.capture == SW_CAP_CAPTURED) captured++;
    end
    $display("STALL: %0d of %0d burst frames with OVR, %0d captured", hit, burst.size(), captured);
    if (hit + captured != burst.size())
      log.error($sformatf("%s: %0d burst frames neither captured nor reported as overrun", what,
                          burst.size() - hit - captured));
    expect_all_sent(what);
    expect_captured(clean, what);
  endtask

  // --------------------------------------------------------------------------
  // 6 Records at a full egress record queue
  // --------------------------------------------------------------------------

  // Long patterns at P = W without idle beats leave a stimulus backlog of several capture
  // windows, and empty frames queue behind it, each sent only while the bound allows it.
  // In the large build a frame may take the bound to 17. A design that makes a record
  // final three or more cycles after its CRC beat has sent another header by then, as the
  // egress sends one header every three beats, so at most 16 final records ever wait. The
  // delay before each frame moves its record against the header cadence. The small build
  // sends a header every twelve beats, so its bound stays at 16.
  task automatic record_queue_full();
    tb_bank bank = packet_w_bank(0);
    int length = 200;
    int counts[$] = '{length};
    int lead = (W == 32) ? 2 : 5;
    int cap = (W == 32) ? 17 : 16;
    tb_frame frames[$];
    int corrupted[int];
    int peak = 0;
    int waited;
    string what = "full record queue";
    bank.pattern_length = length;
    power_up();
    // The lead patterns break the idle-beat rule, so their captures may be
    // overrun and the marker chain shows which packets were shifted
    use_marker();
    slowest_ack(bank);
    set_lengths(bank, 40, 15);
    env.set_chain(0, 0, length);
    write_lengths(bank);
    env.program_bank(0, bank);
    queue_pattern(0, counts, CAPTURE_BUDGET, frames);
    env.send();
    env.drain(200);

    for (int round = 0; round < 6; round++) begin
      int delay = round % 3;

      // Patterns whose capture windows hold the egress back
      for (int p = 0; p < lead; p++) queue_pattern(0, counts, 0, frames);
      env.send();

      for (int i = 0; i < 30; i++) begin
        tb_frame frame = env.gen.empty_frame(0, env.shadow[0]);
        tb_frame one[$];
        waited = 0;
        while ((env.driver.busy() || records_waiting() + 1 > cap) && waited < 5000) begin
          if (records_waiting() > peak) peak = records_waiting();
          @(negedge env.vif.clk);
          waited++;
        end
        if (waited >= 5000) log.error($sformatf("%s: records stopped leaving the egress", what));
        env.wait_cycles(delay);
        one.push_back(frame);
        env.register_frames(one);
        sent[frame.id] = frame;
        env.stream.add_frame(frame, 0);
        if (i % 5 == 3) begin
          env.stream.flip(env.stream.bit_of_frame(frame.id, (frame.beats.size() - 1) * W + 2));
          corrupted[frame.id] = 1;
        end
        env.send();
      end
      env.wait_sent();
      env.stream.add_idle(lead * CAPTURE_BUDGET);
      env.drain(200);
    end
    finish_traffic();

    foreach (corrupted[id]) begin
      tb_record record = record_of(id);
      if (record == null || !record.crc_error)
        log.error($sformatf("%s: CRC error of frame %0d reported %s", what, id,
                            record == null ? "never" : "without CRCE"));
    end
    $display("RECORDS: at most %0d records waited by the bound, %0d frames with CRC errors", peak,
             corrupted.num());
    if (peak < 16) log.error($sformatf("%s: the bound reached only %0d records", what, peak));
    expect_all_sent(what);
  endtask

endclass
