// ============================================================================
// tb_pin_tests.svh : pins given up by the in-system source
// ============================================================================

typedef enum int {
  PIN_CUT_LOCKED,
  PIN_CUT_HEADER,
  PIN_CUT_SYNC,
  PIN_CUT_PROV,
  PIN_CUT_ADOPT,
  PIN_CUT_STRAY,
  PIN_CUT_AFTER_LAST,
  PIN_CUT_NOISE
} pin_cut_e;

class tb_pin_tests extends tb_test_base;
  bit pin_modes[$] = '{0, 1, 0};
  tb_bank pin_bank;
  int broken_counts[$] = '{90, 25, 5};
  int short_counts[$] = '{50, 65, 5};
  int lead_counts[$] = '{5, 115};

  function new(tb_env env);
    super.new(env);
  endfunction

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------

  task automatic run(string name);
    case (name)
      "pin_model": pin_model();
      "pin_cut_locked": pin_cut(PIN_CUT_LOCKED, -1);
      "pin_cut_prov": pin_cut(PIN_CUT_PROV, 100);
      "pin_cut_sync": pin_cut(PIN_CUT_SYNC, 100);
      "pin_cut_header": pin_cut(PIN_CUT_HEADER, 100);
      "pin_cut_stray": pin_cut(PIN_CUT_STRAY, 100);
      "pin_cut_adopt": pin_cut(PIN_CUT_ADOPT, 100);
      "pin_cut_noise": pin_cut(PIN_CUT_NOISE, 100);
      "pin_cut_after_last": pin_cut(PIN_CUT_AFTER_LAST, 16);
      "pin_cut_abort": pin_cut_abort();
      "pin_cut_max": pin_cut(PIN_CUT_LOCKED, 65535);
      "pin_cut_short": pin_cut_short();
      "pin_limit_beat": pin_limit_beat();
      "pin_timeout_regs": pin_timeout_regs();
      "pin_cut_record_frames": pin_cut_record_frames();
      default: log.error($sformatf("test %s is not a pin give-up test", name));
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Common steps
  // --------------------------------------------------------------------------

  // Node 1 compares with faults in its core, so fails show whether unload is valid
  task automatic pin_setup();
    pin_bank = make_bank(sample_nodes, sample_chains, pin_modes, 0, 120);
    power_up();
    set_lengths(pin_bank, 120, 20);
    inject_faults(1, 7, 8);
    write_lengths(pin_bank);
    env.gen.mask_pct = 85;
    env.program_bank(0, pin_bank);
  endtask

  task automatic write_pin_timeout(int value, bit refused = 0);
    env.apb.write(SRC_PIN_TIMEOUT, value, refused);
    if (!refused) env.model.pin_timeout = value & 32'hFFFF;
  endtask

  // One pattern of bank 0 in frames of the given sizes, not yet queued
  function void split_pattern(int counts[$], ref tb_frame frames[$]);
    tb_pattern item = env.gen.make(0, env.shadow[0]);
    frames.delete();
    env.gen.split(item, counts, frames);
    env.register_frames(frames);
  endfunction

  function void lead_pattern();
    tb_frame frames[$];
    int counts[$];
    counts.push_back(env.shadow[0].pattern_length);
    pattern(0, counts, 0, -1, frames);
  endfunction

  // Beats of a frame from the first up to one before `stop`, back to back
  function void add_partial(tb_frame frame, int stop);
    for (int b = 0; b < stop; b++) begin
      tb_beat_t item;
      item.data = frame.beats[b];
      item.idle = (b == 0) ? env.stream.pending_idle : 0;
      item.frame_id = frame.id;
      item.index = b;
      env.stream.items.push_back(item);
    end
    env.stream.pending_idle = 0;
  endfunction

  function void add_late_beat(beat_t data, int idle, int frame_id, int index);
    tb_beat_t item;
    item.data = data;
    item.idle = idle;
    item.frame_id = frame_id;
    item.index = index;
    env.stream.items.push_back(item);
  endfunction

  // START at the first beat of frame `start_id`, arm the wait once the run's first frame is in
  // the source, then watch ACTIVE rise within the bound after the give-up
  task automatic cut_run(int start_id, tb_frame run_frames[$], int unsigned base, string what);
    bit [31:0] status;
    tb_src_outcome expected;
    int read_before;
    longint begun;
    source.place(run_frames, base, rng);
    source.configure(source.slots[0].start, run_frames.size());
    env.send();
    begun = env.cycle;
    while (!env.driver.first_cycle.exists(start_id) && env.cycle - begun < 100000)
      @(negedge env.vif.clk);
    source.deliver(run_frames);
    read_before = source.beats;
    source.start();
    begun = env.cycle;
    while (source.beats - read_before < source.slots[0].words && env.cycle - begun < 2000)
      @(negedge env.vif.clk);
    env.wait_cycles(16);
    if (!env.driver.busy() || env.vif.pkt_in_valid !== 1'b1 || !env.model.in_frame())
      log.error({what, ": the pins left the frame before the run's first frame was checked"});
    env.model.pin_waiting = 1;
    env.model.pin_count = 0;
    watch_start(what);
    source.wait_end(status);
    env.model.pins_off = 0;
    expected = clean_outcome();
    expected.pin_cut = 1;
    finish_run(expected, what);
  endtask

  // STATUS is sampled between the start and the end of each read
  task automatic watch_start(string what);
    bit [31:0] status;
    longint begun;
    longint ended;
    longint last_low = -1;
    longint seen = -1;
    longint bound;
    longint deadline = env.cycle + env.model.pin_limit() + 5000;
    while (seen < 0 && env.cycle < deadline) begin
      // Far from the give-up, look now and then
      if (env.model.pin_waiting && env.model.pin_limit() - env.model.pin_count > 200) begin
        env.apb.read(SRC_STATUS, status);
        if (!status[SRC_BUSY] || status[SRC_ACTIVE] || status[SRC_PIN_CUT])
          log.error($sformatf("%s: STATUS 0x%08h with %0d cycles of the wait counted", what,
                              status, env.model.pin_count));
        env.wait_cycles(100);
        continue;
      end
      begun = env.cycle;
      env.apb.read(SRC_STATUS, status);
      ended = env.cycle;
      if (status[SRC_ACTIVE]) begin
        seen = ended;
        if (env.model.cut_cycle < 0 || ended <= env.model.cut_cycle)
          log.error($sformatf("%s: ACTIVE by cycle %0d, before the pins were given up", what, ended));
        if (!status[SRC_PIN_CUT]) log.error({what, ": ACTIVE without PIN_CUT"});
      end else begin
        last_low = begun;
        if (status[SRC_PIN_CUT] && env.model.cut_cycle < 0)
          log.error($sformatf("%s: PIN_CUT by cycle %0d, before the give-up", what, ended));
      end
    end
    if (env.model.cut_cycle < 0) begin
      log.error({what, ": the model never gave the pins up"});
      return;
    end
    bound = env.model.cut_cycle + env.model.cut_fill + 12;
    if (seen < 0) log.error($sformatf("%s: ACTIVE never rose", what));
    else if (last_low > bound)
      log.error($sformatf("%s: ACTIVE still low at cycle %0d, bound %0d", what, last_low, bound));
    $display("PIN: %s: given up at cycle %0d, %0d fill beats, ACTIVE seen low at %0d, high by %0d, bound %0d",
             what, env.model.cut_cycle, env.model.cut_fill, last_low, seen, bound);
  endtask

  function void expect_held(pin_held_e held, string what);
    if (env.model.cut_held != held)
      log.error($sformatf("%s: the framer held %s at the give-up, the stimulus aims at %s", what,
                          env.model.cut_held.name(), held.name()));
  endfunction

  // Records seen with CUT set
  function int cut_records(output bit [31:0] status);
    int hits = 0;
    status = 0;
    foreach (env.board.record_history[i])
    if (env.board.record_history[i][28]) begin
      status = env.board.record_history[i];
      hits++;
    end
    return hits;
  endfunction

  function void expect_cut_record(bit crc_error, bit [7:0] seq, string what);
    bit [31:0] status;
    int hits = cut_records(status);
    if (hits != 1) log.error($sformatf("%s: %0d records with CUT, expected 1", what, hits));
    else if (status[17] != crc_error || status[15:8] != seq || status[20])
      log.error($sformatf("%s: CUT record %s, expected CRCE %0b RSEQ %0d", what,
                          env.board.decode_record(status), crc_error, seq));
  endfunction

  function void expect_suppressed(tb_frame last, string what);
    bit [31:0] status;
    int hits = 0;
    foreach (env.board.record_history[i])
    if (env.board.record_history[i][15:8] == last.seq && !env.board.record_history[i][28]) begin
      status = env.board.record_history[i];
      hits++;
    end
    if (hits != 1 || status[26:25] != SW_CAP_SUPPRESSED)
      log.error($sformatf("%s: the broken pattern's LAST frame has %s, expected CAP 2", what,
                          env.board.decode_record(status)));
  endfunction

  // --------------------------------------------------------------------------
  // 1 Give-up inside a frame, a sync word, a header or after a stray byte
  // --------------------------------------------------------------------------

  task automatic pin_cut(pin_cut_e place, int timeout);
    tb_frame run_frames[$];
    tb_frame broken[$];
    int counts[$];
    int stop;
    int patterns;
    int start_id;
    bit [7:0] cut_seq;
    bit crc_error;
    pin_held_e held;
    string what = $sformatf("pin_cut %s", place.name());
    // The longest capture window, with node 0 late to lower capture_ack
    if (place == PIN_CUT_AFTER_LAST)
      for (int n = 0; n < NODES; n++) begin
        env.cores.mode[n] = (n == 0) ? ACK_LATE_FALL : ACK_FIXED;
        env.cores.fixed_latency[n] = ACK_MAX;
      end
    pin_setup();
    if (timeout >= 0) write_pin_timeout(timeout);
    else env.apb.check(SRC_PIN_TIMEOUT, PIN_TIMEOUT_RESET, {what, ": PIN_TIMEOUT"});

    // A captured pattern ahead of the broken one, except where the broken one is first
    if (place != PIN_CUT_PROV) begin
      lead_pattern();
      patterns = 1;
    end
    if (place == PIN_CUT_PROV) counts = '{90, 5, 25};
    else counts = '{90, 25, 5};
    split_pattern(counts, broken);
    start_id = broken[0].id;

    case (place)
      // One false frame inside the provisional frame, tracked by the second tracker at the cut.
      // The provisional frame is not FIRST, so no pattern depends on its ignored flags.
      PIN_CUT_PROV: begin
        broken[0].first = 0;
        plant(broken[0], 4, make_header(0, 0, 0, broken[0].seq + 7, 90));
        stop = 2 * FIELD_BEATS + 2 * broken[0].payload_beats() / 3;
        add_partial(broken[0], stop);
        for (int i = 1; i < 3; i++) run_frames.push_back(broken[i]);
        cut_seq = broken[0].seq;
        crc_error = 1;
      end
      // A hit sync word and a false frame that ends inside the next frame, which is adopted
      PIN_CUT_ADOPT: begin
        int count = -1;
        int position;
        int false_end = broken[0].beats.size() + 2 * FIELD_BEATS + 10;
        for (position = 12; position < 40; position++) begin
          int length = false_end + 1 - 2 * FIELD_BEATS - position;
          for (int c = 1; c <= 4095 && count < 0; c++)
            if (3 * FIELD_BEATS + (c * pin_bank.packet_width + W - 1) / W == length) count = c;
          if (count >= 0) break;
        end
        if (count < 0) log.error({what, ": no COUNT ends the false frame in place"});
        else plant(broken[0], position, make_header(0, 0, 0, broken[0].seq, count));
        env.stream.add_frame(broken[0]);
        env.stream.burst(sync_bit(broken[0].id) + 4, 9, rng);
        stop = 2 * FIELD_BEATS + 30;
        add_partial(broken[1], stop);
        run_frames.push_back(broken[2]);
        cut_seq = broken[1].seq;
        crc_error = 0;
      end
      // Beats that form no frame do not hold off the give-up
      PIN_CUT_NOISE: begin
        env.stream.add_frame(broken[0]);
        for (int b = 0; b < env.model.pin_limit() + 300; b++)
          add_late_beat(beat_t'({rng.next(), rng.next()}), 0, -1, b);
        for (int i = 1; i < 3; i++) run_frames.push_back(broken[i]);
        patterns++;
      end
      PIN_CUT_STRAY, PIN_CUT_AFTER_LAST: begin
        // Pins end with the first byte of a sync word after a whole pattern
        env.stream.pending_idle = 0;
        env.stream.add_frame(broken[0]);
        env.stream.add_frame(broken[1]);
        env.stream.add_frame(broken[2]);
        add_late_beat(beat_t'(SYNC_WORD), 0, -1, 0);
        patterns++;
        cut_seq = 0;
        crc_error = 0;
      end
      default: begin
        env.stream.add_frame(broken[0]);
        case (place)
          PIN_CUT_LOCKED: stop = 2 * FIELD_BEATS + broken[1].payload_beats() / 2;
          PIN_CUT_HEADER: stop = 2 * FIELD_BEATS;
          default: stop = (FIELD_BEATS + 1) / 2;
        endcase
        add_partial(broken[1], stop);
        if (place == PIN_CUT_SYNC) begin
          run_frames.push_back(broken[1]);
          cut_seq = 0;
          crc_error = 0;
        end else begin
          cut_seq = broken[1].seq;
          crc_error = 1;
        end
        run_frames.push_back(broken[2]);
      end
    endcase

    // A short first frame, so the run waits before the pins end after a whole pattern
    if (place inside {PIN_CUT_STRAY, PIN_CUT_AFTER_LAST}) begin
      add_pattern(0, lead_counts, run_frames);
      for (int p = 0; p < 2; p++) add_single(0, run_frames);
    end else
      for (int p = 0; p < 3; p++) add_single(0, run_frames);
    patterns += 3;
    cut_run(start_id, run_frames, 'h9000, what);
    case (place)
      PIN_CUT_LOCKED, PIN_CUT_HEADER: held = HELD_FRAME;
      PIN_CUT_PROV: held = HELD_PROV_TRACKED;
      PIN_CUT_ADOPT: held = HELD_ADOPTING;
      default: held = HELD_SYNC;
    endcase
    // Noise that happens to end in part of a sync word breaks the pattern as a sync cut does
    if (place == PIN_CUT_NOISE) begin
      if (env.model.cut_held == HELD_NOTHING) held = HELD_NOTHING;
      else patterns--;
    end
    expect_held(held, what);
    finish_traffic();
    if (held == HELD_NOTHING) begin
      bit [31:0] status;
      if (cut_records(status) != 0) log.error({what, ": a CUT record with no pin state held"});
    end else expect_cut_record(crc_error, cut_seq, what);
    if (!(place inside {PIN_CUT_STRAY, PIN_CUT_AFTER_LAST, PIN_CUT_NOISE}))
      expect_suppressed(broken[2], what);

    // The give-up comes inside the LAST frame's capture window, and its record follows
    if (place == PIN_CUT_AFTER_LAST) begin
      int position = -1;
      foreach (env.board.record_history[i])
        if (env.board.record_history[i][28]) position = i;
      if (position < 1 || env.board.record_history[position-1][15:8] != broken[2].seq)
        log.error({what, ": the CUT record does not follow the LAST frame's record"});
      if (env.model.cut_cycle - env.driver.last_cycle[broken[2].id] != env.model.pin_limit())
        log.error($sformatf("%s: given up %0d cycles after the LAST frame", what,
                            env.model.cut_cycle - env.driver.last_cycle[broken[2].id]));
    end
    expect_captures(patterns, what);
    if (env.model.counter[CNT_ADOPTED] != 0)
      log.error($sformatf("%s: %0d frames adopted", what, env.model.counter[CNT_ADOPTED]));
  endtask

  // --------------------------------------------------------------------------
  // 2 CTRL.ABORT during the fill
  // --------------------------------------------------------------------------

  // Pin beats that arrive during the fill are not seen, those after it are
  task automatic pin_cut_abort();
    tb_frame run_frames[$];
    tb_frame broken[$];
    bit [31:0] status;
    int stop;
    int noise;
    int read_before;
    longint begun;
    string what = "pin_cut_abort";
    pin_setup();
    write_pin_timeout(100);
    lead_pattern();
    split_pattern(broken_counts, broken);
    env.stream.add_frame(broken[0]);
    stop = 2 * FIELD_BEATS + 3;
    add_partial(broken[1], stop);
    noise = broken[1].beats.size() - stop - 20;
    for (int b = 0; b < noise; b++)
      add_late_beat(beat_t'({rng.next(), rng.next()}), (b == 0) ? 100 + 5 : 0, -1, b);
    add_pattern(0, lead_counts, run_frames);
    for (int p = 0; p < 2; p++) add_single(0, run_frames);
    source.place(run_frames, 'hD000, rng);
    source.configure(source.slots[0].start, run_frames.size());
    env.send();

    begun = env.cycle;
    while (!env.driver.first_cycle.exists(broken[0].id) && env.cycle - begun < 100000)
      @(negedge env.vif.clk);
    read_before = source.beats;
    source.start();
    begun = env.cycle;
    while (source.beats - read_before < source.slots[0].words && env.cycle - begun < 2000)
      @(negedge env.vif.clk);
    env.wait_cycles(16);
    if (!env.driver.busy() || !env.model.in_frame())
      log.error({what, ": the pins left the frame before the wait was armed"});
    env.model.pin_waiting = 1;
    env.model.pin_count = 0;
    begun = env.cycle;
    while (env.model.cut_cycle < 0 && env.cycle - begun < 5000) @(negedge env.vif.clk);
    env.apb.write(SRC_CTRL, 2);
    if (env.cycle >= env.model.cut_cycle + env.model.cut_fill)
      log.error($sformatf("%s: ABORT at cycle %0d, after the fill", what, env.cycle));
    source.wait_end(status);
    env.apb.check(SRC_STATUS, 32'h30, {what, ": STATUS"}, 32'h73F);
    env.apb.check(SRC_FRAMES_SENT, 0, {what, ": FRAMES_SENT"}, 32'hFFFF);
    foreach (source.slots[s]) begin
      source.slots[s].first_reads = -1;
      source.slots[s].rest_min = 0;
      source.slots[s].rest_max = 1;
    end
    source.check_reads(what);
    source.check_memory(what);

    // Pins again once the fill is over, in SEQ after the cut frame
    while (env.driver.busy() || env.cycle < env.model.cut_cycle + env.model.cut_fill + 20)
      @(negedge env.vif.clk);
    env.model.pins_off = 0;
    expect_held(HELD_FRAME, what);
    env.gen.next_seq = broken[2].seq + 1;
    env.stream.add_frame(broken[2]);
    env.stream.add_idle(WINDOW_BUDGET);
    for (int p = 0; p < 3; p++) single(0);
    finish_traffic();
    expect_cut_record(1, broken[1].seq, what);
    expect_suppressed(broken[2], what);
    expect_captures(4, what);
  endtask

  // --------------------------------------------------------------------------
  // 3 PIN_TIMEOUT below 8
  // --------------------------------------------------------------------------

  // A beat after 6 silent cycles is still seen, because the limit is 8 and not 3. The run starts
  // inside the broken frame, because a limit of 8 runs out between frames on the 8-bit bus,
  // where a sync word and a header take 8 beats that do not restart the count.
  task automatic pin_cut_short();
    tb_frame run_frames[$];
    tb_frame broken[$];
    int stop;
    string what = "pin_cut_short";
    pin_setup();
    write_pin_timeout(3);
    env.apb.check(SRC_PIN_TIMEOUT, 3, {what, ": PIN_TIMEOUT"});
    lead_pattern();
    split_pattern(short_counts, broken);
    env.stream.add_frame(broken[0]);
    stop = 2 * FIELD_BEATS + broken[1].payload_beats() * 3 / 4;
    while (broken[1].beats[stop] == 0 && stop < broken[1].beats.size() - FIELD_BEATS - 1) stop++;
    add_partial(broken[1], stop);
    add_late_beat(broken[1].beats[stop], 6, broken[1].id, stop);
    run_frames.push_back(broken[2]);
    for (int p = 0; p < 3; p++) add_single(0, run_frames);
    cut_run(broken[1].id, run_frames, 'hA000, what);
    expect_held(HELD_FRAME, what);
    if (env.model.cut_fill != broken[1].beats.size() - stop - 1)
      log.error($sformatf("%s: the model filled %0d beats", what, env.model.cut_fill));
    finish_traffic();
    expect_cut_record(1, broken[1].seq, what);
    expect_suppressed(broken[2], what);
    expect_captures(4, what);
  endtask

  // --------------------------------------------------------------------------
  // 4 A pin beat in the limit cycle, then one a cycle after it
  // --------------------------------------------------------------------------

  task automatic pin_limit_beat();
    int timeout = 60;
    int patterns = 0;
    pin_setup();
    write_pin_timeout(timeout);
    for (int round = 0; round < 2; round++) begin
      tb_frame run_frames[$];
      tb_frame broken[$];
      int stop;
      int fill;
      string what = $sformatf("pin_limit_beat, beat %0d cycles after the last", timeout + round);
      lead_pattern();
      split_pattern(broken_counts, broken);
      env.stream.add_frame(broken[0]);
      stop = 2 * FIELD_BEATS + broken[1].payload_beats() / 2;
      while (broken[1].beats[stop] == 0 && stop < broken[1].beats.size() - FIELD_BEATS - 1) stop++;
      add_partial(broken[1], stop);
      add_late_beat(broken[1].beats[stop], timeout - 1 + round, broken[1].id, stop);
      run_frames.push_back(broken[2]);
      for (int p = 0; p < 2; p++) add_single(0, run_frames);
      patterns += 3;
      env.board.record_history.delete();
      cut_run(broken[0].id, run_frames, 'hB000 + 'h800 * round, what);
      expect_held(HELD_FRAME, what);

      // In the limit cycle the beat is taken and the wait starts again, a cycle later it is not
      fill = broken[1].beats.size() - stop - (round == 0 ? 1 : 0);
      if (env.model.cut_fill != fill)
        log.error($sformatf("%s: the model filled %0d beats, expected %0d", what,
                            env.model.cut_fill, fill));
      if (round == 0 && env.model.cut_cycle != env.driver.last_cycle[broken[1].id] + timeout)
        log.error($sformatf("%s: the model gave up at cycle %0d, the beat came at %0d", what,
                            env.model.cut_cycle, env.driver.last_cycle[broken[1].id]));
      env.flush();
      expect_cut_record(1, broken[1].seq, what);
      expect_suppressed(broken[2], what);
      env.model.cut_cycle = -1;
    end
    finish_traffic();
    expect_captures(patterns, "pin_limit_beat");
  endtask

  // --------------------------------------------------------------------------
  // 5 PIN_TIMEOUT access and PIN_CUT
  // --------------------------------------------------------------------------

  task automatic pin_timeout_regs();
    tb_frame run_frames[$];
    tb_frame broken[$];
    bit [31:0] status;
    string what = "pin_timeout_regs";
    pin_setup();
    env.apb.check(SRC_PIN_TIMEOUT, PIN_TIMEOUT_RESET, {what, ": PIN_TIMEOUT after reset"});
    write_pin_timeout(32'hFFFF_1234);
    env.apb.check(SRC_PIN_TIMEOUT, 32'h1234, {what, ": PIN_TIMEOUT bits 15:0"});
    write_pin_timeout(40);

    // A give-up, then writes while BUSY in the second run
    lead_pattern();
    split_pattern(broken_counts, broken);
    env.stream.add_frame(broken[0]);
    add_partial(broken[1], 2 * FIELD_BEATS + 3);
    run_frames.push_back(broken[2]);
    add_single(0, run_frames);
    cut_run(broken[0].id, run_frames, 'hC000, {what, " give-up"});
    expect_held(HELD_FRAME, what);
    env.apb.check(SRC_STATUS, 32'h24, {what, ": STATUS after the give-up"}, 32'h3F);

    // START clears PIN_CUT, and PIN_TIMEOUT is refused while BUSY
    run_frames.delete();
    for (int p = 0; p < 8; p++) add_single(0, run_frames);
    source.place(run_frames, 'hC800, rng);
    source.deliver(run_frames);
    source.configure(source.slots[0].start, run_frames.size());
    source.start();
    env.apb.check(SRC_STATUS, 32'h1, {what, ": STATUS after START"}, 32'h3D);
    write_pin_timeout(500, 1);
    env.apb.check(SRC_PIN_TIMEOUT, 40, {what, ": PIN_TIMEOUT after a refused write"});
    source.wait_end(status);
    finish_run(clean_outcome(), {what, " second run"});
    write_pin_timeout(500);
    env.apb.check(SRC_PIN_TIMEOUT, 500, {what, ": PIN_TIMEOUT after the run"});
    finish_traffic();
    expect_cut_record(1, broken[1].seq, what);
    expect_suppressed(broken[2], what);
    expect_captures(10, what);
  endtask

  // --------------------------------------------------------------------------
  // 6 Record frames after give-ups at a partial sync word or header
  // --------------------------------------------------------------------------

  // Each round sends a whole pattern on the pins and then the first beats of the next frame,
  // 1 to 7 on the 8-bit bus and the sync word alone on the 32-bit bus. A run of that frame's
  // pattern gives the pins up, so every round makes one CUT record with CRCE clear. Each of
  // them is owed a record frame, so after a round at most the run frame's record waits.
  task automatic pin_cut_record_frames();
    int nodes[$] = '{0};
    int chains[$] = '{1};
    bit compare_list[$] = '{0};
    int rounds = (W == 8) ? 22 : 20;
    int widest = 2 * FIELD_BEATS - 1;
    int cut_seen = 0;
    int flush_id;
    tb_bank bank = make_bank(nodes, chains, compare_list, W, 4, 64);
    string what = "pin_cut_record_frames";
    power_up();
    setup(bank);
    write_pin_timeout(64);

    for (int round = 0; round < rounds; round++) begin
      tb_frame run_frames[$];
      tb_frame broken[$];
      tb_src_outcome expected;
      bit [31:0] status;
      int counts[$] = '{bank.pattern_length};
      int held = 1 + round % widest;
      string step = $sformatf("%s, round %0d with %0d beats held", what, round, held);

      // Whole pattern, then the first beats of the run's frame
      lead_pattern();
      split_pattern(counts, broken);
      add_partial(broken[0], held);
      run_frames.push_back(broken[0]);
      env.send();
      env.wait_sent();
      env.wait_cycles(4);

      // The run gives the pins up, then its frame passes
      source.place(run_frames, 'h9000, rng);
      source.configure(source.slots[0].start, run_frames.size());
      env.model.pin_waiting = 1;
      env.model.pin_count = 0;
      source.deliver(run_frames);
      source.start();
      source.wait_end(status);
      env.model.pins_off = 0;
      expected = clean_outcome();
      expected.pin_cut = 1;
      source.check_outcome(expected, step);
      source.check_reads(step);
      source.check_memory(step);
      env.drain(200);
      expect_held(HELD_SYNC, step);
      env.model.cut_cycle = -1;

      // Record queue after the round
      env.apb.read(REG_STATUS, status);
      if (status[4]) log.error({step, ": STATUS.REC_OVF set"});
      $display("RECORDS: %s: %0d waiting, %0d record frames", step, env.model.records.size(),
               env.board.record_frames);
      if (env.model.records.size() > 1)
        log.error($sformatf("%s: %0d records wait after the round, expected at most 1", step,
                            env.model.records.size()));
    end

    // One empty frame carries the last record out
    begin
      tb_frame flush[$];
      flush.push_back(env.gen.empty_frame(0, env.shadow[0]));
      flush_id = flush[0].id;
      env.flush_sources[flush_id] = 1;
      env.register_frames(flush);
      env.stream.add_frame(flush[0], 40);
      env.send();
      env.drain(200);
    end
    if (env.model.records.size() != 1 || env.model.records[0].source != flush_id)
      log.error($sformatf("%s: %0d records wait after one empty frame, expected its own alone",
                          what, env.model.records.size()));

    // Every CUT record once, in order, and none dropped
    foreach (env.board.record_history[i]) if (env.board.record_history[i][28]) begin
      if (env.board.record_history[i][17])
        log.error($sformatf("%s: CUT record with CRCE (%s)", what,
                            env.board.decode_record(env.board.record_history[i])));
      cut_seen++;
    end
    if (cut_seen != rounds)
      log.error($sformatf("%s: %0d CUT records seen for %0d give-ups", what, cut_seen, rounds));
    // Each give-up finds the lead frame's record waiting and no egress frame in progress
    if (env.board.record_frames != rounds)
      log.error($sformatf("%s: %0d record frames for %0d give-ups", what,
                          env.board.record_frames, rounds));
    env.board.final_check(2, env.flush_sources);
    env.check_registers();
    expect_captures(2 * rounds, what);
    if (env.model.counter[CNT_ADOPTED] != 0)
      log.error($sformatf("%s: %0d frames adopted", what, env.model.counter[CNT_ADOPTED]));
  endtask

  // --------------------------------------------------------------------------
  // 7 Give-up in the reference model alone
  // --------------------------------------------------------------------------

  function tb_model fresh_model(tb_bank bank, tb_gen gen);
    tb_model model = new(log);
    model.reset();
    model.set_bank(0, bank);
    for (int n = 0; n < NODES; n++)
      for (int c = 0; c < CHAINS; c++) begin
        model.chain_length[n][c] = gen.chain_length[n][c];
        model.chain[n][c] = gen.golden[n][c];
        model.fault[n][c].delete();
        for (int i = 0; i < gen.golden[n][c].size(); i++) model.fault[n][c].push_back(0);
      end
    return model;
  endfunction

  function void feed_beats(tb_model model, tb_frame frame, int stop);
    for (int b = 0; b < stop; b++) model.push_beat(frame.beats[b], frame.id, b, b);
  endfunction

  // Delivered frames and lone CUT records in order, as the scoreboard takes them
  function void settle(tb_model model);
    foreach (model.events[i]) begin
      beat_t none[$];
      if (model.events[i].cut_only) model.process_cut(model.events[i]);
      else if (model.events[i].adopt) model.process_adopted(model.events[i]);
      else void'(model.process_delivered(model.events[i], none, 0));
    end
  endfunction

  function void expect_model(tb_model model, int fill, int records, bit crc_error, bit [7:0] seq,
                             bit locked, string what);
    tb_record last;
    if (model.cut_fill != fill)
      log.error($sformatf("pin_model %s: %0d fill beats, expected %0d", what, model.cut_fill, fill));
    if (model.records.size() != records) begin
      log.error($sformatf("pin_model %s: %0d records, expected %0d", what, model.records.size(),
                          records));
      return;
    end
    last = model.records[$];
    if (!last.cut || last.crc_error != crc_error || last.seq != seq || last.adopt)
      log.error($sformatf("pin_model %s: last record %s, expected CUT, CRCE %0b, RSEQ %0d", what,
                          last.describe(), crc_error, seq));
    foreach (model.records[i])
    if (i < records - 1 && model.records[i].cut)
      log.error($sformatf("pin_model %s: record %0d has CUT", what, i));
    if (model.locked() != locked)
      log.error($sformatf("pin_model %s: LOCKED %0b after the fill", what, model.locked()));
    foreach (model.unload[n])
    if (model.unload[n]) log.error($sformatf("pin_model %s: node %0d unload valid", what, n));
  endfunction

  task automatic pin_model();
    tb_rng gen_rng = new(64'(env.seed) + 29);
    tb_gen gen = new(gen_rng);
    tb_bank bank;
    tb_frame frames[$];
    tb_model model;
    int stop;
    bit compare_list[$] = '{0, 0, 0};

    bank = make_bank(sample_nodes, sample_chains, compare_list, 0, 30);
    bank.valid = 1;
    for (int n = 0; n < NODES; n++)
      for (int c = 0; c < CHAINS; c++)
        gen.set_chain_length(n, c, (n < 3 && c < sample_chains[n]) ? 30 - c % 4 : 0);
    for (int p = 0; p < 3; p++) begin
      tb_pattern item = gen.make(0, bank);
      int counts[$] = '{10, 20};
      gen.split(item, counts, frames);
    end

    // Wait count, limit 8 below a PIN_TIMEOUT of 8, and a beat in the limit cycle
    model = fresh_model(bank, gen);
    model.pin_timeout = 3;
    model.pin_waiting = 1;
    for (int i = 0; i < 7; i++) void'(model.pin_step(0, i));
    if (model.pin_step(1, 7)) log.error("pin_model: give-up in a cycle with a pin beat");
    for (int i = 0; i < 7; i++)
      if (model.pin_step(0, 8 + i)) log.error("pin_model: give-up before 8 silent cycles");
    if (!model.pin_step(0, 15) || model.cut_cycle != 15)
      log.error("pin_model: no give-up in the eighth silent cycle");
    if (model.cut_fill != 0 || model.events.size() != 0)
      log.error("pin_model: a give-up with no pin state reported something");
    if (model.pin_step(0, 16)) log.error("pin_model: a second give-up in one run");
    model = fresh_model(bank, gen);
    model.pin_timeout = 65535;
    model.pin_waiting = 1;
    for (int i = 0; i < 65534; i++) void'(model.pin_step(0, i));
    if (model.pins_off || !model.pin_step(0, 65534)) log.error("pin_model: limit 65,535 missed");

    // Inside a locked frame
    model = fresh_model(bank, gen);
    feed_beats(model, frames[0], frames[0].beats.size());
    stop = 2 * FIELD_BEATS + 3;
    feed_beats(model, frames[1], stop);
    model.cut_fill = model.cut_pins(1000);
    settle(model);
    expect_model(model, frames[1].beats.size() - stop, 2, 1, frames[1].seq, 1, "locked frame");
    if (model.counter[CNT_SUPPRESSED] != 1) log.error("pin_model locked frame: LAST not suppressed");
    if (model.events[1].crc_ok || !model.events[1].cut)
      log.error("pin_model locked frame: the cut frame passed");

    // After the header, then after the sync word alone (inside it on the 8-bit bus)
    for (int round = 0; round < 2; round++) begin
      string what = round ? "sync word" : "header";
      model = fresh_model(bank, gen);
      feed_beats(model, frames[0], frames[0].beats.size());
      stop = round ? (FIELD_BEATS + 1) / 2 : 2 * FIELD_BEATS;
      feed_beats(model, frames[1], stop);
      model.cut_fill = model.cut_pins(1000);
      settle(model);
      if (round) begin
        expect_model(model, 1, 2, 0, 0, FIELD_BEATS > 1, what);
        if (model.counter[CNT_LOCK_LOSS] != (FIELD_BEATS == 1))
          log.error($sformatf("pin_model %s: LOCK_LOSS %0d", what, model.counter[CNT_LOCK_LOSS]));
        if (model.counter[CNT_HDR_REJECT] != (FIELD_BEATS == 1))
          log.error($sformatf("pin_model %s: HDR_REJECT %0d", what, model.counter[CNT_HDR_REJECT]));
        if (!model.pattern_open || model.pattern_clean)
          log.error("pin_model sync word: the open pattern is not unclean");
      end else expect_model(model, frames[1].beats.size() - stop, 2, 1, frames[1].seq, 1, what);
    end

    // A provisional frame whose second tracker is inside a false frame
    frames[0].payload.delete();
    for (int i = 0; i < 10 * bank.packet_width; i++) frames[0].payload.push_back(gen_rng.flip());
    frames[0].build();
    plant(frames[0], 2, make_header(0, 0, 0, 8'h55, 20));
    model = fresh_model(bank, gen);
    stop = frames[0].beats.size() - 2;
    feed_beats(model, frames[0], stop);
    if (!model.second_active || model.second_mode != FR_FRAME)
      log.error("pin_model provisional: the second tracker is not inside a frame");
    model.cut_fill = model.cut_pins(1000);
    settle(model);
    expect_model(model, 2, 1, 1, frames[0].seq, 0, "provisional");
    if (model.records.size() == 1 && model.records[0].miss != 0)
      log.error("pin_model provisional: MISS is not zero");
    if (model.has_ref) log.error("pin_model provisional: the cut frame became the reference");
    foreach (model.events[i])
    if (model.events[i].adopt) log.error("pin_model provisional: a frame was adopted");

    // Stray sync byte after a whole pattern, then nothing held
    model = fresh_model(bank, gen);
    feed_beats(model, frames[2], frames[2].beats.size());
    feed_beats(model, frames[3], frames[3].beats.size());
    model.push_beat(beat_t'(SYNC_WORD), -1, 0, 9999);
    model.cut_fill = model.cut_pins(10000);
    settle(model);
    expect_model(model, 1, 3, 0, 0, FIELD_BEATS > 1, "stray byte");
    if (model.counter[CNT_CAPTURES] != 1) log.error("pin_model stray byte: the pattern was lost");
    model = fresh_model(bank, gen);
    feed_beats(model, frames[2], frames[2].beats.size());
    if (model.cut_pins(1000) != 0 || model.events.size() != 1 || model.cut_held != HELD_NOTHING)
      log.error("pin_model: a give-up between frames reported something");

    // A frame being adopted behind a false frame planted in a frame whose sync word is hit
    begin
      int count = -1;
      int position;
      for (position = 2; position < 10; position++) begin
        int length = frames[4].beats.size() + 4 - position;
        for (int c = 1; c <= 4095 && count < 0; c++)
          if (3 * FIELD_BEATS + (c * bank.packet_width + W - 1) / W == length) count = c;
        if (count >= 0) break;
      end
      if (count < 0) log.error("pin_model adopted: no COUNT ends the false frame in place");
      else plant(frames[4], position, make_header(0, 0, 0, frames[4].seq, count));
    end
    frames[4].beats[0][1] ^= 1'b1;
    model = fresh_model(bank, gen);
    feed_beats(model, frames[3], frames[3].beats.size());
    feed_beats(model, frames[4], frames[4].beats.size());
    stop = 2 * FIELD_BEATS + 8;
    feed_beats(model, frames[5], stop);
    model.cut_fill = model.cut_pins(1000);
    settle(model);
    if (model.cut_held != HELD_ADOPTING)
      log.error($sformatf("pin_model adopted: held %s", model.cut_held.name()));
    expect_model(model, frames[5].beats.size() - stop, 2, 0, frames[5].seq, 0, "adopted");
    if (model.counter[CNT_ADOPTED] != 0 || model.counter[CNT_FRAMES_OK] != 1)
      log.error("pin_model adopted: the cut frame was counted");
    $display("MODEL: pin give-up checks done");
  endtask
endclass
