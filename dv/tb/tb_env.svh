// ============================================================================
// tb_env.svh : scoreboard and testbench environment
// ============================================================================

// ----------------------------------------------------------------------------
// Register map
// ----------------------------------------------------------------------------

localparam bit [19:0] REG_ID = 20'h00000;
localparam bit [19:0] REG_BUILD = 20'h00004;
localparam bit [19:0] REG_CTRL = 20'h00008;
localparam bit [19:0] REG_STATUS = 20'h0000C;
localparam bit [19:0] REG_IRQ_STATUS = 20'h00010;
localparam bit [19:0] REG_IRQ_ENABLE = 20'h00014;
localparam bit [19:0] REG_SEQ_WINDOW = 20'h00020;
localparam bit [19:0] REG_HUNT_LIMIT = 20'h00024;
localparam bit [19:0] REG_LAST_RECORD = 20'h00028;
localparam bit [19:0] REG_COUNTERS = 20'h00040;

// Record bits of a status header, as LAST_RECORD holds them
localparam bit [31:0] RECORD_BITS = 32'h17FF_FF00;
localparam bit [19:0] REG_BANK_CTRL = 20'h01800;
localparam bit [19:0] REG_BANK_STATUS = 20'h01804;

function automatic bit [19:0] bank_reg(int bank, int offset);
  return 20'h01000 + 20'(bank * 'h400 + offset);
endfunction

function automatic bit [19:0] node_reg(int node, int offset);
  return 20'h10000 + 20'(node * 'h1000 + offset);
endfunction

// ----------------------------------------------------------------------------
// Scoreboard
// ----------------------------------------------------------------------------

class tb_scoreboard;
  tb_log log;
  tb_model model;
  tb_cores cores;
  tb_egress_monitor monitor;
  bit overrun_allowed;
  int event_pos;
  longint shift_cycle[int];
  longint capture_cycle[int];
  // Shifts taken from each core, with the cycles of the latest ones
  int shifts_taken[NODES];
  longint recent_shift[NODES][$];
  // Cycles from the last shift before each capture_req to the request
  int capture_lag[NODES][$];
  bit [31:0] observed_records[$];
  bit [31:0] last_record_header;
  bit record_seen;
  // Every status header seen, by the source of its egress frame, and every record seen
  bit [31:0] egress_status[int];
  bit [31:0] record_history[$];
  tb_record matched[$];
  // Frames whose record a test allows the egress to drop at a full record queue
  bit may_drop[int];
  tb_record dropped[$];
  int frames_checked;
  int egress_errors;
  // Record frames taken from pkt_out since reset
  int record_frames;
  bit debug;

  function new(tb_log log, tb_model model, tb_cores cores, tb_egress_monitor monitor);
    this.log = log;
    this.model = model;
    this.cores = cores;
    this.monitor = monitor;
  endfunction

  function bit [31:0] take_field(beat_t beats[$], int start);
    bit [31:0] value = 0;
    for (int j = 0; j < FIELD_BEATS; j++) value |= 32'(beats[start+j]) << (j * W);
    return value;
  endfunction

  function void check_egress(tb_fevent frame, tb_egress_expect expect_item, beat_t observed[$]);
    bit [31:0] status;
    bit [31:0] crc;
    string name = $sformatf("egress frame SEQ %0d", frame.seq);
    frames_checked++;
    if (take_field(observed, 0) != SYNC_WORD)
      log.error($sformatf("%s: sync 0x%08h", name, take_field(observed, 0)));
    status = take_field(observed, FIELD_BEATS);
    if (frame.source >= 0) egress_status[frame.source] = status;
    if (status[16]) record_history.push_back(status);
    if (status[31:30] != 0) log.error($sformatf("%s: status RSVD 0x%h", name, status[31:30]));
    if (status[29]) log.error($sformatf("%s: RF set in the header of a delivered frame", name));
    if (!status[16] && status[28]) log.error($sformatf("%s: CUT set without a record", name));
    if (status[27] != expect_item.prov)
      log.error($sformatf("%s: PROV %0b, expected %0b", name, status[27], expect_item.prov));
    if (status[7:0] != expect_item.seq)
      log.error($sformatf("%s: status SEQ %0d", name, status[7:0]));
    if (status[16]) begin
      observed_records.push_back(status);
      last_record_header = status;
      record_seen = 1;
    end
    crc = 32'hFFFF_FFFF;
    crc = crc32c_word(crc, status, 32);
    foreach (expect_item.payload[b]) begin
      beat_t seen = observed[2*FIELD_BEATS+b];
      crc = crc32c_word(crc, 32'(expect_item.payload[b]), W);
      if (seen != expect_item.payload[b]) begin
        if (egress_errors < 6)
          log.error($sformatf(
                    "%s: payload beat %0d is 0x%h, expected 0x%h (differs 0x%h)",
                    name,
                    b,
                    seen,
                    expect_item.payload[b],
                    seen ^ expect_item.payload[b]
                    ));
        else log.errors++;
        egress_errors++;
        break;
      end
    end
    crc ^= 32'hFFFF_FFFF;
    if (take_field(observed, observed.size() - FIELD_BEATS) != crc)
      log.error($sformatf(
                "%s: CRC 0x%08h, expected 0x%08h",
                name,
                take_field(
                    observed, observed.size() - FIELD_BEATS
                ),
                crc
                ));
  endfunction

  // Takes a record frame (RF set) from the head of the egress beats. Returns 0 where the head
  // is not a whole record frame.
  function bit take_record_frame();
    bit [31:0] status;
    bit [31:0] crc;
    if (monitor.beats.size() < 3 * FIELD_BEATS) return 0;
    status = take_field(monitor.beats, FIELD_BEATS);
    if (!status[29]) return 0;
    if (take_field(monitor.beats, 0) != SYNC_WORD)
      log.error($sformatf("record frame: sync 0x%08h", take_field(monitor.beats, 0)));
    if ((status & ~(RECORD_BITS | 32'h2000_0000)) != 0 || !status[16])
      log.error($sformatf("record frame: status 0x%08h, expected RF, RV, the record and zeros",
                          status));
    crc = crc32c_word(32'hFFFF_FFFF, status, 32) ^ 32'hFFFF_FFFF;
    if (take_field(monitor.beats, 2 * FIELD_BEATS) != crc)
      log.error($sformatf("record frame: CRC 0x%08h, expected 0x%08h",
                          take_field(monitor.beats, 2 * FIELD_BEATS), crc));
    // A mirrored header can take over an owed record frame, so the model bounds them from above
    if (record_frames >= model.unmatched_records)
      log.error($sformatf("record frame %0d with %0d records that owe one made (%s)",
                          record_frames + 1, model.unmatched_records, decode_record(status)));
    if (debug) $display("[%0t] RECORD FRAME %s", $time, decode_record(status));
    record_frames++;
    for (int i = 0; i < 3 * FIELD_BEATS; i++) begin
      void'(monitor.beats.pop_front());
      void'(monitor.beat_cycle.pop_front());
    end
    record_history.push_back(status);
    if (status[16]) begin
      observed_records.push_back(status);
      last_record_header = status;
      record_seen = 1;
    end
    return 1;
  endfunction

  function void match();
    // Frames in framer order, each delivered one against its egress frame, with the record
    // frames between them
    while (take_record_frame());
    while (event_pos < model.events.size()) begin
      tb_fevent frame = model.events[event_pos];
      int need = frame.stop - frame.start;
      if (debug && (frame.adopt || monitor.beats.size() >= need))
        $display(
            "[%0t] FRAME %s src %0d miss %0d%s crc %0b",
            $time,
            frame.describe(),
            frame.source,
            frame.miss,
            frame.miss_unknown ? "?" : "",
            frame.crc_ok
        );
      if (frame.adopt) begin
        model.process_adopted(frame);
        event_pos++;
        continue;
      end
      if (frame.cut_only) begin
        model.process_cut(frame);
        event_pos++;
        continue;
      end
      while (take_record_frame());
      if (monitor.beats.size() < need) break;
      begin
        beat_t observed[$];
        tb_egress_expect expect_item;
        for (int i = 0; i < need; i++) begin
          observed.push_back(monitor.beats.pop_front());
          void'(monitor.beat_cycle.pop_front());
        end
        expect_item = model.process_delivered(frame, observed, overrun_allowed);
        check_egress(frame, expect_item, observed);
      end
      event_pos++;
    end
    while (take_record_frame());

    // Shifts and captures, with every node on the same packet in the same cycle
    for (int n = 0; n < NODES; n++) begin
      while (cores.shifts[n].size() > 0 && model.expect_shift[n].size() > 0) begin
        tb_shift_t seen = cores.shifts[n].pop_front();
        chains_t expected = model.expect_shift[n].pop_front();
        int serial = model.expect_shift_serial[n].pop_front();
        if (seen.scan_in != expected)
          log.error(
              $sformatf(
              "node %0d shift %0d: scan_in 0x%h, expected 0x%h", n, serial, seen.scan_in, expected
              ));
        shifts_taken[n]++;
        recent_shift[n].push_back(seen.cycle);
        if (recent_shift[n].size() > 256) void'(recent_shift[n].pop_front());
        if (shift_cycle.exists(serial)) begin
          if (shift_cycle[serial] != seen.cycle)
            log.error($sformatf(
                      "node %0d shifted packet %0d in another cycle than other nodes", n, serial));
        end else shift_cycle[serial] = seen.cycle;
      end
      while (cores.captures[n].size() > 0 && model.expect_capture[n].size() > 0) begin
        tb_capture_event seen = cores.captures[n].pop_front();
        tb_capture_event expected = model.expect_capture[n].pop_front();
        int shifts_expected = model.expect_capture_shifts[n].pop_front();
        int shifts_before = shifts_before_cycle(n, seen.cycle);
        capture_lag[n].push_back(int'(seen.cycle - last_shift_before(n, seen.cycle)));
        if (shifts_before != shifts_expected)
          log.error($sformatf(
                    "node %0d capture %0d: %0d shifts before capture_req, expected %0d",
                    n,
                    expected.serial,
                    shifts_before,
                    shifts_expected
                    ));
        for (int c = 0; c < CHAINS; c++)
        if (seen.load[c] != expected.load[c]) begin
          log.error(
              $sformatf(
              "node %0d capture %0d: chain %0d load differs from the model", n, expected.serial, c
              ));
          break;
        end
        if (capture_cycle.exists(expected.serial)) begin
          if (capture_cycle[expected.serial] != seen.cycle)
            log.error($sformatf("node %0d raised capture_req in another cycle than other nodes", n
                      ));
        end else capture_cycle[expected.serial] = seen.cycle;
      end
    end

    // Records in frame order
    while (observed_records.size() > 0 && model.records.size() > 0) begin
      bit [31:0] seen = observed_records.pop_front();
      tb_record expected = model.records.pop_front();
      if (expected.compare_fail_open) expected.compare_fail = seen[19];
      while ((seen & RECORD_BITS) != expected.header_bits() && may_drop.exists(expected.source) &&
             model.records.size() > 0) begin
        dropped.push_back(expected);
        expected = model.records.pop_front();
      end
      if (debug)
        $display("[%0t] RECORD seen %s, model %s", $time, decode_record(seen), expected.describe());
      if ((seen & RECORD_BITS) != expected.header_bits())
        log.error($sformatf(
                  "record: status 0x%08h (%s), expected %s",
                  seen,
                  decode_record(
                      seen
                  ),
                  expected.describe()
                  ));
      matched.push_back(expected);
    end
  endfunction

  // Shifts of a core in cycles before the given one, taken or still queued
  function int shifts_before_cycle(int node, longint cycle);
    int total = shifts_taken[node];
    for (int i = recent_shift[node].size() - 1; i >= 0 && recent_shift[node][i] >= cycle; i--)
    total--;
    for (int i = 0; i < cores.shifts[node].size(); i++)
    if (cores.shifts[node][i].cycle < cycle) total++;
    return total;
  endfunction

  function longint last_shift_before(int node, longint cycle);
    longint last = 0;
    for (int i = 0; i < recent_shift[node].size(); i++)
    if (recent_shift[node][i] < cycle) last = recent_shift[node][i];
    for (int i = 0; i < cores.shifts[node].size(); i++)
    if (cores.shifts[node][i].cycle < cycle && cores.shifts[node][i].cycle > last)
      last = cores.shifts[node][i].cycle;
    return last;
  endfunction

  function string decode_record(bit [31:0] status);
    return $sformatf(
        "RSEQ %0d CAP %0d MISS %0d ADOPT %0b CMPF %0b OVR %0b CRCE %0b CUT %0b",
        status[15:8],
        status[26:25],
        status[24:21],
        status[20],
        status[19],
        status[18],
        status[17],
        status[28]
    );
  endfunction

  function bit idle();
    return event_pos >= model.events.size();
  endfunction

  // Work that is left once traffic has drained
  function void final_check(int allowed_pending_records, int flush_sources[int]);
    for (int i = event_pos; i < model.events.size(); i++)
    log.error($sformatf("no egress frame for %s", model.events[i].describe()));
    if (monitor.beats.size() > 0)
      log.error($sformatf("%0d egress beats beyond the expected frames", monitor.beats.size()));
    for (int n = 0; n < NODES; n++) begin
      if (cores.shifts[n].size() > 0)
        log.error($sformatf("node %0d: %0d unexpected shifts", n, cores.shifts[n].size()));
      if (model.expect_shift[n].size() > 0)
        log.error($sformatf(
                  "node %0d: %0d expected shifts never came", n, model.expect_shift[n].size()));
      if (cores.captures[n].size() > 0)
        log.error($sformatf("node %0d: %0d unexpected captures", n, cores.captures[n].size()));
      if (model.expect_capture[n].size() > 0)
        log.error($sformatf(
                  "node %0d: %0d expected captures never came", n, model.expect_capture[n].size()));
    end
    if (observed_records.size() > 0)
      log.error($sformatf("%0d records sent beyond the model's", observed_records.size()));
    foreach (model.records[i])
    if (!flush_sources.exists(model.records[i].source))
      log.error($sformatf("record of a test frame never sent: %s", model.records[i].describe()));
  endfunction

  // A reset drops what was in flight, after what had fully left has been checked
  function void on_reset();
    match();
    monitor.beats.delete();
    monitor.beat_cycle.delete();
    event_pos = 0;
    for (int n = 0; n < NODES; n++) begin
      if (model.expect_shift[n].size() > 0)
        log.error(
            $sformatf(
            "node %0d: %0d shifts of sent frames missing at reset", n, model.expect_shift[n].size()
            ));
      model.expect_shift[n].delete();
      model.expect_shift_serial[n].delete();
      cores.shifts[n].delete();
      cores.captures[n].delete();
      model.expect_capture[n].delete();
      model.expect_capture_shifts[n].delete();
      shifts_taken[n] = 0;
      recent_shift[n].delete();
      capture_lag[n].delete();
    end
    observed_records.delete();
    record_seen = 0;
    record_frames = 0;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Environment
// ----------------------------------------------------------------------------

class tb_env;
  virtual sw_tb_if vif;
  string test_name;
  int seed;
  tb_log log;
  tb_rng rng;
  tb_gen gen;
  tb_cores cores;
  tb_pkt_driver driver;
  tb_egress_monitor monitor;
  tb_apb apb;
  tb_model model;
  tb_scoreboard board;
  tb_stream stream;
  tb_bank shadow[2];
  tb_tap_host tap;
  tb_src source;
  bit tap_driven;
  longint cycle;
  bit started;
  int flush_sources[int];
  int commits;

  // Driven beats reach the model this many cycles late, so that a test can
  // still tell it of a register write that raced with a header
  int model_lag;
  tb_sent_t lagging[$];

  function new(virtual sw_tb_if vif, string test_name, int seed, virtual sw_tap_if tap_vif = null);
    tb_rng gen_rng;
    tb_rng core_rng;
    tb_rng driver_rng;
    this.vif = vif;
    this.test_name = test_name;
    this.seed = seed;
    log = new();
    rng = new(64'(seed));
    gen_rng = new(64'(seed) * 3 + 1);
    core_rng = new(64'(seed) * 5 + 2);
    driver_rng = new(64'(seed) * 7 + 3);
    gen = new(gen_rng);
    cores = new(vif, log, core_rng);
    driver = new(vif, driver_rng);
    monitor = new(vif, log);
    apb = new(vif, log);
    model = new(log);
    board = new(log, model, cores, monitor);
    stream = new();
    shadow[0] = new();
    shadow[1] = new();
    tap = new(tap_vif, NODES, SW_CFG.num_groups);
    source = new(vif, log, apb, model, driver);
  endfunction

  // Called at every falling clock edge
  function void step();
    int prior;
    int taken;
    cycle++;
    cores.step();
    monitor.step();
    prior = driver.sent.size();
    taken = model.in_beats.size();
    driver.step();
    if (driver.sent.size() > prior) begin
      tb_sent_t item = driver.sent.pop_back();
      if (!model.pins_off) lagging.push_back(item);
    end
    while (lagging.size() > 0 && driver.cycle - lagging[0].cycle >= model_lag) begin
      tb_sent_t item = lagging.pop_front();
      model.push_beat(item.data, item.frame_id, item.index, item.cycle);
    end

    // The give-up needs every driven beat in the model, so it is armed only with no lag
    void'(model.pin_step(model.in_beats.size() > taken && model.beat_framed, driver.cycle));
    source.step();
    if (started) board.match();
  endfunction

  // --------------------------------------------------------------------------
  // Set-up
  // --------------------------------------------------------------------------

  function void set_chain(int node, int index, int length);
    cores.set_length(node, index, length);
    gen.set_chain_length(node, index, length);
    model.chain_length[node][index] = length;
  endfunction

  // Same lengths in every node, shortest chains last
  function void set_chains(int node, int count, int length, int spread = 0);
    for (int c = 0; c < CHAINS; c++) begin
      int chain_len = (c < count) ? length - (spread > 0 ? (c * 7) % (spread + 1) : 0) : 0;
      set_chain(node, c, chain_len);
    end
  endfunction

  task automatic write_chain_lengths(int node);
    for (int c = 0; c < CHAINS; c++) begin
      if (gen.chain_length[node][c] == 0 && model.chain_length[node][c] == 0) continue;
      apb.write(node_reg(node, 'h100 + 4 * c), gen.chain_length[node][c]);
      model.chain_length[node][c] = gen.chain_length[node][c];
    end
    model.invalidate_banks();
  endtask

  task automatic start();
    vif.apb_req = '0;
    vif.pkt_in_valid = 0;
    vif.pkt_in_data = 0;
    for (int n = 0; n < NODES; n++) vif.core_rsp[n] = '0;
    model.load_chains(cores);
    model.reset();
    started = 1;
  endtask

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(negedge vif.clk);
  endtask

  function bit [31:0] node_map_value(tb_bank bank, int node);
    return {
      bank.enable[node],
      bank.compare[node],
      2'(bank.qlog[node]),
      4'(bank.channels[node]),
      bank.compress[node],
      7'(bank.count[node]),
      3'b0,
      13'(bank.offset[node])
    };
  endfunction

  // X-mask registers of one node, each written only where it would change
  task automatic write_xmask(int index, tb_bank bank, int node);
    bit [63:0] wanted = 64'(bank.xmask[node]);
    bit [63:0] held = 64'(shadow[index].xmask[node]);
    if (wanted[31:0] != held[31:0])
      apb.write(bank_reg(index, 'h200 + 8 * node), wanted[31:0]);
    if (CHAINS > 32 && wanted[63:32] != held[63:32])
      apb.write(bank_reg(index, 'h204 + 8 * node), wanted[63:32]);
  endtask

  // Writes, commits and checks validation against the model
  task automatic program_bank(int index, tb_bank bank, bit expect_valid = 1);
    bit [31:0] status;
    int code;
    int node;
    int polls = 0;
    apb.write(bank_reg(index, 'h000), bank.packet_width);
    apb.write(bank_reg(index, 'h004), bank.pattern_length);
    apb.write(bank_reg(index, 'h008), bank.limit);
    for (int n = 0; n < NODES; n++)
      if (bank.enable[n] || shadow[index].enable[n] || node_map_value(shadow[index], n) != 0)
        apb.write(bank_reg(index, 'h100 + 4 * n), node_map_value(bank, n));
    for (int n = 0; n < NODES; n++) write_xmask(index, bank, n);
    shadow[index] = bank.copy();
    apb.check(REG_BANK_STATUS, 0, $sformatf("VALID%0d after a bank write", index), 32'(1 << index));
    apb.write(REG_BANK_CTRL, 32'(1 << index));
    do begin
      apb.read(REG_BANK_STATUS, status);
      polls++;
    end while (status[2+index] && polls < 100);
    commits++;
    model.validate(bank, code, node);
    if (status[2+index]) log.error($sformatf("bank %0d BUSY never cleared", index));
    if (code == 0) begin
      if (!status[index] || status[8+4*index+:4] != 0)
        log.error(
            $sformatf(
            "bank %0d: BANK_STATUS 0x%08h, expected VALID (%s)", index, status, bank.describe()));
    end else begin
      if (status[index] || status[8+4*index+:4] != code || status[16+8*index+:6] != node)
        log.error(
            $sformatf(
            "bank %0d: BANK_STATUS 0x%08h, expected ERR %0d node %0d", index, status, code, node));
    end
    if (expect_valid && code != 0)
      log.error($sformatf("bank %0d set-up is invalid in the model (code %0d)", index, code));
    bank.valid = (code == 0) && status[index];
    model.set_bank(index, bank);
  endtask

  task automatic enable_irqs();
    apb.write(REG_IRQ_ENABLE, 32'h1FF);
  endtask

  // Stops the free-running TCK at a falling edge and hands the pins to the driver
  task automatic take_tap();
    if (tap_driven) return;
    @(negedge tap.vif.tck);
    tap_driven = 1;
    tap.start();
  endtask

  // --------------------------------------------------------------------------
  // Traffic
  // --------------------------------------------------------------------------

  function void register_frames(tb_frame frames[$]);
    foreach (frames[i]) model.frame_pattern[frames[i].id] = frames[i].pattern_id;
  endfunction

  // Frames of one pattern with the idle beats that the capture window needs
  function void queue_frames(tb_frame frames[$], int idle_inside_pct = 0, int idle_after = -1);
    register_frames(frames);
    foreach (frames[i]) begin
      stream.add_frame(frames[i], 0, idle_inside_pct, rng);
      if (frames[i].last) begin
        int needed = (frames[i].packet_width * 2 < 3 * W || frames[i].beats.size() < 256) ?
            WINDOW_BUDGET : 0;
        stream.add_idle(idle_after >= 0 ? idle_after : needed);
      end
    end
  endfunction

  function void send();
    foreach (stream.corrupted[id]) model.frame_corrupted[id] = 1;
    stream.corrupted.delete();
    stream.frame_start.delete();
    stream.frame_length.delete();
    driver.load(stream);
  endfunction

  task automatic wait_sent(int limit = 5000000);
    int waited = 0;
    while (driver.busy() && waited < limit) begin
      @(negedge vif.clk);
      waited++;
    end
  endtask

  // Until the traffic and every egress frame of it is out
  task automatic drain(int quiet = 600);
    int still = 0;
    wait_sent();
    while (still < quiet) begin
      int prior = monitor.beats.size() + board.event_pos;
      @(negedge vif.clk);
      if (monitor.beats.size() + board.event_pos == prior && board.idle() && lagging.size() == 0)
        still++;
      else still = 0;
    end
  endtask

  // Frames without payload that carry the last records out
  task automatic flush(bit bank_index = 0);
    for (int i = 0; i < 16; i++) begin
      tb_frame frames[$];
      tb_frame frame = gen.empty_frame(bank_index, shadow[bank_index]);
      bit waiting = 0;
      frames.push_back(frame);
      flush_sources[frame.id] = 1;
      register_frames(frames);
      stream.add_frame(frame, 40);
      send();
      drain(200);
      foreach (model.records[r]) if (!flush_sources.exists(model.records[r].source)) waiting = 1;
      if (i >= 2 && !waiting) break;
    end
  endtask

  // --------------------------------------------------------------------------
  // Reset in mid-traffic
  // --------------------------------------------------------------------------

  task automatic reset_dut(int cycles, bit probe_apb = 0);
    @(negedge vif.clk);
    vif.rst_n = 0;
    driver.flush();
    lagging.delete();
    if (probe_apb) begin
      vif.apb_req.psel = 1;
      vif.apb_req.penable = 0;
      vif.apb_req.pwrite = 0;
      vif.apb_req.paddr = REG_ID;
      @(negedge vif.clk);
      vif.apb_req.penable = 1;
      repeat (cycles - 1) begin
        @(negedge vif.clk);
        if (vif.apb_done) log.error("APB transfer completed while rst_n was low");
      end
      vif.apb_req.psel = 0;
      vif.apb_req.penable = 0;
    end else begin
      repeat (cycles) @(negedge vif.clk);
    end
    board.on_reset();
    model.load_chains(cores);
    model.reset();
    shadow[0] = new();
    shadow[1] = new();
  endtask

  task automatic release_reset();
    vif.rst_n = 1;
  endtask

  // --------------------------------------------------------------------------
  // Register checks against the model
  // --------------------------------------------------------------------------

  task automatic check_registers();
    bit [31:0] value;
    for (int i = 0; i < CNT_NUM; i++)
      apb.check(REG_COUNTERS + 20'(4 * i), model.counter[i], counter_name(i));
    apb.read(REG_STATUS, value);
    if (value[0] != model.locked()) log.error($sformatf("STATUS.LOCKED %0b", value[0]));
    if (value[2] != model.pattern_open) log.error($sformatf("STATUS.PATTERN_OPEN %0b", value[2]));
    if (value[4]) log.error("STATUS.REC_OVF set");
    if (board.record_seen)
      apb.check(REG_LAST_RECORD, board.last_record_header & RECORD_BITS, "LAST_RECORD");
    apb.read(REG_IRQ_STATUS, value);
    check_irq(value, 0, model.ever(CNT_CRC_ERR), "CRC_ERR", 1);
    check_irq(value, 1, model.ever(CNT_LOCK_LOSS), "LOCK_LOST");
    check_irq(value, 2, model.ever(CNT_OVERRUNS), "OVERRUN");
    check_irq(value, 3, model.ever(CNT_TIMEOUTS), "TIMEOUT");
    check_irq(value, 4, model.ever(CNT_SUPPRESSED), "SUPPRESSED");
    check_irq(value, 5, commits > 0, "BANK_DONE");
    check_irq(value, 6, 0, "REC_OVF");
    check_irq(value, 7, model.ever(CNT_ADOPTED), "ADOPTED");
    check_irq(value, 8, model.ever(CNT_MISSING), "MISSING");
    if (vif.irq !== (value[8:0] != 0))
      log.error($sformatf("irq %0b with IRQ_STATUS 0x%03h", vif.irq, value[8:0]));
    for (int n = 0; n < NODES; n++) if (model.touched[n]) check_node(n);
  endtask

  function string counter_name(int index);
    case (index)
      CNT_FRAMES_OK: return "FRAMES_OK";
      CNT_CRC_ERR: return "FRAMES_CRC_ERR";
      CNT_MISSING: return "FRAMES_MISSING";
      CNT_LOCK_LOSS: return "LOCK_LOSS";
      CNT_CAPTURES: return "CAPTURES";
      CNT_SUPPRESSED: return "SUPPRESSED";
      CNT_OVERRUNS: return "OVERRUNS";
      CNT_TIMEOUTS: return "TIMEOUTS";
      CNT_ADOPTED: return "ADOPTED";
      CNT_ABANDONED: return "ABANDONED";
      default: return "HDR_REJECT";
    endcase
  endfunction

  function void check_irq(bit [31:0] value, int index, bit expected, string name, bit only_set = 0);
    if (only_set && !expected) return;
    if (value[index] != expected)
      log.error($sformatf("IRQ_STATUS.%s %0b, expected %0b", name, value[index], expected));
  endfunction

  task automatic check_node(int node);
    bit [31:0] value;
    int entries = model.fail_log[node].size();
    apb.read(node_reg(node, 'h000), value);
    if (value[0] != model.unload[node])
      log.error($sformatf(
                "node %0d UNLOAD_VALID %0b, expected %0b", node, value[0], model.unload[node]));
    if (value[1] != model.timeout_flag[node])
      log.error($sformatf(
                "node %0d TIMEOUT %0b, expected %0b", node, value[1], model.timeout_flag[node]));
    if (value[2] != (entries == LOG_DEPTH))
      log.error($sformatf("node %0d LOG_FULL %0b", node, value[2]));
    if (value[13:8] != entries)
      log.error($sformatf("node %0d LOG_COUNT %0d, expected %0d", node, value[13:8], entries));
    for (int c = 0; c < CHAINS; c++)
      apb.check(node_reg(node, 'h400 + 4 * c), model.fail_count[node][c], $sformatf(
                "node %0d FAIL_COUNT[%0d]", node, c));
    // Output counts and the zero LOG_KIND past the last entry are read only for
    // nodes that were ever compressed, to keep the large-build runs short
    if (model.compressed[node])
      for (int j = 0; j < CH_MAX; j++)
        apb.check(node_reg(node, 'h500 + 4 * j), model.out_fail_count[node][j], $sformatf(
                  "node %0d OUT_FAIL_COUNT[%0d]", node, j));
    for (int e = 0; e <= entries && e < LOG_DEPTH; e++) begin
      bit [31:0] info = 0;
      bit [63:0] vector = 0;
      bit [31:0] kind = 0;
      if (e < entries) begin
        info   = {16'(model.fail_log[node][e].pattern), 16'(model.fail_log[node][e].shift)};
        vector = 64'(model.fail_log[node][e].vector);
        kind   = 32'(model.fail_log[node][e].outputs);
      end
      apb.check(node_reg(node, 'h800 + 16 * e), info, $sformatf("node %0d LOG_INFO[%0d]", node, e));
      apb.check(node_reg(node, 'h804 + 16 * e), vector[31:0], $sformatf(
                "node %0d LOG_FAIL_LO[%0d]", node, e));
      apb.check(node_reg(node, 'h808 + 16 * e), vector[63:32], $sformatf(
                "node %0d LOG_FAIL_HI[%0d]", node, e));
      if (e < entries || model.compressed[node])
        apb.check(node_reg(node, 'h80C + 16 * e), kind, $sformatf(
                  "node %0d LOG_KIND[%0d]", node, e));
    end
  endtask

  // Fail counts of one node as the design holds them now
  task automatic read_fail_counts(int node, ref int counts[CHAINS]);
    for (int c = 0; c < CHAINS; c++) begin
      bit [31:0] value;
      apb.read(node_reg(node, 'h400 + 4 * c), value);
      counts[c] = value[7:0];
    end
  endtask

  task automatic read_output_counts(int node, ref int counts[CH_MAX]);
    for (int j = 0; j < CH_MAX; j++) begin
      bit [31:0] value;
      apb.read(node_reg(node, 'h500 + 4 * j), value);
      counts[j] = value[7:0];
    end
  endtask
endclass
