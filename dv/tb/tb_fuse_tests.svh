// ============================================================================
// tb_fuse_tests.svh : fuse controller tests at the top level
// ============================================================================

class tb_fuse_tests extends tb_test_base;

  // --------------------------------------------------------------------------
  // Register map and limits
  // --------------------------------------------------------------------------

  localparam bit [11:0] FUSE_CTRL = 12'h000;
  localparam bit [11:0] FUSE_IRQ_STATUS = 12'h008;
  localparam bit [11:0] FUSE_IRQ_ENABLE = 12'h00C;
  localparam bit [11:0] FUSE_PROGRAM_INFO = 12'h018;
  localparam bit [11:0] FUSE_IMAGE_INDEX = 12'h020;
  localparam bit [11:0] FUSE_IMAGE_LOW = 12'h024;
  localparam bit [11:0] FUSE_IMAGE_HIGH = 12'h028;
  localparam bit [11:0] BIST_REPAIR_WRITE = 12'h014;

  localparam bit [31:0] CTRL_LOAD = 32'h1;
  localparam bit [31:0] CTRL_PROGRAM = 32'h2;

  localparam int HALF = FUSE_WORDS / 2;
  localparam int FAST_LATENCY = 4;
  localparam int SLOW_LATENCY = 150;
  localparam int LOAD_LIMIT = 40000;
  localparam int PROGRAM_LIMIT = 60000;

  sw_efuse_pkg::efuse_state die;
  bit powered;

  function new(tb_env env);
    super.new(env);
  endfunction

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------

  task automatic run(string name);
    die = sw_efuse_pkg::state;
    case (name)
      "fuse_clean": fuse_clean();
      "fuse_single_errors": fuse_errors(1);
      "fuse_double_one_copy": fuse_errors(2);
      "fuse_double_both": fuse_double_both();
      "fuse_blank": fuse_blank();
      "fuse_zero_record": fuse_zero_record();
      "fuse_weak_bits": fuse_weak_bits();
      "fuse_program_cut": fuse_program_cut();
      "fuse_merge": fuse_merge();
      "fuse_program_again": fuse_program_again();
      "fuse_load_reset": fuse_load_reset();
      "fuse_header_noise": fuse_header_noise();
      "powerup": powerup();
      default: log.error($sformatf("test %s is not a fuse test", name));
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------

  function bit [19:0] fuse_reg(bit [11:0] offset);
    return FUSE_BASE + 20'(offset);
  endfunction

  function int spare_key(int memory, int spare);
    return 4 * memory + spare;
  endfunction

  function tb_fuse_record_t random_record(int memory, int spare);
    tb_fuse_record_t record;
    record.memory  = memory;
    record.spare   = spare;
    record.address = (spare < 2) ? rng.range(0, geom_rows(memory) - 1) :
        rng.range(0, geom_cols(memory) - 1);
    return record;
  endfunction

  // Records on spares not yet in used, which are added to it
  function void random_records(int count, ref bit used[int], output tb_fuse_record_t records[$]);
    records.delete();
    while (records.size() < count) begin
      int memory = rng.range(0, MEMS - 1);
      int spare = rng.range(0, 3);
      if (used.exists(spare_key(memory, spare))) continue;
      used[spare_key(memory, spare)] = 1;
      records.push_back(random_record(memory, spare));
    end
  endfunction

  function string describe(tb_fuse_record_t record);
    return $sformatf("memory %0d spare %0d address %0d", record.memory, record.spare,
                     record.address);
  endfunction

  // --------------------------------------------------------------------------
  // Power cycles
  // --------------------------------------------------------------------------

  task automatic power_down();
    if (!powered) begin
      env.vif.rst_n = 0;
      env.start();
      env.wait_cycles(8);
      powered = 1;
    end else begin
      env.reset_dut(8);
    end
  endtask

  // Release rst_n and count cycles until repair_done rises
  task automatic fuse_power_up(int limit, output int cycles);
    die.clear_counts();
    @(negedge env.vif.clk);
    if (env.vif.repair_done !== 1'b0) log.error("repair_done high in reset");
    env.release_reset();
    cycles = 0;
    while (env.vif.repair_done !== 1'b1 && cycles < limit) begin
      @(negedge env.vif.clk);
      cycles++;
    end
    if (env.vif.repair_done !== 1'b1)
      log.error($sformatf("repair_done not high %0d cycles after reset", limit));
  endtask

  task automatic power_cycle(int limit = LOAD_LIMIT);
    int cycles;
    power_down();
    fuse_power_up(limit, cycles);
  endtask

  function void burn_image(tb_fuse_image image);
    die.erase();
    foreach (image.raw[i]) die.preset(i, image.raw[i]);
  endfunction

  function tb_fuse_image snapshot();
    tb_fuse_image view = new();
    foreach (view.raw[i]) view.raw[i] = die.read_value(i);
    view.first_free = view.used_words();
    return view;
  endfunction

  // --------------------------------------------------------------------------
  // Load checks against the reference loader
  // --------------------------------------------------------------------------

  function void check_ports_against(tb_fuse_image reference, string what);
    sw_repair_t expected[MEMS];
    int wrong = 0;
    reference.expected_ports(expected);
    for (int m = 0; m < MEMS; m++) begin
      if (env.vif.repair[m] !== expected[m]) begin
        if (wrong < 8)
          log.error($sformatf(
                    "%s: memory %0d repair port %h, expected %h",
                    what,
                    m,
                    env.vif.repair[m],
                    expected[m]
                    ));
        wrong++;
      end
    end
    if (wrong >= 8) log.error($sformatf("%s: %0d repair ports differ", what, wrong));
  endfunction

  // Reads of the design against those of the reference, word by word
  function void check_reads(tb_fuse_image reference, string what);
    int wrong = 0;
    foreach (reference.read_map[a]) begin
      if (int'(die.word_reads[a]) != reference.read_map[a]) begin
        if (wrong < 4)
          log.error($sformatf(
                    "%s: copy %s word %0d read %0d times, expected %0d",
                    what,
                    (a < HALF) ? "A" : "B",
                    a % HALF,
                    die.word_reads[a],
                    reference.read_map[a]
                    ));
        wrong++;
      end
    end
  endfunction

  // Holds for every load, good or failed
  function void check_read_once(string what);
    foreach (die.word_reads[a])
      if (die.word_reads[a] > 1)
        log.error($sformatf("%s: copy %s word %0d read %0d times in one load", what,
                            (a < HALF) ? "A" : "B", a % HALF, die.word_reads[a]));
    if (die.reads > FUSE_WORDS)
      log.error($sformatf("%s: %0d words read from a %0d-word array", what, die.reads,
                          FUSE_WORDS));
  endfunction

  function bit [7:0] sat(int value);
    return (value > 255) ? 8'd255 : 8'(value);
  endfunction

  // Ports, flags, status and counters after a load of the die
  task automatic check_load(string what, output tb_fuse_image reference);
    bit [31:0] status;
    bit [31:0] info;
    reference = snapshot();
    reference.load();
    check_ports_against(reference, what);
    check_read_once(what);
    if (env.vif.repair_done !== 1'b1) log.error($sformatf("%s: repair_done low", what));
    if (env.vif.repair_fail !== reference.fail)
      log.error($sformatf(
                "%s: repair_fail %b, the reference load %s",
                what,
                env.vif.repair_fail,
                reference.fail ? "fails" : "passes"
                ));
    env.apb.read(fuse_reg(FUSE_STATUS), status);
    env.apb.read(fuse_reg(FUSE_LOAD_INFO), info);
    if (status[0] || !status[1] || status[2] !== reference.fail || status[3] || status[4] ||
        status[5])
      log.error($sformatf("%s: fuse STATUS 0x%08h, LOAD_FAIL expected %0b", what, status,
                          reference.fail));
    if (status[7] != (info[23:16] != 0))
      log.error($sformatf("%s: FALLBACK %0b with LOAD_INFO 0x%08h", what, status[7], info));
    if (reference.fail) return;
    if (status[7] != (reference.fallbacks != 0))
      log.error($sformatf("%s: FALLBACK %0b, the reference accepts %0d fallbacks", what,
                          status[7], reference.fallbacks));
    if (status[15:8] != 8'(reference.first_free))
      log.error($sformatf("%s: first free word %0d, expected %0d", what, status[15:8],
                          reference.first_free));
    check_reads(reference, what);
    env.apb.check(fuse_reg(FUSE_ERRORS), {
                  sat(reference.uncorrectable[1]),
                  sat(reference.uncorrectable[0]),
                  sat(reference.corrected[1]),
                  sat(reference.corrected[0])
                  }, $sformatf("%s: ERRORS", what));
    env.apb.check(fuse_reg(FUSE_LOAD_INFO), {
                  sat(reference.reads),
                  sat(reference.fallbacks),
                  sat(reference.applied.size()),
                  sat(reference.insertions)
                  }, $sformatf("%s: LOAD_INFO", what));
  endtask

  // Interrupt bits, then irq with each enabled and cleared
  task automatic check_fuse_irq(bit [4:0] expected, bit [4:0] mask, string what);
    bit [31:0] value;
    env.apb.read(fuse_reg(FUSE_IRQ_STATUS), value);
    if ((value[4:0] & mask) != (expected & mask))
      log.error($sformatf("%s: fuse IRQ_STATUS 0x%02h, expected 0x%02h under mask 0x%02h", what,
                          value[4:0], expected, mask));
    if (env.vif.irq !== 1'b0) log.error($sformatf("%s: irq high with IRQ_ENABLE clear", what));
    for (int b = 0; b < 5; b++) begin
      if (!value[b]) continue;
      env.apb.write(fuse_reg(FUSE_IRQ_ENABLE), 32'(1 << b));
      env.wait_cycles(2);
      if (env.vif.irq !== 1'b1)
        log.error($sformatf("%s: irq low with fuse IRQ_STATUS bit %0d enabled", what, b));
      env.apb.write(fuse_reg(FUSE_IRQ_STATUS), 32'(1 << b));
      env.wait_cycles(2);
      if (env.vif.irq !== 1'b0)
        log.error($sformatf("%s: irq high after fuse IRQ_STATUS bit %0d was cleared", what, b));
    end
    env.apb.write(fuse_reg(FUSE_IRQ_ENABLE), 0);
    env.apb.check(fuse_reg(FUSE_IRQ_STATUS), 0, $sformatf("%s: IRQ_STATUS after clears", what));
  endtask

  // --------------------------------------------------------------------------
  // Raw image readback
  // --------------------------------------------------------------------------

  task automatic wait_fuse_idle(int limit, output bit [31:0] status);
    longint begun = env.cycle;
    do env.apb.read(fuse_reg(FUSE_STATUS), status); while (status[0] && env.cycle - begun < limit);
    if (status[0]) log.error($sformatf("fuse controller busy after %0d cycles", limit));
  endtask

  task automatic readback_apb(int first, int last, string what);
    bit [31:0] status;
    bit [31:0] low;
    bit [31:0] high;
    for (int a = first; a <= last; a++) begin
      env.apb.write(fuse_reg(FUSE_IMAGE_INDEX), 32'(a));
      wait_fuse_idle(4000, status);
      if (!status[6]) log.error($sformatf("%s: IMAGE_VALID clear after the raw read of %0d", what, a));
      env.apb.read(fuse_reg(FUSE_IMAGE_LOW), low);
      env.apb.read(fuse_reg(FUSE_IMAGE_HIGH), high);
      if ({high, low} !== die.read_value(a))
        log.error($sformatf("%s: raw word %0d reads 0x%016h, the array holds 0x%016h", what, a,
                            {high, low}, die.read_value(a)));
    end
  endtask

  // Through the global mailbox of the TAP, with its readback CRC
  task automatic readback_tap(int address, string what);
    sw_tap_mb_status_t result;
    bit crc_ok;
    bit [31:0] low;
    bit [31:0] high;
    int polls = 0;
    env.take_tap();
    env.tap.mailbox_write(0, fuse_reg(FUSE_IMAGE_INDEX), 32'(address), result, crc_ok);
    if (result.error || !crc_ok)
      log.error($sformatf("%s: TAP write of IMAGE_INDEX failed (error %0b, CRC %0b)", what,
                          result.error, crc_ok));
    do begin
      env.tap.mailbox_read(0, fuse_reg(FUSE_STATUS), result, crc_ok);
      polls++;
    end while (result.data[0] && polls < 50);
    if (result.data[0] || !result.data[6])
      log.error($sformatf("%s: fuse STATUS 0x%08h over the TAP after a raw read", what,
                          result.data));
    env.tap.mailbox_read(0, fuse_reg(FUSE_IMAGE_LOW), result, crc_ok);
    low = result.data;
    if (!crc_ok) log.error($sformatf("%s: TAP readback CRC of IMAGE_LOW", what));
    env.tap.mailbox_read(0, fuse_reg(FUSE_IMAGE_HIGH), result, crc_ok);
    high = result.data;
    if (!crc_ok) log.error($sformatf("%s: TAP readback CRC of IMAGE_HIGH", what));
    if ({high, low} !== die.read_value(address))
      log.error($sformatf("%s: raw word %0d over the TAP 0x%016h, the array holds 0x%016h", what,
                          address, {high, low}, die.read_value(address)));
  endtask

  // --------------------------------------------------------------------------
  // Programming
  // --------------------------------------------------------------------------

  task automatic repair_write(tb_fuse_record_t record);
    int group = record.memory / int'(SW_CFG.mems_per_group);
    int local_index = record.memory % int'(SW_CFG.mems_per_group);
    env.apb.write(bist_reg(group, BIST_REPAIR_WRITE), 32'(local_index) | (32'(record.spare) << 8) |
                  (32'h1 << 10) | (32'(record.address) << 16));
  endtask

  // Enabled spares of every repair port, in collect order
  function void enabled_spares(output tb_fuse_record_t records[$]);
    records.delete();
    for (int m = 0; m < MEMS; m++) begin
      for (int s = 0; s < 4; s++) begin
        bit enabled = (s < 2) ? env.vif.repair[m].row_en[s] : env.vif.repair[m].col_en[s-2];
        int address = (s < 2) ? int'(env.vif.repair[m].row_addr[s]) :
            int'(env.vif.repair[m].col_addr[s-2]);
        if (enabled) records.push_back('{m, s, address});
      end
    end
  endfunction

  // Runs PROGRAM and checks the array against the reference insertion. The
  // held spares are those of the last good load and of earlier runs.
  task automatic program_and_check(ref bit held[int], input string what, output int header_word);
    tb_fuse_record_t collected[$];
    tb_fuse_record_t fresh[$];
    tb_fuse_image expected;
    bit [31:0] status;
    bit [31:0] info;

    enabled_spares(collected);
    foreach (collected[r])
      if (!held.exists(spare_key(collected[r].memory, collected[r].spare)))
        fresh.push_back(collected[r]);
    expected = snapshot();
    header_word = expected.first_free;
    if (fresh.size() == 0) begin
      log.error($sformatf("%s: the test left no new spare to program", what));
      return;
    end
    if (expected.add_insertion(fresh) < 0) begin
      log.error($sformatf("%s: %0d new records do not fit after word %0d", what, fresh.size(),
                          header_word));
      return;
    end

    env.apb.write(fuse_reg(FUSE_CTRL), CTRL_PROGRAM);
    wait_fuse_idle(PROGRAM_LIMIT, status);
    if (!status[3] || status[4] || status[5] || status[15:8] != 8'(expected.first_free)) begin
      bit [31:0] later = status;
      longint seen = env.cycle;
      while (later[15:8] != 8'(expected.first_free) && env.cycle - seen < 200)
        env.apb.read(fuse_reg(FUSE_STATUS), later);
      log.error($sformatf(
                "%s: fuse STATUS 0x%08h after PROGRAM, expected done at first free %0d (0x%08h %0d cycles later)",
                what,
                status,
                expected.first_free,
                later,
                env.cycle - seen
                ));
    end
    env.apb.read(fuse_reg(FUSE_PROGRAM_INFO), info);
    if (info != {8'(header_word), 8'd0, 8'(fresh.size()), 8'(collected.size())})
      log.error($sformatf(
                "%s: PROGRAM_INFO 0x%08h, expected %0d collected, %0d new, header at %0d",
                what,
                info,
                collected.size(),
                fresh.size(),
                header_word
                ));
    check_insertion(expected, header_word, fresh, what);
    foreach (fresh[r]) held[spare_key(fresh[r].memory, fresh[r].spare)] = 1;
  endtask

  // The order of records inside an insertion is not checked, because the
  // collect takes the streams of all groups at once. Everything else is.
  function void check_insertion(tb_fuse_image expected, int header_word,
                                tb_fuse_record_t fresh[$], string what);
    int last = header_word + tb_fuse_image::words_for(fresh.size());
    int wanted[int];
    int found = 0;
    bit [55:0] header;
    bit [55:0] words[$];

    foreach (fresh[r]) wanted[spare_key(fresh[r].memory, fresh[r].spare)] = fresh[r].address;
    foreach (expected.raw[a]) begin
      int index = a % HALF;
      bit [55:0] data;
      if (index < header_word || index > last) begin
        if (die.blown[a] !== expected.raw[a])
          log.error($sformatf("%s: copy %s word %0d holds 0x%016h, expected 0x%016h", what,
                              (a < HALF) ? "A" : "B", index, die.blown[a], expected.raw[a]));
        continue;
      end
      if (a >= HALF) begin
        if (die.blown[a] !== die.blown[index])
          log.error($sformatf("%s: word %0d differs between the copies", what, index));
        continue;
      end
      if (tb_fuse_code::decode(die.blown[a], data) != WORD_CLEAN)
        log.error($sformatf("%s: word %0d is not a clean codeword: 0x%016h", what, index,
                            die.blown[a]));
      if (index == header_word) begin
        header = data;
        continue;
      end
      words.push_back(data);
      if (data[55:40] != '0) log.error($sformatf("%s: data word %0d type or reserved bits set",
                                                 what, index));
      for (int slot = 0; slot < 2; slot++) begin
        bit [19:0] record = data[20*slot+:20];
        int key = spare_key(int'(record[18:11]), int'(record[10:9]));
        if (record == '0) continue;
        found++;
        if (!record[19] || !wanted.exists(key) || wanted[key] != int'(record[8:0]))
          log.error($sformatf("%s: word %0d holds record 0x%05h, not one of the new spares",
                              what, index, record));
        else wanted.delete(key);
      end
    end
    if (found != fresh.size() || wanted.size() != 0)
      log.error($sformatf("%s: %0d records written, %0d expected, %0d missing", what, found,
                          fresh.size(), wanted.size()));
    if (header[55:32] != expected.raw[header_word][55:32] ||
        header[31:0] != tb_fuse_code::crc(words))
      log.error($sformatf("%s: header 0x%014h, fields expected 0x%06h and a CRC of 0x%08h", what,
                          header, expected.raw[header_word][55:32], tb_fuse_code::crc(words)));
  endfunction

  function void held_from(tb_fuse_image reference, ref bit held[int]);
    held.delete();
    foreach (reference.applied[r])
      held[spare_key(reference.applied[r].memory, reference.applied[r].spare)] = 1;
  endfunction

  // --------------------------------------------------------------------------
  // Images
  // --------------------------------------------------------------------------

  // Insertions of one to max_records records on distinct spares
  function tb_fuse_image random_image(int insertions, int max_records, ref bit used[int],
                                      ref tb_fuse_record_t groups[$][$]);
    tb_fuse_image image = new();
    groups.delete();
    for (int k = 0; k < insertions; k++) begin
      tb_fuse_record_t records[$];
      random_records(rng.range(1, max_records), used, records);
      if (image.add_insertion(records) < 0) break;
      groups.push_back(records);
    end
    return image;
  endfunction

  // Word indices of copy A that hold a header or data
  function void used_indices(tb_fuse_image image, output int indices[$]);
    indices.delete();
    for (int i = 0; i < image.first_free; i++) indices.push_back(i);
  endfunction

  function string describe_header(tb_fuse_image image, int index);
    string text = "";
    for (int copy = 0; copy < 2; copy++) begin
      bit [55:0] data;
      tb_word_state_e state = tb_fuse_code::decode(image.raw[copy*HALF+index], data);
      text = {
        text,
        $sformatf(
            "%scopy %s 0x%016h %s as 0x%014h",
            (copy == 0) ? "" : ", ",
            (copy == 0) ? "A" : "B",
            image.raw[copy*HALF+index],
            state.name(),
            data
        )
      };
    end
    return text;
  endfunction

  function bit [63:0] random_bits(int count);
    bit [63:0] bits = '0;
    while ($countones(bits) < count) bits[rng.range(0, 63)] = 1'b1;
    return bits;
  endfunction

  // --------------------------------------------------------------------------
  // Clean image, register and TAP readback, software load
  // --------------------------------------------------------------------------

  task automatic fuse_clean();
    tb_fuse_image image;
    tb_fuse_image reference;
    tb_fuse_record_t groups[$][$];
    bit used[int];
    int latency = rng.range(1, 24);

    image = random_image(2, HALF - 3, used, groups);
    log.note($sformatf("clean image: %0d insertions, %0d words, read latency %0d", groups.size(),
                       image.first_free, latency));
    power_down();
    burn_image(image);
    die.set_latency(latency);
    power_cycle();
    check_load("clean image", reference);
    if (reference.applied.size() != groups[0].size() + groups[1].size())
      log.error("clean image: the reference applied a different record count");
    if (die.reads != HALF + groups.size())
      log.error($sformatf("clean image: %0d words read, expected copy A and %0d header words of copy B",
                          die.reads, groups.size()));
    if (reference.fallbacks != 0) log.error("clean image: the reference takes a fallback");
    check_fuse_irq(5'b00001, 5'b11111, "clean image");

    // Software load gives the same result
    env.apb.write(fuse_reg(FUSE_CTRL), CTRL_LOAD | CTRL_PROGRAM, 1);
    die.clear_counts();
    env.apb.write(fuse_reg(FUSE_CTRL), CTRL_LOAD);
    env.wait_cycles(2);
    if (env.vif.repair_done !== 1'b0) log.error("repair_done still high after CTRL.LOAD");
    begin
      bit [31:0] status;
      wait_fuse_idle(LOAD_LIMIT, status);
    end
    check_load("software load", reference);

    // Raw words of both copies
    readback_apb(0, FUSE_WORDS - 1, "APB readback");
    readback_tap(0, "TAP readback");
    readback_tap(HALF + rng.range(0, HALF - 1), "TAP readback");
  endtask

  // --------------------------------------------------------------------------
  // Single-bit errors in both copies, or double errors in copy A
  // --------------------------------------------------------------------------

  task automatic fuse_errors(int weight);
    tb_fuse_image image;
    tb_fuse_image reference;
    tb_fuse_record_t groups[$][$];
    bit used[int];
    int indices[$];
    int hit_a[$];
    int hit_b[$];
    string what = (weight == 1) ? "single-bit errors" : "double errors in copy A";

    image = random_image(2, HALF - 3, used, groups);
    used_indices(image, indices);
    indices.shuffle();

    // Copy A and copy B errors in different words
    foreach (indices[k]) begin
      if (weight == 2) begin
        if (k < 2) hit_a.push_back(indices[k]);
      end else if (k % 2 == 0) begin
        hit_a.push_back(indices[k]);
      end else begin
        hit_b.push_back(indices[k]);
      end
    end
    foreach (hit_a[k]) image.raw[hit_a[k]] ^= random_bits(weight);
    foreach (hit_b[k]) image.raw[HALF+hit_b[k]] ^= random_bits(1);
    log.note($sformatf("%s: copy A words %p, copy B words %p", what, hit_a, hit_b));

    power_down();
    burn_image(image);
    die.set_latency(rng.range(2, 24));
    power_cycle();
    check_load(what, reference);
    if (reference.fail || reference.applied.size() != groups[0].size() + groups[1].size())
      log.error($sformatf("%s: the reference loses records", what));
    if (weight == 1) begin
      bit header_at[int];
      int at = 0;
      foreach (groups[g]) begin
        header_at[at] = 1;
        at += 1 + tb_fuse_image::words_for(groups[g].size());
      end
      for (int i = 0; i < HALF; i++)
        if (die.word_reads[HALF+i] != int'(header_at.exists(i)))
          log.error($sformatf("%s: copy B word %0d read %0d times, expected %0d", what, i,
                              die.word_reads[HALF+i], header_at.exists(i)));
      if (reference.fallbacks != 0) log.error($sformatf("%s: the reference takes a fallback", what));
    end else begin
      foreach (hit_a[k])
        if (die.word_reads[HALF+hit_a[k]] != 1)
          log.error($sformatf("%s: copy B word %0d read %0d times", what, hit_a[k],
                              die.word_reads[HALF+hit_a[k]]));
    end
  endtask

  // --------------------------------------------------------------------------
  // Double error in the same word of both copies
  // --------------------------------------------------------------------------

  task automatic fuse_double_both();
    tb_fuse_image image;
    tb_fuse_image reference;
    tb_fuse_record_t groups[$][$];
    bit used[int];
    int index;

    image = random_image(2, HALF - 3, used, groups);
    index = rng.range(0, image.first_free - 1);
    image.raw[index] ^= random_bits(2);
    image.raw[HALF+index] ^= random_bits(2);
    log.note($sformatf("double errors in word %0d of both copies", index));

    power_down();
    burn_image(image);
    die.set_latency(rng.range(2, 24));
    power_cycle();
    check_load("double error in both copies", reference);
    if (!reference.fail) log.error("the reference load passes an image it cannot read");
    check_ports(-1, '0, "failed load");
    check_fuse_irq(5'b00010, 5'b11110, "failed load");

    // PROGRAM is refused after a failed load
    env.apb.write(fuse_reg(FUSE_CTRL), CTRL_PROGRAM, 1);
    env.wait_cycles(50);
    for (int a = 0; a < FUSE_WORDS; a++)
      if (die.word_burns[a] != 0) log.error($sformatf("word %0d burned after a failed load", a));
  endtask

  // --------------------------------------------------------------------------
  // Blank image
  // --------------------------------------------------------------------------

  task automatic fuse_blank();
    tb_fuse_image image = new();
    tb_fuse_image reference;
    power_down();
    burn_image(image);
    die.set_latency(rng.range(1, SLOW_LATENCY));
    power_cycle();
    check_load("blank image", reference);
    if (die.reads != HALF) log.error($sformatf("blank image: %0d words read, expected %0d",
                                               die.reads, HALF));
    check_ports(-1, '0, "blank image");
  endtask

  // --------------------------------------------------------------------------
  // Record for memory 0, spare row 0, address 0, then a second insertion
  // --------------------------------------------------------------------------

  task automatic fuse_zero_record();
    tb_fuse_image image = new();
    tb_fuse_image reference;
    tb_fuse_record_t records[$];
    tb_fuse_record_t second[$];
    bit used[int];
    bit held[int];
    int header_word;
    sw_repair_t port;

    records.push_back('{0, 0, 0});
    used[spare_key(0, 0)] = 1;
    void'(image.add_insertion(records));
    power_down();
    burn_image(image);
    die.set_latency(FAST_LATENCY);
    power_cycle();
    check_load("zero record", reference);
    port = '0;
    port.row_en[0] = 1'b1;
    check_ports(0, port, "zero record");

    // Second insertion by register writes, then both come back
    held_from(reference, held);
    random_records(3, used, second);
    foreach (second[r]) repair_write(second[r]);
    env.wait_cycles(SW_CFG.mems_per_group + 4);
    program_and_check(held, "second insertion", header_word);
    if (header_word != 2) log.error($sformatf("second insertion at word %0d", header_word));
    power_cycle();
    check_load("zero record and second insertion", reference);
    if (reference.applied.size() != 4) log.error("the reference does not restore both insertions");
  endtask

  // --------------------------------------------------------------------------
  // Reset at every burn of a programming run
  // --------------------------------------------------------------------------

  task automatic fuse_program_cut();
    tb_fuse_record_t base[$];
    tb_fuse_record_t fresh[$];
    tb_fuse_image image;
    tb_fuse_image reference;
    tb_fuse_image planned;
    bit used[int];
    int words;
    int burns;
    int first;
    int skipped = 0;
    int applied = 0;

    random_records(2, used, base);
    random_records(3, used, fresh);
    words = tb_fuse_image::words_for(fresh.size());
    burns = 2 * words + 2;
    first = 1 + tb_fuse_image::words_for(base.size());

    // The planned run, for the bit counts of each burn
    planned = new();
    void'(planned.add_insertion(base));
    void'(planned.add_insertion(fresh));

    for (int run = 0; run < 2 * burns; run++) begin
      int burn = run % burns;
      int word_index;
      int bits;
      int ones;
      int waited = 0;
      bit [31:0] status;
      bit held[int];
      string what;

      // Data words of copy A, data words of copy B, header A, header B
      if (burn < words) word_index = first + 1 + burn;
      else if (burn < 2 * words) word_index = HALF + first + 1 + burn - words;
      else if (burn == 2 * words) word_index = first;
      else word_index = HALF + first;
      ones = $countones(planned.raw[word_index]);
      bits = (run < burns) ? rng.range(0, ones - 1) : 64;
      what = $sformatf("cut at burn %0d (word %0d) after %0d of %0d bits", burn, word_index,
                       (bits > ones) ? ones : bits, ones);

      image = new();
      void'(image.add_insertion(base));
      power_down();
      burn_image(image);
      die.set_latency(FAST_LATENCY);
      power_cycle();
      check_load({what, ", base load"}, reference);
      held_from(reference, held);

      foreach (fresh[r]) repair_write(fresh[r]);
      env.wait_cycles(SW_CFG.mems_per_group + 4);
      die.arm_cut(burn, bits);
      env.apb.write(fuse_reg(FUSE_CTRL), CTRL_PROGRAM);
      while (!die.cut_hit && waited < PROGRAM_LIMIT) begin
        @(negedge env.vif.clk);
        waited++;
      end
      if (!die.cut_hit) begin
        log.error($sformatf("%s: the run never reached that burn", what));
        continue;
      end

      // Reset in the cut, then the load must take the insertion whole or skip it
      power_cycle();
      check_load(what, reference);
      if (reference.fail) log.error($sformatf("%s: the reference flags the image", what));
      if (reference.applied.size() == base.size()) skipped++;
      else if (reference.applied.size() == base.size() + fresh.size()) applied++;
      else log.error($sformatf("%s: the reference applies %0d records", what,
                               reference.applied.size()));

      // A repeated run restores the insertion that was left out
      if (reference.applied.size() == base.size()) begin
        int header_word;
        held_from(reference, held);
        foreach (fresh[r]) repair_write(fresh[r]);
        env.wait_cycles(SW_CFG.mems_per_group + 4);
        program_and_check(held, {what, ", repeated run"}, header_word);
        power_cycle();
        check_load({what, ", after the repeated run"}, reference);
        if (reference.applied.size() != base.size() + fresh.size())
          log.error($sformatf("%s: the repeated run is not restored", what));
      end
    end
    log.note($sformatf("program cuts: %0d runs, %0d left the insertion out, %0d kept it",
                       2 * burns, skipped, applied));
    if (skipped == 0 || applied == 0) log.error("the cuts did not reach both outcomes");
  endtask

  // --------------------------------------------------------------------------
  // Bits that fail to blow
  // --------------------------------------------------------------------------

  // Runs PROGRAM on a blank die after a load, with three new register records
  task automatic weak_run(string what, output bit [31:0] status, output bit [31:0] info);
    tb_fuse_image reference;
    tb_fuse_record_t fresh[$];
    bit used[int];
    check_load({what, ", blank load"}, reference);
    random_records(3, used, fresh);
    foreach (fresh[r]) repair_write(fresh[r]);
    env.wait_cycles(SW_CFG.mems_per_group + 4);
    env.apb.write(fuse_reg(FUSE_CTRL), CTRL_PROGRAM);
    wait_fuse_idle(PROGRAM_LIMIT, status);
    env.apb.read(fuse_reg(FUSE_PROGRAM_INFO), info);
    log.note($sformatf("%s: STATUS 0x%08h, PROGRAM_INFO 0x%08h", what, status, info));
  endtask

  task automatic fuse_weak_bits();
    tb_fuse_image blank = new();
    tb_fuse_image reference;
    bit [31:0] status;
    bit [31:0] info;

    // TYPE of copy A's header fails to blow, so its read-back is corrected
    power_down();
    burn_image(blank);
    die.set_latency(FAST_LATENCY);
    die.set_program_timing(rng.range(2, 10), rng.range(1, 4));
    die.dud[0] = 64'h1 << 55;
    power_cycle();
    weak_run("weak header bit", status, info);
    if (!status[3] || status[4] || status[5] || info[23:16] != 1 || info[31:24] != 0)
      log.error("weak header bit: the run did not end with one word corrected on read-back");
    power_cycle();
    check_load("weak header bit", reference);
    if (reference.applied.size() != 3 || reference.corrected[0] != 1)
      log.error("weak header bit: the reference does not correct the header");

    // Copy A's first data word stays blank, so the load falls back to copy B
    power_down();
    burn_image(blank);
    die.dud[1] = '1;
    power_cycle();
    weak_run("blank data word in copy A", status, info);
    if (!status[3] || status[4] || status[5])
      log.error("blank data word in copy A: the run failed with copy B intact");
    power_cycle();
    check_load("blank data word in copy A", reference);
    if (reference.applied.size() != 3 || reference.fallbacks != 1)
      log.error("blank data word in copy A: the reference does not fall back to copy B");

    // The same word lost in both copies gives PROGRAM_FAIL and no header
    power_down();
    burn_image(blank);
    die.dud[1] = '1;
    die.dud[HALF+1] = '1;
    power_cycle();
    weak_run("data word lost in both copies", status, info);
    if (status[3] && !status[4]) log.error("data word lost in both copies: PROGRAM_FAIL clear");
    check_fuse_irq(5'b01000, 5'b01000, "data word lost in both copies");
    if (die.blown[0] != '0 || die.blown[HALF] != '0)
      log.error("data word lost in both copies: a header was written");
    power_cycle();
    check_load("data word lost in both copies", reference);
    if (reference.applied.size() != 0 || reference.fail)
      log.error("data word lost in both copies: the reference applies or flags the headless words");
  endtask

  // --------------------------------------------------------------------------
  // Second insertion merged after a new BIST run
  // --------------------------------------------------------------------------

  // A stuck cell in local memory 3 of the group, the smallest geometry
  task automatic bist_repair(int group, output int memory);
    sw_mem_fault_pkg::mem_state memory_state;
    sw_mem_fault_pkg::fault_t fault;
    bit [31:0] status;
    int local_index = 3;
    memory = group * int'(SW_CFG.mems_per_group) + local_index;
    memory_state = sw_mem_fault_pkg::mem_db::get(memory, geom_rows(memory), geom_cols(memory));
    fault = '{
        kind: sw_mem_fault_pkg::FAULT_STUCK,
        victim: '{
            space: sw_mem_fault_pkg::SPACE_MAIN,
            index: 0,
            row: rng.range(0, geom_rows(memory) - 1),
            col: rng.range(0, geom_cols(memory) - 1),
            bit_index: rng.range(0, 15)
        },
        value: 1'(rng.range(0, 1)),
        aggressor: '{space: sw_mem_fault_pkg::SPACE_MAIN, index: 0, row: 0, col: 0, bit_index: 0},
        rise: 1'b0,
        pattern: '0
    };
    memory_state.clear_faults();
    memory_state.faults.push_back(fault);
    env.apb.write(bist_reg(group, BIST_MEM_SELECT), 32'(1 << local_index));
    env.apb.write(bist_reg(group, BIST_CTRL), CTRL_RESET | 32'h1);
    wait_group_idle(group, RUN_LIMIT, status);
    env.apb.check(bist_reg(group, BIST_RESULT + 12'(4 * local_index)), CODE_REPAIRED,
                  $sformatf("BIST result of memory %0d", memory), 32'h7);
  endtask

  task automatic fuse_merge();
    tb_fuse_image image = new();
    tb_fuse_image reference;
    tb_fuse_record_t extra[$];
    tb_fuse_record_t moved;
    bit used[int];
    bit held[int];
    int first_memory;
    int second_memory;
    int header_word;
    sw_repair_t kept;

    // Blank die, first BIST repair and one register record in the last group
    power_down();
    burn_image(image);
    die.set_latency(FAST_LATENCY);
    power_cycle();
    check_load("blank die", reference);
    held_from(reference, held);
    bist_repair(0, first_memory);
    for (int s = 0; s < 4; s++) used[spare_key(first_memory, s)] = 1;
    extra.push_back(random_record(MEMS - 1, 1));
    used[spare_key(MEMS - 1, 1)] = 1;
    repair_write(extra[0]);
    env.wait_cycles(SW_CFG.mems_per_group + 4);
    program_and_check(held, "first insertion", header_word);
    if (header_word != 0) log.error($sformatf("first insertion at word %0d", header_word));
    power_cycle();
    check_load("first insertion", reference);
    kept = env.vif.repair[first_memory];
    if (kept == '0) log.error($sformatf("memory %0d not repaired by the image", first_memory));

    // Second BIST repair, and a held spare moved to a new address
    held_from(reference, held);
    bist_repair(SW_CFG.num_groups - 1, second_memory);
    moved = extra[0];
    moved.address = (moved.address + 1) % geom_rows(moved.memory);
    repair_write(moved);
    env.wait_cycles(SW_CFG.mems_per_group + 4);
    program_and_check(held, "second insertion", header_word);
    if (header_word != reference.first_free)
      log.error($sformatf("second insertion at word %0d, first free %0d", header_word,
                          reference.first_free));

    // Power-up restores both, with the moved spare at its first address
    power_cycle();
    check_load("both insertions", reference);
    if (env.vif.repair[first_memory] !== kept)
      log.error($sformatf("memory %0d repair not restored", first_memory));
    if (env.vif.repair[second_memory] == '0)
      log.error($sformatf("memory %0d not repaired by the image", second_memory));
    if (env.vif.repair[MEMS-1].row_addr[1] != 9'(extra[0].address))
      log.error("the held spare was written again with its new address");
    readback_tap(header_word, "TAP readback of the second header");
    readback_tap(HALF + header_word, "TAP readback of the second header");
  endtask

  // --------------------------------------------------------------------------
  // Second run started as soon as the first clears BUSY
  // --------------------------------------------------------------------------

  task automatic fuse_program_again();
    tb_fuse_image blank = new();
    tb_fuse_image reference;
    tb_fuse_record_t first[$];
    tb_fuse_record_t second[$];
    bit used[int];
    bit held[int];
    bit [31:0] status;
    int header_word;
    int waited = 0;

    power_down();
    burn_image(blank);
    die.set_latency(FAST_LATENCY);
    power_cycle();
    check_load("blank die", reference);
    held_from(reference, held);
    random_records(3, used, first);
    foreach (first[r]) repair_write(first[r]);
    env.wait_cycles(SW_CFG.mems_per_group + 4);

    // The second set is enabled once the first run burns, after its collect
    env.apb.write(fuse_reg(FUSE_CTRL), CTRL_PROGRAM);
    while (die.burns == 0 && waited < PROGRAM_LIMIT) begin
      @(negedge env.vif.clk);
      waited++;
    end
    if (die.burns == 0) log.error("first run: no burn started");
    random_records(2, used, second);
    foreach (second[r]) repair_write(second[r]);
    wait_fuse_idle(PROGRAM_LIMIT, status);
    if (!status[3] || status[4] || status[5])
      log.error($sformatf("first run: fuse STATUS 0x%08h", status));
    foreach (first[r]) held[spare_key(first[r].memory, first[r].spare)] = 1;

    // No time passes between the idle STATUS read and the PROGRAM write
    program_and_check(held, "second run", header_word);
    if (header_word != 1 + tb_fuse_image::words_for(first.size()))
      log.error($sformatf("second run: header at word %0d, expected %0d", header_word,
                          1 + tb_fuse_image::words_for(first.size())));
    if (die.problems.size() != 0)
      log.error($sformatf("fuse array port: %0d problems, first: %s", die.problems.size(),
                          die.problems[0]));

    power_cycle();
    check_load("both runs", reference);
    if (reference.applied.size() != first.size() + second.size())
      log.error($sformatf("both runs: the reference applies %0d of %0d records",
                          reference.applied.size(), first.size() + second.size()));
  endtask

  // --------------------------------------------------------------------------
  // Reset during a load
  // --------------------------------------------------------------------------

  task automatic fuse_load_reset();
    tb_fuse_image image;
    tb_fuse_image reference;
    tb_fuse_record_t groups[$][$];
    bit used[int];
    bit [31:0] data;
    bit error;
    int full;

    image = random_image(2, HALF - 3, used, groups);
    image.raw[1] ^= random_bits(2);
    image.raw[0] ^= random_bits(1);
    power_down();
    burn_image(image);
    die.set_latency(20);
    fuse_power_up(LOAD_LIMIT, full);
    check_load("image before the resets", reference);

    for (int k = 0; k < 6; k++) begin
      int at = rng.range(1, full - 1);
      power_down();
      for (int m = 0; m < MEMS; m++)
        if (env.vif.repair[m] !== '0) log.error($sformatf("memory %0d repair port set in reset", m));
      if (env.vif.repair_done !== 1'b0 || env.vif.repair_fail !== 1'b0)
        log.error("repair_done or repair_fail high in reset");
      env.release_reset();
      env.apb.transfer(0, fuse_reg(FUSE_STATUS), 0, data, error, 4'hF, 1);
      if (error || !data[0] || data[1])
        log.error($sformatf("fuse STATUS 0x%08h in the first access after reset", data));
      env.wait_cycles(at);
      if (env.vif.repair_done !== 1'b0) log.error($sformatf("load done before cycle %0d", at));
      log.note($sformatf("reset %0d at cycle %0d of the load", k, at));
    end
    power_cycle();
    check_load("load after the resets", reference);
  endtask

  // --------------------------------------------------------------------------
  // Three- and four-bit errors in header words
  // --------------------------------------------------------------------------

  // Header damage per trial: copy A only, copy B only, both copies, or one
  // copy chosen per header
  typedef enum int {
    NOISE_A,
    NOISE_B,
    NOISE_BOTH,
    NOISE_EITHER
  } noise_mode_e;

  task automatic fuse_header_noise();
    int trials = (HALF > 8) ? 24 : 32;
    int flagged = 0;
    int fallback_loads = 0;
    int whole = 0;

    for (int t = 0; t < trials; t++) begin
      tb_fuse_image image;
      tb_fuse_image reference;
      tb_fuse_record_t groups[$][$];
      tb_fuse_record_t collected[$];
      bit used[int];
      int headers[$];
      int header_of[int];
      bit damaged_a[int];
      int present[];
      int records = 0;
      int at = 0;
      int complete = 0;
      int forced;
      noise_mode_e mode = noise_mode_e'(t % 4);
      bit [31:0] status;
      string what;

      image = random_image(3, (HALF > 8) ? 6 : 3, used, groups);
      foreach (groups[g]) begin
        records += groups[g].size();
        headers.push_back(at);
        for (int r = 0; r < groups[g].size(); r++)
          header_of[spare_key(groups[g][r].memory, groups[g][r].spare)] = g;
        at += 1 + tb_fuse_image::words_for(groups[g].size());
      end

      // Each header damaged with even odds, at least one
      forced = rng.range(0, headers.size() - 1);
      what = $sformatf("noise trial %0d, %s, headers", t, mode.name());
      foreach (headers[h]) begin
        bit hit_a;
        bit hit_b;
        if (h != forced && rng.range(0, 1) == 0) continue;
        case (mode)
          NOISE_A: hit_a = 1;
          NOISE_B: hit_a = 0;
          NOISE_BOTH: hit_a = 1;
          default: hit_a = rng.range(0, 1);
        endcase
        hit_b = (mode == NOISE_B || mode == NOISE_BOTH || (mode == NOISE_EITHER && !hit_a));
        if (hit_a) image.raw[headers[h]] ^= random_bits(rng.range(3, 4));
        if (hit_b) image.raw[HALF+headers[h]] ^= random_bits(rng.range(3, 4));
        damaged_a[h] = hit_a;
        what = $sformatf("%s %0d%s%s", what, headers[h], hit_a ? "A" : "", hit_b ? "B" : "");
      end

      power_down();
      burn_image(image);
      die.set_latency(FAST_LATENCY);
      power_cycle();

      // The rules of the load as written
      check_load(what, reference);
      env.apb.read(fuse_reg(FUSE_STATUS), status);

      // Every enabled spare comes from a whole insertion
      enabled_spares(collected);
      present = new[groups.size()];
      foreach (present[g]) present[g] = 0;
      foreach (collected[r]) begin
        int key = spare_key(collected[r].memory, collected[r].spare);
        bit found = 0;
        if (header_of.exists(key)) begin
          tb_fuse_record_t owner[$] = groups[header_of[key]];
          foreach (owner[q])
            if (spare_key(owner[q].memory, owner[q].spare) == key &&
                owner[q].address == collected[r].address)
              found = 1;
        end
        if (!found) log.error($sformatf("%s: %s applied, no good header covers it", what,
                                        describe(collected[r])));
        else present[header_of[key]]++;
      end
      foreach (groups[g]) begin
        if (present[g] != 0 && present[g] != groups[g].size())
          log.error($sformatf("%s: insertion %0d applied in part (%0d of %0d records)", what, g,
                              present[g], groups[g].size()));
        if (present[g] == groups[g].size()) complete++;
      end

      // Every record with the flag clear, or none with it set
      if (env.vif.repair_fail === 1'b1) begin
        flagged++;
        if (collected.size() != 0)
          log.error($sformatf("%s: %0d spares enabled by a failed load", what, collected.size()));
      end else if (complete != groups.size()) begin
        log.error($sformatf("%s: %0d of %0d insertions applied without a flag", what, complete,
                            groups.size()));
      end else begin
        whole++;
      end
      if (mode != NOISE_BOTH && env.vif.repair_fail !== 1'b0)
        log.error($sformatf("%s: load failed with one copy of each header intact", what));

      // A damaged copy A header is accepted only as a fallback
      if (status[7]) fallback_loads++;
      if (env.vif.repair_fail === 1'b0 && damaged_a.size() != 0) begin
        bit any_a = 0;
        foreach (damaged_a[h]) any_a |= damaged_a[h];
        if (any_a && !status[7])
          log.error($sformatf("%s: copy A header damaged, FALLBACK clear (STATUS 0x%08h)", what,
                              status));
      end
      if (env.vif.repair_fail === 1'b1 || complete != groups.size())
        foreach (damaged_a[h])
          log.note($sformatf("%s: word %0d %s", what, headers[h],
                             describe_header(image, headers[h])));
    end
    log.note($sformatf(
             "header noise: %0d trials, %0d loaded whole, %0d flagged, %0d with FALLBACK",
             trials,
             whole,
             flagged,
             fallback_loads
             ));
    if (whole == 0 || fallback_loads == 0)
      log.error("header noise: the trials did not reach a whole load with a fallback");
  endtask

  // --------------------------------------------------------------------------
  // Power-up time of a full image at the slowest read latency
  // --------------------------------------------------------------------------

  task automatic powerup();
    int worst = 0;
    string worst_case;

    for (int pass = 0; pass < 2; pass++) begin
      tb_fuse_image image = new();
      tb_fuse_image reference;
      tb_fuse_record_t records[$];
      bit used[int];
      int memories[$];
      int cycles;
      int repaired = 0;
      string what = (pass == 0) ? "copy A clean" : "copy A uncorrectable in every word";

      // One spare in each of as many memories as the image holds
      for (int m = 0; m < MEMS; m++) memories.push_back(m);
      memories.shuffle();
      for (int r = 0; r < 2 * (HALF - 1); r++) begin
        int memory = memories[r%MEMS];
        int spare = rng.range(0, 3);
        while (used.exists(spare_key(memory, spare))) spare = (spare + 1) % 4;
        used[spare_key(memory, spare)] = 1;
        records.push_back(random_record(memory, spare));
      end
      if (image.add_insertion(records) != 0 || image.first_free != HALF)
        log.error("full image does not fill copy A");
      if (pass == 1) for (int i = 0; i < HALF; i++) image.raw[i] ^= random_bits(2);

      power_down();
      burn_image(image);
      die.set_latency(SLOW_LATENCY);
      fuse_power_up(LOAD_LIMIT, cycles);
      check_load(what, reference);
      if (die.reads != ((pass == 0) ? HALF + 1 : FUSE_WORDS))
        log.error($sformatf("%s: %0d words read, expected %0d", what, die.reads,
                            (pass == 0) ? HALF + 1 : FUSE_WORDS));
      for (int m = 0; m < MEMS; m++) if (env.vif.repair[m] != '0) repaired++;
      log.note($sformatf("full image, %s: %0d cycles, %0d reads, %0d records, %0d memories repaired",
                         what, cycles, die.reads, records.size(), repaired));
      if (reference.applied.size() != records.size())
        log.error($sformatf("%s: the reference applies %0d of %0d records", what,
                            reference.applied.size(), records.size()));
      if (cycles > POWERUP_LIMIT)
        log.error($sformatf("%s: power-up repair took %0d cycles, limit %0d", what, cycles,
                            POWERUP_LIMIT));
      if (cycles > worst) begin
        worst = cycles;
        worst_case = $sformatf("%s, %0d reads, %0d records in %0d memories", what, die.reads,
                               records.size(), repaired);
      end
    end
    $display("POWERUP: %0d cycles from reset release to repair_done, read latency %0d, %s", worst,
             SLOW_LATENCY, worst_case);
  endtask

endclass
