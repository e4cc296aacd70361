// ============================================================================
// tb_cover_tests.svh : races and framer corners at the top level
// ============================================================================

class tb_cover_tests extends tb_test_base;

  function new(tb_env env);
    super.new(env);
  endfunction

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------

  task automatic run(string name);
    case (name)
      "prov_fail_hunt": prov_fail_hunt();
      "hunt_adopt": hunt_adopt();
      "irq_set_and_clear": irq_set_and_clear();
      "bank_write_at_accept": bank_write_at_accept();
      "clear_with_commit": clear_with_commit();
      "record_queue_overflow": record_queue_overflow();
      default: log.error($sformatf("test %s is not a corner test", name));
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Common steps
  // --------------------------------------------------------------------------

  // Setup phase of an APB transfer at the current falling edge, with no wait before it
  task automatic transfer_now(bit write, bit [19:0] addr, bit [31:0] data, output bit error);
    bit [31:0] unused;
    env.apb.transfer(write, addr, data, unused, error, 4'hF, 1);
  endtask

  // --------------------------------------------------------------------------
  // 1 Provisional frame that fails with nothing behind it
  // --------------------------------------------------------------------------

  // A hit sync word drops lock, and the frame after it, taken from HUNT, fails its CRC.
  // The next sync word lies after that frame's CRC, so the second tracker holds no frame.
  task automatic prov_fail_hunt();
    bit compare_list[$] = '{0, 0, 0};
    tb_bank bank = make_bank(sample_nodes, sample_chains, compare_list, 0, 60);
    int lost[$] = '{3, 8, 13};
    tb_frame all[$];
    string what = "provisional frame failing into HUNT";
    power_up();
    env.model.check_truth = 1;
    setup(bank, 60, 20);
    for (int p = 0; p < 18; p++) begin
      tb_frame frames[$];
      tb_pattern item = env.gen.make(0, env.shadow[0]);
      int counts[$] = '{60};
      env.gen.split(item, counts, frames);
      all.push_back(frames[0]);
    end
    env.queue_frames(all);
    foreach (lost[i]) begin
      tb_frame failing = all[lost[i]+1];
      env.stream.burst(sync_bit(all[lost[i]].id) + 4, 9, rng);
      env.stream.flip(env.stream.bit_of_frame(failing.id, 64 + W * rng.range(
                      0, failing.payload_beats() - 1) + rng.range(0, W - 1)));
    end
    finish_traffic();

    foreach (lost[i]) begin
      tb_record after = record_of(all[lost[i]+2].id);
      if (record_of(all[lost[i]].id) != null)
        log.error($sformatf("%s: frame SEQ %0d with the hit sync got a record", what,
                            all[lost[i]].seq));
      if (record_of(all[lost[i]+1].id) != null)
        log.error($sformatf("%s: failing provisional frame SEQ %0d got a record", what,
                            all[lost[i]+1].seq));
      if (after == null || after.crc_error || after.adopt || after.miss != 2)
        log.error($sformatf("%s: frame SEQ %0d not taken from HUNT with MISS 2", what,
                            all[lost[i]+2].seq));
    end
    if (env.model.counter[CNT_ADOPTED] != 0) log.error($sformatf("%s: a frame was adopted", what));
    expect_captures(all.size() - 2 * lost.size(), what);
  endtask

  // --------------------------------------------------------------------------
  // 2 False frame ending inside the next sync word
  // --------------------------------------------------------------------------

  // While the framer hunts, a header planted in a payload starts a false frame that ends
  // one beat into the next frame's sync word. That frame's header is complete only after
  // the false frame has failed, so it is found by the hunt, not by the second tracker.
  task automatic hunt_adopt();
    bit compare_list[$] = '{0, 0, 0};
    tb_bank bank = make_bank(sample_nodes, sample_chains, compare_list, 0, 60);
    int lost[$] = '{3, 9};
    tb_frame all[$];
    string what = "false frame ending in a sync word";
    power_up();
    env.model.check_truth = 1;
    setup(bank, 60, 20);
    for (int p = 0; p < 14; p++) begin
      tb_frame frames[$];
      tb_pattern item = env.gen.make(0, env.shadow[0]);
      int counts[$] = '{60};
      env.gen.split(item, counts, frames);
      all.push_back(frames[0]);
    end

    // COUNT and position of the false frame so that its last beat is the next frame's first
    foreach (lost[i]) begin
      tb_frame host = all[lost[i]];
      int count = -1;
      int position;
      for (position = 12; position < 40 && count < 0; position++) begin
        int target = host.beats.size() + 1 - 5 * FIELD_BEATS - position;
        for (int c = 1; c <= 4095; c++)
        if ((c * bank.packet_width + W - 1) / W == target) begin
          count = c;
          break;
        end
        if (count >= 0) break;
      end
      if (count < 0) log.error($sformatf("%s: no COUNT ends the false frame in place", what));
      else plant(host, position, make_header(0, 0, 0, host.seq, count));
    end
    env.queue_frames(all);
    foreach (lost[i]) env.stream.burst(sync_bit(all[lost[i]].id) + 4, 9, rng);
    finish_traffic();

    foreach (lost[i]) begin
      tb_record next = record_of(all[lost[i]+1].id);
      if (record_of(all[lost[i]].id) != null)
        log.error($sformatf("%s: frame SEQ %0d with the hit sync got a record", what,
                            all[lost[i]].seq));
      if (next == null || !next.adopt)
        log.error($sformatf("%s: frame SEQ %0d behind the false frame was not adopted", what,
                            all[lost[i]+1].seq));
    end
    if (env.model.counter[CNT_ADOPTED] != lost.size())
      log.error($sformatf("%s: %0d frames adopted, expected %0d", what,
                          env.model.counter[CNT_ADOPTED], lost.size()));
  endtask

  // --------------------------------------------------------------------------
  // 3 Interrupt bit cleared in the cycle it is set again
  // --------------------------------------------------------------------------

  // BANK_DONE is set by a commit a fixed time later. A write-one-to-clear is swept one
  // cycle at a time across that moment while irq is watched, with only BANK_DONE enabled.
  // A clear before the set gives a low pulse on irq, one after it leaves irq low, and one in
  // the same cycle must leave irq high throughout. The pulse shrinks by one cycle per
  // step, so the step after the one-cycle pulse is the same-cycle case.
  task automatic irq_set_and_clear();
    int nodes[$] = '{0};
    int chains[$] = '{4};
    bit compare_list[$] = '{0};
    tb_bank bank = make_bank(nodes, chains, compare_list, W, 20);
    string what = "IRQ_STATUS clear against a set";
    bit error;
    bit [31:0] status;
    int rise;
    int fall;
    int first;
    int last;
    int window;
    int kind[$];
    int pulse[$];
    int same = -1;
    power_up();
    setup(bank, 20);
    env.apb.write(REG_IRQ_ENABLE, 32'h20);

    // Time from a commit to irq, with BANK_DONE clear
    env.apb.write(REG_IRQ_STATUS, 32'h20);
    env.wait_cycles(8);
    if (env.vif.irq !== 1'b0) log.error($sformatf("%s: irq high after the clear", what));
    env.apb.write(REG_BANK_CTRL, 1);
    env.commits++;
    rise = 0;
    while (env.vif.irq !== 1'b1 && rise < 400) begin
      @(negedge env.vif.clk);
      rise++;
    end

    // Time from the setup phase of a clear to irq
    env.wait_cycles(300);
    fork
      transfer_now(1, REG_IRQ_STATUS, 32'h20, error);
    join_none
    fall = 0;
    while (env.vif.irq !== 1'b0 && fall < 100) begin
      @(negedge env.vif.clk);
      fall++;
    end
    wait fork;
    if (rise >= 400 || fall >= 100) begin
      log.error($sformatf("%s: irq did not follow BANK_DONE (rise %0d, fall %0d)", what, rise,
                          fall));
      return;
    end
    $display("IRQ: BANK_DONE reaches irq %0d cycles after a commit, a clear %0d cycles after its setup",
             rise, fall);

    // Sweep of the clear across the set
    first = (rise - fall - 6 > 0) ? rise - fall - 6 : 0;
    last = rise - fall + 4;
    window = last + fall + 60;
    for (int delay = first; delay <= last; delay++) begin
      bit trace[$];
      int low_at = -1;
      int high_again = -1;
      if (env.vif.irq !== 1'b1) begin
        env.apb.write(REG_BANK_CTRL, 1);
        env.commits++;
        env.wait_cycles(300);
      end
      if (env.vif.irq !== 1'b1) log.error($sformatf("%s: BANK_DONE not set ahead of a step", what));
      env.apb.write(REG_BANK_CTRL, 1);
      env.commits++;
      fork
        begin
          env.wait_cycles(delay);
          transfer_now(1, REG_IRQ_STATUS, 32'h20, error);
        end
      join_none
      for (int i = 0; i < window; i++) begin
        @(negedge env.vif.clk);
        trace.push_back(env.vif.irq);
      end
      wait fork;
      foreach (trace[i]) begin
        if (low_at < 0 && trace[i] !== 1'b1) low_at = i;
        else if (low_at >= 0 && high_again < 0 && trace[i] === 1'b1) high_again = i;
      end
      env.apb.read(REG_IRQ_STATUS, status);
      if (low_at < 0) kind.push_back(1);
      else if (high_again >= 0) kind.push_back(0);
      else kind.push_back(2);
      pulse.push_back(kind[$] == 0 ? high_again - low_at : 0);
      if ((kind[$] == 2) == status[5])
        log.error($sformatf("%s: BANK_DONE reads %0b after irq %s", what, status[5],
                            kind[$] == 2 ? "stayed low" : "came back"));
      env.wait_cycles(300);
    end

    // Clear-before steps with pulses shrinking to one cycle, one same-cycle step, then after
    foreach (kind[i]) if (kind[i] == 1) same = (same < 0) ? i : -2;
    $display("IRQ: steps (0 before, 1 same cycle, 2 after) %p, low pulses %p", kind, pulse);
    if (kind[0] != 0 || kind[kind.size()-1] != 2)
      log.error($sformatf("%s: the sweep did not start before the set and end after it", what));
    else if (same == -1) log.error($sformatf("%s: no step left irq high, the clear won", what));
    else if (same == -2) log.error($sformatf("%s: more than one step left irq high", what));
    else begin
      for (int i = 0; i < same; i++)
      if (kind[i] != 0 || pulse[i] != same - i)
        log.error($sformatf("%s: step %0d gave pulse %0d before the same-cycle step", what, i,
                            pulse[i]));
      for (int i = same + 1; i < kind.size(); i++)
      if (kind[i] != 2) log.error($sformatf("%s: step %0d after the set came back high", what, i));
    end

    // Ordinary traffic with every interrupt enabled, BANK_DONE set again as the checks expect
    env.apb.write(REG_BANK_CTRL, 1);
    env.commits++;
    env.wait_cycles(300);
    env.enable_irqs();
    for (int p = 0; p < 3; p++) single(0);
    finish_traffic();
    expect_captures(3, what);
  endtask

  // --------------------------------------------------------------------------
  // 4 Bank write against the acceptance of a header
  // --------------------------------------------------------------------------

  // A write to bank 1 is swept one cycle at a time across the acceptance of a header that
  // names bank 1. A write that lands first clears VALID, so the header fails its check and
  // lock is lost. One that lands in the acceptance cycle or later is refused. The model
  // learns the outcome from PSLVERR before the header reaches it.
  task automatic bank_write_at_accept();
    int none[$];
    int no_chains[$];
    bit no_modes[$];
    tb_bank bank = make_bank(none, no_chains, no_modes, W, 64);
    tb_bank cleared;
    int gap = 160;
    int lead = 6;
    int steps = 2 * FIELD_BEATS + 26;
    int landed[$];
    int targets[$];
    int first_refused = -1;
    string what = "bank write at header acceptance";
    power_up();
    env.model_lag = 100;
    env.program_bank(1, bank);
    cleared = bank.copy();
    cleared.valid = 0;

    for (int step = 0; step < steps; step++) begin
      tb_frame lead_frame = orphan_frame(1, 0);
      tb_frame target = orphan_frame(1, 64);
      tb_frame pair[$] = '{lead_frame, target};
      int target_beat = env.model.in_beats.size() + env.lagging.size() + lead_frame.beats.size();
      bit error;
      bit [31:0] status;
      env.register_frames(pair);
      env.stream.add_frame(lead_frame, 0);
      env.stream.add_frame(target, gap);
      env.send();

      // The target's sync word is driven gap + 1 cycles after the lead frame's last beat
      wait_frame_sent(lead_frame);
      env.wait_cycles(gap + 1 - lead + step);
      transfer_now(1, bank_reg(1, 'h008), bank.limit, error);
      if (!error) env.model.set_bank(1, cleared, target_beat);
      landed.push_back(!error);
      if (error && first_refused < 0) first_refused = step;
      env.drain(150);

      env.apb.read(REG_BANK_STATUS, status);
      if (status[1] == !error)
        log.error($sformatf("%s: step %0d, PSLVERR %0b with VALID1 %0b", what, step, error,
                            status[1]));
      if (!error) env.program_bank(1, bank);
      targets.push_back(target.id);
    end

    $display("BANK_WRITE: steps that landed %p", landed);
    if (first_refused <= 0)
      log.error($sformatf("%s: no write landed ahead of the header", what));
    for (int step = first_refused; step >= 0 && step < steps; step++)
    if (landed[step]) log.error($sformatf("%s: step %0d landed after a refused step", what, step));
    env.model_lag = 0;
    finish_traffic(1);

    // A frame has a record exactly when the write to its bank was refused
    foreach (targets[step])
    if ((record_of(targets[step]) != null) == landed[step])
      log.error($sformatf("%s: step %0d, write %s and the frame %s", what, step,
                          landed[step] ? "landed" : "refused",
                          landed[step] ? "accepted" : "lost"));
  endtask

  // --------------------------------------------------------------------------
  // 5 Node clear against a commit
  // --------------------------------------------------------------------------

  // NODE_CTRL.CLEAR is swept one cycle at a time from the last beat of a frame with fails,
  // across its commit. A clear also empties the entries written during the frame, so the
  // node then holds exactly the frame's results or nothing. When it holds nothing, CMPF of
  // the frame's record is taken as seen, and over the sweep the steps must run from kept,
  // through dropped ahead of the commit (CMPF clear), to lost at or after it (CMPF set).
  task automatic clear_with_commit();
    int nodes[$] = '{0, 1};
    int chains[$] = '{3, 2};
    bit compare_list[$] = '{1, 0};
    tb_bank bank = make_bank(nodes, chains, compare_list, (W > 11) ? W : 0, 24);
    int base = 0;
    int steps = 48;
    int kept[$];
    int sources[$];
    int phase = 0;
    string what = "node clear at a commit";
    power_up();

    // Compare chains of four, so every fail lies in the first shifts of a frame
    set_lengths(bank, 24, 6);
    for (int c = 0; c < 3; c++) env.set_chain(0, c, 4);
    write_lengths(bank);
    env.program_bank(0, bank);
    for (int c = 0; c < 3; c++)
      for (int i = 0; i < env.cores.fault[0][c].size(); i += 3) env.cores.fault[0][c][i] = 1;
    env.model.load_chains(env.cores);
    single(0, CAPTURE_BUDGET);
    env.send();
    env.drain(150);

    for (int step = 0; step < steps; step++) begin
      tb_frame frames[$];
      int counts[$] = '{24};
      bit error;
      bit [31:0] value;
      env.apb.write(node_reg(0, 'h004), 1);
      env.model.clear_node(0);
      pattern(0, counts, 0, CAPTURE_BUDGET, frames);
      env.send();
      wait_frame_sent(frames[0]);
      env.wait_cycles(base + step);
      transfer_now(1, node_reg(0, 'h004), 1, error);
      if (error) log.error($sformatf("%s: NODE_CTRL write refused", what));
      env.drain(150);
      sources.push_back(frames[0].id);

      // The frame's record waits for the next status header
      env.apb.read(node_reg(0, 'h000), value);
      if (env.model.fail_log[0].size() == 0) begin
        log.error($sformatf("%s: step %0d, the model gives the frame no fails", what, step));
        kept.push_back(0);
      end else if (value[13:8] == 0) begin
        kept.push_back(0);
        env.model.clear_node(0);
        foreach (env.model.records[i])
        if (env.model.records[i].source == frames[0].id)
          env.model.records[i].compare_fail_open = 1;
      end else begin
        kept.push_back(1);
      end
      env.check_node(0);
    end
    finish_traffic();

    // Kept, then dropped with CMPF clear, then lost with CMPF set
    foreach (sources[step]) begin
      tb_record record = record_of(sources[step]);
      int seen;
      if (record == null) begin
        log.error($sformatf("%s: step %0d has no record", what, step));
        continue;
      end
      seen = kept[step] ? 0 : (record.compare_fail ? 2 : 1);
      if (kept[step] && !record.compare_fail)
        log.error($sformatf("%s: step %0d kept fails without CMPF", what, step));
      if (seen < phase)
        log.error($sformatf("%s: step %0d went back from %0d to %0d", what, step, phase, seen));
      else phase = seen;
      kept[step] = seen;
    end
    $display("CLEAR: steps from %0d cycles after the frame (0 kept, 1 dropped, 2 lost) %p", base,
             kept);
    if (kept[0] == 2 || kept[steps-1] != 2)
      log.error($sformatf("%s: the sweep did not start before the commit and end after it", what));
  endtask

  // --------------------------------------------------------------------------
  // 6 Records dropped at a full record queue
  // --------------------------------------------------------------------------

  // As resp_record_queue_full, but the empty frames follow one another without pacing, so
  // more than 16 final records wait. A record may be missing only where the bound held 16
  // or more as its frame's CRC beat was driven, and the records seen keep the model's order.
  task automatic record_queue_overflow();
    tb_bank bank = packet_w_bank(0);
    int length = 200;
    int counts[$] = '{length};
    int lead = (W == 32) ? 4 : 5;
    tb_frame frames[$];
    int peak = 0;
    bit [31:0] value;
    string what = "overflowing record queue";
    bank.pattern_length = length;
    power_up();
    use_marker();
    slowest_ack(bank);
    set_lengths(bank, 40, 15);
    env.set_chain(0, 0, length);
    write_lengths(bank);
    env.program_bank(0, bank);

    for (int round = 0; round < 3; round++) begin
      tb_frame empties[$];
      int next = 0;
      for (int p = 0; p < lead; p++) queue_pattern(0, counts, 0, frames);
      for (int i = 0; i < 60; i++) begin
        tb_frame frame = env.gen.empty_frame(0, env.shadow[0]);
        empties.push_back(frame);
        sent[frame.id] = frame;
        env.stream.add_frame(frame, 0);
      end
      env.register_frames(empties);
      env.send();

      // The bound as each empty frame's CRC beat is driven
      while (next < empties.size()) begin
        @(negedge env.vif.clk);
        while (next < empties.size() && env.driver.last_cycle.exists(empties[next].id) &&
               env.driver.last_cycle[empties[next].id] - env.driver.first_cycle[empties[next].id] + 1
               == empties[next].beats.size()) begin
          if (records_waiting() > peak) peak = records_waiting();
          if (records_waiting() >= 16) env.board.may_drop[empties[next].id] = 1;
          next++;
        end
      end
      env.stream.add_idle(lead * CAPTURE_BUDGET);
      env.drain(200);
    end
    env.flush();
    env.board.final_check(2, env.flush_sources);

    // REC_OVF in STATUS and IRQ_STATUS, and on irq, exactly when a record was dropped
    $display("RECORDS: at most %0d records waited by the bound, %0d dropped", peak,
             env.board.dropped.size());
    if (env.board.dropped.size() == 0)
      log.error($sformatf("%s: no record was dropped (bound %0d)", what, peak));
    env.apb.read(REG_STATUS, value);
    if (value[4] != (env.board.dropped.size() > 0))
      log.error($sformatf("%s: STATUS.REC_OVF %0b", what, value[4]));
    env.apb.read(REG_IRQ_STATUS, value);
    if (value[6] != (env.board.dropped.size() > 0))
      log.error($sformatf("%s: IRQ_STATUS.REC_OVF %0b", what, value[6]));
    if (env.vif.irq !== 1'b1) log.error($sformatf("%s: irq low with REC_OVF", what));

    // The clears leave the registers as the model holds them
    env.apb.write(REG_CTRL, 1);
    env.model.clear_counters();
    env.apb.write(REG_IRQ_STATUS, 32'h40);
    env.apb.check(REG_STATUS, 0, {what, ": STATUS.REC_OVF after CLR_COUNTERS"}, 32'h10);
    env.check_registers();
    expect_all_sent(what);
  endtask

endclass
