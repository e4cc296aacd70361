// ============================================================================
// tb_compress_switch_tests.svh : compressed nodes across back-to-back bank switches
// ============================================================================

// One bank switch between two patterns of the stimulus
class tb_switch;
  int batch;
  bit from_bank;
  bit abandoned;
  int earlier_pattern;
  int later_pattern;
  int earlier_frame;
  int earlier_count;
  int earlier_start;
  int later_frame;
  int later_count;
  int compressed_shifts;
  int fails_earlier;
  int fails_later;
  int gap;
  bit in_flight;
endclass

class tb_compress_switch_tests extends tb_test_base;

  localparam int BATCHES    = 6;
  localparam int FRAME_MOST = 3;

  // A pattern kind is COMPLETE or the number of frames sent before the pattern is abandoned
  localparam int COMPLETE   = 0;

  tb_bank banks[2];
  tb_switch switches[$];
  int expected_captures;
  int compressed_total;

  // Node 0 outputs, by bank, of the probe chain open there and of the one masked there
  int probe_output[2];
  int masked_output[2];

  function new(tb_env env);
    super.new(env);
  endfunction

  task automatic run(string name);
    case (name)
      "compress_switch": compress_switch();
      default: log.error($sformatf("test %s is not a bank switch test", name));
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Set-up
  // --------------------------------------------------------------------------

  function void fault_at(int node, int chain, int position);
    if (position < env.cores.fault[node][chain].size()) env.cores.fault[node][chain][position] = 1;
  endfunction

  // Fault that flips the response of shift k in every pattern after a capture
  function void fault_on_shift(int node, int chain, int shift);
    fault_at(node, chain, env.cores.chain[node][chain].size() - 1 - shift);
  endfunction

  function void finish_bank(tb_bank bank, int length);
    bank.packet_width = bank.used_bits() + 3;
    if (bank.packet_width < W) bank.packet_width = W;
    bank.pattern_length = length;
    bank.limit = 4095;
  endfunction

  // Every node sits at another offset in each bank. Node 0 is in compressed compare mode in
  // both banks, node 1 in compressed stream mode, node 2 changes between the two. Node 3
  // and node 4 are uncompressed and carry X-mask bits that must have no effect.
  function void build_banks();
    banks[0] = new();
    banks[1] = new();

    // Bank 0, L = 8
    banks[0].place(0, 6, 1, 2, 1);
    banks[0].place(1, 6, 0, CH_MAX, 1);
    banks[0].place(2, 4, 1, 1, 0);
    banks[0].place(3, 3, 0);
    banks[0].place(4, 2, 1);
    banks[0].xmask[0] = chains_t'('b10_0100);
    banks[0].xmask[1] = chains_t'('b10_0001);
    banks[0].xmask[2] = chains_t'('b0010);
    banks[0].xmask[3] = chains_t'('b101);
    finish_bank(banks[0], 8);

    // Bank 1, L = 10, the nodes in another order with gaps
    banks[1].place(2, 4, 0, 2, 2);
    banks[1].place(1, 6, 0, 1, 2, 1);
    banks[1].place(0, 8, 1, 3, $clog2(CH_MAX), 2);
    banks[1].place(4, 2, 1);
    banks[1].xmask[0] = chains_t'('b1000_1000);
    banks[1].xmask[1] = chains_t'('b01_1000);
    banks[1].xmask[2] = chains_t'('b0100);
    banks[1].xmask[4] = chains_t'('b01);
    finish_bank(banks[1], 10);
  endfunction

  task automatic set_chains();
    int lengths[5][$] = '{
        '{8, 7, 8, 8, 6, 8, 10, 9},
        '{8, 8, 5, 8, 7, 8},
        '{8, 6, 8, 8},
        '{8, 8, 4},
        '{8, 7}
    };
    for (int n = 0; n < 5; n++)
      for (int c = 0; c < CHAINS; c++)
        env.set_chain(n, c, (c < lengths[n].size()) ? lengths[n][c] : 0);

    // Node 0: chain 2 is masked in bank 0 only and chain 3 in bank 1 only, both failing on
    // shifts 0 and 7. Chain 7 is masked in bank 1 and beyond n in bank 0, so it never fails.
    fault_on_shift(0, 2, 0);
    fault_on_shift(0, 2, 7);
    fault_on_shift(0, 3, 0);
    fault_on_shift(0, 3, 7);
    fault_on_shift(0, 4, 3);
    fault_on_shift(0, 5, 2);
    fault_on_shift(0, 6, 9);
    fault_on_shift(0, 7, 8);
    probe_output[0]  = 3 % banks[0].outputs(0);
    probe_output[1]  = 2 % banks[1].outputs(0);
    masked_output[0] = 2 % banks[0].outputs(0);
    masked_output[1] = 3 % banks[1].outputs(0);

    // Node 2: chain 1 is masked in bank 0, where it would share the single output
    fault_on_shift(2, 0, 0);
    fault_on_shift(2, 1, 5);
    fault_on_shift(2, 3, 7);

    // Node 1 in compressed stream mode and the uncompressed node 4
    fault_on_shift(1, 0, 4);
    fault_on_shift(1, 4, 5);
    fault_on_shift(4, 0, 7);

    for (int n = 0; n < 5; n++) env.write_chain_lengths(n);
    env.model.load_chains(env.cores);
  endtask

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  // Kinds of the patterns of one batch. An abandoned pattern follows a captured one, so its
  // frames compare with a valid unload.
  function void batch_kinds(int batch, output int kinds[$]);
    if (batch % 2 == 0)
      kinds = '{COMPLETE, COMPLETE, 1, COMPLETE, COMPLETE, 2, COMPLETE, COMPLETE};
    else
      kinds = '{COMPLETE, COMPLETE, 2, COMPLETE, COMPLETE, 1, COMPLETE, COMPLETE};
  endfunction

  function int compressed_nodes(bit index);
    int total = 0;
    for (int n = 0; n < NODES; n++)
      if (banks[index].enable[n] && banks[index].compress[n]) total++;
    return total;
  endfunction

  // Queues one batch. A complete pattern is followed by T_W idle beats, an abandoned one
  // directly by the FIRST frame of the other bank.
  function void queue_batch(int batch);
    int kinds[$];
    tb_frame sent_last[$];
    int sent_start[$];
    bit sent_bank[$];
    batch_kinds(batch, kinds);
    foreach (kinds[p]) begin
      bit index = (batch + p) % 2;
      tb_pattern generated = make_mixed(index);
      tb_frame frames[$];
      tb_frame kept[$];
      int counts[$];
      int start = 0;
      env.gen.random_counts(banks[index].pattern_length, FRAME_MOST, counts);
      env.gen.split(generated, counts, frames);
      if (kinds[p] == COMPLETE) begin
        kept = frames;
        expected_captures++;
      end else begin
        for (int i = 0; i < kinds[p]; i++) kept.push_back(frames[i]);
        env.gen.next_seq = frames[kinds[p]].seq;
      end
      env.queue_frames(kept, 0, CAPTURE_BUDGET);
      foreach (kept[i]) begin
        sent[kept[i].id] = kept[i];
        compressed_total += kept[i].count * compressed_nodes(index);
      end
      for (int i = 0; i + 1 < kept.size(); i++) start += kept[i].count;

      // The switch from the previous pattern into this one
      if (p > 0) begin
        tb_switch crossing = new();
        crossing.batch = batch;
        crossing.from_bank = sent_bank[p-1];
        crossing.abandoned = kinds[p-1] != COMPLETE;
        crossing.earlier_pattern = p;
        crossing.later_pattern = p + 1;
        crossing.earlier_frame = sent_last[p-1].id;
        crossing.earlier_count = sent_last[p-1].count;
        crossing.earlier_start = sent_start[p-1];
        crossing.later_frame = kept[0].id;
        crossing.later_count = kept[0].count;
        crossing.compressed_shifts = sent_last[p-1].count * compressed_nodes(sent_bank[p-1]) +
            kept[0].count * compressed_nodes(index);
        crossing.gap = -1;
        switches.push_back(crossing);
      end
      sent_last.push_back(kept[$]);
      sent_start.push_back(start);
      sent_bank.push_back(index);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Tallies from the model, checked against the design before they are read
  // --------------------------------------------------------------------------

  // Log entries of the batch that fall in the frames on either side of a switch. Pattern
  // numbers restart at 1 after the clear before each batch.
  function void tally_fails(int batch, ref int probe_hits[2]);
    foreach (switches[s]) begin
      tb_switch item = switches[s];
      if (item.batch != batch) continue;
      for (int n = 0; n < NODES; n++)
        for (int e = 0; e < env.model.fail_log[n].size(); e++) begin
          tb_log_entry_t entry = env.model.fail_log[n][e];
          if (!entry.outputs) continue;
          if (entry.pattern == item.earlier_pattern && entry.shift >= item.earlier_start &&
              entry.shift < item.earlier_start + item.earlier_count)
            item.fails_earlier++;
          if (entry.pattern == item.later_pattern && entry.shift < item.later_count) begin
            item.fails_later++;
            if (n == 0 && entry.shift == 0) begin
              bit index = !item.from_bank;
              chains_t open_bit = chains_t'(1) << probe_output[index];
              chains_t masked_bit = chains_t'(1) << masked_output[index];
              if ((entry.vector & open_bit) != 0 && (entry.vector & masked_bit) == 0)
                probe_hits[index]++;
            end
          end
        end
    end
  endfunction

  // Cycles of node 0 shifts and of egress beats, counted at the falling edge. Node 0 is
  // enabled in both banks, so its shifts are every packet in stream order.
  longint port_cycle;
  longint shift_seen[$];
  longint egress_seen[$];

  task automatic watch_ports();
    forever begin
      @(negedge env.vif.clk);
      port_cycle++;
      if (env.vif.core_req[0].shift === 1'b1) shift_seen.push_back(port_cycle);
      if (env.vif.pkt_out_valid === 1'b1) egress_seen.push_back(port_cycle);
    end
  endtask

  // Cycles from the last shift of the frame before a switch to the first shift after it, and
  // whether the response beat of that last shift was still inside the block then
  function void measure_gaps();
    int serial = 0;
    int beat = 0;
    int first_serial[int];
    int last_beat[int];
    foreach (env.model.events[i]) begin
      tb_fevent frame = env.model.events[i];
      if (frame.adopt || frame.cut_only) continue;
      beat += frame.stop - frame.start;
      if (frame.source >= 0) begin
        first_serial[frame.source] = serial;
        last_beat[frame.source] = beat - FIELD_BEATS - 1;
      end
      serial += frame.count;
    end
    if (shift_seen.size() != serial || egress_seen.size() != beat)
      log.error($sformatf(
                "compress_switch: %0d node 0 shifts and %0d egress beats, model %0d and %0d",
                shift_seen.size(), egress_seen.size(), serial, beat));
    foreach (switches[s]) begin
      tb_switch item = switches[s];
      int last_before;
      int first_after;
      if (!first_serial.exists(item.earlier_frame) || !first_serial.exists(item.later_frame)) begin
        log.error($sformatf("compress_switch: switch %0d has an undelivered frame", s));
        continue;
      end
      last_before = first_serial[item.earlier_frame] + item.earlier_count - 1;
      first_after = first_serial[item.later_frame];
      if (first_after >= shift_seen.size() ||
          last_beat[item.earlier_frame] >= egress_seen.size()) begin
        log.error($sformatf("compress_switch: switch %0d lacks a shift or beat at the ports", s));
        continue;
      end
      item.gap = int'(shift_seen[first_after] - shift_seen[last_before]);
      item.in_flight = egress_seen[last_beat[item.earlier_frame]] > shift_seen[first_after];
    end
  endfunction

  task automatic clear_nodes();
    for (int n = 0; n < 5; n++) begin
      env.apb.write(node_reg(n, 'h004), 1);
      env.model.clear_node(n);
    end
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------

  task automatic compress_switch();
    int probe_hits[2] = '{0, 0};
    int kinds[2][2];
    int fails[2][2];
    int gaps_low[2] = '{1 << 30, 1 << 30};
    int gaps_high[2] = '{-1, -1};
    int in_flight[2] = '{0, 0};
    int switch_shifts = 0;
    power_up();
    expect_flip_pct = 0;
    env.gen.mask_pct = 100;
    build_banks();
    set_chains();
    env.program_bank(0, banks[0]);
    env.program_bank(1, banks[1]);
    fork
      watch_ports();
    join_none

    // Batches of back-to-back switches, each checked and cleared before the next
    for (int batch = 0; batch < BATCHES; batch++) begin
      queue_batch(batch);
      env.send();
      env.drain();
      env.check_registers();
      tally_fails(batch, probe_hits);
      clear_nodes();
    end
    finish_traffic();
    measure_gaps();
    expect_captures(expected_captures, "compress_switch");

    // Summary by kind (LAST or abandoned) and direction
    foreach (switches[s]) begin
      tb_switch item = switches[s];
      kinds[item.abandoned][item.from_bank]++;
      fails[item.abandoned][0] += item.fails_earlier;
      fails[item.abandoned][1] += item.fails_later;
      switch_shifts += item.compressed_shifts;
      in_flight[item.abandoned] += item.in_flight;
      if (item.gap >= 0) begin
        if (item.gap < gaps_low[item.abandoned]) gaps_low[item.abandoned] = item.gap;
        if (item.gap > gaps_high[item.abandoned]) gaps_high[item.abandoned] = item.gap;
      end
    end
    $display("COMPRESS_SWITCH: bank 0: %s", banks[0].describe());
    $display("COMPRESS_SWITCH: bank 1: %s", banks[1].describe());
    $display("COMPRESS_SWITCH: %0d switches, LAST 0 to 1: %0d, LAST 1 to 0: %0d, %s%0d, %s%0d",
             switches.size(), kinds[0][0], kinds[0][1], "abandoned 0 to 1: ", kinds[1][0],
             "abandoned 1 to 0: ", kinds[1][1]);
    $display("COMPRESS_SWITCH: %0d compressed shifts checked, %0d in the frames beside a switch",
             compressed_total, switch_shifts);
    $display("COMPRESS_SWITCH: output fails beside a switch: LAST %0d before and %0d after, %s",
             fails[0][0], fails[0][1],
             $sformatf("abandoned %0d before and %0d after", fails[1][0], fails[1][1]));
    $display("COMPRESS_SWITCH: node 0 shift 0 fails of the chain masked in the old bank only: %s",
             $sformatf("%0d into bank 0, %0d into bank 1", probe_hits[0], probe_hits[1]));
    $display("COMPRESS_SWITCH: cycles from the last shift before to the first after: %s",
             $sformatf("LAST %0d to %0d, abandoned %0d to %0d", gaps_low[0], gaps_high[0],
                       gaps_low[1], gaps_high[1]));
    $display("COMPRESS_SWITCH: last response before leaving pkt_out after the first shift: %s",
             $sformatf("LAST %0d of %0d, abandoned %0d of %0d", in_flight[0],
                       kinds[0][0] + kinds[0][1], in_flight[1], kinds[1][0] + kinds[1][1]));

    // The stimulus must have made the cases it was built for
    for (int kind = 0; kind < 2; kind++)
      for (int from = 0; from < 2; from++)
        if (kinds[kind][from] == 0)
          log.error($sformatf("compress_switch: no %s switch from bank %0d",
                              kind ? "abandoned" : "LAST", from));
    if (fails[0][0] == 0 || fails[0][1] == 0 || fails[1][0] == 0)
      log.error("compress_switch: a switch kind saw no compressed fail on the side that compares");
    if (fails[1][1] != 0)
      log.error("compress_switch: fails after an abandoned pattern, where unload is invalid");
    // On the 32-bit bus an abandoned pattern's last responses are still in flight at the next
    // bank's first shift. That overlap is the case under test, so its absence fails the run.
    if (W == 32 && in_flight[1] == 0)
      log.error("compress_switch: no old-bank response was in flight at a first new shift");
    if (probe_hits[0] == 0 || probe_hits[1] == 0)
      log.error("compress_switch: the chain masked in one bank only never failed at a switch");
  endtask
endclass
