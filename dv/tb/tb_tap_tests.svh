// ============================================================================
// tb_tap_tests.svh : TAP, configuration network and reset tests
// ============================================================================

class tb_tap_tests extends tb_test_base;
  bit [31:0] idcode;
  localparam int WORST_BUS_LATENCY = 64;

  function new(tb_env env);
    super.new(env);
    idcode = (NODES == 48) ? 32'h1535_0001 : 32'h1535_1001;
  endfunction

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------

  task automatic run(string name);
    case (name)
      "tap_idcode": tap_idcode();
      "tap_sib_paths": tap_sib_paths();
      "tap_config_scan": tap_config_scan();
      "tap_readback": tap_readback();
      "tap_tck_rates": tap_tck_rates();
      "tap_apb_same_reg": tap_apb_same_reg();
      "reset_trst_only": reset_trst_only();
      "reset_rst_only": reset_rst_only();
      "reset_both": reset_both();
      default: log.error($sformatf("test %s is not a TAP test", name));
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Common steps
  // --------------------------------------------------------------------------

  function bit [31:0] build_value();
    return {8'(SW_CFG.num_groups), 8'(CHAINS), 8'(NODES), 8'(W)};
  endfunction

  // A mailbox while BUSY shows only RESET
  function void check_busy(sw_tap_mb_status_t status, int unsigned index, bit clk_reset,
                           string what);
    if (!status.busy) log.error($sformatf("%s: mailbox %0d not BUSY", what, index));
    else if (status.error || status.lost || status.crc != 0 || status.data != 0)
      log.error($sformatf(
                "%s: mailbox %0d BUSY with ERROR %0b LOST %0b CRC 0x%02h data 0x%08h",
                what,
                index,
                status.error,
                status.lost,
                status.crc,
                status.data
                ));
    if (status.reset !== clk_reset)
      log.error($sformatf(
                "%s: mailbox %0d RESET %0b, expected %0b", what, index, status.reset, clk_reset));
  endfunction

  function bit same_status(sw_tap_mb_status_t a, sw_tap_mb_status_t b);
    return a.busy == b.busy && a.error == b.error && a.crc == b.crc && a.reset == b.reset &&
        a.lost == b.lost && a.spare_zero == b.spare_zero && a.data == b.data;
  endfunction

  task automatic tap_write(int unsigned index, bit [19:0] offset, bit [31:0] data,
                           bit expect_error = 0);
    sw_tap_mb_status_t result;
    tap_access(index, 1, offset, data, expect_error, result, "TAP write");
  endtask

  task automatic check_idcode(string what);
    bit content[$];
    bit captured[$];
    bit length_ok;
    bit [31:0] value = 0;
    for (int i = 0; i < 32; i++) content.push_back(rng.flip());
    tap.dr_scan_checked(content, captured, length_ok);
    foreach (captured[i]) value[i] = captured[i];
    $display("IDCODE: 0x%08h %s", value, what);
    if (!length_ok) log.error($sformatf("%s: IDCODE path is not 32 bits", what));
    if (value !== idcode)
      log.error($sformatf("%s: IDCODE 0x%08h, expected 0x%08h", what, value, idcode));
  endtask

  task automatic check_bypass(string what);
    bit content[$];
    bit captured[$];
    bit length_ok;
    content.push_back(1'b1);
    tap.dr_scan_checked(content, captured, length_ok);
    if (!length_ok) log.error($sformatf("%s: data path is not one bit", what));
    if (captured[0] !== 1'b0) log.error($sformatf("%s: bypass bit captured 1", what));
  endtask

  // --------------------------------------------------------------------------
  // 1 IDCODE, BYPASS and the instruction register
  // --------------------------------------------------------------------------

  task automatic tap_idcode();
    bit tdo;
    power_up();
    env.take_tap();

    // Power-up trst_n pulse
    check_idcode("after trst_n");
    check_idcode("second IDCODE scan");

    // Instructions
    check_ir(sw_tap_driver::IR_BYPASS, 0, 0, "IR scan from IDCODE");
    check_bypass("BYPASS 1111");
    for (int code = 0; code < 16; code++) begin
      if (4'(code) == sw_tap_driver::IR_IDCODE || 4'(code) == sw_tap_driver::IR_CONFIG) continue;
      check_ir(4'(code), 0, 0, $sformatf("IR scan of %04b", code));
      check_bypass($sformatf("unused code %04b", code));
    end
    check_ir(sw_tap_driver::IR_IDCODE, 0, 0, "IR scan of IDCODE");
    check_idcode("IDCODE by instruction");
    check_ir(sw_tap_driver::IR_CONFIG, 0, 0, "IR scan of CONFIG");
    begin
      sw_tap_mb_status_t status[];
      capture_checked(status, "CONFIG after power-up");
    end

    // Test-Logic-Reset by TMS from Run-Test/Idle
    check_ir(sw_tap_driver::IR_BYPASS, 0, 0, "BYPASS before TMS reset");
    tap.rti(3);
    tap.tms_reset();
    check_idcode("after TMS reset from Run-Test/Idle");

    // From Shift-DR in the middle of a bypass scan
    check_ir(sw_tap_driver::IR_BYPASS, 0, 0, "BYPASS before reset in Shift-DR");
    tap.goto_select_dr();
    tap.clock_tms(1'b0);
    tap.clock_tms(1'b0);
    for (int i = 0; i < 7; i++) tap.clock(1'b0, rng.flip(), tdo);
    tap.tms_reset();
    check_idcode("after TMS reset from Shift-DR");

    // From Pause-IR with a BYPASS code half shifted
    tap.goto_select_dr();
    tap.clock_tms(1'b1);
    tap.clock_tms(1'b0);
    tap.clock_tms(1'b0);
    tap.clock(1'b0, 1'b1, tdo);
    tap.clock(1'b1, 1'b1, tdo);
    tap.clock_tms(1'b0);
    tap.clock_tms(1'b0);
    tap.tms_reset();
    check_idcode("after TMS reset from Pause-IR");

    // From Pause-DR of a CONFIG scan
    check_ir(sw_tap_driver::IR_CONFIG, 0, 0, "CONFIG before reset in Pause-DR");
    tap.goto_select_dr();
    tap.clock_tms(1'b0);
    tap.clock_tms(1'b0);
    tap.clock(1'b1, 1'b0, tdo);
    tap.clock_tms(1'b0);
    tap.tms_reset();
    check_idcode("after TMS reset from Pause-DR");

    // trst_n with BYPASS selected, TCK stopped and running
    check_ir(sw_tap_driver::IR_BYPASS, 0, 0, "BYPASS before trst_n");
    tap.trst_reset(80.0);
    #1;
    check_idcode("after trst_n with TCK stopped");
    check_ir(4'b0110, 0, 0, "unused code before trst_n");
    tap.vif.trst_n = 1'b0;
    for (int i = 0; i < 6; i++) tap.clock(1'b0, rng.flip(), tdo);
    tap.vif.tms = 1'b1;
    #5 tap.vif.trst_n = 1'b1;
    #1;
    check_idcode("after trst_n with TCK running and TMS low");

    check_ir(sw_tap_driver::IR_IDCODE, 0, 0, "final IR capture");
    check_tap_counters("tap_idcode");
  endtask

  // --------------------------------------------------------------------------
  // 2 SIB paths
  // --------------------------------------------------------------------------

  task automatic set_and_check(bit next_open[], string what);
    sw_tap_mb_status_t status[];
    bit length_ok;
    bit was_open[] = new[tap.mailboxes];
    foreach (tap.open[i]) was_open[i] = tap.open[i];
    tap.set_sibs(next_open, length_ok);
    if (!length_ok) log.error($sformatf("%s: opening scan had the wrong length", what));
    capture_checked(status, what);
    foreach (status[i]) if (tap.open[i] && !was_open[i]) check_cleared(status[i], i, what);
  endtask

  task automatic tap_sib_paths();
    bit next_open[];
    int unsigned picks[$];
    sw_tap_mb_status_t status[];
    int unsigned last_group = tap.group_mailbox(SW_CFG.num_groups - 1);
    power_up();
    env.take_tap();
    if (tap.mailboxes != sib_count)
      log.error($sformatf("%0d SIBs in the host, %0d in the table", tap.mailboxes, sib_count));
    check_ir(sw_tap_driver::IR_CONFIG, 0, 0, "CONFIG");
    capture_checked(status, "all closed");

    // Single SIBs, then groups of them
    picks = '{0};
    open_list(picks, next_open);
    set_and_check(next_open, "global open");
    picks = '{0, tap.node_mailbox(0)};
    open_list(picks, next_open);
    set_and_check(next_open, "global and node 0 open");
    picks = '{tap.node_mailbox(NODES - 1)};
    open_list(picks, next_open);
    set_and_check(next_open, "last node alone");
    picks = '{tap.group_mailbox(0)};
    open_list(picks, next_open);
    set_and_check(next_open, "BIST group 0 alone");
    picks = '{last_group, 0, tap.node_mailbox(1), tap.node_mailbox(3)};
    open_list(picks, next_open);
    set_and_check(next_open, "global, nodes 1 and 3, last BIST group");
    picks.delete();
    for (int unsigned i = 0; i < tap.mailboxes; i++) picks.push_back(i);
    open_list(picks, next_open);
    set_and_check(next_open, "every SIB open");
    picks.delete();
    open_list(picks, next_open);
    set_and_check(next_open, "every SIB closed");
    for (int round = 0; round < 6; round++) begin
      next_open = new[tap.mailboxes];
      foreach (next_open[i]) next_open[i] = rng.percent(30);
      set_and_check(next_open, $sformatf("random set %0d", round));
    end

    // Test-Logic-Reset closes every SIB
    picks = '{0, tap.node_mailbox(2), last_group};
    open_list(picks, next_open);
    set_and_check(next_open, "before TMS reset");
    tap.tms_reset();
    check_ir(sw_tap_driver::IR_CONFIG, 0, 0, "CONFIG after TMS reset");
    capture_checked(status, "after TMS reset");
    picks = '{tap.node_mailbox(NODES - 1), tap.group_mailbox(0)};
    open_list(picks, next_open);
    set_and_check(next_open, "before trst_n");
    tap.trst_reset(60.0);
    #1;
    check_ir(sw_tap_driver::IR_CONFIG, 0, 0, "CONFIG after trst_n");
    capture_checked(status, "after trst_n");
    check_tap_counters("tap_sib_paths");
  endtask

  // --------------------------------------------------------------------------
  // 3 Whole scan test configured through the TAP
  // --------------------------------------------------------------------------

  // Chain lengths of every enabled node, one write per node mailbox and scan
  task automatic tap_write_lengths(tb_bank banks[$]);
    int chains[NODES] [$];
    bit used  [NODES];
    foreach (banks[b]) for (int n = 0; n < NODES; n++) if (banks[b].enable[n]) used[n] = 1;
    for (int n = 0; n < NODES; n++) begin
      if (!used[n]) continue;
      for (int c = 0; c < CHAINS; c++)
      if (env.gen.chain_length[n][c] != 0) begin
        chains[n].push_back(c);
      end
    end

    // Every length written, then the first, middle and last of each node read back
    for (int pass = 0; pass < 2; pass++) begin
      int queue[NODES][$];
      queue = chains;
      if (pass == 1)
        for (int n = 0; n < NODES; n++)
        if (chains[n].size() > 0)
          queue[n] = '{chains[n][0], chains[n][chains[n].size()/2], chains[n][$]};
      while (1) begin
        sw_tap_mb_cmd_t cmd[] = new[tap.mailboxes];
        sw_tap_mb_status_t result[];
        int chain_of[NODES];
        bit any = 0;
        for (int n = 0; n < NODES; n++) begin
          if (queue[n].size() == 0) continue;
          chain_of[n] = queue[n].pop_front();
          cmd[tap.node_mailbox(n)] =
              op(pass == 0, 20'('h100 + 4 * chain_of[n]), env.gen.chain_length[n][chain_of[n]]);
          any = 1;
        end
        if (!any) break;
        tap.run_ops(cmd, result);
        for (int n = 0; n < NODES; n++) begin
          int unsigned index = tap.node_mailbox(n);
          if (!cmd[index].go) continue;
          check_result(index, cmd[index], result[index], 0, $sformatf(
                       "CHAIN_LEN[%0d] of node %0d", chain_of[n], n));
          if (pass == 1 && result[index].data !== env.gen.chain_length[n][chain_of[n]])
            log.error($sformatf(
                      "node %0d CHAIN_LEN[%0d] read 0x%08h over the TAP, written %0d",
                      n,
                      chain_of[n],
                      result[index].data,
                      env.gen.chain_length[n][chain_of[n]]
                      ));
        end
      end
      if (pass == 0) env.model.invalidate_banks();
    end
    env.model.load_chains(env.cores);
  endtask

  // Bank registers, commit and validation through the global mailbox
  task automatic tap_program_bank(int index, tb_bank bank);
    bit [31:0] status;
    int code;
    int node;
    int polls = 0;
    tap_write(0, bank_reg(index, 'h000), bank.packet_width);
    tap_write(0, bank_reg(index, 'h004), bank.pattern_length);
    tap_write(0, bank_reg(index, 'h008), bank.limit);
    for (int n = 0; n < NODES; n++)
      if (bank.enable[n] || env.node_map_value(env.shadow[index], n) != 0)
        tap_write(0, bank_reg(index, 'h100 + 4 * n), env.node_map_value(bank, n));
    env.shadow[index] = bank.copy();
    tap_check(0, REG_BANK_STATUS, 0, $sformatf("VALID%0d after a bank write", index),
              32'(1 << index));

    tap_write(0, REG_BANK_CTRL, 32'(1 << index));
    do begin
      tap_read(0, REG_BANK_STATUS, status);
      polls++;
    end while (status[2+index] && polls < 50);
    env.commits++;
    env.model.validate(bank, code, node);
    if (status[2+index]) log.error($sformatf("bank %0d BUSY never cleared", index));
    if (code != 0)
      log.error($sformatf("bank %0d set-up is invalid in the model (code %0d)", index, code));
    if (!status[index] || status[8+4*index+:3] != 0)
      log.error($sformatf(
                "bank %0d: BANK_STATUS 0x%08h over the TAP, expected VALID (%s)",
                index,
                status,
                bank.describe()
                ));
    bank.valid = (code == 0) && status[index];
    env.model.set_bank(index, bank);
  endtask

  task automatic tap_config_scan();
    bit stream_list[$] = '{0, 0, 0};
    int nodes_b[$] = '{2, 0, 1};
    int chains_b[$] = '{29, 13, 7};
    bit compare_b[$] = '{1, 0, 0};
    tb_bank bank_a = make_bank(sample_nodes, sample_chains, stream_list, 0, 90);
    tb_bank bank_b = make_bank(nodes_b, chains_b, compare_b, 0, 100, 4095, 1);
    tb_bank banks[$];
    bank_b.packet_width = bank_b.used_bits() + 5;
    banks = '{bank_a, bank_b};

    // Clock domain out of reset, nothing written over APB
    env.vif.rst_n = 0;
    env.start();
    env.wait_cycles(8);
    env.release_reset();
    env.wait_cycles(4);
    env.take_tap();
    tap_write(0, REG_IRQ_ENABLE, 32'h1FF);

    set_lengths(bank_a, 90, 30);
    inject_faults(2, 6, 5);
    tap_write_lengths(banks);
    tap_program_bank(0, bank_a);
    tap_program_bank(1, bank_b);
    tap_check(0, REG_BANK_STATUS, 3, "VALID0 and VALID1", 3);

    // Traffic on both banks against the model
    for (int p = 0; p < 8; p++)
      if (p % 2 == 0) random_split(0, 40, 5);
      else if (p % 4 == 1) single(1);
      else random_split(1, 50, 5);
    finish_traffic();
    expect_captures(8, "tap_config_scan");
    if (env.model.fail_count[2].sum() == 0)
      log.error("tap_config_scan: the injected faults produced no fails");

    // Counters read back over the TAP
    tap_check(0, REG_COUNTERS + 20'(4 * CNT_CAPTURES), env.model.counter[CNT_CAPTURES], "CAPTURES");
    tap_check(0, REG_COUNTERS + 20'(4 * CNT_FRAMES_OK), env.model.counter[CNT_FRAMES_OK],
              "FRAMES_OK");
    tap_check(tap.node_mailbox(2), 'h400, env.model.fail_count[2][0], "node 2 FAIL_COUNT[0]");
    check_tap_counters("tap_config_scan");
  endtask

  // --------------------------------------------------------------------------
  // 4 Readback, busy and error answers
  // --------------------------------------------------------------------------

  task automatic tap_readback();
    sw_tap_mb_status_t result;
    sw_tap_mb_status_t status[];
    sw_tap_mb_status_t held[];
    sw_tap_mb_cmd_t cmd[];
    bit next_open[];
    bit length_ok;
    bit [31:0] value;
    int unsigned polls;
    int unsigned used[$];
    int limit;
    string order_counts;
    int unsigned last_node = tap.node_mailbox(NODES - 1);
    int unsigned last_group = tap.group_mailbox(SW_CFG.num_groups - 1);
    power_up();
    env.take_tap();

    // Host CRC against the worked example and the long division
    if (readback_crc(20'h10004, 32'h1234_5678) != 8'h2A)
      log.error($sformatf(
                "readback CRC of the worked example 0x%02h", readback_crc(20'h10004, 32'h1234_5678)
                ));
    for (int i = 0; i < 200; i++) begin
      bit [19:0] address = 20'(rng.next());
      bit [31:0] data = rng.next();
      if (readback_crc(address, data) != sw_tap_driver::crc8(address, data))
        log.error("readback CRC differs from the host driver's");
    end

    // Worked example on the device
    tap_access(tap.node_mailbox(0), 1, 20'h004, 32'h1234_5678, 0, result, "worked example");
    if (result.crc !== 8'h2A)
      log.error($sformatf("worked example returned CRC 0x%02h", result.crc));

    // Constant registers and read-write registers through the global mailbox
    tap_check(0, REG_ID, ID_VALUE, "ID");
    tap_check(0, REG_BUILD, build_value(), "BUILD");
    tap_check(0, REG_SEQ_WINDOW, 8, "SEQ_WINDOW reset value", 32'hFF);
    tap_check(0, REG_HUNT_LIMIT, 65536, "HUNT_LIMIT reset value", 32'hFF_FFFF);
    for (int i = 0; i < 4; i++) begin
      bit [31:0] window = 32'(rng.range(0, 255));
      bit [31:0] limit = 32'(rng.next() & 32'hFF_FFFF);
      tap_write(0, REG_SEQ_WINDOW, window);
      tap_check(0, REG_SEQ_WINDOW, window, "SEQ_WINDOW", 32'hFF);
      env.apb.check(REG_SEQ_WINDOW, window, "SEQ_WINDOW written over the TAP", 32'hFF);
      env.apb.write(REG_HUNT_LIMIT, limit);
      tap_check(0, REG_HUNT_LIMIT, limit, "HUNT_LIMIT written over APB", 32'hFF_FFFF);
      limit = 32'(rng.next() & 32'hFF_FFFF);
      tap_write(0, REG_HUNT_LIMIT, limit);
      env.apb.check(REG_HUNT_LIMIT, limit, "HUNT_LIMIT written over the TAP", 32'hFF_FFFF);
    end
    tap_write(0, REG_SEQ_WINDOW, 8);
    tap_write(0, REG_HUNT_LIMIT, 65536);

    // Node registers through node mailboxes
    for (int n = 0; n < NODES; n += (NODES > 6) ? 9 : 1) begin
      int unsigned index = tap.node_mailbox(n);
      int chain = rng.range(0, CHAINS - 1);
      bit [31:0] length = 32'(rng.range(1, 65535));
      tap_check(index, 'h000, 0, $sformatf("node %0d NODE_STATUS", n));
      tap_write(index, 20'('h100 + 4 * chain), length);
      tap_check(index, 20'('h100 + 4 * chain), length, $sformatf("node %0d CHAIN_LEN[%0d]", n, chain
                ), 32'hFFFF);
      env.apb.check(node_reg(n, 'h100 + 4 * chain), length, $sformatf(
                    "node %0d CHAIN_LEN[%0d] written over the TAP", n, chain), 32'hFFFF);
      tap_write(index, 20'('h100 + 4 * chain), 0);
    end

    // Error answers
    tap_write(0, REG_ID, 32'hFFFF_FFFF, 1);
    tap_check(0, REG_ID, ID_VALUE, "ID after a refused write");
    tap_write(0, REG_BANK_STATUS, 32'h3, 1);
    tap_read(0, 20'h00030, value, 1);
    tap_read(0, 20'h00002, value, 1);
    tap_read(0, 20'(32'h40000 + 32'h1000 * SW_CFG.num_groups), value, 1);
    tap_write(0, 20'(32'h40004 + 32'h1000 * SW_CFG.num_groups), 32'h1, 1);
    tap_read(0, 20'h50000, value, 1);
    tap_read(0, 20'h61000, value, 1);
    tap_read(0, 20'h70034, value, 1);
    for (int g = 0; g < SW_CFG.num_groups; g++) begin
      tap_check(tap.group_mailbox(g), 20'h000, 32'h0000_0130, $sformatf("group %0d CTRL", g));
      tap_read(tap.group_mailbox(g), 20'h034, value, 1);
      tap_write(tap.group_mailbox(g), 20'h004, 32'hA5A5_0001, 1);
    end

    // Capture right after the update sees BUSY, then polling sees the result
    used = '{0, tap.node_mailbox(0), last_node, last_group};
    cmd = new[tap.mailboxes];
    cmd[0] = op(0, REG_ID);
    cmd[tap.node_mailbox(0)] = op(1, 'h104, 32'h0000_0321);
    cmd[last_node] = op(0, 'h000);
    cmd[last_group] = op(0, 'h034);
    tap.issue(cmd, length_ok);
    capture_checked(status, "capture right after the update");
    foreach (used[i]) check_busy(status[used[i]], used[i], 0, "capture right after the update");
    tap.wait_done(cmd, 1, status, polls);
    foreach (used[i])
      check_result(used[i], cmd[used[i]], status[used[i]], used[i] == last_group, "polled result");
    if (status[0].data !== ID_VALUE) log.error("polled ID read wrong");

    // Operations finish one at a time in SIB order
    used = '{
        0,
        tap.node_mailbox(0),
        tap.node_mailbox(2),
        last_node,
        tap.group_mailbox(0),
        last_group
    };
    open_list(used, next_open);
    tap.set_sibs(next_open, length_ok);
    cmd = new[tap.mailboxes];
    foreach (used[i]) cmd[used[i]] = op(0, (used[i] == 0) ? REG_ID : 20'h004);
    foreach (used[i]) if (used[i] > 0 && used[i] <= NODES) cmd[used[i]].offset = 20'h000;
    foreach (used[i]) if (used[i] > NODES) cmd[used[i]].offset = 20'h034;
    limit = used.size() * tap.rti_per_mailbox(WORST_BUS_LATENCY, CLK_PERIOD);
    for (int trial = 0; trial <= 10; trial++) begin
      int wait_edges = (trial < 10) ? trial * 6 : limit;
      int done = 0;
      int pending = 0;
      tap.issue(cmd, length_ok);
      tap.rti(wait_edges);
      capture_checked(status, "order trial");
      foreach (used[i]) begin
        if (status[used[i]].busy) pending++;
        else if (pending > 0)
          log.error($sformatf(
                    "mailbox %0d done while a lower SIB is pending, %0d Run-Test/Idle cycles",
                    used[i],
                    wait_edges
                    ));
        else done++;
      end
      order_counts = {order_counts, $sformatf(" %0d", done)};
      tap.wait_done(cmd, 4, status, polls);
      foreach (used[i])
      check_result(used[i], cmd[used[i]], status[used[i]], used[i] > NODES, "order trial");
      if (trial == 0 && done != 0)
        log.error($sformatf("%0d mailboxes done at the first capture", done));
      if (trial == 10 && pending != 0)
        log.error($sformatf(
                  "%0d mailboxes pending after %0d Run-Test/Idle cycles", pending, wait_edges));
    end
    $display("ORDER: mailboxes done after 0, 6, ... 54 and %0d Run-Test/Idle cycles:%s", limit,
             order_counts);

    // IR capture while a mailbox is busy
    tap.issue(cmd, length_ok);
    check_ir(sw_tap_driver::IR_CONFIG, 0, 1, "IR capture with mailboxes busy");
    tap.wait_done(cmd, 4, status, polls);
    check_ir(sw_tap_driver::IR_CONFIG, 0, 0, "IR capture with mailboxes done");

    // GO clear with random segment bits keeps the last result
    held = status;
    for (int round = 0; round < 3; round++) begin
      sw_tap_mb_cmd_t noise[] = new[tap.mailboxes];
      foreach (noise[i]) begin
        noise[i].go = 1'b0;
        noise[i].write = rng.flip();
        noise[i].offset = 20'(rng.next());
        noise[i].data = rng.next();
      end
      tap.config_scan(tap.open, noise, status, length_ok);
      foreach (used[i])
      if (!same_status(status[used[i]], held[used[i]]))
        log.error($sformatf("mailbox %0d result changed by a scan with GO clear", used[i]));
    end
    tap.rti(20);
    capture_checked(status, "after idle");
    foreach (used[i])
      if (!same_status(status[used[i]], held[used[i]]))
        log.error($sformatf("mailbox %0d result changed while idle", used[i]));

    // Closing a SIB in the update that starts its operation does not cancel it
    cmd = new[tap.mailboxes];
    cmd[tap.node_mailbox(0)] = op(0, 'h104);
    next_open = new[tap.mailboxes];
    foreach (next_open[i]) next_open[i] = tap.open[i];
    next_open[tap.node_mailbox(0)] = 1'b0;
    tap.config_scan(next_open, cmd, status, length_ok);
    tap.rti(60);
    tap.open_sib(tap.node_mailbox(0));
    capture_checked(status, "SIB reopened");
    check_result(tap.node_mailbox(0), cmd[tap.node_mailbox(0)], status[tap.node_mailbox(0)], 0,
                 "operation of a SIB closed by its own update");
    if (status[tap.node_mailbox(0)].data !== 32'h321)
      log.error($sformatf("closed SIB read 0x%08h, expected 0x321", status[tap.node_mailbox(0)].data
                ));
    tap_write(tap.node_mailbox(0), 'h104, 0);

    // Every result in place after the specified Run-Test/Idle cycles
    used.delete();
    for (int unsigned i = 0; i < tap.mailboxes; i++) used.push_back(i);
    open_list(used, next_open);
    tap.set_sibs(next_open, length_ok);
    cmd = new[tap.mailboxes];
    foreach (used[i])
      cmd[used[i]] = (used[i] == 0) ? op(0, REG_BUILD) : op(0, (used[i] <= NODES) ? 'h000 : 'h034);
    tap.issue(cmd, length_ok);
    tap.rti(used.size() * tap.rti_per_mailbox(WORST_BUS_LATENCY, CLK_PERIOD));
    capture_checked(status, "after the specified Run-Test/Idle cycles");
    foreach (used[i])
      check_result(used[i], cmd[used[i]], status[used[i]], used[i] > NODES, $sformatf(
                   "%0d mailboxes after %0d Run-Test/Idle cycles",
                   used.size(),
                   used.size() * tap.rti_per_mailbox(
                       WORST_BUS_LATENCY, CLK_PERIOD
                   )
                   ));
    if (status[0].data !== build_value()) log.error("BUILD read in the full set wrong");

    check_tap_counters("tap_readback");
  endtask

  // --------------------------------------------------------------------------
  // 5 TCK rates and phases
  // --------------------------------------------------------------------------

  task automatic tap_tck_rates();
    realtime periods[$];
    bit next_open[];
    int unsigned used[$];
    bit length_ok;
    power_up();
    env.take_tap();
    periods = '{50.0, 62.5};
    for (int i = 0; i < 5; i++) periods.push_back(real'(rng.range(50_100, 400_000)) / 1000.0);
    used = '{0, tap.node_mailbox(1), tap.node_mailbox(NODES - 1), tap.group_mailbox(0)};
    foreach (periods[p]) begin
      sw_tap_mb_cmd_t cmd[] = new[tap.mailboxes];
      sw_tap_mb_status_t status[];
      int unsigned polls;
      bit [31:0] window = 32'(rng.range(0, 255));
      bit [31:0] length = 32'(rng.range(1, 65535));
      bit [31:0] limit = 32'(rng.next() & 32'hFF_FFFF);
      int cycles;
      string what = $sformatf("TCK period %.3f ns", periods[p]);
      $display("TCK: period %.3f ns", periods[p]);

      // Random phase against clk, then the new rate
      #(real'(rng.range(0, 12_499)) / 1000.0);
      tap.set_tck_period(periods[p]);
      tap.tms_reset();
      check_idcode(what);
      check_ir(sw_tap_driver::IR_CONFIG, 0, 0, what);
      open_list(used, next_open);
      tap.set_sibs(next_open, length_ok);

      // Writes seen BUSY at once, then polled
      cmd[0] = op(1, REG_SEQ_WINDOW, window);
      cmd[tap.node_mailbox(1)] = op(1, 'h108, length);
      cmd[tap.node_mailbox(NODES-1)] = op(1, 'h10C, length ^ 32'h5555);
      cmd[tap.group_mailbox(0)] = op(1, 'h034, limit);
      tap.issue(cmd, length_ok);
      capture_checked(status, what);
      foreach (used[i]) check_busy(status[used[i]], used[i], 0, what);
      tap.wait_done(cmd, 2, status, polls);
      foreach (used[i]) check_result(used[i], cmd[used[i]], status[used[i]], used[i] > NODES, what);

      // Reads after the specified Run-Test/Idle cycles, one capture only
      cmd[0] = op(0, REG_SEQ_WINDOW);
      cmd[tap.node_mailbox(1)] = op(0, 'h108);
      cmd[tap.node_mailbox(NODES-1)] = op(0, 'h10C);
      cmd[tap.group_mailbox(0)] = op(0, 'h034);
      tap.issue(cmd, length_ok);
      cycles = used.size() * tap.rti_per_mailbox(WORST_BUS_LATENCY, CLK_PERIOD);
      tap.rti(cycles);
      capture_checked(status, what);
      foreach (used[i])
      check_result(used[i], cmd[used[i]], status[used[i]], used[i] > NODES, $sformatf(
                   "%s after %0d Run-Test/Idle cycles", what, cycles));
      if (status[0].data[7:0] !== window[7:0] || status[tap.node_mailbox(
              1
          )].data[15:0] !== length[15:0] || status[tap.node_mailbox(
              NODES-1
          )].data[15:0] !== 16'(length ^ 32'h5555))
        log.error($sformatf(
                  "%s: read back 0x%08h 0x%08h 0x%08h",
                  what,
                  status[0].data,
                  status[tap.node_mailbox(
                      1
                  )].data,
                  status[tap.node_mailbox(
                      NODES-1
                  )].data
                  ));
    end
    tap.set_tck_period(50.0);
    tap_write(0, REG_SEQ_WINDOW, 8);
    tap_write(tap.node_mailbox(1), 'h108, 0);
    tap_write(tap.node_mailbox(NODES - 1), 'h10C, 0);
    check_tap_counters("tap_tck_rates");
  endtask

  // --------------------------------------------------------------------------
  // 6 APB and TAP on one register
  // --------------------------------------------------------------------------

  // APB thread: starts delay cycles after the TAP scan enters Exit1-DR
  task automatic apb_after_exit(int delay, bit write, bit [19:0] addr, bit [31:0] wdata,
                                output bit [31:0] rdata, output int cycles);
    bit error;
    longint start;
    int waited = 0;
    while (tap.state != sw_tap_driver::EXIT1_DR && waited < 100000) begin
      @(negedge env.vif.clk);
      waited++;
    end
    if (waited >= 100000) log.error("APB thread never saw Exit1-DR");
    repeat (delay) @(negedge env.vif.clk);
    start = env.cycle;
    env.apb.transfer(write, addr, wdata, rdata, error, 4'hF, 1);
    cycles = int'(env.cycle - start);
    if (error)
      log.error($sformatf("APB %s 0x%05h answered PSLVERR", write ? "write" : "read", addr));
  endtask

  task automatic tap_apb_same_reg();
    int tap_last = 0;
    int apb_last = 0;
    int slowest = 0;
    int fastest = 1000;
    int sweep[3] = '{0, 0, 0};
    bit length_ok;
    power_up();
    env.take_tap();
    tap.open_sib(0);

    for (int round = 0; round < 54; round++) begin
      bit [19:0] addr = (round % 2 != 0) ? REG_HUNT_LIMIT : REG_SEQ_WINDOW;
      bit [31:0] mask = (round % 2 != 0) ? 32'hFF_FFFF : 32'hFF;
      int kind = (round / 2) % 3;
      int delay = (sweep[kind]++ * 17) % 41;
      bit [31:0] old_value = rng.next() & mask;
      bit [31:0] new_value = ~old_value & mask;
      bit [31:0] tap_value = (kind == 0) ? (old_value ^ 32'h5A_5A5A) & mask : new_value;
      bit [31:0] apb_data;
      bit [31:0] final_apb;
      bit [31:0] final_tap;
      int cycles;
      sw_tap_mb_cmd_t cmd[] = new[tap.mailboxes];
      sw_tap_mb_status_t status[];
      sw_tap_mb_status_t result[];
      int unsigned polls;
      string what = $sformatf("round %0d (0x%05h, delay %0d)", round, addr, delay);
      env.apb.write(addr, old_value);

      // Both issued together, kind 0 two writes, kind 1 TAP read, kind 2 APB read
      cmd[0] = op(kind != 1, addr, tap_value);
      fork
        begin
          tap.shift_config(tap.open, cmd, status, length_ok);
          tap.update();
          tap.wait_done(cmd, 2, result, polls);
        end
        apb_after_exit(delay, kind != 2, addr, new_value, apb_data, cycles);
      join
      if (cycles > slowest) slowest = cycles;
      if (cycles < fastest) fastest = cycles;
      check_result(0, cmd[0], result[0], 0, what);

      env.apb.read(addr, final_apb);
      tap_read(0, addr, final_tap);
      if ((final_apb & mask) !== (final_tap & mask))
        log.error($sformatf("%s: APB reads 0x%08h, TAP reads 0x%08h", what, final_apb, final_tap));
      case (kind)
        0: begin
          if ((final_apb & mask) == new_value) apb_last++;
          else if ((final_apb & mask) == cmd[0].data) tap_last++;
          else
            log.error($sformatf(
                      "%s: two writes left 0x%08h, neither 0x%08h nor 0x%08h",
                      what,
                      final_apb,
                      new_value,
                      cmd[0].data
                      ));
        end
        1: begin
          if ((result[0].data & mask) != old_value && (result[0].data & mask) != new_value)
            log.error($sformatf(
                      "%s: TAP read 0x%08h during an APB write of 0x%08h over 0x%08h",
                      what,
                      result[0].data,
                      new_value,
                      old_value
                      ));
          if ((final_apb & mask) != new_value) log.error($sformatf("%s: APB write lost", what));
        end
        default: begin
          if ((apb_data & mask) != old_value && (apb_data & mask) != new_value)
            log.error($sformatf(
                      "%s: APB read 0x%08h during a TAP write of 0x%08h over 0x%08h",
                      what,
                      apb_data,
                      new_value,
                      old_value
                      ));
          if ((final_apb & mask) != new_value) log.error($sformatf("%s: TAP write lost", what));
        end
      endcase
    end
    $display("SAME REG: TAP landed last %0d times, APB %0d times, APB transfer %0d to %0d cycles",
             tap_last, apb_last, fastest, slowest);
    if (tap_last == 0 || apb_last == 0)
      log.error("tap_apb_same_reg: the delay sweep did not produce both orders");
    env.apb.write(REG_SEQ_WINDOW, 8);
    env.apb.write(REG_HUNT_LIMIT, 65536);
    check_tap_counters("tap_apb_same_reg");
  endtask

  // --------------------------------------------------------------------------
  // 7 trst_n alone in mid-handshake
  // --------------------------------------------------------------------------

  task automatic reset_trst_only();
    bit compare_list[$] = '{0, 1, 0};
    tb_bank bank = make_bank(sample_nodes, sample_chains, compare_list, 0, 90);
    int unsigned used[$];
    int patterns = 0;
    power_up();
    setup(bank, 90, 30);
    env.take_tap();
    used = '{0, tap.node_mailbox(0), tap.node_mailbox(1)};

    for (int round = 0; round < 6; round++) begin
      sw_tap_mb_cmd_t cmd[] = new[tap.mailboxes];
      sw_tap_mb_status_t status[];
      bit next_open[];
      bit length_ok;
      bit tdo;
      bit by_tms = (round == 5);
      string what = $sformatf("%s round %0d", by_tms ? "TMS reset" : "trst_n", round);

      // Enough beats queued to outlast one round of TAP work
      while (env.driver.queue.size() < 16000) begin
        for (int p = 0; p < 4; p++) random_split(0, 45, 5);
        env.send();
        patterns += 4;
      end
      if (round == 0) env.wait_cycles(300);

      // Operations in flight
      cmd[0] = (round % 2 != 0) ? op(0, REG_ID) : op(1, REG_SEQ_WINDOW, 8);
      cmd[tap.node_mailbox(0)] = op(0, 'h100);
      cmd[tap.node_mailbox(1)] = op(0, 'h104);
      tap.issue(cmd, length_ok);
      tap.rti(rng.range(0, 10));
      if (!env.driver.busy()) log.error($sformatf("%s: scan traffic ended before the reset", what));

      // trst_n with TCK stopped or running with TMS low, last Test-Logic-Reset by TMS
      if (by_tms) begin
        tap.tms_reset();
      end else begin
        tap.vif.trst_n = 1'b0;
        if (round % 2 != 0) begin
          int edges = rng.range(2, 8);
          for (int i = 0; i < edges; i++) tap.clock(1'b0, rng.flip(), tdo);
        end else begin
          #(real'(rng.range(20, 300)));
        end
        tap.vif.tms = 1'b1;
        #5 tap.vif.trst_n = 1'b1;
        #1;
      end

      // The first TCK cycle after the release synchronizer is a normal TAP cycle
      check_ir(sw_tap_driver::IR_CONFIG, 0, 0, $sformatf("%s, IR scan right after release", what));
      capture_checked(status, $sformatf("%s, SIBs after release", what));
      open_list(used, next_open);
      tap.set_sibs(next_open, length_ok);
      capture_checked(status, what);
      foreach (used[i]) check_cleared(status[used[i]], used[i], what);
      tap.rti(40);
      capture_checked(status, what);
      foreach (used[i]) check_cleared(status[used[i]], used[i], $sformatf("%s, later", what));

      // Next operations complete
      tap_check(0, REG_ID, ID_VALUE, what);
      tap_check(tap.node_mailbox(1), 'h104, env.model.chain_length[1][1], what);
    end
    env.apb.check(REG_SEQ_WINDOW, 8, "SEQ_WINDOW after dropped TAP writes");
    finish_traffic();
    expect_captures(patterns, "reset_trst_only");
    check_tap_counters("reset_trst_only");
  endtask

  // --------------------------------------------------------------------------
  // 8 rst_n alone in mid-traffic and mid-handshake
  // --------------------------------------------------------------------------

  task automatic reset_rst_only();
    bit compare_list[$] = '{0, 1, 0};
    tb_bank bank = make_bank(sample_nodes, sample_chains, compare_list, 0, 90);
    power_up();
    setup(bank, 90, 30);
    env.take_tap();

    for (int round = 0; round < 2; round++) begin
      sw_tap_mb_cmd_t cmd[] = new[tap.mailboxes];
      sw_tap_mb_cmd_t again[] = new[tap.mailboxes];
      sw_tap_mb_cmd_t late[] = new[tap.mailboxes];
      sw_tap_mb_cmd_t final_cmd[];
      sw_tap_mb_status_t first[];
      sw_tap_mb_status_t during[];
      sw_tap_mb_status_t still[];
      sw_tap_mb_status_t result[];
      bit [31:0] expect_after[int];
      bit [31:0] expect_before[int];
      int unsigned used[$];
      int unsigned free_box = tap.node_mailbox(3);
      bit next_open[];
      bit length_ok;
      bit reset_held;
      bit any_busy;
      int lost = 0;
      int last_idle = -1;
      int first_busy = 1000;
      int unsigned polls;
      bit [31:0] data;
      bit error;
      string what = $sformatf("rst_n round %0d", round);

      // Traffic, then reads in flight
      for (int p = 0; p < 8; p++) random_split(0, 45, 5);
      env.send();
      env.wait_cycles(rng.range(300, 700));
      if (!env.driver.busy()) log.error($sformatf("%s: scan traffic ended before the reset", what));
      used = '{0, tap.node_mailbox(0), tap.node_mailbox(1), tap.node_mailbox(2)};
      cmd[0] = op(0, REG_ID);
      expect_before[0] = ID_VALUE;
      expect_after[0] = ID_VALUE;
      for (int n = 0; n < 3; n++) begin
        cmd[tap.node_mailbox(n)] = op(0, 'h100);
        expect_before[tap.node_mailbox(n)] = env.model.chain_length[n][0];
        expect_after[tap.node_mailbox(n)] = 0;
      end
      tap.issue(cmd, length_ok);
      tap.rti((round == 0) ? 0 : rng.range(3, 12));

      // rst_n falls, RESET shows within four TCK cycles
      reset_held = 0;
      fork
        begin
          env.reset_dut(20, 1);
          reset_held = 1;
        end
      join_none
      @(negedge env.vif.clk);
      while (env.vif.rst_n) @(negedge env.vif.clk);
      tap.rti(2);
      capture_checked(first, what);
      foreach (used[i])
      if (!first[used[i]].reset)
        log.error($sformatf(
                  "%s: mailbox %0d without RESET four TCK cycles into rst_n", what, used[i]));

      // Finished, lost and pending operations in SIB order
      capture_checked(during, what);
      foreach (used[i]) begin
        int unsigned index = used[i];
        if (!during[index].reset)
          log.error($sformatf("%s: mailbox %0d without RESET", what, index));
        if (during[index].busy) begin
          check_busy(during[index], index, 1, what);
          if (int'(index) < first_busy) first_busy = index;
        end else begin
          last_idle = index;
          if (during[index].lost) begin
            lost++;
            if (!during[index].error)
              log.error($sformatf("%s: mailbox %0d LOST without ERROR", what, index));
          end else begin
            if (during[index].error)
              log.error($sformatf("%s: mailbox %0d ERROR on a read", what, index));
            if (during[index].data !== expect_before[index])
              log.error($sformatf(
                        "%s: mailbox %0d finished before reset with 0x%08h, expected 0x%08h",
                        what,
                        index,
                        during[index].data,
                        expect_before[index]
                        ));
            if (during[index].crc !== readback_crc(
                    tap.full_address(index, cmd[index].offset), during[index].data
                ))
              log.error($sformatf("%s: mailbox %0d CRC wrong", what, index));
          end
        end
      end
      $display("RESET: %s, last finished mailbox %0d, first pending %0d, %0d lost", what,
               last_idle, first_busy, lost);
      if (lost > 1) log.error($sformatf("%s: %0d operations lost at once", what, lost));
      if (last_idle > first_busy)
        log.error($sformatf(
                  "%s: mailbox %0d finished while %0d was pending", what, last_idle, first_busy));

      // Nothing is issued while rst_n is low
      tap.rti(30);
      capture_checked(still, what);
      any_busy = 0;
      foreach (used[i]) begin
        if (still[used[i]].busy !== during[used[i]].busy)
          log.error($sformatf("%s: mailbox %0d changed while rst_n was low", what, used[i]));
        any_busy |= still[used[i]].busy;
      end
      check_ir(sw_tap_driver::IR_CONFIG, 1, any_busy, $sformatf("%s, IR capture", what));

      // GO into a busy mailbox is ignored, into a finished one it queues
      foreach (used[i]) begin
        int unsigned index = used[i];
        if (still[index].busy) begin
          again[index] = op(1, (index == 0) ? REG_SEQ_WINDOW : 20'h100, 32'h55);
        end else begin
          again[index] = (index == 0) ? op(0, REG_BUILD) : op(0, 'h100);
          expect_after[index] = (index == 0) ? build_value() : 0;
          cmd[index] = again[index];
        end
      end
      open_list(used, next_open);
      next_open[free_box] = 1'b1;
      tap.config_scan(next_open, again, still, length_ok);
      tap.rti(10);
      capture_checked(still, what);
      foreach (used[i]) check_busy(still[used[i]], used[i], 1, $sformatf("%s, queued", what));
      if (still[free_box].busy || !still[free_box].reset)
        log.error($sformatf(
                  "%s: idle mailbox %0d BUSY %0b RESET %0b",
                  what,
                  free_box,
                  still[free_box].busy,
                  still[free_box].reset
                  ));

      // Update-DR held back in Exit1-DR until rst_n is released
      late[free_box] = op(0, 'h100);
      cmd[free_box] = late[free_box];
      expect_after[free_box] = 0;
      tap.shift_config(tap.open, late, result, length_ok);
      while (!reset_held) @(negedge env.vif.clk);

      // APB in the first clk cycle, TAP update in the first TCK cycle
      @(negedge env.vif.clk);
      env.release_reset();
      fork
        env.apb.transfer(0, REG_ID, 0, data, error, 4'hF, 1);
        tap.update();
      join
      if (data !== ID_VALUE || error)
        log.error($sformatf("%s: APB read of ID right after release 0x%08h", what, data));
      tap.rti(1);
      capture_checked(first, what);
      foreach (first[i])
      if (tap.open[i] && first[i].reset)
        log.error($sformatf("%s: mailbox %0d RESET four TCK cycles after release", what, i));

      // Every operation completes with the values after reset
      used.push_back(free_box);
      final_cmd = new[tap.mailboxes];
      foreach (used[i]) final_cmd[used[i]] = cmd[used[i]];
      tap.wait_done(final_cmd, 4, result, polls);
      foreach (used[i]) begin
        int unsigned index = used[i];
        check_result(index, cmd[index], result[index], 0, $sformatf("%s, after release", what));
        if (result[index].data !== expect_after[index])
          log.error($sformatf(
                    "%s: mailbox %0d read 0x%08h after release, expected 0x%08h",
                    what,
                    index,
                    result[index].data,
                    expect_after[index]
                    ));
      end
      env.apb.check(REG_SEQ_WINDOW, 8, $sformatf("%s: SEQ_WINDOW after GO into a busy mailbox", what
                    ));
      for (int n = 0; n < 3; n++)
      env.apb.check(node_reg(n, 'h100), 0, $sformatf(
                    "%s: node %0d CHAIN_LEN[0] after GO into a busy mailbox", what, n));

      // Scan path recovers
      env.enable_irqs();
      write_lengths(bank);
      env.shadow[0] = new();
      env.program_bank(0, bank);
      env.gen.next_seq += 8'd37;
      for (int p = 0; p < 4; p++) random_split(0, 45, 5);
      finish_traffic();
      expect_captures(4, what);
    end
    check_tap_counters("reset_rst_only");
  endtask

  // --------------------------------------------------------------------------
  // 9 Both resets together
  // --------------------------------------------------------------------------

  task automatic reset_both();
    bit compare_list[$] = '{0, 0, 1};
    tb_bank bank = make_bank(sample_nodes, sample_chains, compare_list, 0, 80);
    power_up();
    setup(bank, 80, 20);
    env.take_tap();

    for (int round = 0; round < 3; round++) begin
      sw_tap_mb_cmd_t cmd[] = new[tap.mailboxes];
      sw_tap_mb_status_t status[];
      int unsigned used[$];
      bit next_open[];
      bit length_ok;
      bit reset_held;
      string what = $sformatf("both resets round %0d", round);

      for (int p = 0; p < 6; p++) random_split(0, 40, 5);
      env.send();
      env.wait_cycles(rng.range(300, 600));
      if (!env.driver.busy()) log.error($sformatf("%s: scan traffic ended before the reset", what));

      // Writes in flight that must not survive
      used   = '{0, tap.node_mailbox(0), tap.node_mailbox(1), tap.node_mailbox(2)};
      cmd[0] = op(1, REG_SEQ_WINDOW, 32'h21);
      for (int n = 0; n < 3; n++) cmd[tap.node_mailbox(n)] = op(1, 'h110, 32'(16'h0123 * (n + 1)));
      tap.issue(cmd, length_ok);
      tap.rti(rng.range(0, 4));

      // Both fall on one clk edge
      reset_held = 0;
      fork
        begin
          env.reset_dut(30, 1);
          reset_held = 1;
        end
      join_none
      @(negedge env.vif.clk);
      tap.vif.trst_n = 1'b0;
      tap.vif.tms = 1'b1;
      case (round)
        0: begin
          while (!reset_held) @(negedge env.vif.clk);
          tap.vif.trst_n = 1'b1;
          env.release_reset();
        end
        1: begin
          env.wait_cycles(10);
          tap.vif.trst_n = 1'b1;
          #1;
          tap.rti(8);
          while (!reset_held) @(negedge env.vif.clk);
          env.release_reset();
        end
        default: begin
          while (!reset_held) @(negedge env.vif.clk);
          env.release_reset();
          env.wait_cycles(20);
          tap.vif.trst_n = 1'b1;
        end
      endcase
      #1;

      // No operation survives
      check_ir(sw_tap_driver::IR_CONFIG, 0, 0, $sformatf("%s, first TAP access", what));
      capture_checked(status, what);
      open_list(used, next_open);
      tap.set_sibs(next_open, length_ok);
      capture_checked(status, what);
      foreach (used[i]) check_cleared(status[used[i]], used[i], what);
      tap.rti(60);
      capture_checked(status, what);
      foreach (used[i]) check_cleared(status[used[i]], used[i], $sformatf("%s, later", what));
      env.apb.check(REG_SEQ_WINDOW, 8, $sformatf("%s: SEQ_WINDOW", what));
      for (int n = 0; n < 3; n++)
      env.apb.check(node_reg(n, 'h110), 0, $sformatf("%s: node %0d CHAIN_LEN[4]", what, n));

      // Normal operation
      check_ir(sw_tap_driver::IR_IDCODE, 0, 0, what);
      check_idcode(what);
      tap_check(0, REG_ID, ID_VALUE, what);
      tap_write(tap.node_mailbox(1), 'h110, 32'h77);
      env.apb.check(node_reg(1, 'h110), 32'h77, $sformatf(
                    "%s: CHAIN_LEN[4] written over the TAP", what));
      env.enable_irqs();
      write_lengths(bank);
      env.shadow[0] = new();
      env.program_bank(0, bank);
      env.gen.next_seq += 8'd41;
      for (int p = 0; p < 4; p++) random_split(0, 40, 5);
      finish_traffic();
      expect_captures(4, what);
    end
    check_tap_counters("reset_both");
  endtask
endclass
