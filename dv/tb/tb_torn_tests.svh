// ============================================================================
// tb_torn_tests.svh : fuse loads after a torn header word
// ============================================================================

// A group of its own that builds on the fuse group's loads, checks and runs
class tb_torn_tests extends tb_fuse_tests;

  function new(tb_env env);
    super.new(env);
  endfunction

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------

  task automatic run(string name);
    die = sw_efuse_pkg::state;
    case (name)
      "fuse_torn_reference": fuse_torn_reference();
      "fuse_torn_header": fuse_torn_header();
      default: super.run(name);
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Torn words
  // --------------------------------------------------------------------------

  // Bits of word blown when a burn in the given order stops after `bits`
  function bit [63:0] partial_burn(bit [63:0] word, int unsigned order[64], int bits);
    bit [63:0] part = '0;
    int blown = 0;
    for (int k = 0; k < 64 && blown < bits; k++) begin
      if (word[order[k]]) begin
        part[order[k]] = 1'b1;
        blown++;
      end
    end
    return part;
  endfunction

  // A valid header at word `at` whose COUNT goes past its own data words
  function bit reaches(bit [63:0] word, int at, int own);
    bit [55:0] data;
    if (tb_fuse_code::decode(word, data) == WORD_UNCORRECTABLE) return 0;
    return tb_fuse_code::header_valid(data, at, HALF) && tb_fuse_code::count_of(data) > own;
  endfunction

  function void reaching_cuts(bit [63:0] word, int unsigned order[64], int at, int own,
                              output int cuts[$]);
    cuts.delete();
    for (int bits = 0; bits < $countones(word); bits++)
      if (reaches(partial_burn(word, order, bits), at, own)) cuts.push_back(bits);
  endfunction

  function void random_order(output int unsigned order[64]);
    foreach (order[k]) order[k] = k;
    for (int k = 63; k > 0; k--) begin
      int j = rng.range(0, k);
      int unsigned swap = order[k];
      order[k] = order[j];
      order[j] = swap;
    end
  endfunction

  // Spares of one group, so that the insertion does not depend on how the
  // collect interleaves the groups
  function void group_records(int group, int count, ref bit used[int],
                              output tb_fuse_record_t records[$]);
    records.delete();
    while (records.size() < count) begin
      int memory = group * int'(SW_CFG.mems_per_group) + rng.range(0, SW_CFG.mems_per_group - 1);
      int spare = rng.range(0, 3);
      if (used.exists(spare_key(memory, spare))) continue;
      used[spare_key(memory, spare)] = 1;
      records.push_back(random_record(memory, spare));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Reference loader on images built by hand
  // --------------------------------------------------------------------------

  // Insertion at words 0 to 1, a copy A header at word 2 with COUNT 1 to 4
  // and a wrong CRC over one data word, and an insertion at words 4 to 6.
  // The counts below are worked out from rule 7 of the load.
  task automatic fuse_torn_reference();
    tb_fuse_record_t base[$];
    tb_fuse_record_t torn[$];
    tb_fuse_record_t later[$];
    bit used[int];
    random_records(2, used, base);
    random_records(2, used, torn);
    random_records(4, used, later);

    for (int count = 1; count <= 5; count++) begin
      tb_fuse_image image = new();
      tb_fuse_image layout = new();
      int reads;
      string what = $sformatf("torn header COUNT %0d", count);
      void'(image.add_insertion(base));
      void'(layout.add_insertion(torn));
      image.raw[3] = layout.raw[1];
      image.raw[HALF+3] = layout.raw[HALF+1];
      image.first_free = 4;
      void'(image.add_insertion(later));
      image.raw[2] = tb_fuse_code::encode(tb_fuse_code::header(count, 32'h0BAD_C0DE));

      // Words 0 to 2 take five reads. Both passes read word 3, and from
      // COUNT 2 they stop at word 4, which is read again in both copies.
      reads = 5 + 2 + ((count >= 2) ? 2 : 0) + 4 + (HALF - 7);
      image.load();
      if (image.fail || image.torn != 1 || image.insertions != 2 ||
          image.applied.size() != base.size() + later.size())
        log.error($sformatf("%s: fail %0b, %0d torn, %0d insertions, %0d records", what,
                            image.fail, image.torn, image.insertions, image.applied.size()));
      if (image.reads != reads)
        log.error($sformatf("%s: %0d reads, expected %0d", what, image.reads, reads));
      if (image.read_map[4] != 1 + ((count >= 2) ? 1 : 0) ||
          image.read_map[HALF+4] != 1 + ((count >= 2) ? 1 : 0) ||
          image.read_map[5] != 1 || image.read_map[HALF+5] != 0)
        log.error($sformatf("%s: words 4 and 5 read %0d, %0d, %0d and %0d times", what,
                            image.read_map[4], image.read_map[HALF+4], image.read_map[5],
                            image.read_map[HALF+5]));
      if (image.torn_reads != ((count >= 2) ? 2 : 0))
        log.error($sformatf("%s: %0d reads allowed after the torn header", what,
                            image.torn_reads));

      // The same header in copy B as well is a failed load
      image.raw[HALF+2] = image.raw[2];
      image.load();
      if (!image.fail || image.applied.size() != 0 || image.torn != 0)
        log.error($sformatf("%s in both copies: fail %0b, %0d torn, %0d records", what,
                            image.fail, image.torn, image.applied.size()));
    end
  endtask

  // --------------------------------------------------------------------------
  // Cut inside a header burn, then a later run and a load
  // --------------------------------------------------------------------------

  // One cut, then a run with the same spares and one more, then a load.
  // Returns whether the torn word reaches the later insertion.
  task automatic torn_case(int copy, int bits, int unsigned order[64], string order_name,
                           tb_fuse_record_t base[$], tb_fuse_record_t extra[$],
                           tb_fuse_record_t more[$], int first, int own, output bit reach);
    tb_fuse_image image = new();
    tb_fuse_image reference;
    tb_fuse_image every = new();
    tb_fuse_record_t wanted[$];
    sw_repair_t ports[MEMS];
    bit held[int];
    int header_word;
    int waited = 0;
    string what = $sformatf("%s, copy %s header cut after %0d bits", order_name,
                            (copy == 0) ? "A" : "B", bits);
    reach = 0;

    void'(image.add_insertion(base));
    power_down();
    burn_image(image);
    die.set_burn_order(order);
    die.set_latency(FAST_LATENCY);
    power_cycle();
    check_load({what, ", base load"}, reference);
    held_from(reference, held);

    foreach (extra[r]) repair_write(extra[r]);
    env.wait_cycles(SW_CFG.mems_per_group + 4);
    die.arm_cut(2 * own + copy, bits);
    env.apb.write(fuse_reg(FUSE_CTRL), CTRL_PROGRAM);
    while (!die.cut_hit && waited < PROGRAM_LIMIT) begin
      @(negedge env.vif.clk);
      waited++;
    end
    if (!die.cut_hit) begin
      log.error($sformatf("%s: the run never reached that burn", what));
      return;
    end

    // The torn insertion is the last of the image here
    power_cycle();
    check_load({what, ", after the cut"}, reference);
    if (reference.fail ||
        (reference.applied.size() != base.size() &&
         reference.applied.size() != base.size() + extra.size()))
      log.error($sformatf("%s: the reference applies %0d records, fail %0b", what,
                          reference.applied.size(), reference.fail));
    reach = copy == 0 && reaches(die.read_value(first), first, own);

    // Later run with the same spares and one more
    held_from(reference, held);
    foreach (extra[r]) repair_write(extra[r]);
    foreach (more[r]) repair_write(more[r]);
    env.wait_cycles(SW_CFG.mems_per_group + 4);
    program_and_check(held, {what, ", later run"}, header_word);
    if (header_word != first + 1 + own)
      log.error($sformatf("%s: later run at word %0d, expected %0d", what, header_word,
                          first + 1 + own));

    power_cycle();
    check_load({what, ", later load"}, reference);
    if (env.vif.repair_fail !== 1'b0 || reference.fail)
      log.error($sformatf("%s: repair_fail %b, reference fail %0b", what, env.vif.repair_fail,
                          reference.fail));
    if (die.reads > FUSE_WORDS + reference.torn_reads)
      log.error($sformatf("%s: %0d reads, bound %0d with %0d torn headers", what, die.reads,
                          FUSE_WORDS + reference.torn_reads, reference.torn));
    if (reach && reference.torn != 1)
      log.error($sformatf("%s: the torn word reaches the later insertion, reference finds %0d torn",
                          what, reference.torn));
    foreach (base[r]) wanted.push_back(base[r]);
    foreach (extra[r]) wanted.push_back(extra[r]);
    foreach (more[r]) wanted.push_back(more[r]);
    every.applied = wanted;
    every.expected_ports(ports);
    for (int m = 0; m < MEMS; m++)
      if (env.vif.repair[m] !== ports[m])
        log.error($sformatf("%s: memory %0d repair port %h, every run's spares give %h", what,
                            m, env.vif.repair[m], ports[m]));
  endtask

  // Every cut point of both header burns with the lowest bit first, then
  // the cut points that reach the later insertion under a burn order
  // searched on the header that the design wrote.
  task automatic fuse_torn_header();
    tb_fuse_record_t base[$];
    tb_fuse_record_t extra[$];
    tb_fuse_record_t more[$];
    tb_fuse_image image = new();
    tb_fuse_image reference;
    bit used[int];
    bit held[int];
    bit [63:0] header;
    int unsigned order[64];
    int cuts[$];
    int group = rng.range(0, SW_CFG.num_groups - 1);
    int first;
    int own;
    int header_word;
    int cases = 0;
    int reached = 0;
    int searched;
    bit reach;

    group_records(group, 2, used, base);
    group_records(group, (HALF > 8) ? 3 : 2, used, extra);
    group_records(group, 1, used, more);
    first = 1 + tb_fuse_image::words_for(base.size());
    own = tb_fuse_image::words_for(extra.size());

    // Uncut run, for the header word as written
    void'(image.add_insertion(base));
    power_down();
    burn_image(image);
    die.set_latency(FAST_LATENCY);
    power_cycle();
    check_load("dry run, base load", reference);
    held_from(reference, held);
    foreach (extra[r]) repair_write(extra[r]);
    env.wait_cycles(SW_CFG.mems_per_group + 4);
    program_and_check(held, "dry run", header_word);
    header = die.blown[first];
    log.note($sformatf("torn header: word %0d holds 0x%016h, %0d bits", first, header,
                       $countones(header)));

    foreach (order[k]) order[k] = k;
    for (int copy = 0; copy < 2; copy++) begin
      for (int bits = 0; bits < $countones(header); bits++) begin
        torn_case(copy, bits, order, "lowest bit first", base, extra, more, first, own, reach);
        cases++;
        if (reach) reached++;
      end
    end
    log.note($sformatf("torn header, lowest bit first: %0d cases, %0d cut points reach", cases,
                       reached));

    // Highest bit first, then random orders, until some cut point reaches
    foreach (order[k]) order[k] = 63 - k;
    reaching_cuts(header, order, first, own, cuts);
    for (searched = 1; cuts.size() == 0 && searched < 2000; searched++) begin
      random_order(order);
      reaching_cuts(header, order, first, own, cuts);
    end
    if (cuts.size() == 0) begin
      log.error("torn header: no burn order reaches the later insertion");
    end else begin
      string name = (searched == 1) ? "highest bit first" : $sformatf("random order %0d",
                                                                      searched);
      foreach (cuts[c]) begin
        torn_case(0, cuts[c], order, name, base, extra, more, first, own, reach);
        cases++;
        if (!reach) log.error($sformatf("%s: cut after %0d bits was planned to reach", name,
                                        cuts[c]));
        else reached++;
      end
      log.note($sformatf("torn header, %s: %0d of %0d cut points reach", name, cuts.size(),
                         $countones(header)));
    end
    log.note($sformatf("torn header: %0d cases, %0d reach the later insertion", cases, reached));
    foreach (order[k]) order[k] = k;
    die.set_burn_order(order);
  endtask

endclass
