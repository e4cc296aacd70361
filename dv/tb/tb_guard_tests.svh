// ============================================================================
// tb_guard_tests.svh : reset, handover and guard tests at the top level
// ============================================================================

class tb_guard_tests extends tb_test_base;

  function new(tb_env env);
    super.new(env);
  endfunction

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------

  task automatic run(string name);
    case (name)
      "hunt_limit_reached": hunt_limit(1);
      "hunt_limit_within": hunt_limit(0);
      "tap_trst_guard": tap_trst_guard();
      "src_length_refetch": src_length_refetch();
      "src_abort_irq": src_abort_irq();
      "src_handover": src_handover();
      "reset_rst_release": reset_rst_release();
      "reset_trst_release": reset_trst_release();
      default: log.error($sformatf("test %s is not a guard test", name));
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Common steps
  // --------------------------------------------------------------------------

  function tb_frame seq_frame(tb_gen gen, tb_bank bank, bit [7:0] seq);
    tb_frame frame = gen.empty_frame(0, bank);
    frame.seq = seq;
    frame.build();
    return frame;
  endfunction

  // Cycle of the last header beat, where the header check is made
  function longint header_cycle(tb_frame frame);
    return env.driver.first_cycle[frame.id] + 2 * FIELD_BEATS - 1;
  endfunction

  task automatic check_hunt_status(bit expired, string what);
    bit [31:0] status;
    env.apb.read(REG_STATUS, status);
    if (status[0]) log.error($sformatf("%s: STATUS.LOCKED set while hunting", what));
    if (status[5] != expired)
      log.error($sformatf("%s: STATUS.HUNT_EXPIRED %0b, expected %0b", what, status[5], expired));
  endtask

  // --------------------------------------------------------------------------
  // 1 HUNT_LIMIT
  // --------------------------------------------------------------------------

  // Reference model alone: an out-of-window SEQ is refused until the hunt
  // has lasted more than HUNT_LIMIT cycles, and then taken with an unknown
  // missing count
  function void hunt_model_check(tb_bank bank, bit reach);
    tb_model model = new(log);
    tb_rng gen_rng = new(64'(env.seed) + 23);
    tb_gen gen = new(gen_rng);
    tb_frame frames[$];
    longint cycle = 100;
    int limit = 300;
    int gap = reach ? 2 * limit : limit / 3;
    bit [7:0] seqs[6] = '{8'd10, 8'd11, 8'd12, 8'd90, 8'd91, 8'd92};
    string what = $sformatf("HUNT_LIMIT model check (%s)", reach ? "reached" : "within");

    model.reset();
    model.hunt_limit = limit;
    model.set_bank(0, bank);
    foreach (seqs[i]) frames.push_back(seq_frame(gen, bank, seqs[i]));
    foreach (frames[f]) begin
      if (f == 4) cycle += gap;
      foreach (frames[f].beats[b]) model.push_beat(frames[f].beats[b], frames[f].id, b, cycle++);
    end

    // Frames 10 to 12 lock, 90 drops lock, 91 and 92 follow the gap
    if (reach) begin
      if (model.events.size() != 5) begin
        log.error($sformatf("%s: %0d frames delineated, expected 5", what, model.events.size()));
        return;
      end
      if (model.events[3].source != frames[4].id || !model.events[3].prov ||
          !model.events[3].miss_unknown)
        log.error($sformatf("%s: frame after the limit is %s, miss unknown %0b", what,
                            model.events[3].describe(), model.events[3].miss_unknown));
      if (model.events[4].source != frames[5].id || model.events[4].prov)
        log.error($sformatf("%s: frame after that is %s", what, model.events[4].describe()));
    end else begin
      if (model.events.size() != 3)
        log.error($sformatf("%s: %0d frames delineated, expected 3", what, model.events.size()));
      if (!model.hunt_expired(cycle + limit + 1) || model.hunt_expired(cycle))
        log.error($sformatf("%s: hunt expiry at the wrong cycle", what));
    end
    if (model.counter[CNT_LOCK_LOSS] != 1)
      log.error($sformatf("%s: %0d lock losses", what, model.counter[CNT_LOCK_LOSS]));
  endfunction

  // Lock is lost on a SEQ jump past SEQ_WINDOW. With the hunt held past HUNT_LIMIT a
  // frame of any SEQ is taken, otherwise such frames are refused until one is in the window.
  task automatic hunt_limit(bit reach);
    bit compare_list[$] = '{0, 0, 0};
    tb_bank bank = make_bank(sample_nodes, sample_chains, compare_list, 0, 30);
    string name = reach ? "hunt_limit_reached" : "hunt_limit_within";
    int limit = reach ? 500 : 8000;
    tb_frame jump[$];
    tb_frame late[$];
    tb_frame back[$];
    int single_count[$] = '{30};
    bit [7:0] reference;
    longint hunt_begin;
    longint elapsed;

    power_up();
    setup(bank, 30, 10);
    bank.valid = 1;
    hunt_model_check(bank, 1);
    hunt_model_check(bank, 0);
    env.apb.write(REG_HUNT_LIMIT, limit);
    env.model.hunt_limit = limit;
    env.apb.check(REG_HUNT_LIMIT, limit, {name, ": HUNT_LIMIT"}, 32'hFF_FFFF);

    // Locked on four patterns
    for (int p = 0; p < 4; p++) single(0);
    env.send();
    env.drain(200);
    reference = env.gen.next_seq - 1;

    // SEQ jump at the LOCKED boundary
    env.gen.next_seq = reference + 100;
    pattern(0, single_count, 0, 40, jump);
    env.send();
    env.wait_sent();
    hunt_begin = header_cycle(jump[0]);

    // Hunt held past the limit, or kept well inside it
    if (reach) begin
      while (env.driver.cycle < hunt_begin + 2 * limit) @(negedge env.vif.clk);
      check_hunt_status(1, {name, " after the limit"});
    end else begin
      env.wait_cycles(200);
      check_hunt_status(0, {name, " inside the limit"});
    end

    // Two more patterns with SEQ out of the window
    for (int p = 0; p < 2; p++) begin
      tb_frame frames[$];
      pattern(0, single_count, 0, 40, frames);
      late.push_back(frames[0]);
    end
    env.send();
    env.wait_sent();
    elapsed = header_cycle(late[1]) - hunt_begin;
    $display("HUNT: limit %0d, last header checked %0d cycles into the hunt", limit, elapsed);
    if (!reach && elapsed > limit / 2)
      log.error($sformatf("%s: stimulus took %0d cycles of a %0d limit", name, elapsed, limit));
    if (!reach) check_hunt_status(0, {name, " after the refused frames"});

    // Back in the window after a refused hunt
    if (!reach) begin
      env.gen.next_seq = reference + 3;
      pattern(0, single_count, 0, 40, back);
    end
    finish_traffic();

    // Outcome per frame
    if (record_of(jump[0].id) != null) log.error({name, ": frame of the SEQ jump got a record"});
    if (reach) begin
      tb_record first = record_of(late[0].id);
      tb_record second = record_of(late[1].id);
      if (first == null || first.miss != 15)
        log.error({name, ": first frame after the limit not taken with an unknown MISS"});
      if (second == null || second.miss != 0)
        log.error({name, ": frame after it not taken in LOCKED"});
      expect_captures(6, name);
    end else begin
      tb_record found = record_of(back[0].id);
      foreach (late[i])
        if (record_of(late[i].id) != null)
          log.error($sformatf("%s: frame %0d out of the window taken inside the limit", name, i));
      if (found == null || found.miss != 2)
        log.error({name, ": frame back in the window not taken with MISS 2"});
      expect_captures(5, name);
    end
  endtask

  // --------------------------------------------------------------------------
  // 2 TAP reset against a request on its way to the clk side
  // --------------------------------------------------------------------------

  // trst_n falls at every quarter clk period over four TCK cycles from the Update-DR edge,
  // so some falls land in the cycles where the clk side can still take the request
  task automatic tap_trst_guard();
    int steps = 64;
    bit [31:0] previous;
    bit [31:0] value;
    int landed = 0;
    int unsigned global_only[$] = '{0};
    string row = "";
    power_up();
    env.take_tap();
    env.apb.read(REG_HUNT_LIMIT, previous);
    tap.open_sib(0);

    for (int step = 0; step < steps; step++) begin
      sw_tap_mb_cmd_t cmd[] = new[tap.mailboxes];
      sw_tap_mb_status_t status[];
      bit next_open[];
      bit length_ok;
      bit [31:0] written = 32'h0002_0000 + 32'(step);
      realtime delay = 1.0 + step * CLK_PERIOD / 4;
      string what = $sformatf("trst_n %0.3f ns after Update-DR", delay);

      // Write on its way, TCK running on in Run-Test/Idle while trst_n falls
      cmd[0] = op(1, REG_HUNT_LIMIT, written);
      fork
        begin
          tap.issue(cmd, length_ok);
          repeat (8) tap.clock_tms(1'b0);
        end
        begin
          do begin
            @(posedge tap.vif.tck);
            #0.001;
          end while (tap.state != sw_tap_driver::UPDATE_DR);
          #(delay);
          tap.vif.trst_n = 1'b0;
        end
      join
      #(real'(rng.range(20, 120)));
      tap.vif.tms = 1'b1;
      #5 tap.vif.trst_n = 1'b1;
      #1;
      // TMS high over the two edges that the release synchronizer swallows
      repeat (2) tap.clock_tms(1'b1);
      env.wait_cycles(20);

      // Taken and completed, or never taken
      env.apb.read(REG_HUNT_LIMIT, value);
      if (value == written) begin
        landed++;
        row = {row, "W"};
      end else begin
        row = {row, "."};
        if (value != previous)
          log.error($sformatf("%s: HUNT_LIMIT 0x%08h, neither 0x%08h nor 0x%08h", what, value,
                              previous, written));
      end
      previous = value;

      // Mailbox cleared, and the next operation answered with its own result
      check_ir(sw_tap_driver::IR_CONFIG, 0, 0, {what, ", IR scan after release"});
      capture_checked(status, {what, ", SIBs after release"});
      open_list(global_only, next_open);
      tap.set_sibs(next_open, length_ok);
      capture_checked(status, what);
      check_cleared(status[0], 0, what);
      tap_check(0, REG_HUNT_LIMIT, previous, what, 32'hFF_FFFF);
      env.apb.check(REG_HUNT_LIMIT, previous, {what, ", HUNT_LIMIT after the next operation"});
    end

    // The sweep must cross the point where the clk side takes the request
    $display("TRST_GUARD: write landed (W) per quarter clk period from Update-DR: %s", row);
    if (landed == 0 || landed == steps)
      log.error($sformatf(
                "tap_trst_guard: the write landed in %0d of %0d rounds, so the sweep missed the take",
                landed, steps));
    env.apb.write(REG_HUNT_LIMIT, 65536);
    check_tap_counters("tap_trst_guard");
  endtask

  // --------------------------------------------------------------------------
  // 3 In-system source
  // --------------------------------------------------------------------------

  // Header word of a frame in memory, flipped into another header with a good HCRC
  function void corrupt_header(tb_src_slot slot, bit [31:0] header, int times);
    source.store.corrupt(slot.start + 1, slot.frame.header ^ header, times);
  endfunction

  function bit [31:0] long_header(tb_frame frame);
    return make_header(frame.bank, frame.last, frame.first, frame.seq, 4095);
  endfunction

  // Headers that pass HCRC but give a frame longer than a bank or an invalid bank
  task automatic src_length_refetch();
    bit compare_list[$] = '{0, 0, 0};
    tb_bank bank = make_bank(sample_nodes, sample_chains, compare_list, 0, 60);
    tb_frame all[$];
    tb_frame frame;
    tb_src_outcome expected;
    power_up();
    setup(bank, 60, 20);
    if (env.shadow[1].valid) log.error("src_length_refetch: bank 1 must stay invalid");

    // Refetched and then sent
    for (int p = 0; p < 6; p++) add_single(0, all);
    source.place(all, 'h5400, rng);
    corrupt_header(source.slots[1], long_header(source.slots[1].frame), 1);
    source.slots[1].expect_fetches(2, 1);
    frame = source.slots[3].frame;
    corrupt_header(source.slots[3], make_header(1, frame.last, frame.first, frame.seq, frame.count),
                   2);
    source.slots[3].expect_fetches(3, 2);
    expected = clean_outcome();
    expected.refetches = 3;
    expected.check_errors = 3;
    src_run(expected, "src_length_refetch once");

    // Too long on every read
    all.delete();
    for (int p = 0; p < 3; p++) add_single(0, all);
    source.place(all, 'h5800, rng);
    corrupt_header(source.slots[1], long_header(source.slots[1].frame), 3);
    source.slots[1].expect_fetches(3, 3);
    expected = stopped_outcome(1, 3);
    expected.refetches = 2;
    expected.check_errors = 3;
    src_run(expected, "src_length_refetch past the limit", 2, 1);
    rewind(1);

    finish_traffic();
    expect_captures(7, "src_length_refetch");
    expect_clean_transport("src_length_refetch");
  endtask

  // Aborted runs, with IRQ_ENABLE.ABORTED set and then clear
  task automatic src_abort_irq();
    bit compare_list[$] = '{0, 0, 0};
    tb_bank bank = make_bank(sample_nodes, sample_chains, compare_list, 0, 60);
    int sent_total = 0;
    power_up();
    setup(bank, 60, 20);
    source.store.latency_min = 20;
    source.store.latency_max = 40;

    for (int round = 0; round < 2; round++) begin
      tb_frame all[$];
      tb_frame sent[$];
      bit [31:0] status;
      bit [31:0] value;
      bit [31:0] global_enable;
      bit enabled = (round == 0);
      longint begun;
      string what = $sformatf("src_abort_irq, ABORTED %s", enabled ? "enabled" : "masked");

      for (int p = 0; p < 12; p++) add_single(0, all);
      source.place(all, 'h6400 + 'h400 * round, rng);
      source.configure(source.slots[0].start, all.size());
      env.apb.write(SRC_IRQ_ENABLE, enabled ? 7 : 3);
      source.start();
      begun = env.cycle;
      do env.apb.read(SRC_FRAMES_SENT, value); while (value < 2 && env.cycle - begun < 100000);
      env.apb.write(SRC_CTRL, 2);
      source.wait_end(status);

      // Outcome, then the frames that were sent go to the model
      env.apb.read(SRC_FRAMES_SENT, value);
      if (value >= all.size()) log.error($sformatf("%s: the run ended before the abort", what));
      env.apb.check(SRC_STATUS, 32'h10, {what, ": STATUS"}, 32'h0000_071F);
      env.apb.check(SRC_IRQ_STATUS, 4, {what, ": IRQ_STATUS"}, 7);
      for (int s = 0; s < all.size(); s++)
        if (s < value) sent.push_back(all[s]);
        else begin
          source.slots[s].first_reads = -1;
          source.slots[s].rest_min = 0;
          source.slots[s].rest_max = 1;
        end
      source.deliver(sent);
      sent_total += sent.size();
      source.check_reads(what);
      source.check_memory(what);

      // Top-level irq from the source alone
      env.apb.read(REG_IRQ_ENABLE, global_enable);
      env.apb.write(REG_IRQ_ENABLE, 0);
      env.wait_cycles(2);
      if (env.vif.irq !== enabled)
        log.error($sformatf("%s: irq %b, expected %b", what, env.vif.irq, enabled));
      env.apb.write(SRC_IRQ_STATUS, 4);
      env.apb.check(SRC_IRQ_STATUS, 0, {what, ": IRQ_STATUS after W1C"}, 7);
      env.wait_cycles(2);
      if (env.vif.irq !== 1'b0) log.error($sformatf("%s: irq %b after W1C", what, env.vif.irq));
      env.apb.write(REG_IRQ_ENABLE, global_enable);
      rewind(sent.size());
      env.drain();
    end
    finish_traffic();
    expect_captures(sent_total, "src_abort_irq");
    expect_clean_transport("src_abort_irq");
  endtask

  // START while a pin frame waits for its header or its body, the pins idle meanwhile
  task automatic src_handover();
    bit compare_list[$] = '{0, 0, 0};
    tb_bank bank = make_bank(sample_nodes, sample_chains, compare_list, 0, 60);
    int positions[$];
    int patterns = 0;
    int gap = 400;
    power_up();
    setup(bank, 60, 20);
    positions.push_back(FIELD_BEATS);
    if (FIELD_BEATS > 2) positions.push_back(FIELD_BEATS + 2);
    positions.push_back(2 * FIELD_BEATS + 2);

    foreach (positions[r]) begin
      tb_frame pins[$];
      tb_frame all[$];
      int single_count[$] = '{60};
      bit [31:0] status;
      string what = $sformatf("src_handover, pins stop after beat %0d", positions[r] - 1);

      // Pin frame with the gap, source frames after it in SEQ
      single(0);
      pattern(0, single_count, 0, -1, pins);
      env.stream.items[env.stream.frame_start[pins[0].id]+positions[r]].idle = gap;
      for (int p = 0; p < 4; p++) add_single(0, all);
      patterns += 6;
      source.place(all, 'h7400 + 'h400 * r, rng);
      source.configure(source.slots[0].start, all.size());
      env.send();

      // START inside the gap
      while (!(env.driver.queue.size() > 0 && env.driver.queue[0].frame_id == pins[0].id &&
               env.driver.queue[0].index == positions[r] && env.driver.queue[0].idle < gap - 10))
        @(negedge env.vif.clk);
      source.deliver(all);
      source.start();
      env.wait_cycles(250);
      if (!env.driver.busy()) log.error({what, ": gap ended before the status check"});
      env.apb.check(SRC_STATUS, 1, {what, ": STATUS in the gap"}, 32'h3);
      source.wait_end(status);
      finish_run(clean_outcome(), what);
    end

    // Pins stop inside a sync word, and later beats break it
    if (FIELD_BEATS > 1) begin
      tb_frame all[$];
      bit [31:0] status;
      string what = "src_handover, pins stop inside a sync word";
      single(0);
      for (int b = 0; b < FIELD_BEATS + 2; b++) begin
        tb_beat_t item;
        item.data = (b < FIELD_BEATS / 2) ? beat_t'(SYNC_WORD >> (b * W)) : '0;
        item.idle = (b == 0) ? env.stream.pending_idle : (b == FIELD_BEATS / 2) ? gap : 0;
        item.frame_id = -1;
        item.index = b;
        env.stream.items.push_back(item);
      end
      env.stream.pending_idle = 0;
      for (int p = 0; p < 4; p++) add_single(0, all);
      patterns += 5;
      source.place(all, 'h7400 + 'h400 * positions.size(), rng);
      source.configure(source.slots[0].start, all.size());
      env.send();
      while (!(env.driver.queue.size() > 0 && env.driver.queue[0].frame_id == -1 &&
               env.driver.queue[0].index == FIELD_BEATS / 2 && env.driver.queue[0].idle < gap - 10))
        @(negedge env.vif.clk);
      source.deliver(all);
      source.start();
      env.wait_cycles(250);
      if (!env.driver.busy()) log.error({what, ": gap ended before the status check"});
      env.apb.check(SRC_STATUS, 1, {what, ": STATUS in the gap"}, 32'h3);
      source.wait_end(status);
      finish_run(clean_outcome(), what);
    end
    finish_traffic();
    expect_captures(patterns, "src_handover");

    // The broken sync word costs lock once
    if (FIELD_BEATS == 1) expect_clean_transport("src_handover");
    else if (env.model.counter[CNT_CRC_ERR] != 0 || env.model.counter[CNT_ADOPTED] != 0 ||
             env.model.counter[CNT_LOCK_LOSS] != 1)
      log.error($sformatf("src_handover: %0d CRC errors, %0d adopted frames, %0d lock losses",
                          env.model.counter[CNT_CRC_ERR], env.model.counter[CNT_ADOPTED],
                          env.model.counter[CNT_LOCK_LOSS]));
  endtask

  // --------------------------------------------------------------------------
  // 4 Reset release at random clock phases
  // --------------------------------------------------------------------------

  // Asynchronous assertion anywhere in a clk period, with the bench state dropped as in
  // the environment's own reset
  task automatic assert_rst_anywhere();
    @(negedge env.vif.clk);
    #(rng.range(5, 120) / 10.0);
    env.vif.rst_n = 1'b0;
    env.driver.flush();
    env.wait_cycles(4);
    env.board.on_reset();
    env.model.load_chains(env.cores);
    env.model.reset();
    env.shadow[0] = new();
    env.shadow[1] = new();
  endtask

  // Releases rst_n at a random phase clear of the setup window and returns the time of
  // clk edge 1. A release in the high phase leaves one more falling edge before edge 1.
  task automatic release_rst_anywhere(bit in_high_phase, output realtime edge_one);
    realtime offset = rng.range(5, 50) / 10.0;
    if (in_high_phase) @(posedge env.vif.clk);
    else @(negedge env.vif.clk);
    edge_one = $realtime + (in_high_phase ? CLK_PERIOD : CLK_PERIOD / 2);
    #(offset);
    env.vif.rst_n = 1'b1;
  endtask

  // PREADY must stay low at clk edges 1 and 2 whatever the request
  task automatic watch_pready(realtime edge_one, string what);
    while ($realtime < edge_one + 1.5 * CLK_PERIOD) begin
      @(negedge env.vif.clk);
      if ($realtime < edge_one + 1.5 * CLK_PERIOD && env.vif.apb_req.psel &&
          env.vif.apb_req.penable && env.vif.apb_rsp.pready)
        log.error($sformatf("%s: PREADY high for clk edge %0d", what,
                            $realtime < edge_one ? 1 : 2));
    end
  endtask

  // Edges of one APB read: where its setup phase and its PREADY were sampled
  task automatic timed_read(bit [19:0] addr, bit setup_now, output realtime setup_at,
                            output realtime done_at, output bit [31:0] data, output bit error);
    setup_at = 0;
    done_at  = 0;
    fork
      env.apb.transfer(0, addr, 0, data, error, 4'hF, setup_now);
      for (int i = 0; i < 120 && done_at == 0; i++) begin
        @(posedge env.vif.clk);
        #0.1;
        if (setup_at == 0 && env.vif.apb_req.psel && !env.vif.apb_req.penable)
          setup_at = $realtime - 0.1;
        if (env.vif.apb_done) done_at = $realtime - 0.1;
      end
    join
  endtask

  // rst_n alone in mid-traffic, then an APB read, a frame and a TAP write at once on release
  task automatic reset_rst_release();
    bit compare_list[$] = '{0, 1, 0};
    tb_bank bank = make_bank(sample_nodes, sample_chains, compare_list, 0, 60);
    tb_frame early_list[$];
    realtime setup_at;
    realtime done_at;
    int access_edges;
    bit [31:0] id_value;
    bit id_error;
    power_up();
    setup(bank, 60, 20);
    env.take_tap();
    tap.open_sib(0);

    // Access phase edges of an ID read without a reset nearby
    timed_read(REG_ID, 0, setup_at, done_at, id_value, id_error);
    access_edges = int'((done_at - setup_at) / CLK_PERIOD) - 1;
    if (done_at == 0 || setup_at == 0 || id_value != ID_VALUE || id_error)
      log.error($sformatf("reset_rst_release: reference ID read 0x%08h PSLVERR %0b", id_value,
                          id_error));
    $display("RESET_RELEASE: an ID read takes %0d access phase edges", access_edges);

    for (int round = 0; round < 4; round++) begin
      sw_tap_mb_cmd_t cmd[] = new[tap.mailboxes];
      sw_tap_mb_status_t status[];
      sw_tap_mb_status_t result;
      bit next_open[];
      bit length_ok;
      bit in_high_phase = round[0];
      int setup_edge = 1 + round % 3;
      bit [31:0] written = 32'h0003_0000 + 32'(round);
      bit [31:0] data;
      bit error;
      int polls;
      realtime edge_one;
      longint edge_one_step;
      int stop_at;
      tb_frame early;
      string what = $sformatf("rst_n round %0d (%s phase, APB setup at edge %0d)", round,
                              in_high_phase ? "high" : "low", setup_edge);

      // Traffic, reset somewhere inside a frame
      for (int p = 0; p < 3; p++) random_split(0, 30, 5);
      env.send();
      stop_at = env.driver.queue.size() * rng.range(20, 80) / 100;
      while (env.driver.queue.size() > stop_at) @(negedge env.vif.clk);
      if (!env.driver.busy()) log.error({what, ": traffic ended before the reset"});
      assert_rst_anywhere();

      // Mailbox write shifted in during the reset, its Update-DR after the release
      cmd[0] = op(1, REG_HUNT_LIMIT, written);
      next_open = new[tap.mailboxes];
      next_open[0] = 1'b1;
      tap.shift_config(next_open, cmd, status, length_ok);

      // A frame whose first beat is sampled at clk edge 3. Both banks are invalid then,
      // so it must be refused.
      early = env.gen.empty_frame(0, bank, 1, 1);
      early_list.delete();
      early_list.push_back(early);
      env.register_frames(early_list);
      env.stream.pending_idle = 0;
      env.stream.add_frame(early, in_high_phase ? 2 : 1);
      env.send();

      // Release, then the APB read, the frame and the Update-DR
      release_rst_anywhere(in_high_phase, edge_one);
      edge_one_step = env.driver.cycle + in_high_phase;
      fork
        watch_pready(edge_one, what);
        begin
          realtime access_at = edge_one + ((setup_edge < 3) ? 2 : 3) * CLK_PERIOD;
          realtime expected_done = access_at + access_edges * CLK_PERIOD;
          repeat (setup_edge - 1 + in_high_phase) @(negedge env.vif.clk);
          timed_read(REG_ID, 1, setup_at, done_at, data, error);
          if (data != ID_VALUE || error)
            log.error($sformatf("%s: first APB read 0x%08h PSLVERR %0b", what, data, error));
          if (setup_at != edge_one + (setup_edge - 1) * CLK_PERIOD)
            log.error($sformatf("%s: setup phase sampled at %0t, not at edge %0d", what, setup_at,
                                setup_edge));
          $display("RESET_RELEASE: %s, PREADY sampled %0.1f cycles after edge 1", what,
                   (done_at - edge_one) / CLK_PERIOD);
          if (done_at < expected_done || done_at > expected_done + 8 * CLK_PERIOD)
            log.error($sformatf(
                      "%s: PREADY sampled %0.1f cycles after edge 1, an access served from edge 3 ends after %0.1f",
                      what, (done_at - edge_one) / CLK_PERIOD,
                      (expected_done - edge_one) / CLK_PERIOD));
        end
        begin
          #(edge_one + CLK_PERIOD + 0.5 - $realtime);
          tap.update();
        end
      join
      if (!env.driver.first_cycle.exists(early.id) ||
          env.driver.first_cycle[early.id] != edge_one_step + 2)
        log.error({what, ": frame not driven for clk edge 3"});
      tap.poll(0, 4, result, polls);
      check_result(0, cmd[0], result, 0, {what, ", TAP write after the release"});
      env.apb.check(REG_HUNT_LIMIT, written, {what, ": HUNT_LIMIT written over the TAP"});
      env.model.hunt_limit = written;

      // Set-up again and more traffic
      env.enable_irqs();
      write_lengths(bank);
      env.program_bank(0, bank);
    end
    for (int p = 0; p < 4; p++) random_split(0, 30, 5);
    finish_traffic();
    check_tap_counters("reset_rst_release");
  endtask

  // Two TCK periods with trst_n released at a random point clear of both rising edges,
  // then TCK on until two rising edges have followed the release. TMS is 0 and then 1 at
  // those edges, which the TAP must ignore, and the host model is put back in
  // Test-Logic-Reset afterwards.
  task automatic release_trst_anywhere();
    realtime at;
    int after = 0;
    bit edge_tms[2] = '{1'b0, 1'b1};
    bit tdo;
    do at = rng.range(10, 990) / 10.0; while ((at > 22.0 && at < 26.0) || (at > 72.0 && at < 76.0));
    fork
      begin
        #(at);
        tap.vif.trst_n = 1'b1;
      end
      for (int period = 0; period < 2; period++) begin
        bit counts = (period * 50.0 + 25.0 > at);
        tap.clock(counts ? edge_tms[after] : 1'b1, 1'b0, tdo);
        if (counts) after++;
      end
    join
    while (after < 2) begin
      tap.clock(edge_tms[after], 1'b0, tdo);
      after++;
    end
    tap.reset_model();
  endtask

  // trst_n alone in mid-traffic, released at a random TCK phase, and a scan from edge 3
  task automatic reset_trst_release();
    bit compare_list[$] = '{0, 1, 0};
    tb_bank bank = make_bank(sample_nodes, sample_chains, compare_list, 0, 60);
    bit [31:0] previous;
    int unsigned global_only[$] = '{0};
    power_up();
    setup(bank, 60, 20);
    env.take_tap();
    env.apb.read(REG_HUNT_LIMIT, previous);

    for (int round = 0; round < 6; round++) begin
      sw_tap_mb_cmd_t cmd[] = new[tap.mailboxes];
      sw_tap_mb_status_t status[];
      bit next_open[];
      bit length_ok;
      bit [31:0] written = 32'h0004_0000 + 32'(round);
      bit [31:0] value;
      string what = $sformatf("trst_n round %0d", round);

      // Pin traffic that outlasts the round
      while (env.driver.queue.size() < 8000) begin
        for (int p = 0; p < 2; p++) random_split(0, 30, 5);
        env.send();
      end

      // Write in flight, trst_n at a random clk phase
      cmd[0] = op(1, REG_HUNT_LIMIT, written);
      tap.issue(cmd, length_ok);
      tap.rti(rng.range(0, 6));
      #(rng.range(0, 124) / 10.0);
      tap.vif.trst_n = 1'b0;
      #(real'(rng.range(20, 200)));
      release_trst_anywhere();

      // First scan from edge 3: IR capture, cleared mailboxes, then an operation
      check_ir(sw_tap_driver::IR_CONFIG, 0, 0, {what, ", IR scan from edge 3"});
      capture_checked(status, {what, ", SIBs after release"});
      open_list(global_only, next_open);
      tap.set_sibs(next_open, length_ok);
      capture_checked(status, what);
      check_cleared(status[0], 0, what);
      env.apb.read(REG_HUNT_LIMIT, value);
      if (value != written && value != previous)
        log.error($sformatf("%s: HUNT_LIMIT 0x%08h, neither 0x%08h nor 0x%08h", what, value,
                            previous, written));
      env.model.hunt_limit = value;
      previous = value;
      tap_check(0, REG_HUNT_LIMIT, value, what);
      if (!env.driver.busy()) log.error({what, ": pin traffic ended inside the round"});
    end
    finish_traffic();
    check_tap_counters("reset_trst_release");
  endtask

endclass
