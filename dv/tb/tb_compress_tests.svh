// ============================================================================
// tb_compress_tests.svh : scan compression tests against the model
// ============================================================================

class tb_compress_tests extends tb_test_base;

  // Output exponent of q = CH_MAX
  localparam int TOP_EXPONENT = $clog2(CH_MAX);

  function new(tb_env env);
    super.new(env);
  endfunction

  task automatic run(string name);
    case (name)
      "compress_modes": compress_modes();
      "compress_capture": compress_capture();
      "compress_alternate": compress_alternate();
      default: log.error($sformatf("test %s is not a compression test", name));
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Common steps
  // --------------------------------------------------------------------------

  // Every fourth chain about half as long as the pattern, the rest spread below L
  task automatic spread_lengths(int node, int length, int used);
    for (int c = 0; c < CHAINS; c++) begin
      int chain_len = length - ((c * 7 + node * 3) % 12);
      if (c % 4 == 3) chain_len = length / 2 - c % 5;
      if (c >= used) chain_len = (c % 3 == 0) ? 0 : length / 3;
      if (chain_len < 1 && c < used) chain_len = 1;
      env.set_chain(node, c, chain_len);
    end
  endtask

  task automatic even_lengths(int node, int length, int used);
    for (int c = 0; c < CHAINS; c++) env.set_chain(node, c, (c < used) ? length : 0);
  endtask

  task automatic load_lengths(int nodes[$]);
    foreach (nodes[i]) env.write_chain_lengths(nodes[i]);
    env.model.load_chains(env.cores);
  endtask

  function void finish_bank(tb_bank bank, int packet_width, int length);
    bank.packet_width = (packet_width > 0) ? packet_width : bank.used_bits();
    if (bank.packet_width < W) bank.packet_width = W;
    bank.pattern_length = length;
    bank.limit = 4095;
  endfunction

  function void fault_at(int node, int chain, int position);
    if (position < env.cores.fault[node][chain].size()) env.cores.fault[node][chain][position] = 1;
  endfunction

  function int log_outputs(int node);
    int total = 0;
    for (int e = 0; e < env.model.fail_log[node].size(); e++)
    total += env.model.fail_log[node][e].outputs;
    return total;
  endfunction

  // --------------------------------------------------------------------------
  // Model check without the design
  // --------------------------------------------------------------------------

  // Ring steps worked by hand, then the model against the pattern builder on a bank with
  // every mode: with no fault nothing fails and every compacted output equals its expected
  // bit, a fault in a masked chain never fails and one in an open chain does.
  task automatic model_check(tb_bank bank);
    tb_model model = new(log);
    tb_rng gen_rng = new(64'(env.seed) + 29);
    tb_gen gen = new(gen_rng);
    tb_stream stream = new();
    tb_frame frames[$];
    tb_bank cfg = bank.copy();
    bit [RING_BITS-1:0] state;
    int compared = 0;
    int masked_node = -1;
    int masked_chain = -1;
    int open_chain = -1;

    // Hand-worked ring steps
    state = ring_next(32'h1234_5678, 1, 8'h01, 1);
    if (state != 32'h0004_0002) log.error($sformatf("model check: ring clear and inject 0x%08h", state));
    state = ring_next(32'h8000_0000, 0, 8'h00, 0);
    if (state != 32'h0040_0007) log.error($sformatf("model check: ring advance 0x%08h", state));
    state = ring_next(32'h0000_0001, 0, 8'h80, 7);
    if (state != 32'h0000_0002) log.error("model check: channel beyond m injected");
    state = ring_next(32'h0000_0001, 0, 8'h80, 8);
    if (state != 32'h2000_4002)
      log.error($sformatf("model check: channel 7 injected as 0x%08h", state));
    if (ring_phase(32'h0080_0000, 0) != 1 || ring_phase(32'h0080_0400, 0) != 0)
      log.error("model check: phase shifter taps of chain 0");

    cfg.valid = 1;
    model.reset();
    model.set_bank(0, cfg);
    for (int n = 0; n < NODES; n++)
      for (int c = 0; c < CHAINS; c++) begin
        int chain_len = env.model.chain_length[n][c];
        gen.set_chain_length(n, c, chain_len);
        model.chain_length[n][c] = chain_len;
        model.chain[n][c] = gen.golden[n][c];
        model.fault[n][c].delete();
        for (int i = 0; i < chain_len; i++) model.fault[n][c].push_back(0);
      end
    for (int n = 0; n < NODES && masked_node < 0; n++)
      if (cfg.enable[n] && cfg.compress[n] && cfg.compare[n] && cfg.xmask[n] != 0) begin
        masked_node = n;
        for (int c = 0; c < cfg.count[n]; c++)
          if (cfg.xmask[n][c]) masked_chain = c;
          else if (open_chain < 0) open_chain = c;
      end
    if (masked_node < 0) log.error("model check: the bank has no masked compressed compare node");

    // Three clean patterns, then a fault in a masked and an open chain from the third capture on
    expect_flip_pct = 0;
    gen.mask_pct = 100;
    for (int p = 0; p < 5; p++) begin
      tb_pattern item = make_mixed(0, gen, cfg);
      int counts[$] = '{cfg.pattern_length};
      frames.delete();
      gen.split(item, counts, frames);
      foreach (frames[i]) stream.add_frame(frames[i]);
    end
    foreach (stream.items[i])
      model.push_beat(stream.items[i].data, stream.items[i].frame_id, stream.items[i].index);
    foreach (model.events[e]) begin
      beat_t none[$];
      tb_egress_expect result;
      if (e == 2 && masked_node >= 0) begin
        model.fault[masked_node][masked_chain][0] = 1;
        model.fault[masked_node][open_chain][0] = 1;
      end
      result = model.process_delivered(model.events[e], none, 0);
      if (e >= 3) continue;
      for (int n = 0; n < NODES; n++) begin
        if (!cfg.enable[n] || !cfg.compress[n] || !cfg.compare[n]) continue;
        for (int k = 0; k < cfg.pattern_length; k++)
          for (int j = 0; j < cfg.outputs(n); j++) begin
            int position = k * cfg.packet_width + cfg.offset[n] + cfg.channels[n] + 2 * j;
            int first_beat = model.events[e].start + 2 * FIELD_BEATS;
            bit expected = model.in_beats[first_beat+position/W][position%W];
            bit returned = result.payload[position/W][position%W];
            bit flag = result.payload[(position+1)/W][(position+1)%W];
            if (returned != expected || flag) begin
              log.error($sformatf(
                        "model check: pattern %0d node %0d shift %0d output %0d returned %0b flag %0b, expected %0b",
                        e,
                        n,
                        k,
                        j,
                        returned,
                        flag,
                        expected
                        ));
              return;
            end
            compared++;
          end
      end
    end
    if (compared == 0) log.error("model check: no compressed compare output checked");
    for (int n = 0; n < NODES; n++)
      if (n != masked_node && (model.fail_count[n].sum() + model.out_fail_count[n].sum()) != 0)
        log.error($sformatf("model check: node %0d failed without a fault", n));
    if (masked_node >= 0) begin
      int group = open_chain % cfg.outputs(masked_node);
      if (model.out_fail_count[masked_node][group] != 2 ||
          model.out_fail_count[masked_node].sum() != 2 || model.fail_count[masked_node].sum() != 0)
        log.error($sformatf(
                  "model check: node %0d output %0d counted %0d of 2 fails, %0d in all",
                  masked_node,
                  group,
                  model.out_fail_count[masked_node][group],
                  model.out_fail_count[masked_node].sum()
                  ));
      for (int e = 0; e < model.fail_log[masked_node].size(); e++)
        if (!model.fail_log[masked_node][e].outputs ||
            model.fail_log[masked_node][e].vector != chains_t'(1) << group ||
            model.fail_log[masked_node][e].shift != env.model.chain_length[masked_node][open_chain] - 1)
          log.error("model check: log entry of the open chain's fail");
    end
  endtask

  // --------------------------------------------------------------------------
  // All four modes in one bank, every q, banked X-masks
  // --------------------------------------------------------------------------

  task automatic compress_modes();
    int length = 36;
    int nodes[$] = '{0, 1, 2, 3, 4, 5};
    int widest = (CHAINS < 20) ? CHAINS : 20;
    tb_bank first = new();
    tb_bank second = new();
    tb_bank bad;
    power_up();

    // Bank 0
    first.place(0, widest, 1, CH_MAX, TOP_EXPONENT);
    first.place(1, 5, 0, 1, 0);
    first.place(2, 4, 1);
    first.place(3, 9, 1, 1, 1);
    first.place(4, 6, 0);
    first.place(5, 16, 0, CH_MAX, 2);
    first.xmask[3] = chains_t'('b1_0010_0100);
    finish_bank(first, first.used_bits() + 3, length);

    // Bank 1, the same nodes in other modes
    second.place(0, widest, 1, 1, 0);
    second.place(1, 12, 0, CH_MAX, TOP_EXPONENT);
    second.place(2, 4, 0);
    second.place(3, 9, 0, 1, 1);
    second.place(4, 6, 1);
    second.place(5, 16, 1, CH_MAX, 2);
    second.xmask[3] = chains_t'('b0_0100_0001);
    second.xmask[5] = chains_t'('b1000_0000_0010_0000);
    finish_bank(second, 0, length);

    foreach (nodes[i]) spread_lengths(nodes[i], length, 24);
    model_check(first);
    inject_faults(0, widest, 6);
    inject_faults(2, 4, 3);
    inject_faults(3, 9, 3);
    inject_faults(4, 6, 3);
    inject_faults(5, 16, 4);
    // Faults in masked chains must never reach an output
    fault_at(3, 2, 3);
    fault_at(3, 5, 7);
    fault_at(3, 8, 1);
    fault_at(5, 15, 2);
    load_lengths(nodes);

    // Validation rules 7 and 8, and map fields that COMPRESS clear ignores
    bad = first.copy();
    bad.channels[1] = 0;
    env.program_bank(1, bad, 0);
    bad = first.copy();
    bad.channels[3] = CH_MAX + 1;
    env.program_bank(1, bad, 0);
    bad = first.copy();
    bad.qlog[1] = 1;
    bad.count[1] = 1;
    env.program_bank(1, bad, 0);
    if (CH_MAX < 8) begin
      bad = first.copy();
      bad.qlog[0] = TOP_EXPONENT + 1;
      env.program_bank(1, bad, 0);
    end
    bad = first.copy();
    bad.channels[5] = 0;
    bad.packet_width = first.offset[5] + 2;
    env.program_bank(1, bad, 0);
    bad = first.copy();
    bad.offset[4] = first.offset[3] + 2;
    env.program_bank(1, bad, 0);
    bad = first.copy();
    bad.offset[3] = first.offset[2] + 11;
    env.program_bank(1, bad, 0);
    bad = first.copy();
    bad.packet_width = first.used_bits() - 1;
    env.program_bank(1, bad, 0);
    bad = first.copy();
    bad.channels[4] = 15;
    bad.qlog[4] = 3;
    bad.xmask[4] = '1;
    env.program_bank(1, bad, 1);

    // X-mask registers read back, and XMASK_HI of the small build ignores writes
    if (CHAINS <= 32) begin
      env.apb.write(bank_reg(1, 'h204 + 8 * 3), 32'hFFFF_FFFF);
      env.apb.check(bank_reg(1, 'h204 + 8 * 3), 0, "XMASK_HI in the small build");
    end
    env.program_bank(0, first);
    env.program_bank(1, second);
    for (int n = 0; n < 6; n++) begin
      bit [63:0] mask[2] = '{64'(first.xmask[n]), 64'(second.xmask[n])};
      for (int b = 0; b < 2; b++) begin
        env.apb.check(bank_reg(b, 'h200 + 8 * n), mask[b][31:0], $sformatf(
                      "bank %0d XMASK_LO of node %0d", b, n));
        env.apb.check(bank_reg(b, 'h204 + 8 * n), mask[b][63:32], $sformatf(
                      "bank %0d XMASK_HI of node %0d", b, n));
      end
    end
    expect_flip_pct = 1;
    env.gen.mask_pct = 90;
    for (int p = 0; p < 12; p++)
      if (p % 3 == 2) mixed_split(p % 2, 11);
      else mixed_single(p % 2);
    env.send();
    check_fails_drained("compress_modes");

    // Ring cleared at k = 0 after a pattern cut short by a lost frame
    begin
      tb_frame frames[$];
      int counts[$] = '{12, 12, 12};
      mixed_pattern(0, counts, -1, frames);
      env.stream.items.delete();
      env.stream.add_frame(frames[0]);
      env.stream.add_frame(frames[1]);
      env.stream.add_idle(CAPTURE_BUDGET);
    end
    for (int p = 0; p < 4; p++) mixed_single(p % 2);
    finish_traffic();
    expect_captures(16, "compress_modes");
    for (int n = 0; n < 6; n++)
      $display("COMPRESS: node %0d chain fails %0d, output fails %0d, log entries %0d (%0d outputs)",
               n, env.model.fail_count[n].sum(), env.model.out_fail_count[n].sum(),
               env.model.fail_log[n].size(), log_outputs(n));
    for (int n = 0; n < 6; n++)
      if (env.model.fail_count[n].sum() + env.model.out_fail_count[n].sum() == 0 && n != 1)
        log.error($sformatf("compress_modes: node %0d counted no fail", n));
  endtask

  // --------------------------------------------------------------------------
  // RC-1 captures carried by the last shift, with a fail on that shift
  // --------------------------------------------------------------------------

  task automatic compress_capture();
    int length = 40;
    int short_length = 8;
    int patterns = 8;
    int wide_patterns = 10;
    int nodes[$] = '{0, 1, 2, 3, 4, 5};
    tb_bank wide = new();
    tb_bank brief = new();
    int chain_node = (W == 32) ? 2 : 5;
    string lags;
    int shortest = 1 << 30;
    int longest = 0;
    power_up();
    use_marker();

    // Bank 0 at P = W with node 0 carrying the marker, bank 1 with short patterns
    wide.place(0, (W == 32) ? 4 : 1, 0);
    if (W == 32) begin
      wide.place(1, 8, 1, 2, 2);
      wide.place(2, 3, 1);
      wide.place(3, 6, 0, 4, 2);
    end else begin
      wide.place(1, 4, 1, 1, 1);
      wide.place(2, 3, 0, 1, 1);
    end
    finish_bank(wide, W, length);
    brief.place(4, 6, 1, CH_MAX, 1);
    brief.place(5, 2, 1);
    finish_bank(brief, (W == 32) ? 48 : 16, short_length);

    for (int n = 0; n < 4; n++) even_lengths(n, length, wide.enable[n] ? wide.count[n] : 0);
    even_lengths(4, short_length, 6);
    even_lengths(5, short_length, 2);
    // One flipped bit at chain position 0 fails the last shift of every later pattern
    fault_at(1, 1, 0);
    if (W == 32) fault_at(2, 0, 0);
    fault_at(4, 3, 0);
    fault_at(5, 1, 0);
    load_lengths(nodes);
    env.program_bank(0, wide);
    env.program_bank(1, brief);

    // The window after a LAST frame without idle beats leaves a backlog, so the next
    // pattern's last packet is shifted after its verdict and carries the capture.
    for (int p = 0; p < 4; p++) mixed_single(0, CAPTURE_BUDGET);
    for (int p = 4; p < wide_patterns; p++) mixed_single(0, (p % 2 == 0) ? 0 : 3 * CAPTURE_BUDGET);
    env.send();
    check_fails_drained("compress_capture P = W");
    for (int p = 0; p < patterns; p++)
      if (p % 2 == 0) mixed_single(1, CAPTURE_BUDGET);
      else begin
        tb_frame frames[$];
        int counts[$] = '{5, 3};
        mixed_pattern(1, counts, CAPTURE_BUDGET, frames);
      end
    finish_traffic();
    $display("COMPRESS: %0d frames with OVR", env.model.counter[CNT_OVERRUNS]);

    // Counts from the stimulus: every pattern after a node's first fails on its last shift
    if (env.model.counter[CNT_OVERRUNS] != 0) begin
      log.error("compress_capture: overrun at a backlog below the stimulus FIFO depth");
    end else begin
      expect_captures(wide_patterns + patterns, "compress_capture");
      if (env.model.out_fail_count[1][1] != wide_patterns - 1 ||
          env.model.fail_count[chain_node][(W == 32) ? 0 : 1] != ((W == 32) ? wide_patterns : patterns) - 1)
        log.error($sformatf(
                  "compress_capture: fail counts %0d (output) and %0d (chain), expected %0d and %0d",
                  env.model.out_fail_count[1][1],
                  env.model.fail_count[chain_node][(W == 32) ? 0 : 1],
                  wide_patterns - 1,
                  ((W == 32) ? wide_patterns : patterns) - 1
                  ));
      if (env.model.out_fail_count[4][1] != patterns - 1 || env.model.fail_count[5][1] != patterns - 1)
        log.error("compress_capture: short patterns did not fail once each");
      for (int n = 0; n < 6; n++) begin
        int own = (n < 4) ? length : short_length;
        int count = (n < 4) ? wide_patterns : patterns;
        if (!wide.enable[n] && !brief.enable[n]) continue;
        if (env.cores.shift_total[n] != own * count || env.cores.capture_total[n] != count)
          log.error($sformatf(
                    "compress_capture: core %0d took %0d shifts and %0d captures, expected %0d and %0d",
                    n,
                    env.cores.shift_total[n],
                    env.cores.capture_total[n],
                    own * count,
                    count
                    ));
      end
    end
    for (int n = 0; n < 6; n++) begin
      int last = (n < 4) ? length - 1 : short_length - 1;
      for (int e = 0; e < env.model.fail_log[n].size(); e++)
        if (env.model.fail_log[n][e].shift != last)
          log.error($sformatf(
                    "compress_capture: node %0d log entry %0d at shift %0d",
                    n,
                    e,
                    env.model.fail_log[n][e].shift
                    ));
    end
    // Captures held for their last shift come sooner after it than those held for the verdict
    for (int i = 0; i < env.board.capture_lag[1].size(); i++) begin
      int lag = env.board.capture_lag[1][i];
      lags = {lags, $sformatf(" %0d", lag)};
      if (lag < shortest) shortest = lag;
      if (lag > longest) longest = lag;
    end
    $display("COMPRESS: node 1 capture_req after its last shift, in cycles:%s", lags);
    if (shortest == longest)
      log.error("compress_capture: no capture waited for its last shift, the backlog was not built");
  endtask

  // --------------------------------------------------------------------------
  // RC-3 one node alternating compare and compressed compare
  // --------------------------------------------------------------------------

  task automatic compress_alternate();
    int length = 30;
    int node = 2;
    int chains = (W == 32) ? 16 : 8;
    int nodes[$] = '{0, 2};
    tb_bank plain = new();
    tb_bank packed_bank = new();
    bit [31:0] info;
    bit [31:0] kind;
    bit [31:0] status;
    power_up();

    plain.place(0, 5, 0);
    plain.place(node, chains, 1);
    finish_bank(plain, 0, length);
    packed_bank.place(0, 5, 0);
    packed_bank.place(node, chains, 1, 2, 2);
    finish_bank(packed_bank, 0, length);

    even_lengths(0, length, 5);
    for (int c = 0; c < CHAINS; c++) env.set_chain(node, c, (c < chains) ? length - c % 2 * 5 : 0);
    // Chain 1 fails at shift 24 and chain 6 at shift 20, in outputs 1 and 2 when compressed
    fault_at(node, 1, 0);
    fault_at(node, 6, length - 1 - 20);
    load_lengths(nodes);
    env.program_bank(0, plain);
    env.program_bank(1, packed_bank);

    for (int p = 0; p < 6; p++) mixed_single(p % 2);
    env.send();
    check_fails_drained("compress_alternate");
    env.check_registers();
    if (env.model.fail_count[node][1] != 2 || env.model.out_fail_count[node][1] != 3)
      log.error($sformatf(
                "compress_alternate: FAIL_COUNT[1] %0d and OUT_FAIL_COUNT[1] %0d, expected 2 and 3",
                env.model.fail_count[node][1],
                env.model.out_fail_count[node][1]
                ));

    // A clear takes both sets
    env.apb.write(node_reg(node, 'h004), 1);
    env.model.clear_node(node);
    check_fails_drained("compress_alternate after CLEAR");
    for (int p = 6; p < 10; p++) mixed_single(p % 2);
    finish_traffic();
    expect_captures(10, "compress_alternate");
    if (env.model.fail_count[node][1] != 2 || env.model.out_fail_count[node][1] != 2 ||
        env.model.fail_count[node][6] != 2 || env.model.out_fail_count[node][2] != 2)
      log.error("compress_alternate: counts after the clear differ from the stimulus");

    // Log kind from the pattern number: odd numbers ran in compare mode
    env.apb.read(node_reg(node, 'h000), status);
    if (status[13:8] == 0) log.error("compress_alternate: empty fail log");
    for (int e = 0; e < status[13:8]; e++) begin
      env.apb.read(node_reg(node, 'h800 + 16 * e), info);
      env.apb.read(node_reg(node, 'h80C + 16 * e), kind);
      if (kind[0] != (info[16] == 0))
        log.error($sformatf(
                  "compress_alternate: log entry %0d of pattern %0d has OUTPUTS %0b",
                  e,
                  info[31:16],
                  kind[0]
                  ));
    end
    $display("COMPRESS: node %0d log of %0d entries, %0d with OUTPUTS", node,
             env.model.fail_log[node].size(), log_outputs(node));
    if (log_outputs(node) == 0 || log_outputs(node) == env.model.fail_log[node].size())
      log.error("compress_alternate: the log holds one kind only");
  endtask

endclass
