// ============================================================================
// tb_src_tests.svh : in-system source tests at the top level
// ============================================================================

class tb_src_tests extends tb_test_base;
  bit stream_modes[$] = '{0, 0, 0};

  function new(tb_env env);
    super.new(env);
  endfunction

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------

  task automatic run(string name);
    case (name)
      "src_basic": src_basic();
      "src_refetch": src_refetch();
      "src_errors": src_errors();
      "src_4k": src_4k();
      "src_reset": src_reset();
      "src_mode_switch": src_mode_switch();
      "src_hold": src_hold();
      default: log.error($sformatf("test %s is not a source test", name));
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Common steps
  // --------------------------------------------------------------------------

  function void add_random(bit index, int max_count, ref tb_frame all[$]);
    int counts[$];
    env.gen.random_counts(env.shadow[index].pattern_length, max_count, counts);
    add_pattern(index, counts, all);
  endfunction

  task automatic check_src_reset(string what);
    env.apb.check(SRC_CTRL, 0, {what, ": CTRL"});
    env.apb.check(SRC_STATUS, 0, {what, ": STATUS"});
    env.apb.check(SRC_IRQ_STATUS, 0, {what, ": IRQ_STATUS"});
    env.apb.check(SRC_IRQ_ENABLE, 0, {what, ": IRQ_ENABLE"});
    env.apb.check(SRC_BASE_ADDR, 0, {what, ": BASE_ADDR"});
    env.apb.check(SRC_FRAME_COUNT, 0, {what, ": FRAME_COUNT"});
    env.apb.check(SRC_RETRY_LIMIT, SRC_RETRY_RESET, {what, ": RETRY_LIMIT"});
    env.apb.check(SRC_ERR_ADDR, 0, {what, ": ERR_ADDR"});
    env.apb.check(SRC_FRAMES_SENT, 0, {what, ": FRAMES_SENT"});
    env.apb.check(SRC_REFETCHES, 0, {what, ": REFETCHES"});
    env.apb.check(SRC_CHECK_ERRORS, 0, {what, ": CHECK_ERRORS"});
    env.apb.check(SRC_RESP_ERRORS, 0, {what, ": RESP_ERRORS"});
    env.apb.check(SRC_PIN_TIMEOUT, PIN_TIMEOUT_RESET, {what, ": PIN_TIMEOUT"});
  endtask

  task automatic check_access_rules();
    bit [31:0] value;
    env.apb.write(SRC_STATUS, 1, 1);
    env.apb.write(SRC_FRAMES_SENT, 1, 1);
    env.apb.read(SRC_BASE + 20'h034, value, 1);
    env.apb.read(SRC_BASE + 20'h012, value, 1);

    // START with FRAME_COUNT zero
    env.apb.write(SRC_CTRL, 1, 1);
    env.apb.check(SRC_STATUS, 0, "STATUS after a refused START");

    env.apb.write(SRC_BASE_ADDR, 32'h0001_2347);
    env.apb.check(SRC_BASE_ADDR, 32'h0001_2344, "BASE_ADDR with bits 1:0 written");
    env.apb.write(SRC_RETRY_LIMIT, 7);
    env.apb.check(SRC_RETRY_LIMIT, 7, "RETRY_LIMIT", 32'hF);
    env.apb.write(SRC_RETRY_LIMIT, SRC_RETRY_RESET);
    env.apb.write(SRC_IRQ_ENABLE, 2);
    env.apb.check(SRC_IRQ_ENABLE, 2, "IRQ_ENABLE", 3);
  endtask

  task automatic wait_status_bit(int index, string what, int limit = 20000);
    bit [31:0] status;
    longint begun = env.cycle;
    do env.apb.read(SRC_STATUS, status); while (!status[index] && env.cycle - begun < limit);
    if (!status[index]) log.error($sformatf("%s: STATUS bit %0d never set", what, index));
  endtask

  // --------------------------------------------------------------------------
  // 1 Frames of the basic test from memory
  // --------------------------------------------------------------------------

  task automatic src_basic();
    tb_bank bank = make_bank(sample_nodes, sample_chains, stream_modes, 0, 165);
    tb_frame all[$];
    int counts[$];
    bit [31:0] status;
    int unsigned first = 'h1000 + 5;
    power_up();
    setup(bank, 165, 40);
    check_src_reset("src_basic after reset");
    check_access_rules();

    add_single(0, all);
    add_single(0, all);
    counts = '{60, 60, 45};
    add_pattern(0, counts, all);
    counts = '{1, 100, 64};
    add_pattern(0, counts, all);
    add_random(0, 50, all);
    add_random(0, 20, all);
    add_single(0, all);
    add_random(0, 165, all);
    source.place(all, first, rng);
    source.deliver(all);
    source.configure(first, all.size());
    source.start();

    // Writes refused while BUSY, the ABORT of a refused CTRL write included
    env.apb.check(SRC_STATUS, 1, "src_basic: BUSY after START", 1);
    env.apb.write(SRC_BASE_ADDR, 32'h40, 1);
    env.apb.write(SRC_FRAME_COUNT, 1, 1);
    env.apb.write(SRC_RETRY_LIMIT, 9, 1);
    env.apb.write(SRC_CTRL, 3, 1);
    env.apb.check(SRC_BASE_ADDR, first * 4, "src_basic: BASE_ADDR after a refused write");
    env.apb.check(SRC_FRAME_COUNT, all.size(), "src_basic: FRAME_COUNT after a refused write",
                  32'hFFFF);
    env.apb.check(SRC_RETRY_LIMIT, SRC_RETRY_RESET, "src_basic: RETRY_LIMIT after a refused write",
                  32'hF);

    source.wait_end(status);
    finish_run(clean_outcome(), "src_basic");
    finish_traffic();
    expect_captures(8, "src_basic");
    expect_clean_transport("src_basic");
  endtask

  // --------------------------------------------------------------------------
  // 2 Frames corrupted on their first reads
  // --------------------------------------------------------------------------

  task automatic src_refetch();
    tb_bank bank = make_bank(sample_nodes, sample_chains, stream_modes, 0, 60);
    tb_frame all[$];
    tb_src_slot slot;
    tb_src_outcome expected;
    int counts[$];
    int padded = -1;
    int patterns = 0;
    power_up();
    setup(bank, 60, 20);

    for (int p = 0; p < 12; p++) begin
      case (p)
        2: counts = '{20, 25, 15};
        5: counts = '{7, 53};
        10: counts = '{33, 27};
        default: counts = '{60};
      endcase
      add_pattern(0, counts, all);
      patterns++;
    end
    source.place(all, 'h2000, rng);

    // Sync, header COUNT bit, payload, CRC, third word
    source.corrupt(source.slots[0], 5, 1);
    source.slots[0].first_reads = 2;
    source.slots[0].rest_max = 2;
    source.corrupt(source.slots[1], 32 + 12, 1);
    source.slots[1].expect_fetches(2, 1);
    slot = source.slots[5];
    source.corrupt(slot, 64 + source.payload_bits(slot) / 2, 1);
    slot.expect_fetches(2);
    slot = source.slots[6];
    source.corrupt(slot, slot.frame.beats.size() * W - 1, 1);
    slot.expect_fetches(2);
    source.corrupt(source.slots[9], 64 + 3, 1);
    source.slots[9].expect_fetches(2);

    // Twice, then as often as RETRY_LIMIT allows
    source.corrupt(source.slots[10], 64 + 300, 2);
    source.slots[10].expect_fetches(3);
    source.corrupt(source.slots[11], 64 + 150, SRC_RETRY_RESET);
    source.slots[11].expect_fetches(SRC_RETRY_RESET + 1);

    // Two bad words in one read count as one failed read
    source.corrupt(source.slots[12], 64 + 200, 1);
    source.corrupt(source.slots[12], 64 + 400, 1);
    source.slots[12].expect_fetches(2);

    // Padding after the CRC is not checked
    foreach (source.slots[s])
      if (s inside {2, 3, 4, 7, 8, 13, 14} && padded < 0 &&
          (source.slots[s].frame.beats.size() * W) % 32 != 0)
        padded = s;
    if (padded >= 0)
      source.corrupt(source.slots[padded], source.slots[padded].frame.beats.size() * W + 1, 1);
    else if (W == 8) log.error("src_refetch: no frame of the small build ends inside a word");
    else $display("SRC: no padding case, frames of the large build end on a word");

    expected = clean_outcome();
    expected.refetches = 11;
    expected.check_errors = 11;
    env.apb.check(SRC_RETRY_LIMIT, SRC_RETRY_RESET, "src_refetch: RETRY_LIMIT");
    src_run(expected, "src_refetch");

    // Counters start again, and a lower limit still lets one refetch through
    all.delete();
    for (int p = 0; p < 4; p++) add_single(0, all);
    patterns += 4;
    source.place(all, 'h2800, rng);
    source.corrupt(source.slots[2], 64 + 100, 1);
    source.slots[2].expect_fetches(2);
    expected = clean_outcome();
    expected.refetches = 1;
    expected.check_errors = 1;
    src_run(expected, "src_refetch limit 1", 1);

    finish_traffic();
    expect_captures(patterns, "src_refetch");
    expect_clean_transport("src_refetch");
  endtask

  // --------------------------------------------------------------------------
  // 3 Error responses and the retry limit
  // --------------------------------------------------------------------------

  task automatic src_errors();
    tb_bank bank = make_bank(sample_nodes, sample_chains, stream_modes, 0, 40);
    tb_frame all[$];
    tb_src_outcome expected;
    int unsigned store_size = source.store.size_words;
    int captured = 0;
    power_up();
    setup(bank, 40, 10);

    // SLVERR that a refetch clears, in the payload and in the header
    for (int p = 0; p < 6; p++) add_single(0, all);
    source.place(all, 'h4000, rng);
    source.store.inject_slverr(source.slots[1].start + 5, 1);
    source.slots[1].first_reads = 2;
    source.slots[1].rest_max = 2;
    source.store.inject_slverr(source.slots[3].start + 1, 2);
    source.slots[3].expect_fetches(3, 2);
    expected = clean_outcome();
    expected.refetches = 3;
    expected.resp_errors = 3;
    src_run(expected, "src_errors SLVERR cleared");
    captured += 6;

    // SLVERR past RETRY_LIMIT
    all.delete();
    for (int p = 0; p < 5; p++) add_single(0, all);
    source.place(all, 'h4400, rng);
    source.store.inject_slverr(source.slots[3].start + 4, 3);
    source.slots[3].first_reads = 3;
    source.slots[3].rest_min = 0;
    source.slots[3].rest_max = 3;
    expected = stopped_outcome(3, 2);
    expected.refetches = 2;
    expected.resp_errors = 3;
    src_run(expected, "src_errors SLVERR limit", 2, 3);
    rewind(3);
    captured += 3;

    // DECERR after the fourth word, which is the last word of memory
    all.delete();
    for (int p = 0; p < 3; p++) add_single(0, all);
    source.place(all, 'h8_0000, rng);
    source.store.size_words = source.slots[2].start + 4;
    source.slots[2].first_reads = 2;
    source.slots[2].rest_min = 0;
    source.slots[2].rest_max = 2;
    expected = stopped_outcome(2, 2);
    expected.refetches = 1;
    expected.resp_errors = 2;
    src_run(expected, "src_errors DECERR limit", 1, 2);
    if (source.store.decerr_beats == 0) log.error("src_errors: no DECERR was returned");
    source.store.size_words = store_size;
    rewind(2);
    captured += 2;

    // Error response first, check failure last
    all.delete();
    for (int p = 0; p < 3; p++) add_single(0, all);
    source.place(all, 'h4800, rng);
    source.corrupt(source.slots[1], 9, 2);
    source.store.inject_slverr(source.slots[1].start + 1, 1);
    source.slots[1].first_reads = 2;
    source.slots[1].rest_min = 0;
    expected = stopped_outcome(1, 1);
    expected.refetches = 1;
    expected.check_errors = 1;
    expected.resp_errors = 1;
    src_run(expected, "src_errors mixed limit", 1, 1);
    rewind(1);
    captured += 1;

    // No refetch allowed
    all.delete();
    for (int p = 0; p < 2; p++) add_single(0, all);
    source.place(all, 'h4C00, rng);
    source.corrupt(source.slots[0], source.slots[0].frame.beats.size() * W - 3, 1);
    expected = stopped_outcome(0, 1);
    expected.check_errors = 1;
    src_run(expected, "src_errors limit 0", 0, 0);
    rewind(0);

    // Frame naming a bank that is not valid, refetched as any failed check
    all.delete();
    add_single(0, all);
    all.push_back(env.gen.empty_frame(1, env.shadow[1], 1, 1));
    source.place(all, 'h5000, rng);
    source.slots[1].first_reads = 4;
    expected = stopped_outcome(1, 3);
    expected.refetches = 3;
    expected.check_errors = 4;
    src_run(expected, "src_errors invalid bank", 3, 1);
    rewind(1);
    captured += 1;

    finish_traffic();
    expect_captures(captured, "src_errors");
    expect_clean_transport("src_errors");
  endtask

  // --------------------------------------------------------------------------
  // 4 Frames across 4 KB pages under slow and stalling memory
  // --------------------------------------------------------------------------

  task automatic src_4k();
    tb_bank bank = make_bank(sample_nodes, sample_chains, stream_modes, 0, 60);
    int unsigned starts[3] = '{PAGE_WORDS - 2, 3 * PAGE_WORDS - 3, 5 * PAGE_WORDS - 40};
    int crossing = 0;
    int patterns = 0;
    power_up();
    setup(bank, 60, 20);
    source.store.latency_min = 1;
    source.store.latency_max = 40;
    source.store.arready_percent = 40;
    source.store.rgap_percent = 35;
    source.store.ready_after_valid = 1;

    foreach (starts[r]) begin
      tb_frame all[$];
      int frames = (r == 2) ? 16 : 8;
      for (int p = 0; p < frames; p++)
      if (r == 2 || p % 2 == 0) begin
        add_single(0, all);
        patterns++;
      end else begin
        add_random(0, 25, all);
        patterns++;
      end
      source.place(all, starts[r], rng);
      foreach (source.slots[s]) if (source.slots[s].crosses_page()) crossing++;
      src_run(clean_outcome(), $sformatf("src_4k run %0d", r));
    end

    if (crossing < 3) log.error($sformatf("src_4k: only %0d frames cross a page", crossing));
    if (source.crossing_bursts != 0)
      log.error($sformatf("src_4k: %0d bursts cross a 4 KB boundary", source.crossing_bursts));
    if (source.last_page_bursts < crossing)
      log.error($sformatf(
                "src_4k: %0d bursts end on a page end for %0d frames across pages",
                source.last_page_bursts,
                crossing
                ));
    $display("SRC: %0d frames across pages, %0d bursts, %0d beats, %0d bursts end a page",
             crossing, source.bursts, source.beats, source.last_page_bursts);
    finish_traffic();
    expect_captures(patterns, "src_4k");
    expect_clean_transport("src_4k");
  endtask

  // --------------------------------------------------------------------------
  // 5 Reset in mid-burst, access in the first cycle after release
  // --------------------------------------------------------------------------

  task automatic src_reset();
    tb_bank bank = make_bank(sample_nodes, sample_chains, stream_modes, 0, 60);
    tb_frame all[$];
    bit [31:0] data;
    bit error;
    bit [31:0] value;
    longint begun;
    power_up();
    setup(bank, 60, 20);
    source.store.latency_min = 8;
    source.store.latency_max = 30;

    for (int p = 0; p < 12; p++) add_single(0, all);
    source.place(all, 'h3000, rng);
    source.deliver(all);
    source.configure(source.slots[0].start, all.size());
    source.start();

    // Two frames out, then the next burst that is partly taken
    begun = env.cycle;
    do env.apb.read(SRC_FRAMES_SENT, value); while (value < 2 && env.cycle - begun < 200000);
    begun = env.cycle;
    while (!source.mid_burst() && env.cycle - begun < 20000) @(negedge env.vif.clk);
    if (!source.mid_burst()) log.error("src_reset: no burst in progress to reset");
    if (value >= all.size()) log.error("src_reset: the run ended prior the reset");
    env.reset_dut(10, 1);

    @(negedge env.vif.clk);
    env.release_reset();
    env.apb.transfer(0, SRC_STATUS, 0, data, error, 4'hF, 1);
    if (data != 0 || error)
      log.error($sformatf("src_reset: STATUS 0x%08h PSLVERR %0b in the first cycle", data, error));
    check_src_reset("src_reset after release");

    // A new run completes cleanly
    env.enable_irqs();
    write_lengths(bank);
    env.shadow[0] = new();
    env.program_bank(0, bank);
    all.delete();
    for (int p = 0; p < 6; p++) add_single(0, all);
    source.place(all, 'h3800, rng);
    src_run(clean_outcome(), "src_reset new run");
    finish_traffic();
    expect_captures(6, "src_reset");
  endtask

  // --------------------------------------------------------------------------
  // 6 Pins, source and pins again
  // --------------------------------------------------------------------------

  task automatic src_mode_switch();
    tb_bank bank = make_bank(sample_nodes, sample_chains, stream_modes, 0, 60);
    tb_frame frames[$];
    tb_frame all[$];
    int counts[$];
    int patterns = 0;
    bit [31:0] status;
    bit [31:0] value;
    longint begun;
    int half;
    power_up();
    setup(bank, 60, 20);

    // Pins, the last frame with idle cycles inside
    single(0);
    counts = '{20, 40};
    pattern(0, counts, 0, -1, frames);
    single(0);
    patterns += 3;
    env.send();

    counts = '{30, 30};
    pattern(0, counts, 40, -1, frames);
    patterns++;

    // Source frames take the SEQ values after the pin frames
    for (int p = 0; p < 5; p++) begin
      if (p % 2 == 0) add_single(0, all);
      else add_random(0, 30, all);
      patterns++;
    end
    source.place(all, 'h6000, rng);
    source.configure(source.slots[0].start, all.size());
    env.send();
    half = frames[1].beats.size() / 2;
    while (!env.driver.first_cycle.exists(frames[1].id)) @(negedge env.vif.clk);
    while (env.driver.queue.size() > half) @(negedge env.vif.clk);

    // START while the last pin frame is in flight
    source.deliver(all);
    source.start();
    if (!env.driver.busy()) log.error("src_mode_switch: pin frame ended prior START");

    // Noise on the pins while the source has the framer
    wait_status_bit(SRC_ACTIVE, "src_mode_switch");
    env.driver.noise = 1;
    begun = env.cycle;
    do
      env.apb.read(SRC_FRAMES_SENT, value);
    while (value < all.size() / 2 && env.cycle - begun < 200000);
    env.driver.noise = 0;
    if (env.driver.noise_beats == 0) log.error("src_mode_switch: no noise reached the pins");
    source.wait_end(status);
    finish_run(clean_outcome(), "src_mode_switch");

    // Pins again
    random_split(0, 30, 10);
    single(0);
    patterns += 2;
    finish_traffic();
    expect_captures(patterns, "src_mode_switch");
    expect_clean_transport("src_mode_switch");
  endtask

  // --------------------------------------------------------------------------
  // 7 No beats into a capture window
  // --------------------------------------------------------------------------

  // Packets of one beat and single-frame patterns with the longest capture window (one core
  // times out on capture_ack falling) overrun the stimulus FIFO of either build when sent on
  // the pins with the three idle cycles that the source leaves between frames
  task automatic src_hold();
    tb_bank bank;
    tb_frame all[$];
    int patterns = 40;
    power_up();
    use_marker();
    for (int n = 0; n < 3; n++) begin
      env.cores.mode[n] = ACK_FIXED;
      env.cores.fixed_latency[n] = ACK_MAX;
    end
    env.cores.mode[1] = ACK_LATE_FALL;
    bank = packet_w_bank(0);
    set_lengths(bank, 40, 15);
    env.set_chain(0, 0, 40);
    write_lengths(bank);
    env.program_bank(0, bank);
    source.store.latency_min = 1;
    source.store.latency_max = 2;

    for (int p = 0; p < patterns; p++) add_single(0, all);
    source.place(all, 'h7000, rng);
    src_run(clean_outcome(), "src_hold");
    finish_traffic();
    expect_no_overrun("src_hold");
    expect_captures(patterns, "src_hold");
    expect_clean_transport("src_hold");
  endtask
endclass
