// ============================================================================
// tb_scan_tests.svh : directed and random scan path tests
// ============================================================================

class tb_scan_tests extends tb_test_base;

  function new(tb_env env);
    super.new(env);
  endfunction

  // --------------------------------------------------------------------------
  // Common steps
  // --------------------------------------------------------------------------

  // Lock distance from a lost frame to the next frame with a record, in frame lengths
  function real relock_distance(int lost, ref int recorded[int]);
    int next = lost + 1;
    longint start;
    while (!recorded.exists(next) && next < lost + 50) next++;
    if (!recorded.exists(next) || !env.driver.first_cycle.exists(lost)) return 99.0;
    start = env.driver.first_cycle[lost];
    return real'(env.driver.first_cycle[next] + 2 * FIELD_BEATS - start) /
        real'(env.driver.last_cycle[lost] - start + 1);
  endfunction

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------

  task automatic run(string name);
    case (name)
      "model_selftest": model_selftest();
      "basic": basic();
      "compare": compare_fails();
      "join_leave": join_leave();
      "false_sync_locked": false_sync(0, 0);
      "false_sync_relock": false_sync(1, 0);
      "false_sync_every": false_sync(1, 1);
      "reset_mid_frame": reset_traffic();
      "timeout_never": timeout(ACK_NEVER);
      "timeout_late": timeout(ACK_LATE_RISE);
      "timeout_late_fall": timeout(ACK_LATE_FALL);
      "overrun": overrun();
      "dr1_packet_w": dr1_packet_w();
      "dr1_short": dr1_short();
      "dr3_compare_loss": dr3();
      "dr4_last_packet": dr4();
      "dr7_crc": dr7();
      "review_a": review_a();
      "review_b": review_b();
      "review_c": review_c();
      "review_d": review_d();
      "bank_errors": bank_errors();
      "random": random_traffic();
      "campaign": campaign();
      "efficiency": efficiency();
      default: log.error($sformatf("test %s is not a scan test", name));
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Model self-check without the design
  // --------------------------------------------------------------------------

  function void feed(tb_model model, tb_stream stream);
    foreach (stream.items[i])
    model.push_beat(stream.items[i].data, stream.items[i].frame_id, stream.items[i].index);
    stream.items.delete();
  endfunction

  task automatic model_selftest();
    tb_model model = new(log);
    tb_stream stream = new();
    tb_rng gen_rng = new(64'(env.seed) + 17);
    tb_gen gen = new(gen_rng);
    tb_bank bank;
    tb_frame frames[$];
    int counts[$];
    bit [31:0] package_crc;
    bit compare_list[$] = '{0, 1, 0};
    bit [31:0] check;

    // CRC check values against the design package's own helpers
    check = crc32c_string("123456789");
    if (check != 32'hE306_9283) log.error($sformatf("CRC-32C check value 0x%08h", check));
    package_crc = 32'hFFFF_FFFF;
    begin
      string text = "123456789";
      for (int i = 0; i < text.len(); i++)
      package_crc = sw_pkg::sw_crc32c_step(package_crc, 32'(text[i]), 8);
    end
    if ((package_crc ^ 32'hFFFF_FFFF) != 32'hE306_9283)
      log.error($sformatf("package CRC-32C check value 0x%08h", package_crc ^ 32'hFFFF_FFFF));
    for (int i = 0; i < 200; i++) begin
      bit [31:0] header = {rng.next() [31:8], 8'h00};
      if (header_crc(header) != sw_pkg::sw_hcrc8(header))
        log.error($sformatf("HCRC of 0x%08h differs from the package helper", header));
    end

    // Clean stream
    bank = make_bank(sample_nodes, sample_chains, compare_list, 0, 20);
    bank.valid = 1;
    model.reset();
    model.set_bank(0, bank);
    for (int n = 0; n < NODES; n++)
      for (int c = 0; c < CHAINS; c++) begin
        gen.set_chain_length(n, c, (n < 3 && c < sample_chains[n]) ? 20 - c % 5 : 0);
        model.chain_length[n][c] = gen.chain_length[n][c];
        model.chain[n][c] = gen.golden[n][c];
        model.fault[n][c].delete();
        for (int i = 0; i < gen.golden[n][c].size(); i++) model.fault[n][c].push_back(0);
      end
    for (int p = 0; p < 12; p++) begin
      tb_pattern item = gen.make(0, bank);
      counts = '{7, 6, 7};
      gen.split(item, counts, frames);
    end
    foreach (frames[i]) stream.add_frame(frames[i], (i % 3 == 0) ? 4 : 0);

    // Burst on the sync of frame 10, CRC error in frame 20
    stream.flip(stream.bit_of_frame(10, 3));
    stream.flip(stream.bit_of_frame(20, 2 * 32 + 5));
    feed(model, stream);
    if (model.events.size() != frames.size() - 1)
      log.error(
          $sformatf(
          "self-check: %0d frames delineated, expected %0d", model.events.size(), frames.size() - 1
          ));
    foreach (model.events[i]) begin
      tb_fevent frame = model.events[i];
      int expected_source = (i < 10) ? i : i + 1;
      beat_t none[$];
      if (frame.source != expected_source)
        log.error($sformatf("self-check: event %0d from frame %0d", i, frame.source));
      if (frame.prov != (i == 0 || i == 10))
        log.error($sformatf("self-check: frame %0d PROV %0b", frame.source, frame.prov));
      if (frame.crc_ok != (frame.source != 20))
        log.error($sformatf("self-check: frame %0d CRC verdict %0b", frame.source, frame.crc_ok));
      void'(model.process_delivered(frame, none, 0));
    end
    if (model.records.size() != frames.size() - 1)
      log.error($sformatf("self-check: %0d records", model.records.size()));
    else begin
      if (model.records[0].miss != 15) log.error("self-check: first record MISS not unknown");
      if (model.records[10].miss != 1) log.error("self-check: frame 11 MISS not 1");
      if (!model.records[19].crc_error) log.error("self-check: frame 20 without CRCE");
    end
    // Patterns 0, 1, 2 and 4 are whole (frame 10 lost, frame 20 bad)
    if (model.counter[CNT_CAPTURES] != 10)
      log.error($sformatf("self-check: %0d captures, expected 10", model.counter[CNT_CAPTURES]));

    // False sync with a good header in the payload of a frame whose sync is hit
    model = new(log);
    model.reset();
    model.set_bank(0, bank);
    for (int n = 0; n < NODES; n++)
      for (int c = 0; c < CHAINS; c++) begin
        model.chain_length[n][c] = gen.chain_length[n][c];
        model.chain[n][c] = gen.golden[n][c];
        model.fault[n][c].delete();
        for (int i = 0; i < gen.golden[n][c].size(); i++) model.fault[n][c].push_back(0);
      end
    frames.delete();
    for (int p = 0; p < 6; p++) begin
      tb_pattern item = gen.make(0, bank, 20);
      counts = '{20};
      gen.split(item, counts, frames);
    end
    plant(frames[3], 4, make_header(0, 0, 0, frames[3].seq, 20));
    foreach (frames[i]) stream.add_frame(frames[i], 0);
    stream.flip(stream.bit_of_frame(frames[3].id, 1));
    feed(model, stream);
    begin
      int adopted = 0;
      int false_frames = 0;
      foreach (model.events[i]) begin
        if (model.events[i].adopt) begin
          adopted++;
          if (model.events[i].source != frames[4].id || model.events[i].miss != 1)
            log.error($sformatf("self-check: adopted %s", model.events[i].describe()));
        end
        if (model.events[i].source < 0) begin
          false_frames++;
          if (model.events[i].crc_ok || !model.events[i].prov)
            log.error("self-check: false frame not a failing provisional frame");
        end
      end
      if (adopted != 1 || false_frames != 1)
        log.error($sformatf("self-check: %0d adopted and %0d false frames", adopted, false_frames));
    end
    $display("MODEL: self-check done");
  endtask

  // --------------------------------------------------------------------------
  // 1 Basic streaming
  // --------------------------------------------------------------------------

  task automatic basic();
    bit compare_list[$] = '{0, 0, 0};
    tb_bank bank = make_bank(sample_nodes, sample_chains, compare_list, 0, 165);
    tb_frame frames[$];
    int counts[$];
    power_up();
    setup(bank, 165, 40);
    single(0);
    single(0);
    counts = '{60, 60, 45};
    pattern(0, counts, 0, -1, frames);
    counts = '{1, 100, 64};
    pattern(0, counts, 10, -1, frames);
    random_split(0, 50, 10);
    random_split(0, 20, 5);
    single(0);
    random_split(0, 165, 15);
    finish_traffic();
    expect_captures(8, "basic");
  endtask

  // --------------------------------------------------------------------------
  // 2 Compare mode with device fails
  // --------------------------------------------------------------------------

  task automatic compare_fails();
    bit compare_list[$] = '{1, 0, 1};
    tb_bank bank = make_bank(sample_nodes, sample_chains, compare_list, 0, 80);
    power_up();
    set_lengths(bank, 80, 30);
    inject_faults(0, 3, 6);
    inject_faults(2, 8, 10);
    write_lengths(bank);
    env.gen.mask_pct = 85;
    env.program_bank(0, bank);
    for (int p = 0; p < 10; p++)
      if (p % 3 == 0) single(0);
      else random_split(0, 40, 5);
    finish_traffic();
    expect_captures(10, "compare");
    if (env.model.fail_count[0].sum() == 0 || env.model.fail_count[2].sum() == 0)
      log.error("compare: the injected faults produced no fails");
  endtask

  // --------------------------------------------------------------------------
  // 3 Join and leave by bank switch
  // --------------------------------------------------------------------------

  task automatic join_leave();
    bit compare_list[$] = '{0, 0, 0};
    int nodes_b[$] = '{0, 2, 3};
    int chains_b[$] = '{13, 29, 11};
    tb_bank bank_a = make_bank(sample_nodes, sample_chains, compare_list, 0, 70);
    tb_bank bank_b = make_bank(nodes_b, chains_b, compare_list, 60, 70, 4095, 2);
    tb_bank bank_c;
    bit [31:0] status;
    int polls;
    int first_id;
    power_up();
    set_lengths(bank_a, 70, 20);
    set_lengths(bank_b, 70, 20);
    env.set_chain(1, 0, 70);
    write_lengths(bank_a);
    write_lengths(bank_b);
    env.program_bank(0, bank_a);
    env.program_bank(1, bank_b);
    for (int p = 0; p < 6; p++)
      if (p % 2 == 0) single(0);
      else random_split(1, 30);
    env.send();

    // Rewrite bank 1 while bank 0 traffic runs: node 1 joins, node 3 leaves
    first_id = env.gen.next_frame_id;
    for (int p = 0; p < 8; p++) random_split(0, 40, 5);
    env.send();
    while (!env.driver.first_cycle.exists(first_id)) @(negedge env.vif.clk);
    polls = 0;
    do begin
      env.apb.read(REG_BANK_STATUS, status);
      polls++;
    end while (status[5] && polls < 2000);
    if (!env.driver.busy()) log.error("join_leave: bank 0 traffic ended prior the switch");
    begin
      int nodes_c  [$] = '{1, 0, 2};
      int chains_c [$] = '{7, 13, 29};
      bit compare_c[$] = '{0, 0, 0};
      bank_c = make_bank(nodes_c, chains_c, compare_c, 52, 70, 4095, 1);
    end
    env.program_bank(1, bank_c);
    for (int p = 0; p < 6; p++)
      if (p % 2 == 0) random_split(1, 35);
      else single(0);
    finish_traffic();
    expect_captures(20, "join_leave");
  endtask

  // --------------------------------------------------------------------------
  // 4 False sync word with a valid header in the payload
  // --------------------------------------------------------------------------

  task automatic false_sync(bit hit_sync, bit every);
    bit compare_list[$] = '{0, 0, 0};
    tb_bank bank = make_bank(sample_nodes, sample_chains, compare_list, 0, 60);
    tb_frame all[$];
    int recorded[int];
    int lost = 6;
    power_up();
    setup(bank, 60, 20);
    for (int p = 0; p < 12; p++) begin
      tb_frame frames[$];
      tb_pattern item = env.gen.make(0, env.shadow[0]);
      int counts[$] = '{60};
      env.gen.split(item, counts, frames);
      all.push_back(frames[0]);
    end
    foreach (all[i]) begin
      if (every || i == lost)
        plant(all[i], 12, make_header(0, 0, 0, every ? all[i].seq + 8'd1 : all[i].seq, 60));
      if (every && i == lost) plant(all[i], 12, make_header(0, 0, 0, all[i].seq, 60));
    end
    env.queue_frames(all);
    if (hit_sync) env.stream.burst(sync_bit(all[lost].id) + 4, 9, rng);
    finish_traffic();
    foreach (env.board.matched[i])
      if (env.board.matched[i].source >= 0) recorded[env.board.matched[i].source] = 1;
    if (!hit_sync) begin
      expect_captures(12, "false sync while locked");
      if (env.model.counter[CNT_LOCK_LOSS] != 0) log.error("false sync while locked: lock lost");
    end else begin
      real distance = relock_distance(all[lost].id, recorded);
      $display("RELOCK: %.2f frame lengths", distance);
      if (distance > 2.0) log.error($sformatf("relock after %.2f frame lengths", distance));
      if (recorded.exists(all[lost].id)) log.error("frame with the hit sync got a record");
    end
  endtask

  // --------------------------------------------------------------------------
  // 5 Reset in mid-frame and the first access after it
  // --------------------------------------------------------------------------

  task automatic reset_traffic();
    bit compare_list[$] = '{0, 1, 0};
    tb_bank bank = make_bank(sample_nodes, sample_chains, compare_list, 0, 90);
    bit [31:0] data;
    bit error;
    power_up();
    setup(bank, 90, 30);
    for (int p = 0; p < 6; p++) random_split(0, 45, 5);
    env.send();
    env.wait_cycles(rng.range(400, 900));
    if (!env.driver.busy()) log.error("reset: traffic ended prior the reset");
    env.reset_dut(10, 1);

    // Access in the first cycle after release
    @(negedge env.vif.clk);
    env.release_reset();
    env.apb.transfer(0, REG_ID, 0, data, error, 4'hF, 1);
    if (data != 32'h5357_0100 || error) log.error($sformatf("ID after reset 0x%08h", data));
    env.apb.check(REG_BUILD, {8'(SW_CFG.num_groups), 8'(CHAINS), 8'(NODES), 8'(W)}, "BUILD");
    env.apb.check(REG_BANK_STATUS, 0, "BANK_STATUS after reset", 32'h3);
    env.apb.check(REG_SEQ_WINDOW, 8, "SEQ_WINDOW after reset");
    env.apb.check(REG_COUNTERS + 4 * CNT_FRAMES_OK, 0, "FRAMES_OK after reset");
    env.apb.check(node_reg(0, 'h100), 0, "CHAIN_LEN after reset");
    env.enable_irqs();
    write_lengths(bank);
    env.shadow[0] = new();
    env.program_bank(0, bank);
    env.gen.next_seq += 8'd37;
    for (int p = 0; p < 5; p++) random_split(0, 45, 5);
    finish_traffic();
    expect_captures(5, "reset recovery");
  endtask

  // --------------------------------------------------------------------------
  // 6 Capture timeout
  // --------------------------------------------------------------------------

  task automatic timeout(ack_mode_e mode);
    bit compare_list[$] = '{0, 0, 0};
    tb_bank bank = make_bank(sample_nodes, sample_chains, compare_list, 0, 40);
    int timed_out = 0;
    power_up();
    env.cores.mode[1] = mode;
    setup(bank, 40, 10);
    for (int p = 0; p < 6; p++) begin
      single(0, 60);
      if (p == 2) begin
        tb_frame frames[$];
        int counts[$] = '{15, 25};
        pattern(0, counts, 0, 60, frames);
      end
    end
    finish_traffic();
    foreach (env.board.matched[i]) begin
      if (env.board.matched[i].capture == SW_CAP_TIMEOUT) timed_out++;
      if (env.board.matched[i].capture == SW_CAP_CAPTURED)
        log.error("timeout: captured without timeout");
    end
    if (timed_out != 7)
      log.error($sformatf("timeout: %0d outcomes with timeout, expected 7", timed_out));
    env.apb.write(node_reg(1, 'h004), 2);
    env.model.timeout_flag[1] = 0;
    env.apb.check(node_reg(1, 'h000), 0, "NODE_STATUS.TIMEOUT after CLEAR_TIMEOUT", 2);
  endtask

  // --------------------------------------------------------------------------
  // 7 Overrun at P = W without idle beats
  // --------------------------------------------------------------------------

  task automatic overrun();
    tb_bank bank;
    power_up();
    env.cores.marker = 1;
    env.gen.marker = 1;
    env.board.overrun_allowed = 1;
    bank = packet_w_bank(0);
    set_lengths(bank, 40, 15);
    env.set_chain(0, 0, 40);
    write_lengths(bank);
    env.program_bank(0, bank);
    for (int p = 0; p < 30; p++) single(0, 0);
    finish_traffic();
    // The small build drains its backlog at every frame boundary (twelve non-payload beats)
    if (W == 32 && env.model.counter[CNT_OVERRUNS] == 0)
      log.error("overrun: P = W without idle beats reported no overrun");
    $display("OVERRUN: %0d of 30 frames with OVR", env.model.counter[CNT_OVERRUNS]);
  endtask

  // --------------------------------------------------------------------------
  // 8 DR-1 captures with slots still queued
  // --------------------------------------------------------------------------

  task automatic dr1_packet_w();
    tb_bank bank = packet_w_bank(0);
    power_up();
    setup(bank, 40, 15);
    for (int p = 0; p < 20; p++) single(0);
    finish_traffic();
    expect_captures(20, "DR-1 P = W");
    if (env.model.counter[CNT_OVERRUNS] != 0) log.error("DR-1: overrun with the idle beats given");
  endtask

  task automatic dr1_short();
    bit compare_list[$] = '{0, 0, 0};
    tb_bank bank = make_bank(sample_nodes, sample_chains, compare_list, 0, 8);
    power_up();
    setup(bank, 8, 6);
    for (int p = 0; p < 30; p++) single(0);
    for (int p = 0; p < 4; p++) random_split(0, 3);
    finish_traffic();
    expect_captures(34, "DR-1 short patterns");
  endtask

  // --------------------------------------------------------------------------
  // 9 DR-3 compares after a lost frame or an overrun
  // --------------------------------------------------------------------------

  task automatic check_fails_now(string stage);
    env.drain();
    for (int n = 0; n < NODES; n++) begin
      int counts[CHAINS];
      if (!env.model.touched[n]) continue;
      env.read_fail_counts(n, counts);
      for (int c = 0; c < CHAINS; c++)
      if (counts[c] != env.model.fail_count[n][c])
        log.error($sformatf(
                  "%s: node %0d FAIL_COUNT[%0d] %0d, expected %0d",
                  stage,
                  n,
                  c,
                  counts[c],
                  env.model.fail_count[n][c]
                  ));
    end
  endtask

  function int fail_total();
    int total = 0;
    for (int n = 0; n < NODES; n++)
    total += env.model.fail_count[n].sum() + env.model.fail_log[n].size();
    return total;
  endfunction

  task automatic dr3();
    tb_bank bank;
    tb_frame frames[$];
    int counts[$];
    int prior;
    int missing_records = 0;
    power_up();
    env.cores.marker = 1;
    env.gen.marker = 1;
    env.board.overrun_allowed = 1;
    bank = packet_w_bank(1);
    set_lengths(bank, 40, 10);
    env.set_chain(0, 0, 40);
    for (int n = 0; n < 3; n++)
      for (int c = (n == 0) ? 1 : 0; c < bank.count[n]; c++)
        for (int i = 0; i < env.cores.fault[n][c].size() - 2; i += 5) env.cores.fault[n][c][i] = 1;
    write_lengths(bank);
    env.program_bank(0, bank);
    for (int p = 0; p < 3; p++) single(0);
    env.send();
    check_fails_now("DR-3 clean patterns");
    if (fail_total() == 0) log.error("DR-3: the failing core produced no fails");

    // Middle frame of three lost, the first frame holds no fail
    prior  = fail_total();
    counts = '{2, 19, 19};
    pattern(0, counts, 0, -1, frames);
    env.stream.items.delete();
    env.stream.add_frame(frames[0]);
    env.stream.add_frame(frames[2]);
    env.stream.add_idle(WINDOW_BUDGET);
    env.send();
    check_fails_now("DR-3 lost middle frame");
    if (fail_total() != prior) log.error("DR-3: fail counts changed after a lost frame");
    single(0);
    single(0);
    env.send();
    check_fails_now("DR-3 recovery");

    // Whole single-frame pattern lost
    prior  = fail_total();
    counts = '{40};
    pattern(0, counts, 0, -1, frames);
    env.stream.items.delete();
    single(0);
    env.send();
    check_fails_now("DR-3 lost pattern");
    if (fail_total() != prior) log.error("DR-3: fail counts changed after a lost pattern");
    single(0);
    single(0);
    env.send();
    check_fails_now("DR-3 recovery");

    // Overrun from patterns without idle beats
    prior = env.model.counter[CNT_OVERRUNS];
    for (int p = 0; p < 24; p++) single(0, 0);
    env.stream.add_idle(WINDOW_BUDGET);
    single(0);
    single(0);
    finish_traffic();
    if (W == 32 && env.model.counter[CNT_OVERRUNS] == prior)
      log.error("DR-3: no overrun was forced");
    foreach (env.board.matched[i])
      if (env.board.matched[i].miss != 0 && env.board.matched[i].miss != 15) missing_records++;
    if (missing_records != 2)
      log.error($sformatf("DR-3: %0d records with missing frames, expected 2", missing_records));
  endtask

  // --------------------------------------------------------------------------
  // 10 DR-4 verdict after the last packet's compare
  // --------------------------------------------------------------------------

  task automatic dr4();
    bit compare_list[$] = '{1, 0, 1};
    tb_bank bank = make_bank(sample_nodes, sample_chains, compare_list, 0, 60);
    tb_frame frames[$];
    int counts[$] = '{20, 20, 20};
    int prior;
    int chain = 2;
    int node = 2;
    int position;
    power_up();
    set_lengths(bank, 60, 0);
    write_lengths(bank);
    env.program_bank(0, bank);
    single(0);
    env.send();
    check_fails_now("DR-4 start");

    // Expected bit of the last packet of frame 1 corrupted in transport
    prior = fail_total();
    pattern(0, counts, 0, -1, frames);
    position = 2 * FIELD_BEATS * W + 19 * bank.packet_width + bank.offset[node] + 3 * chain + 1;
    env.stream.flip(env.stream.bit_of_frame(frames[0].id, position));
    env.send();
    check_fails_now("DR-4 corrupted expected bit");
    if (fail_total() != prior) log.error("DR-4: a transport error was counted as a device fail");
    single(0);
    env.send();
    check_fails_now("DR-4 recovery");

    // Real fail in the last packet of a clean frame, then a corrupted frame
    env.cores.fault[node][chain][60-1-19] = 1;
    env.model.fault[node][chain][60-1-19] = 1;
    single(0);
    env.send();
    check_fails_now("DR-4 fault captured");
    prior = env.model.fail_count[node][chain];
    pattern(0, counts, 0, -1, frames);
    env.stream.flip(env.stream.bit_of_frame(frames[1].id, 2 * FIELD_BEATS * W + 77));
    env.send();
    check_fails_now("DR-4 fail prior a corrupted frame");
    if (env.model.fail_count[node][chain] != prior + 1)
      log.error("DR-4: the fail in the last packet of a clean frame was not committed");
    finish_traffic();
  endtask

  // --------------------------------------------------------------------------
  // 11 DR-7 bit errors in long frames
  // --------------------------------------------------------------------------

  task automatic dr7();
    bit compare_list[$] = '{0, 0, 0};
    int length = 2100;
    int frames_sent = (W == 32) ? 6 : 3;
    tb_bank bank = make_bank(sample_nodes, sample_chains, compare_list, 0, length);
    int bad[int];
    int clean = 0;
    if (crc32c_string("123456789") != 32'hE306_9283) log.error("CRC-32C check value");
    power_up();
    setup(bank, 120, 60);
    for (int f = 0; f < frames_sent; f++) begin
      tb_frame frames[$];
      int counts[$] = '{length};
      pattern(0, counts, 0, -1, frames);
      if (f % 3 != 0) begin
        int errors = rng.range(1, 3);
        int span = (frames[0].beats.size() - 2 * FIELD_BEATS) * W;
        for (int e = 0; e < errors; e++)
        env.stream.flip(env.stream.bit_of_frame(
                        frames[0].id, 2 * FIELD_BEATS * W + rng.range(0, span - 1)));
        bad[frames[0].id] = 1;
      end else clean++;
    end
    finish_traffic();
    foreach (bad[id]) begin
      tb_record record = record_of(id);
      if (record == null || !record.crc_error)
        log.error($sformatf("DR-7: frame %0d with bit errors not reported as CRCE", id));
    end
    expect_captures(clean, "DR-7");
  endtask

  // --------------------------------------------------------------------------
  // 12 Review cases
  // --------------------------------------------------------------------------

  function void single_frames(int count, int length, ref tb_frame all[$]);
    for (int p = 0; p < count; p++) begin
      tb_frame frames[$];
      tb_pattern item = env.gen.make(0, env.shadow[0]);
      int counts[$];
      counts.push_back(length);
      env.gen.split(item, counts, frames);
      all.push_back(frames[0]);
    end
  endfunction

  task automatic review_a();
    bit compare_list[$] = '{0, 0, 0};
    tb_bank bank = make_bank(sample_nodes, sample_chains, compare_list, 0, 165);
    tb_frame all[$];
    tb_record record;
    power_up();
    setup(bank, 165, 40);
    single_frames(14, 165, all);
    plant(all[9], 100, make_header(0, 0, 0, all[9].seq, 165));
    env.queue_frames(all, 0, WINDOW_BUDGET);
    env.stream.burst(sync_bit(all[9].id) + 3, 20, rng);
    finish_traffic();
    record = record_of(all[10].id);
    if (record == null || !record.adopt || record.capture != SW_CAP_SUPPRESSED || record.miss != 1)
      log.error($sformatf(
                "review a: frame 10 record %s", record == null ? "missing" : record.describe()));
    if (env.model.captures_of_pattern.exists(all[10].pattern_id))
      log.error("review a: frame 10's pattern was captured");
    expect_captures(12, "review a");
  endtask

  task automatic review_b();
    bit compare_list[$] = '{0, 0, 0};
    tb_bank bank = make_bank(sample_nodes, sample_chains, compare_list, 0, 165);
    tb_frame all[$];
    int start;
    power_up();
    setup(bank, 165, 40);
    single_frames(4, 165, all);
    env.queue_frames(all);
    start = env.stream.frame_start[all[2].id];
    env.stream.items[start+2*FIELD_BEATS+57].idle += 30;
    finish_traffic();
    expect_captures(4, "review b");
    if (env.model.counter[CNT_OVERRUNS] != 0) log.error("review b: overrun after an idle gap");
  endtask

  task automatic review_c();
    bit compare_list[$] = '{0, 0, 0};
    tb_bank bank = make_bank(sample_nodes, sample_chains, compare_list, 0, 40);
    tb_frame all[$];
    tb_record record;
    int crc_bit;
    power_up();
    setup(bank, 40, 10);
    single_frames(26, 40, all);
    env.queue_frames(all);
    crc_bit = env.stream.bit_of_frame(all[20].id, (all[20].beats.size() - FIELD_BEATS) * W + 16);
    env.stream.burst(crc_bit, 32, rng);
    finish_traffic();
    record = record_of(all[20].id);
    if (record == null || !record.crc_error) log.error("review c: frame 20 not reported with CRCE");
    record = record_of(all[22].id);
    if (record == null || record.miss != 1)
      log.error($sformatf(
                "review c: frame 22 record %s", record == null ? "missing" : record.describe()));
    if (record_of(all[21].id) != null) log.error("review c: frame 21 got a record");
  endtask

  task automatic review_d();
    bit compare_list[$] = '{0, 0, 0};
    tb_bank bank = make_bank(sample_nodes, sample_chains, compare_list, 0, 165);
    power_up();
    use_marker();
    env.cores.mode[0] = ACK_FIXED;
    env.cores.fixed_latency[0] = 2;
    env.cores.mode[1] = ACK_FIXED;
    env.cores.fixed_latency[1] = 4;
    env.cores.mode[2] = ACK_FIXED;
    env.cores.fixed_latency[2] = 4;
    set_lengths(bank, 165, 40);
    env.set_chain(0, 0, 165);
    write_lengths(bank);
    env.program_bank(0, bank);
    for (int p = 0; p < 8; p++) single(0, 0);
    finish_traffic();
    expect_no_overrun("review d");
    expect_captures(8, "review d");
  endtask

  // --------------------------------------------------------------------------
  // 13 Bank errors and register access rules
  // --------------------------------------------------------------------------

  task automatic bank_errors();
    bit compare_list[$] = '{0, 0, 0};
    tb_bank bank = make_bank(sample_nodes, sample_chains, compare_list, 0, 60, 60);
    tb_bank bad;
    tb_frame frames[$];
    tb_frame extra;
    int counts[$];
    bit [31:0] value;
    power_up();
    setup(bank, 60, 20);

    // Validation codes, one rule broken at a time, then two at once
    bad = bank.copy();
    bad.packet_width = W - 1;
    env.program_bank(1, bad, 0);
    bad.packet_width = SW_CFG.packet_max + 1;
    env.program_bank(1, bad, 0);
    bad = bank.copy();
    bad.pattern_length = 0;
    env.program_bank(1, bad, 0);
    bad = bank.copy();
    bad.count[1] = 0;
    env.program_bank(1, bad, 0);
    bad = bank.copy();
    bad.count[2] = CHAINS + 1;
    bad.offset[2] = 0;
    bad.packet_width = SW_CFG.packet_max;
    bad.enable[0] = 0;
    bad.enable[1] = 0;
    env.program_bank(1, bad, 0);
    bad = bank.copy();
    bad.offset[2] = bank.packet_width - 28;
    env.program_bank(1, bad, 0);
    bad = bank.copy();
    bad.offset[1] = 10;
    env.program_bank(1, bad, 0);
    bad = bank.copy();
    bad.pattern_length = 59;
    env.program_bank(1, bad, 0);
    bad = bank.copy();
    bad.packet_width = 0;
    bad.pattern_length = 0;
    env.program_bank(1, bad, 0);
    bad = bank.copy();
    bad.offset[1] = 40;
    bad.count[2] = 0;
    env.program_bank(1, bad, 0);
    bad = bank.copy();
    for (int n = 0; n < NODES; n++) bad.enable[n] = 0;
    env.program_bank(1, bad, 1);

    // Frames naming an invalid bank or a COUNT above the limit
    env.program_bank(1, bank.copy());
    begin
      tb_bank broken = bank.copy();
      broken.pattern_length = 0;
      env.program_bank(1, broken, 0);
    end
    single(0);
    single(0);
    extra = env.gen.empty_frame(1, bank, 1, 1);
    frames.delete();
    frames.push_back(extra);
    env.queue_frames(frames);
    single(0);
    single(0);
    counts = '{61};
    begin
      tb_pattern item = env.gen.make(0, bank, 61);
      frames.delete();
      env.gen.split(item, counts, frames);
      env.queue_frames(frames);
    end
    single(0);
    single(0);
    env.send();
    env.drain();

    // Bank in use while a pattern is open
    counts = '{20, 20, 20};
    pattern(0, counts, 0, -1, frames);
    env.stream.items.delete();
    env.stream.add_frame(frames[0]);
    env.send();
    env.drain();
    env.apb.read(REG_BANK_STATUS, value);
    if (!value[4] || !value[0]) log.error($sformatf("bank 0 not VALID and IN_USE: 0x%08h", value));
    env.apb.write(bank_reg(0, 'h004), 77, 1);
    env.apb.write(bank_reg(0, 'h100), 0, 1);
    env.apb.write(REG_BANK_CTRL, 1, 1);
    env.apb.write(node_reg(0, 'h100), 5, 1);
    env.apb.check(bank_reg(0, 'h004), 60, "BANK_L after a refused write");
    env.apb.check(node_reg(0, 'h100), env.model.chain_length[0][0],
                  "CHAIN_LEN after a refused write");
    env.apb.check(REG_BANK_STATUS, 1, "VALID0 after refused writes", 1);
    env.stream.add_frame(frames[1]);
    env.stream.add_frame(frames[2]);
    env.stream.add_idle(WINDOW_BUDGET);
    env.send();
    env.drain();
    env.apb.check(REG_BANK_STATUS, 0, "IN_USE0 after the pattern", 32'h10);
    env.program_bank(0, bank);

    // Access rules
    env.apb.check(REG_ID, 32'h5357_0100, "ID");
    env.apb.write(REG_ID, 0, 1);
    env.apb.read(20'h00002, value, 1);
    env.apb.read(20'h00030, value, 1);
    env.apb.read(20'(32'h40000 + 32'h1000 * SW_CFG.num_groups), value, 1);
    env.apb.read(20'h50000, value, 1);
    env.apb.read(20'h61000, value, 1);
    env.apb.read(20'h70034, value, 1);
    env.apb.write(REG_COUNTERS, 5, 1);
    env.apb.write(REG_SEQ_WINDOW, 32'h0000_0106, 0);
    env.apb.check(REG_SEQ_WINDOW, 6, "SEQ_WINDOW", 32'hFF);
    env.apb.write(REG_SEQ_WINDOW, 8);
    single(0);
    finish_traffic();

    // Counter clear and node clear
    env.apb.write(REG_CTRL, 1);
    env.model.clear_counters();
    env.apb.check(REG_CTRL, 0, "CTRL after CLR_COUNTERS");
    env.apb.write(node_reg(0, 'h004), 1);
    env.model.clear_node(0);
    env.check_registers();
  endtask

  // --------------------------------------------------------------------------
  // 14 Constrained-random traffic
  // --------------------------------------------------------------------------

  task automatic random_traffic();
    tb_knobs knobs = new();
    tb_bank bank;
    int nodes[$];
    int chains[$];
    bit modes[$];
    int total = 0;
    knobs.node_limit  = (NODES < 5) ? NODES : 5;
    knobs.chain_limit = (CHAINS < 24) ? CHAINS : 24;
    if (!knobs.randomize()) log.error("knobs failed to randomize");
    for (int i = 0; i < knobs.nodes; i++) begin
      int node;
      do node = rng.range(0, NODES - 1); while (node inside {nodes});
      nodes.push_back(node);
      chains.push_back(rng.range(1, knobs.max_chains));
      modes.push_back(rng.percent(knobs.compare_pct));
    end
    bank = make_bank(nodes, chains, modes, 0, knobs.pattern_length, 4095, knobs.gap);
    bank.packet_width = bank.used_bits() + knobs.packet_slack;
    if (bank.packet_width < W) bank.packet_width = W;
    $display("RANDOM: %s patterns %0d split %0d idle %0d%% errors %0d%% drops %0d%%",
             bank.describe(), knobs.patterns, knobs.max_split, knobs.idle_pct, knobs.error_pct,
             knobs.drop_pct);
    power_up();
    set_lengths(bank, knobs.pattern_length, knobs.pattern_length - 1);
    for (int n = 0; n < NODES; n++)
      if (bank.enable[n])
        for (int c = 0; c < bank.count[n]; c++)
          env.set_chain(n, c, rng.range(1, knobs.pattern_length));
    inject_faults(nodes[0], chains[0], 4);
    write_lengths(bank);
    env.gen.mask_pct = rng.range(50, 100);
    env.program_bank(0, bank);
    for (int p = 0; p < knobs.patterns; p++) begin
      tb_frame frames[$];
      int counts[$];
      env.gen.random_counts(knobs.pattern_length, knobs.max_split, counts);
      pattern(0, counts, knobs.idle_pct, -1, frames);
      if (p > 0 && rng.percent(knobs.error_pct * 3)) begin
        tb_frame hit = frames[rng.range(0, frames.size()-1)];
        env.stream.flip(env.stream.bit_of_frame(
                        hit.id,
                        2 * FIELD_BEATS * W + rng.range(
                            0, hit.count * bank.packet_width + FIELD_BEATS * W - 1)
                        ));
      end else if (p > 0 && rng.percent(knobs.drop_pct * 3)) begin
        drop_frame(frames[rng.range(0, frames.size()-1)]);
      end
    end
    finish_traffic();
    if (env.model.counter[CNT_CAPTURES] == 0) log.error("random: no pattern was captured");
  endtask

  // A dropped frame is taken out of the stream prior it is sent
  function void drop_frame(tb_frame frame);
    int start = env.stream.frame_start[frame.id];
    int length = env.stream.frame_length[frame.id];
    int idle = env.stream.items[start].idle;
    env.stream.items.delete(start);
    for (int i = 1; i < length; i++) env.stream.items.delete(start);
    if (start < env.stream.items.size()) env.stream.items[start].idle += idle;
    foreach (env.stream.frame_start[id])
    if (env.stream.frame_start[id] > start) env.stream.frame_start[id] -= length;
    env.stream.frame_start.delete(frame.id);
  endfunction

  // --------------------------------------------------------------------------
  // 15 Bit-error campaign
  // --------------------------------------------------------------------------

  task automatic campaign();
    bit compare_list[$] = '{0, 0, 0};
    int length = (W == 32) ? 60 : 24;
    int frame_count = (W == 32) ? 20 : 8;
    tb_bank bank = make_bank(sample_nodes, sample_chains, compare_list, 0, length);
    tb_frame all[$];
    int corrupted[int];
    int recorded[int];
    tb_record by_source[int];
    int flagged = 0;
    int last_hit = -10;
    real worst = 0.0;
    int first_id;
    power_up();
    setup(bank, length, length / 2);
    env.model.check_truth = 1;
    while (all.size() < 2000) begin
      tb_frame frames[$];
      int counts[$];
      counts = '{frame_count, frame_count, frame_count};
      if (all.size() == 1998)
        counts = '{frame_count + frame_count / 2, frame_count - frame_count / 2};
      pattern(0, counts, 0, -1, frames);
      foreach (frames[i]) all.push_back(frames[i]);
    end
    first_id = all[0].id;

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

    // Every corrupted frame is flagged, and missing counts match the gaps
    foreach (env.model.frame_corrupted[id]) corrupted[id] = 1;
    foreach (env.board.matched[i]) begin
      tb_record record = env.board.matched[i];
      if (record.source >= 0) begin
        recorded[record.source]  = 1;
        by_source[record.source] = record;
      end
    end
    begin
      int previous = -1;
      foreach (by_source[id]) begin
        if (previous >= 0 && by_source[id].miss != 15 && by_source[id].miss != id - previous - 1)
          log.error($sformatf(
                    "campaign: frame %0d reports %0d missing, %0d were lost",
                    id,
                    by_source[id].miss,
                    id - previous - 1
                    ));
        previous = id;
      end
    end
    foreach (corrupted[id]) begin
      if (!recorded.exists(id)) begin
        real distance = relock_distance(id, recorded);
        flagged++;
        if (distance > worst) worst = distance;
      end else if (by_source[id].crc_error || by_source[id].adopt) begin
        flagged++;
      end else begin
        log.error($sformatf("campaign: corrupted frame %0d reported clean", id));
      end
    end
    $display(
        "CAMPAIGN: frames %0d, corrupted %0d, flagged %0d, captures %0d, max relock %.2f frame lengths",
        all.size(), corrupted.num(), flagged, env.model.captures_done, worst);
    if (flagged != corrupted.num()) log.error("campaign: not every corrupted frame was flagged");
    if (worst > 2.0) log.error($sformatf("campaign: relock took %.2f frame lengths", worst));
  endtask

  // --------------------------------------------------------------------------
  // 16 Bus efficiency
  // --------------------------------------------------------------------------

  task automatic efficiency();
    bit compare_list[$] = '{0, 0, 0};
    tb_bank bank = make_bank(sample_nodes, sample_chains, compare_list, 49, 165);
    tb_frame all[$];
    longint first;
    longint last;
    longint scan_bits = 0;
    real percent;
    power_up();
    use_marker();
    for (int n = 0; n < 3; n++) begin
      env.cores.mode[n] = ACK_FIXED;
      env.cores.fixed_latency[n] = ACK_MAX;
    end
    set_lengths(bank, 165, 40);
    env.set_chain(0, 0, 165);
    write_lengths(bank);
    env.program_bank(0, bank);
    single_frames(24, 165, all);
    if (all[0].beats.size() != 256 && W == 32)
      log.error($sformatf("efficiency: frames of %0d words", all[0].beats.size()));
    env.queue_frames(all, 0, 0);
    env.send();
    env.drain();
    first = env.driver.first_cycle[all[0].id];
    last  = env.driver.last_cycle[all[$].id];
    foreach (all[i]) scan_bits += all[i].count * bank.packet_width;
    percent = 100.0 * real'(scan_bits) / real'((last - first + 1) * W);
    $display("EFFICIENCY: %.2f", percent);
    if (percent < 97.0) log.error($sformatf("efficiency %.2f%% below 97%%", percent));
    expect_no_overrun("efficiency");
    env.flush(0);
    env.board.final_check(2, env.flush_sources);
    env.check_registers();
    expect_captures(24, "efficiency");
  endtask
endclass
