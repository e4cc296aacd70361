// ============================================================================
// tb_bank_race_tests.svh : X-mask writes and bank register races
// ============================================================================

class tb_bank_race_tests extends tb_test_base;

  // X-mask register halves
  localparam int LOW = 0;
  localparam int HIGH = 1;

  // Node with the X-mask under test, present in both builds
  localparam int MASK_NODE = 3;

  function new(tb_env env);
    super.new(env);
  endfunction

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------

  task automatic run(string name);
    case (name)
      "xmask_write_clears_valid": xmask_write_clears_valid();
      "xmask_write_at_accept": xmask_write_at_accept();
      "bank_write_in_validation": bank_write_in_validation();
      "commit_both_one_refused": commit_both_one_refused();
      "err_node_early_rules": err_node_early_rules();
      default: log.error($sformatf("test %s is not a bank race test", name));
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Common steps
  // --------------------------------------------------------------------------

  function bit [19:0] xmask_reg(int index, int node, int half);
    return bank_reg(index, 'h200 + 8 * node + 4 * half);
  endfunction

  // One half of a node's X-mask as the register reads it. The small build has no high half.
  function bit [31:0] xmask_half(tb_bank bank, int node, int half);
    bit [63:0] full = 64'(bank.xmask[node]);
    return full[32*half+:32];
  endfunction

  function void set_xmask_half(tb_bank bank, int node, int half, bit [31:0] value);
    bit [63:0] full = 64'(bank.xmask[node]);
    full[32*half+:32] = value;
    bank.xmask[node] = chains_t'(full);
  endfunction

  // Setup phase of an APB transfer at the current falling edge, and the cycles it took
  task automatic transfer_now(bit write, bit [19:0] addr, bit [31:0] data, output bit error,
                              output int cycles);
    bit [31:0] unused;
    longint begun = env.cycle;
    env.apb.transfer(write, addr, data, unused, error, 4'hF, 1);
    cycles = int'(env.cycle - begun);
  endtask

  task automatic wait_validated(output bit [31:0] status);
    int polls = 0;
    do begin
      env.apb.read(REG_BANK_STATUS, status);
      polls++;
    end while (status[3:2] != 0 && polls < 200);
    if (status[3:2] != 0) log.error($sformatf("BANK_STATUS 0x%08h: BUSY never cleared", status));
  endtask

  // VALID and ERR of a bank, and ERR_NODE where validation failed
  function void expect_bank(bit [31:0] status, int index, int code, int node, string what);
    bit valid = status[index];
    int err = status[8+4*index+:4];
    int err_node = status[16+8*index+:6];
    if (valid != (code == 0) || err != code || (code != 0 && err_node != node))
      log.error($sformatf(
                "%s: bank %0d BANK_STATUS 0x%08h (VALID %0b ERR %0d ERR_NODE %0d), expected %s",
                what,
                index,
                status,
                valid,
                err,
                err_node,
                (code == 0) ? "VALID" : $sformatf("ERR %0d ERR_NODE %0d", code, node)
                ));
  endfunction

  // Bank registers written as program_bank writes them, without a commit
  task automatic write_bank(int index, tb_bank bank);
    env.apb.write(bank_reg(index, 'h000), bank.packet_width);
    env.apb.write(bank_reg(index, 'h004), bank.pattern_length);
    env.apb.write(bank_reg(index, 'h008), bank.limit);
    for (int n = 0; n < NODES; n++)
    if (bank.enable[n] || env.shadow[index].enable[n] ||
        env.node_map_value(env.shadow[index], n) != 0)
      env.apb.write(bank_reg(index, 'h100 + 4 * n), env.node_map_value(bank, n));
    for (int n = 0; n < NODES; n++) env.write_xmask(index, bank, n);
    env.shadow[index] = bank.copy();
    env.shadow[index].valid = 0;
    env.model.set_bank(index, env.shadow[index]);
  endtask

  // An accepted commit of the banks in mask, checked against the model's validation
  task automatic commit(int mask, string what, output bit [31:0] status);
    env.apb.write(REG_BANK_CTRL, 32'(mask));
    env.commits++;
    wait_validated(status);
    for (int b = 0; b < 2; b++)
    if (mask[b]) begin
      int code;
      int node;
      tb_bank bank = env.shadow[b].copy();
      env.model.validate(bank, code, node);
      expect_bank(status, b, code, node, what);
      bank.valid = (code == 0) && status[b];
      env.shadow[b] = bank.copy();
      env.model.set_bank(b, bank);
    end
  endtask

  // Packets at least one beat wide
  function tb_bank wide_bank(int nodes[$], int chains[$], bit modes[$], int pattern_length);
    tb_bank bank = make_bank(nodes, chains, modes, 0, pattern_length);
    if (bank.packet_width < W) bank.packet_width = W;
    return bank;
  endfunction

  function bit [19:0] counter_reg(counter_e index);
    return REG_COUNTERS + 20'(4 * int'(index));
  endfunction

  // --------------------------------------------------------------------------
  // 1 X-mask write to a valid bank that is not in use
  // --------------------------------------------------------------------------

  // Node 3 is compressed in both banks, in compare mode in bank 1. Each half of its X-mask
  // is written in each bank while the other bank carries the traffic. The write clears
  // VALID, so a header naming the bank at a LOCKED boundary fails its check. After the
  // commit a pattern through the bank is compacted with the new mask.
  task automatic xmask_write_clears_valid();
    int node = MASK_NODE;
    int count = (CHAINS > 32) ? 40 : 24;
    int length = 32;
    int order[$] = '{1, 0};
    bit [31:0] flips[2] = '{32'h0009_8884, 32'h0000_00A6};
    tb_bank banks[2];
    tb_frame targets[$];
    tb_frame follows[$];
    int captures = 0;
    bit [31:0] status;
    string what = "X-mask write to a valid bank";
    power_up();

    for (int b = 0; b < 2; b++) begin
      banks[b] = new();
      banks[b].place(1, 4, 0);
      banks[b].place(node, count, b, CH_MAX, 1, 1);
      banks[b].xmask[node] = chains_t'(64'h0000_0024_0000_8102);
      banks[b].packet_width = (banks[b].used_bits() > W) ? banks[b].used_bits() : W;
      banks[b].pattern_length = length;
      banks[b].limit = 4095;
    end
    for (int c = 0; c < CHAINS; c++) begin
      env.set_chain(1, c, (c < 4) ? length - 3 * c : 0);
      env.set_chain(node, c, (c < count) ? length - (c * 5) % 13 : 0);
    end
    env.write_chain_lengths(1);
    env.write_chain_lengths(node);
    env.model.load_chains(env.cores);
    env.program_bank(0, banks[0]);
    env.program_bank(1, banks[1]);
    mixed_single(1);
    mixed_single(0);
    captures += 2;
    env.send();
    env.drain();

    foreach (order[i])
    for (int half = LOW; half <= HIGH; half++) begin
      int b = order[i];
      int other = 1 - b;
      bit [31:0] value = xmask_half(env.shadow[b], node, half) ^ flips[half];
      string name = $sformatf("%s, bank %0d XMASK_%s", what, b, (half == LOW) ? "LO" : "HI");
      tb_bank written = env.shadow[b].copy();
      tb_frame lead;
      tb_frame target;
      tb_frame follow;
      tb_frame trio[$];
      bit [31:0] rejects[2];
      bit [31:0] losses[2];

      // Valid and idle ahead of the write
      env.apb.read(REG_BANK_STATUS, status);
      if (status[1:0] != 2'b11 || status[5:2] != 0)
        log.error($sformatf("%s: BANK_STATUS 0x%08h ahead of the write", name, status));

      env.apb.write(xmask_reg(b, node, half), value);
      set_xmask_half(written, node, half, value);
      written.valid = 0;
      env.shadow[b] = written;
      env.model.set_bank(b, written);
      env.apb.read(REG_BANK_STATUS, status);
      if (status[b] || !status[other] || status[3:2] != 0)
        log.error($sformatf("%s: BANK_STATUS 0x%08h after the write, expected VALID%0d only",
                            name, status, other));
      env.apb.check(xmask_reg(b, node, half), xmask_half(written, node, half),
                    {name, " read back"});
      env.apb.check(xmask_reg(b, node, 1 - half), xmask_half(written, node, 1 - half),
                    {name, ", other half read back"});

      // Header naming the bank between two frames of the other bank
      env.apb.read(counter_reg(CNT_HDR_REJECT), rejects[0]);
      env.apb.read(counter_reg(CNT_LOCK_LOSS), losses[0]);
      lead = env.gen.empty_frame(other, env.shadow[other]);
      target = orphan_frame(b, 4);
      follow = env.gen.empty_frame(other, env.shadow[other]);
      trio = '{lead, target, follow};
      env.register_frames(trio);
      env.stream.add_frame(lead, 0);
      env.stream.add_frame(target, 20);
      env.stream.add_frame(follow, 20);
      env.send();
      env.drain();
      env.apb.read(counter_reg(CNT_HDR_REJECT), rejects[1]);
      env.apb.read(counter_reg(CNT_LOCK_LOSS), losses[1]);
      if (rejects[1] - rejects[0] != 1 || losses[1] - losses[0] != 1)
        log.error($sformatf("%s: HDR_REJECT rose by %0d and LOCK_LOSS by %0d, expected 1 each",
                            name, rejects[1] - rejects[0], losses[1] - losses[0]));
      targets.push_back(target);
      follows.push_back(follow);

      // Commit, then a pattern compacted with the new mask
      commit(1 << b, name, status);
      if (!status[b]) log.error($sformatf("%s: commit left the bank invalid", name));
      env.apb.check(xmask_reg(b, node, half), xmask_half(written, node, half),
                    {name, " read back after the commit"});
      mixed_single(b);
      captures++;
      env.send();
      env.drain();
    end
    finish_traffic();

    // No record for a refused frame, and the next one taken from HUNT with MISS 1
    foreach (targets[i]) begin
      tb_record next = record_of(follows[i].id);
      if (record_of(targets[i].id) != null)
        log.error($sformatf("%s: frame SEQ %0d naming the invalid bank got a record", what,
                            targets[i].seq));
      if (next == null || next.crc_error || next.adopt || next.miss != 1)
        log.error($sformatf("%s: frame SEQ %0d after the refused one has no record with MISS 1",
                            what, follows[i].seq));
      if (!env.board.egress_status.exists(follows[i].id) ||
          !env.board.egress_status[follows[i].id][27])
        log.error($sformatf("%s: frame SEQ %0d after the refused one was not sent with PROV",
                            what, follows[i].seq));
    end
    expect_captures(captures, what);
  endtask

  // --------------------------------------------------------------------------
  // 2 X-mask write against the acceptance of a header
  // --------------------------------------------------------------------------

  // One sweep of a bank register write across the acceptance of a one-pattern frame that
  // names the bank, as bank_write_at_accept does. A half below zero writes BANK_LIMIT,
  // otherwise the X-mask half of the compressed node. The model learns each outcome from
  // PSLVERR ahead of the header, as the beats reach it 100 cycles late.
  task automatic accept_sweep(int index, int half, tb_bank bank, ref int targets[$],
                              ref bit landed[$], output int first_refused, output int latency);
    int node = MASK_NODE;
    int gap = 120;
    int lead = 4;
    int steps = 2 * FIELD_BEATS + 6;
    bit [31:0] flips[2] = '{32'h0000_3C96, 32'h0000_00A5};
    bit [19:0] address = (half < 0) ? bank_reg(index, 'h008) : xmask_reg(index, node, half);
    string what = $sformatf("bank %0d %s write at header acceptance", index,
                            (half < 0) ? "BANK_LIMIT" : (half == LOW) ? "XMASK_LO" : "XMASK_HI");
    int start = landed.size();
    first_refused = -1;
    latency = 0;

    for (int step = 0; step < steps; step++) begin
      tb_frame lead_frame = env.gen.empty_frame(index, env.shadow[index]);
      tb_pattern item = make_mixed(index);
      tb_frame parts[$];
      tb_frame pair[$];
      int counts[$] = '{bank.pattern_length};
      int target_beat = env.model.in_beats.size() + env.lagging.size() + lead_frame.beats.size();
      bit [31:0] held = (half < 0) ? bank.limit : xmask_half(env.shadow[index], node, half);
      bit [31:0] value = (half < 0) ? bank.limit : held ^ flips[half];
      bit [31:0] stored = value;
      bit [31:0] status;
      bit error;
      int cycles;
      env.gen.split(item, counts, parts);
      pair = '{lead_frame, parts[0]};
      env.register_frames(pair);
      env.stream.add_frame(lead_frame, 0);
      env.stream.add_frame(parts[0], gap);
      env.stream.add_idle(CAPTURE_BUDGET);
      env.send();

      // The target's sync word is driven gap + 1 cycles after the lead frame's last beat
      wait_frame_sent(lead_frame);
      env.wait_cycles(gap + 1 - lead + step);
      transfer_now(1, address, value, error, cycles);
      if (cycles > latency) latency = cycles;
      if (!error) begin
        tb_bank cleared = env.shadow[index].copy();
        if (half >= 0) set_xmask_half(cleared, node, half, value);
        stored = xmask_half(cleared, node, (half < 0) ? LOW : half);
        cleared.valid = 0;
        env.shadow[index] = cleared;
        env.model.set_bank(index, cleared, target_beat);
      end
      landed.push_back(!error);
      targets.push_back(parts[0].id);
      if (error && first_refused < 0) first_refused = step;
      env.drain(150);

      // VALID and the register as the outcome says, then the bank as before
      env.apb.read(REG_BANK_STATUS, status);
      if (status[index] == !error)
        log.error($sformatf("%s: step %0d, PSLVERR %0b with VALID%0d %0b", what, step, error,
                            index, status[index]));
      if (half >= 0)
        env.apb.check(address, error ? held : stored, $sformatf(
                      "%s: step %0d, X-mask after a %s write", what, step,
                      error ? "refused" : "landed"));
      if (!error) env.program_bank(index, bank);
    end

    $display("BANK_RACE: %s, first refused step %0d of %0d, longest transfer %0d cycles", what,
             first_refused, steps, latency);
    if (first_refused <= 0) log.error($sformatf("%s: no write landed ahead of the header", what));
    for (int step = first_refused; step >= 0 && step < steps; step++)
    if (landed[start+step])
      log.error($sformatf("%s: step %0d landed after a refused step", what, step));
  endtask

  // BANK_LIMIT of bank 1, XMASK_LO of bank 1 and XMASK_HI of bank 0 are swept over the same
  // traffic, with both banks alike. A write takes effect inside its own transfer, so the
  // acceptance cycle lies 1 to latency cycles after the setup of the first refused step,
  // and the X-mask sweeps must agree with BANK_LIMIT on it.
  task automatic xmask_write_at_accept();
    int node = MASK_NODE;
    int count = (CHAINS > 32) ? 40 : 16;
    int length = 24;
    tb_bank bank = new();
    int targets[$];
    bit landed[$];
    int first[3];
    int latency[3];
    string what = "X-mask write at header acceptance";
    power_up();
    bank.place(node, count, 0, CH_MAX, 1);
    bank.xmask[node] = chains_t'(64'h0000_0011_0000_0102);
    bank.packet_width = W;
    bank.pattern_length = length;
    bank.limit = 4095;
    for (int c = 0; c < CHAINS; c++)
    env.set_chain(node, c, (c < count) ? length - (c * 7) % 19 : 0);
    env.write_chain_lengths(node);
    env.model.load_chains(env.cores);
    env.program_bank(0, bank);
    env.program_bank(1, bank);
    env.model_lag = 100;

    // BANK_LIMIT of bank 1 gives the reference for both X-mask sweeps
    accept_sweep(1, -1, bank, targets, landed, first[0], latency[0]);
    accept_sweep(1, LOW, bank, targets, landed, first[1], latency[1]);
    accept_sweep(0, HIGH, bank, targets, landed, first[2], latency[2]);
    for (int i = 1; i < 3; i++)
    if (first[0] > 0 && first[i] > 0 &&
        (first[i] + 1 > first[0] + latency[0] || first[0] + 1 > first[i] + latency[i]))
      log.error($sformatf(
                "%s: BANK_LIMIT refused from step %0d (%0d-cycle transfer) and the X-mask of bank %0d from step %0d (%0d-cycle transfer)",
                what,
                first[0],
                latency[0],
                2 - i,
                first[i],
                latency[i]
                ));
    env.model_lag = 0;
    finish_traffic(1);

    // A frame has a record exactly when the write to its bank was refused
    foreach (targets[i])
    if ((record_of(targets[i]) != null) == landed[i])
      log.error($sformatf("%s: sweep step %0d, write %s and the frame %s", what, i,
                          landed[i] ? "landed" : "refused", landed[i] ? "accepted" : "lost"));
  endtask

  // --------------------------------------------------------------------------
  // 3 Bank write or commit while validation runs
  // --------------------------------------------------------------------------

  // Index of the validated bank and the node whose X-mask is written
  int validated;
  int mask_owner;
  // Cycles from the setup of a BANK_DONE clear until irq falls
  int irq_fall;
  // Watcher of BANK_DONE on irq. These are members, not locals of the step, because a
  // forked process may hold its own copy of an automatic variable in some simulators.
  bit watching;
  int rises;

  // One step: a commit, then after offset cycles from its PREADY a write of BANK_L, a write
  // of XMASK_LO or a second commit. Access while BUSY is refused and leaves the result of
  // the validation. Accepted access clears VALID, or for a commit runs a second validation,
  // which is told by a second BANK_DONE on irq.
  task automatic validation_step(int kind, tb_bank bank, int offset, output bit refused,
                                 output int latency);
    string kinds[3] = '{"BANK_L write", "XMASK_LO write", "commit"};
    string name = $sformatf("%s at %0d cycles after a commit", kinds[kind], offset);
    bit [19:0] address = (kind == 0) ? bank_reg(validated, 'h004) :
        (kind == 1) ? xmask_reg(validated, mask_owner, LOW) : REG_BANK_CTRL;
    bit [31:0] held = (kind == 0) ? bank.pattern_length : xmask_half(bank, mask_owner, LOW);
    bit [31:0] value = (kind == 0) ? 32'h0 : (kind == 1) ? held ^ 32'h0000_0106 :
        32'(1 << validated);
    bit [31:0] status;
    bit error;
    int cycles;

    // Each BANK_DONE seen on irq is counted and cleared
    if (kind == 2) begin
      env.apb.write(REG_IRQ_STATUS, 32'h20);
      env.wait_cycles(irq_fall + 1);
      if (env.vif.irq !== 1'b0) log.error($sformatf("%s: irq high ahead of the step", name));
      rises = 0;
      watching = 1;
      fork
        while (watching) begin
          @(negedge env.vif.clk);
          if (env.vif.irq === 1'b1) begin
            rises++;
            env.apb.write(REG_IRQ_STATUS, 32'h20);
            env.wait_cycles(irq_fall + 1);
          end
        end
      join_none
    end

    transfer_now(1, REG_BANK_CTRL, 32'(1 << validated), error, cycles);
    if (error) log.error($sformatf("%s: the first commit was refused", name));
    env.commits++;
    env.wait_cycles(offset);
    transfer_now(1, address, value, error, latency);
    refused = error;
    wait_validated(status);
    if (kind == 2) begin
      env.wait_cycles(irq_fall + 20);
      watching = 0;
      wait fork;
      if (!error) env.commits++;
      if (rises != (error ? 1 : 2))
        log.error($sformatf("%s: commit %s and %0d validations ended", name,
                            error ? "refused" : "accepted", rises));
      expect_bank(status, validated, 0, 0, name);
      return;
    end

    if (error) expect_bank(status, validated, 0, 0, {name, ", refused"});
    else if (status[validated])
      log.error($sformatf("%s: accepted and VALID%0d still set", name, validated));
    env.apb.check(address, error ? held : value, $sformatf(
                  "%s: register after a %s write", name, error ? "refused" : "accepted"));
    if (!error) begin
      env.apb.write(address, held);
      env.apb.write(REG_BANK_CTRL, 32'(1 << validated));
      env.commits++;
      wait_validated(status);
      expect_bank(status, validated, 0, 0, {name, ", committed again"});
    end
  endtask

  task automatic validation_probe(int kind, tb_bank bank, int offset, ref bit refused[int],
                                  ref int latency);
    bit outcome;
    int cycles;
    validation_step(kind, bank, offset, outcome, cycles);
    refused[offset] = outcome;
    if (cycles > latency) latency = cycles;
  endtask

  // Steps at offsets 0 to 2, the first accepted offset by bisection up to 300 cycles, and
  // every offset within two cycles of it. The outcomes by offset must change once.
  task automatic validation_sweep(int kind, tb_bank bank, output int boundary,
                                  output int latency);
    string kinds[3] = '{"BANK_L write", "XMASK_LO write", "commit"};
    bit refused[int];
    int low = 2;
    int high = 300;
    string text = "";
    bit seen_accept = 0;
    latency = 0;
    for (int offset = 0; offset <= low; offset++) validation_probe(kind, bank, offset, refused, latency);
    if (refused[low]) begin
      validation_probe(kind, bank, high, refused, latency);
      if (refused[high])
        log.error($sformatf("bank access during validation: %s refused %0d cycles after a commit",
                            kinds[kind], high));
      while (high - low > 1) begin
        int middle = (low + high) / 2;
        validation_probe(kind, bank, middle, refused, latency);
        if (refused[middle]) low = middle;
        else high = middle;
      end
    end
    for (int offset = low - 1; offset <= low + 3; offset++)
    if (offset >= 0 && !refused.exists(offset)) validation_probe(kind, bank, offset, refused, latency);

    boundary = -1;
    foreach (refused[offset]) begin
      text = {text, $sformatf(" %0d:%0d", offset, refused[offset])};
      if (!refused[offset] && boundary < 0) boundary = offset;
      if (refused[offset] && boundary >= 0)
        log.error($sformatf("bank access during validation: %s refused at offset %0d, after an accepted offset %0d",
                            kinds[kind], offset, boundary));
    end
    $display("BANK_RACE: %s after a commit, offset:refused%s", kinds[kind], text);
    if (!refused[0])
      log.error($sformatf("bank access during validation: no %s met the validation", kinds[kind]));
  endtask

  // Bank 1 is validated with nodes 0, 2 and the last node enabled. BANK_L, the X-mask of the
  // last node and a second commit are each swept from the commit's PREADY past the end of
  // BUSY. All three must find the end of BUSY in the same cycle, as each takes effect
  // within its own transfer.
  task automatic bank_write_in_validation();
    int last = NODES - 1;
    int nodes[$] = '{0, 2, last};
    int chains[$] = '{3, 2, 4};
    bit modes[$] = '{0, 1, 0};
    tb_bank bank = wide_bank(nodes, chains, modes, 16);
    int boundary[3];
    int latency[3];
    bit [31:0] status;
    string what = "bank access during validation";
    power_up();
    validated = 1;
    mask_owner = last;
    bank.xmask[last] = chains_t'(32'h0000_0009);
    setup(bank, 16, 4, 0);
    env.program_bank(1, bank);

    // Time for a BANK_DONE clear to reach irq, with only BANK_DONE enabled
    env.apb.write(REG_IRQ_ENABLE, 32'h20);
    begin
      bit error;
      int cycles;
      env.wait_cycles(4);
      if (env.vif.irq !== 1'b1) log.error($sformatf("%s: irq low with BANK_DONE set", what));
      fork
        transfer_now(1, REG_IRQ_STATUS, 32'h20, error, cycles);
      join_none
      irq_fall = 0;
      while (env.vif.irq !== 1'b0 && irq_fall < 100) begin
        @(negedge env.vif.clk);
        irq_fall++;
      end
      wait fork;
      if (irq_fall >= 100) log.error($sformatf("%s: irq did not follow a BANK_DONE clear", what));
    end

    for (int kind = 0; kind < 3; kind++) validation_sweep(kind, bank, boundary[kind], latency[kind]);
    $display("BANK_RACE: first accepted offsets %p, longest transfers %p cycles", boundary, latency);
    for (int kind = 1; kind < 3; kind++)
    if (boundary[0] >= 0 && boundary[kind] >= 0 &&
        (boundary[kind] + 1 > boundary[0] + latency[0] ||
         boundary[0] + 1 > boundary[kind] + latency[kind]))
      log.error($sformatf("%s: the end of BUSY differs between the sweeps (offsets %p, transfers %p)",
                          what, boundary, latency));

    // Every interrupt again, a commit that sets BANK_DONE, then traffic through both banks
    env.enable_irqs();
    commit(1 << validated, what, status);
    single(0);
    single(1);
    finish_traffic();
    expect_captures(2, what);
  endtask

  // --------------------------------------------------------------------------
  // 4 Commit of both banks with one of them refused
  // --------------------------------------------------------------------------

  // A write of both COMMIT bits meets one bank in use by an open pattern, or busy with
  // its own validation, while the other bank waits for a commit. The write is refused
  // whole, so the waiting bank stays invalid and no validation ends.
  task automatic commit_both_one_refused();
    int nodes[$] = '{0, 1};
    int chains[$] = '{5, 3};
    bit modes[$] = '{0, 0};
    tb_bank bank = wide_bank(nodes, chains, modes, 32);
    tb_bank changed;
    bit refused[$];
    bit [31:0] status;
    string what = "commit of both banks with one refused";
    power_up();
    setup(bank, 32, 8, 0);
    env.program_bank(1, bank);
    changed = bank.copy();
    changed.limit = 2000;

    // One bank in use by a pattern, with idle beats between its frames
    for (int busy = 0; busy < 2; busy++) begin
      int other = 1 - busy;
      int counts[$] = '{8, 8, 8, 8};
      tb_pattern item = env.gen.make(busy, env.shadow[busy]);
      tb_frame frames[$];
      bit [31:0] irq_status;
      string name = $sformatf("%s, bank %0d in use", what, busy);
      write_bank(other, changed);
      env.apb.write(REG_IRQ_STATUS, 32'h20);
      env.gen.split(item, counts, frames);
      env.register_frames(frames);
      foreach (frames[i]) env.stream.add_frame(frames[i], (i > 0) ? 80 : 0);
      env.stream.add_idle(WINDOW_BUDGET);
      env.send();
      while (!env.driver.first_cycle.exists(frames[1].id)) @(negedge env.vif.clk);

      env.apb.read(REG_BANK_STATUS, status);
      if (!status[4+busy] || !status[busy] || status[other])
        log.error($sformatf("%s: BANK_STATUS 0x%08h ahead of the commit", name, status));
      env.apb.write(REG_BANK_CTRL, 32'h3, 1);
      env.apb.read(REG_BANK_STATUS, status);
      if (!status[4+busy] || status[3:2] != 0)
        log.error($sformatf("%s: BANK_STATUS 0x%08h after the refused commit", name, status));
      env.wait_cycles(300);
      env.apb.read(REG_BANK_STATUS, status);
      if (!status[busy] || status[other] || status[3:2] != 0)
        log.error($sformatf("%s: BANK_STATUS 0x%08h 300 cycles after the refused commit", name,
                            status));
      env.apb.read(REG_IRQ_STATUS, irq_status);
      if (irq_status[5]) log.error($sformatf("%s: BANK_DONE set by a refused commit", name));
      env.drain();
      commit(1 << other, name, status);
    end

    // Bank 0 busy with its own validation, swept from the commit's PREADY
    for (int step = 0; step < 4; step++) begin
      bit error;
      int cycles;
      string name = $sformatf("%s, bank 0 validating, step %0d", what, step);
      write_bank(0, (step % 2) ? bank : changed);
      write_bank(1, (step % 2) ? changed : bank);
      transfer_now(1, REG_BANK_CTRL, 32'h1, error, cycles);
      if (error) log.error($sformatf("%s: commit of bank 0 refused", name));
      env.commits++;
      env.wait_cycles(step);
      transfer_now(1, REG_BANK_CTRL, 32'h3, error, cycles);
      refused.push_back(error);
      wait_validated(status);
      env.wait_cycles(300);
      env.apb.read(REG_BANK_STATUS, status);
      expect_bank(status, 0, 0, 0, name);
      env.shadow[0].valid = 1;
      env.model.set_bank(0, env.shadow[0]);
      if (error) begin
        if (status[1] || status[3:2] != 0)
          log.error($sformatf("%s: BANK_STATUS 0x%08h, bank 1 committed by a refused write", name,
                              status));
        commit(2, name, status);
      end else begin
        env.commits++;
        expect_bank(status, 1, 0, 0, name);
        env.shadow[1].valid = 1;
        env.model.set_bank(1, env.shadow[1]);
      end
    end
    $display("BANK_RACE: commit of both after a commit of bank 0, refused steps %p", refused);
    if (!refused[0]) log.error($sformatf("%s: no commit of both met the validation of bank 0", what));
    for (int step = 1; step < refused.size(); step++)
    if (refused[step] && !refused[step-1])
      log.error($sformatf("%s: refused at step %0d after an accepted step", what, step));

    // Both at once with neither in use nor busy
    write_bank(0, changed);
    write_bank(1, changed);
    commit(3, what, status);
    single(0);
    single(1);
    finish_traffic();
    expect_captures(4, what);
  endtask

  // --------------------------------------------------------------------------
  // 5 ERR_NODE after a failure of rule 1 or 2
  // --------------------------------------------------------------------------

  // Every failure of rule 1 or 2 follows a validation that left ERR_NODE at the last node,
  // from rule 3 or rule 6, and keeps that node's fault in the map. ERR_NODE must read zero.
  task automatic err_node_early_rules();
    int last = NODES - 1;
    int nodes[$] = '{0, 2, last};
    int chains[$] = '{3, 2, 4};
    bit modes[$] = '{0, 0, 0};
    tb_bank bank = wide_bank(nodes, chains, modes, 16);
    tb_bank late[2];
    int late_code[2] = '{3, 6};
    tb_bank early[$];
    int early_code[$];
    bit [31:0] status;
    string what = "ERR_NODE after rule 1 or 2";
    power_up();

    // Chains of the last node longer than 12, all others 12 or shorter
    for (int c = 0; c < CHAINS; c++) begin
      env.set_chain(0, c, (c < 3) ? 12 - c : 0);
      env.set_chain(2, c, (c < 2) ? 12 - 3 * c : 0);
      env.set_chain(last, c, (c < 4) ? 16 - c : 0);
    end
    write_lengths(bank);
    env.program_bank(0, bank);
    env.program_bank(1, bank);

    late[0] = bank.copy();
    late[0].count[last] = 0;
    late[1] = bank.copy();
    late[1].pattern_length = 12;
    foreach (late[i]) begin
      tb_bank variant;
      variant = late[i].copy();
      variant.packet_width = W - 1;
      early.push_back(variant);
      early_code.push_back(1);
      variant = late[i].copy();
      variant.packet_width = SW_CFG.packet_max + 1;
      early.push_back(variant);
      early_code.push_back(1);
      variant = late[i].copy();
      variant.pattern_length = 0;
      early.push_back(variant);
      early_code.push_back(2);
      variant = late[i].copy();
      variant.packet_width = 0;
      variant.pattern_length = 0;
      early.push_back(variant);
      early_code.push_back(1);
    end

    // One bank at a time, the other bank's fields left as they were
    for (int index = 0; index < 2; index++)
    foreach (early[i]) begin
      int source = i / 4;
      bit [31:0] ahead;
      bit [31:0] keep = (index == 0) ? 32'h3F00_F002 : 32'h003F_0F01;
      string name = $sformatf("%s, bank %0d, variant %0d", what, index, i);
      write_bank(index, late[source]);
      commit(1 << index, {name, ", ahead"}, status);
      expect_bank(status, index, late_code[source], last, {name, ", ahead"});
      ahead = status;
      write_bank(index, early[i]);
      commit(1 << index, name, status);
      expect_bank(status, index, early_code[i], 0, name);
      if ((status & keep) != (ahead & keep))
        log.error($sformatf("%s: the other bank's fields changed, 0x%08h to 0x%08h", name, ahead,
                            status));
    end

    // Both banks in one commit, an early failure beside a late one
    for (int index = 0; index < 2; index++) begin
      string name = $sformatf("%s, both banks, bank %0d early", what, index);
      write_bank(index, early[2*index]);
      write_bank(1 - index, late[index]);
      commit(3, name, status);
      expect_bank(status, index, early_code[2*index], 0, name);
      expect_bank(status, 1 - index, late_code[index], last, name);
    end

    env.program_bank(0, bank);
    env.program_bank(1, bank);
    single(0);
    single(1);
    finish_traffic();
    expect_captures(2, what);
  endtask

endclass
