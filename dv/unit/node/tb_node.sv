// ============================================================================
// tb_node.sv : scan node unit testbench top
// ============================================================================

module tb_node;

  import sw_pkg::*;
  import sw_build_pkg::*;
  import tb_node_pkg::*;

  localparam int unsigned MAX_CYCLES = 400000;

  logic clk;
  tb_node_if vif (.clk(clk));
  tb_env env;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial vif.cycle = 0;
  always @(posedge clk) vif.cycle <= vif.cycle + 1;

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------

  sw_node #(
      .CFG  (SW_CFG),
      .INDEX(NODE_INDEX)
  ) u_dut (
      .clk           (clk),
      .rst_n         (vif.rst_n),
      .cmd           (vif.cmd),
      .bank          (vif.bank),
      .nmap          (vif.nmap),
      .xmask_wr      (vif.xmask_wr),
      .core_req      (vif.core_req),
      .core_rsp      (vif.core_rsp),
      .stat          (vif.stat),
      .reply         (vif.reply),
      .cfg_req       (vif.cfg_req),
      .cfg_rsp       (vif.cfg_rsp),
      .any_in_use    (vif.any_in_use),
      .len_written   (vif.len_written),
      .lencheck_start(vif.lencheck_start),
      .lencheck_bank (vif.lencheck_bank),
      .lencheck_ok   (vif.lencheck_ok)
  );

  // --------------------------------------------------------------------------
  // Cycle watchdog
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    if (vif.cycle > MAX_CYCLES) $fatal(1, "watchdog: %0d cycles", MAX_CYCLES);
  end

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------

  task automatic run_traffic(int patterns, int max_frames, int fail_percent, int overrun_percent,
                             int bad_crc_percent, int bank_select);
    for (int p = 0; p < patterns; p++) begin
      int b;
      int frames;
      int length;
      b = (bank_select >= 0) ? bank_select : env.random(0, 1);
      length = int'(env.bank[b].patlen);
      frames = env.random(1, (max_frames < length) ? max_frames : length);
      env.core.ack_latency = env.random(1, 4);
      env.core.release_latency = env.random(1, 4);
      env.wait_commands();
      env.add_pattern(b, frames, 1'b1, (env.random(0, 99) < overrun_percent) ? env.random(
                      0, frames - 1) : -1, fail_percent, (env.random(0, 99
                      ) < bad_crc_percent) ? env.random(0, frames - 1) : -1);
    end
    env.wait_quiet();
  endtask

  task automatic start_traffic();
    env.any_in_use = 1;
    env.traffic = 1;
  endtask

  task automatic stop_traffic();
    env.wait_quiet();
    env.traffic = 0;
    env.any_in_use = 0;
  endtask

  task automatic test_registers();
    int unsigned value;
    bit err;
    int unsigned holes[] = '{
        32'h008,
        32'h0FC,
        OFF_CHAIN_LEN + 4 * CHAINS,
        (CHAINS < 64) ? OFF_FAIL_COUNT + 4 * CHAINS : OFF_OUT_FAIL_COUNT + 4 * CH_MAX + 4,
        OFF_OUT_FAIL_COUNT + 4 * CH_MAX,
        OFF_OUT_FAIL_COUNT + 'hFC,
        32'h600,
        OFF_LOG + 16 * 32,
        32'hA00,
        32'hFFC,
        32'h102,
        32'h401,
        32'h006
    };
    env.begin_test("registers");

    env.reg_read(OFF_STATUS, value);
    env.check(value == 0, "NODE_STATUS after reset");
    env.reg_read(OFF_CHAIN_LEN + 4, value);
    env.check(value == 0, "CHAIN_LEN after reset");
    env.reg_read(OFF_FAIL_COUNT, value);
    env.check(value == 0, "FAIL_COUNT after reset");
    env.reg_read(OFF_OUT_FAIL_COUNT + 4 * (CH_MAX - 1), value);
    env.check(value == 0, "OUT_FAIL_COUNT after reset");
    env.reg_read(OFF_LOG + 12, value);
    env.check(value == 0, "LOG_KIND of an empty log");
    env.reg_read(OFF_CTRL, value);
    env.check(value == 0, "NODE_CTRL reads zero");

    // Byte strobes on a chain length
    env.len_written_at.push_back(vif.cycle + 3);
    env.reg_write(OFF_CHAIN_LEN + 8, 32'h0000_ABCD, 1'b0, 4'b0001);
    env.reg_read(OFF_CHAIN_LEN + 8, value);
    env.check(value == 32'h00CD, $sformatf("strobe low byte %h", value));
    env.len_written_at.push_back(vif.cycle + 3);
    env.reg_write(OFF_CHAIN_LEN + 8, 32'hFFFF_12FF, 1'b0, 4'b1110);
    env.reg_read(OFF_CHAIN_LEN + 8, value);
    env.check(value == 32'h12CD, $sformatf("strobe high byte %h", value));
    env.write_length(CHAINS - 1, 'hBEEF);
    env.reg_read(OFF_CHAIN_LEN + 4 * (CHAINS - 1), value);
    env.check(value == 32'hBEEF, "last chain length");
    env.write_length(2, 0);
    env.write_length(CHAINS - 1, 0);

    // Refused while a bank is in use
    env.any_in_use = 1;
    env.reg_write(OFF_CHAIN_LEN + 4, 32'h55, 1'b1);
    env.any_in_use = 0;
    env.reg_read(OFF_CHAIN_LEN + 4, value);
    env.check(value == 0, "refused write had an effect");

    // Read-only writes, holes and misaligned addresses
    env.reg_write(OFF_STATUS, 1, 1'b1);
    env.reg_write(OFF_FAIL_COUNT, 1, 1'b1);
    env.reg_write(OFF_LOG, 1, 1'b1);
    env.reg_write(OFF_LOG + 4, 1, 1'b1);
    env.reg_write(OFF_OUT_FAIL_COUNT, 1, 1'b1);
    env.reg_write(OFF_LOG + 12, 1, 1'b1);
    foreach (holes[i]) begin
      env.reg_access(0, NODE_BASE + holes[i], 0, 4'hF, value, err);
      env.check(err, $sformatf("read of hole %h without error", holes[i]));
      env.reg_access(1, NODE_BASE + holes[i], 0, 4'hF, value, err);
      env.check(err, $sformatf("write of hole %h without error", holes[i]));
    end

    // Other windows stay silent
    env.reg_access(0, NODE_BASE - 32'h1000, 0, 4'hF, value, err, 1'b0);
    env.reg_access(1, NODE_BASE + 32'h1000 + OFF_CHAIN_LEN, 7, 4'hF, value, err, 1'b0);
    env.reg_access(0, 32'h00000, 0, 4'hF, value, err, 1'b0);
    env.reg_read(OFF_CHAIN_LEN, value);
    env.check(value == 0, "write to another window landed here");
    env.end_test();
  endtask

  // X-mask writes come from the write bus, for this node or another one, and
  // the node answers reads at the slot scheduler's addresses. Writes at those
  // addresses are the scheduler's to answer.
  task automatic test_xmask_registers();
    int unsigned value;
    bit          err;
    env.begin_test("X-mask write bus and reads");
    for (int b = 0; b < 2; b++) begin
      for (int half = 0; half < 2; half++) begin
        env.reg_access(0, XMASK_BASE + XMASK_BANK_STRIDE * b + 4 * half, 0, 4'hF, value, err);
        env.check(!err && value == 0, $sformatf("X-mask %0d half %0d after reset: %h", b, half,
                                                 value));
      end
    end
    for (int k = 0; k < 48; k++) begin
      xmask_wr_t write;
      write       = '0;
      write.valid = 1'b1;
      write.node  = NODE_INDEX_W'((k % 4 == 3) ? env.random(0, NODES - 1) : NODE_INDEX);
      write.bank  = 1'(env.random(0, 1));
      write.half  = 1'(env.random(0, 1));
      write.strb  = (k % 3 == 0) ? 4'hF : 4'(env.random(0, 15));
      write.data  = $urandom();
      env.xmask_writes.push_back(write);
      env.xmask = env.apply_xmask_write(env.xmask, write);
      if (k % 2 == 0) env.tick();
      if (k % 8 == 7) begin
        env.ticks(2);
        for (int b = 0; b < 2; b++) begin
          for (int half = 0; half < 2; half++) begin
            bit [63:0] wide;
            wide = 64'(env.xmask[b]);
            env.reg_access(0, XMASK_BASE + XMASK_BANK_STRIDE * b + 4 * half, 0, 4'hF, value, err);
            env.check(!err && value == wide[32*half+:32], $sformatf(
                      "X-mask %0d half %0d reads %h, expected %h", b, half, value,
                      wide[32*half+:32]));
          end
        end
      end
    end

    // Writes on the configuration bus and reads of other nodes
    env.reg_access(1, XMASK_BASE, 32'hFFFF_FFFF, 4'hF, value, err, 1'b0);
    env.reg_access(1, XMASK_BASE + XMASK_BANK_STRIDE + 4, 32'hFFFF_FFFF, 4'hF, value, err, 1'b0);
    env.reg_access(0, XMASK_BASE + 8, 0, 4'hF, value, err, 1'b0);
    env.reg_access(0, XMASK_BASE - 8, 0, 4'hF, value, err, 1'b0);
    env.reg_access(0, XMASK_BASE + 2, 0, 4'hF, value, err, 1'b0);
    env.reg_access(0, XMASK_BASE - 'h100, 0, 4'hF, value, err, 1'b0);
    env.reg_access(0, XMASK_BASE + 'h800, 0, 4'hF, value, err, 1'b0);
    for (int b = 0; b < 2; b++) begin
      bit [63:0] wide;
      wide = 64'(env.xmask[b]);
      env.reg_access(0, XMASK_BASE + XMASK_BANK_STRIDE * b, 0, 4'hF, value, err);
      env.check(!err && value == wide[31:0], $sformatf(
                "X-mask %0d changed by a bus write or a read of another node: %h", b, value));
    end
    env.end_test();
  endtask

  task automatic test_lencheck();
    env.begin_test("length check");
    env.set_bank(0, 3 * W, 12);
    env.set_map(0, 1'b1, 1'b0, CHAINS / 2, 1);
    env.set_bank(1, 2 * W, 5);
    env.set_map(1, 1'b0, 1'b0, CHAINS, 0);
    env.ticks(2);
    for (int c = 0; c < CHAINS; c++)
      env.write_length(c, (c < CHAINS / 2) ? env.random(0, 12) : 900);
    for (int b = 0; b < 2; b++) begin
      env.lencheck_start = 1;
      env.lencheck_bank  = 1'(b);
      env.tick();
      env.lencheck_start = 0;
      env.ticks(CHAINS + 4);
      env.check(vif.lencheck_ok == 1'b1, $sformatf("lencheck bank %0d should pass", b));
    end
    env.write_length(CHAINS / 2 - 1, 13);
    env.lencheck_start = 1;
    env.lencheck_bank  = 0;
    env.tick();
    env.lencheck_start = 0;
    env.ticks(CHAINS + 4);
    env.check(vif.lencheck_ok == 1'b0, "lencheck should fail on the last counted chain");
    env.write_length(CHAINS / 2 - 1, 12);
    env.write_length(0, 13);
    env.lencheck_start = 1;
    env.tick();
    env.lencheck_start = 0;
    env.ticks(CHAINS + 4);
    env.check(vif.lencheck_ok == 1'b0, "lencheck should fail on chain 0");
    env.lencheck_start = 1;
    env.lencheck_bank  = 1;
    env.tick();
    env.lencheck_start = 0;
    env.ticks(CHAINS + 4);
    env.check(vif.lencheck_ok == 1'b1, "lencheck of a disabled node passes");
    env.end_test();
  endtask

  task automatic test_traffic(string name, int configs, bit compare0, bit compare1,
                              int fail_percent, int overrun_percent, int bad_crc_percent,
                              bit disable1);
    env.begin_test(name);
    for (int n = 0; n < configs; n++) begin
      env.random_bank(0, compare0, env.random(1, 24));
      env.random_bank(1, compare1, env.random(1, 24));
      if (disable1) env.nmap[1].enable = 1'b0;
      env.ticks(2);
      env.program_lengths(0, env.random(0, 1) == 1);
      start_traffic();
      run_traffic(env.random(4, 10), 3, fail_percent, overrun_percent, bad_crc_percent, -1);
      stop_traffic();
      env.check_registers();
    end
    env.end_test();
  endtask

  // Bank 0 holds a compressed map. Bank 1 holds an uncompressed map, or a
  // compressed map of the other kind, so patterns of both banks interleave
  // in one node and its ring.
  task automatic test_compressed(string name, int configs, bit compare0, int fail_percent,
                                 int overrun_percent, int bad_crc_percent);
    env.begin_test(name);
    for (int n = 0; n < configs; n++) begin
      env.random_compressed_bank(0, compare0, env.random(1, 24));
      if (n % 2 == 0) env.random_bank(1, env.random(0, 1) == 1, env.random(1, 24));
      else env.random_compressed_bank(1, !compare0, env.random(1, 24));
      env.ticks(2);
      env.program_lengths(0, env.random(0, 1) == 1);
      start_traffic();
      run_traffic(env.random(4, 10), 3, fail_percent, overrun_percent, bad_crc_percent, -1);
      stop_traffic();
      env.check_registers();
    end
    env.end_test();
  endtask

  // Single-frame patterns of the two banks follow one another mostly without
  // a capture, so a FIRST frame of one bank enters stage 0 while the last
  // shifts of the other bank are still in flight. The X-masks of the banks
  // take out different chains.
  task automatic test_bank_switch();
    env.begin_test("bank switch with compressed shifts in flight");
    for (int n = 0; n < 4; n++) begin
      env.random_compressed_bank(0, n % 2 == 1, env.random(1, 4));
      env.random_compressed_bank(1, n < 2, env.random(1, 4));
      for (int c = 0; c < CHAINS; c++) begin
        env.xmask[0][c] = (c % 2 == n % 2);
        env.xmask[1][c] = (c % 2 != n % 2);
      end
      env.ticks(2);
      env.program_lengths(0, 1'b0);
      start_traffic();
      env.idle_percent = 0;
      for (int p = 0; p < 16; p++) env.add_pattern(p % 2, 1, p % 4 == 3, -1, 10, -1);
      env.idle_percent = 30;
      stop_traffic();
      env.check_registers();
    end
    env.end_test();
  endtask

  // Compare mode in bank 0 and compressed compare in bank 1 alternate in one
  // node, so chain and output fails commit in turn and must count apart.
  task automatic test_count_kinds();
    env.begin_test("chain and output fail counts apart");
    env.set_bank(0, 3 * W, 6);
    env.set_map(0, 1'b1, 1'b1, W / 3, 0);
    env.set_bank(1, 3 * W, 6);
    env.set_map(1, 1'b1, 1'b1, W / 3, 1);
    env.nmap[1].compress = 1'b1;
    env.nmap[1].channels = 4'(CH_MAX);
    env.nmap[1].qlog = 2'($clog2(CH_MAX));
    env.ticks(2);
    env.program_lengths(0, 1'b0);
    start_traffic();
    env.mask_percent = 100;
    for (int p = 0; p < 12; p++) begin
      env.wait_commands();
      env.add_pattern(p % 2, 1, 1'b1, -1, 30, -1);
    end
    env.mask_percent = 85;
    stop_traffic();
    env.check_registers();
    env.check(env.out_fail_count[0] > 0 && env.fail_count[0] > 0,
              "both kinds of fail should have counted");
    env.end_test();
  endtask

  // Chains taken out by the X-mask drive an unknown scan_out. Replies are
  // compared with ===, so an unknown that reaches the window fails in a
  // four-state run.
  task automatic test_unknown_masked();
    env.begin_test("unknown chains taken out by the X-mask");
    for (int n = 0; n < 4; n++) begin
      env.random_compressed_bank(0, n % 2 == 1, env.random(1, 24));
      env.xmask[0][env.random(0, int'(env.nmap[0].count)-1)] = 1'b1;
      env.set_map(1, 1'b0, 1'b0, 1, 0);
      env.ticks(2);
      env.program_lengths(0, 1'b0);
      for (int c = 0; c < CHAINS; c++) env.core.unknown[c] = env.xmask[0][c];
      start_traffic();
      run_traffic(env.random(4, 8), 3, 10, 0, 10, 0);
      stop_traffic();
      for (int c = 0; c < CHAINS; c++) env.core.unknown[c] = 1'b0;
      env.check_registers();
    end
    env.end_test();
  endtask

  // One chain drives X. Compressed stream patterns of bank 0 leave it in, so
  // its output and the replies that carry it are unknown in a four-state run.
  // Compressed compare patterns of bank 1 then take it out, and their replies
  // must be known again.
  task automatic test_unknown_then_masked();
    int x_chain;
    int count;
    env.begin_test("unknown chain left in, then taken out");
    env.random_compressed_bank(0, 1'b0, env.random(2, 12));
    env.random_compressed_bank(1, 1'b1, env.random(2, 12));
    count = (env.nmap[0].count < env.nmap[1].count) ? int'(env.nmap[0].count) :
        int'(env.nmap[1].count);
    x_chain = env.random(0, count - 1);
    env.xmask[0] = '0;
    env.xmask[1][x_chain] = 1'b1;
    env.ticks(2);
    env.program_lengths(0, 1'b0);
    env.write_length(x_chain, int'(env.bank[0].patlen));
    env.core.unknown[x_chain] = 1'b1;
    start_traffic();
    run_traffic(3, 3, 0, 0, 0, 0);
    run_traffic(6, 3, 10, 0, 10, 1);
    stop_traffic();
    env.core.unknown[x_chain] = 1'b0;
    env.check_registers();
    env.end_test();
  endtask

  task automatic test_phase_near_p();
    env.begin_test("slots at P = W and P = W + 1");
    for (int i = 0; i < 4; i++) begin
      int plen;
      int width;
      plen  = (i % 2 == 0) ? W : W + 1;
      width = (CHAINS < W) ? CHAINS : W;
      if (i < 2) begin
        env.set_bank(0, plen, env.random(2, 12));
        env.set_map(0, 1'b1, 1'b0, width, plen - width);
        env.set_bank(1, plen, env.random(2, 12));
        env.set_map(1, 1'b1, 1'b1, width / 3, 0);
      end else begin
        env.set_bank(0, plen, env.random(2, 12));
        env.set_map(0, 1'b1, 1'b1, W / 3, plen - 3 * (W / 3));
        env.set_bank(1, plen, env.random(2, 12));
        env.set_map(1, 1'b1, 1'b0, W / 3, 0);
      end
      env.ticks(2);
      env.program_lengths(0, 1'b0);
      start_traffic();
      env.idle_percent = 0;
      env.request_idle_percent = 0;
      run_traffic(6, 4, 5, 10, 10, -1);
      env.idle_percent = 30;
      env.request_idle_percent = 30;
      stop_traffic();
      env.check_registers();
    end
    env.end_test();
  endtask

  task automatic capture_once(int ack_latency, int release_latency);
    env.core.ack_latency = ack_latency;
    env.core.release_latency = release_latency;
    env.add_pattern(0, 1, 1'b1, -1, 20, -1);
    env.wait_commands();
    env.core.ack_latency = 1;
    env.core.release_latency = 1;
  endtask

  task automatic test_timeout();
    int unsigned value;
    env.begin_test("capture handshake and timeouts");
    env.set_bank(0, 2 * W, 4);
    env.set_map(0, 1'b1, 1'b1, W / 3, 0);
    env.set_bank(1, 2 * W, 4);
    env.set_map(1, 1'b0, 1'b0, 1, 0);
    env.ticks(2);
    env.program_lengths(0, 1'b1);
    start_traffic();
    for (int a = 1; a <= 4; a++) begin
      for (int r = 1; r <= 4; r++) capture_once(a, r);
    end
    capture_once(T_TO, T_TO);
    capture_once(1, 1);
    capture_once(T_TO + 1, 1);
    capture_once(1, 1);
    capture_once(NEVER, 1);
    capture_once(2, 2);
    capture_once(1, T_TO + 1);
    capture_once(3, 1);
    capture_once(2, NEVER);
    capture_once(1, 1);
    stop_traffic();
    env.check_registers();
    env.reg_write(OFF_CTRL, 2);
    env.ticks(2);
    env.reg_read(OFF_STATUS, value);
    env.check(value[1] == 1'b0, "CLEAR_TIMEOUT did not clear the sticky bit");
    env.check_registers();
    env.end_test();
  endtask

  task automatic test_disabled_bank();
    env.begin_test("node disabled in the frame's bank");
    env.random_bank(0, 1'b1, 6);
    env.random_bank(1, 1'b0, 6);
    env.nmap[1].enable = 1'b0;
    env.ticks(2);
    env.program_lengths(0, 1'b0);
    start_traffic();
    for (int p = 0; p < 8; p++) begin
      env.wait_commands();
      env.add_pattern(p % 3 == 2 ? 1 : 0, 2, 1'b1, -1, 10, -1);
    end
    stop_traffic();
    env.check_registers();
    env.end_test();
  endtask

  task automatic test_log_and_clear();
    env.begin_test("fail log full, clear and clear against commit");
    env.set_bank(0, 3 * W + 5, 10);
    env.set_map(0, 1'b1, 1'b1, W, 3);
    env.set_bank(1, 3 * W + 5, 10);
    env.set_map(1, 1'b1, 1'b1, W, 3);
    env.ticks(2);
    env.program_lengths(0, 1'b0);
    start_traffic();
    run_traffic(6, 2, 40, 0, 20, 0);
    stop_traffic();
    env.check_registers();
    env.check(env.log_committed.size() == LOG_DEPTH, "log did not fill");
    env.reg_write(OFF_CTRL, 1);
    env.ticks(2);
    env.check_registers();

    // Clear in the cycle of a commit, then one cycle after it
    for (int delay = 0; delay < 3; delay++) begin
      start_traffic();
      env.idle_percent = 0;
      env.wait_commands();
      env.add_pattern(0, 1, 1'b1, -1, 40, -1);
      while (env.items.size() > 0) env.tick();
      env.ticks(delay);
      env.reg_write(OFF_CTRL, 1);
      env.idle_percent = 30;
      stop_traffic();
      env.check_registers();
    end
    env.end_test();
  endtask

  // The clear of a NODE_CTRL write lands from three cycles before to three
  // cycles after the cycle in which the node counts a FIRST frame. The write
  // that starts in cycle X clears in X + 3, and the frame start issued in
  // cycle F is counted in F + 3. A clear in that cycle wins, so the frame is
  // not counted and its log entries carry pattern number 0, as do those of a
  // later clear. Only a clear ahead of the count leaves the frame number 1.
  task automatic test_clear_at_first();
    env.begin_test("clear in the cycle of a FIRST frame count");
    env.set_bank(0, 3 * W, 8);
    env.set_map(0, 1'b1, 1'b1, W, 0);
    env.set_bank(1, 3 * W, 8);
    env.set_map(1, 1'b1, 1'b1, W, 0);
    env.ticks(2);
    env.program_lengths(0, 1'b0);
    start_traffic();
    env.mask_percent = 100;
    run_traffic(2, 1, 0, 0, 0, 0);
    for (int lag = -3; lag <= 3; lag++) begin
      int first_at;
      int expected;
      env.wait_quiet();
      env.reg_write(OFF_CTRL, 1);
      env.idle_percent = 0;
      first_at = vif.cycle + 4;
      env.block_until = first_at;
      env.add_pattern(0, 1, 1'b1, -1, 60, -1);
      env.ticks(first_at + lag - vif.cycle);
      env.reg_write(OFF_CTRL, 1);
      env.idle_percent = 30;
      env.wait_quiet();
      env.check(env.first_issued_at == first_at, $sformatf(
                "lag %0d: the FIRST frame started in cycle %0d, not %0d", lag,
                env.first_issued_at, first_at));
      expected = (lag < 0) ? 1 : 0;
      env.check(env.log_committed.size() > 0, $sformatf("lag %0d: no log entry", lag));
      if (env.log_committed.size() > 0)
        env.check(env.log_committed[0].pattern == expected, $sformatf(
                  "lag %0d: first log entry of pattern %0d, expected %0d", lag,
                  env.log_committed[0].pattern, expected));
      env.check_registers();
    end
    env.mask_percent = 85;
    stop_traffic();
    env.end_test();
  endtask

  task automatic test_saturation();
    env.begin_test("fail count saturation");
    env.set_bank(0, W, 1);
    env.set_map(0, 1'b1, 1'b1, 2, 0);
    env.set_bank(1, W, 1);
    env.set_map(1, 1'b1, 1'b1, 2, 0);
    env.ticks(2);
    env.write_length(0, 1);
    env.write_length(1, 1);
    start_traffic();
    env.idle_percent = 0;
    env.request_idle_percent = 0;
    env.mask_percent = 100;
    run_traffic(300, 1, 100, 0, 0, 0);
    env.mask_percent = 85;
    env.idle_percent = 30;
    env.request_idle_percent = 30;
    stop_traffic();
    env.check_registers();
    env.check(env.fail_count[0] == 255 && env.fail_count[1] == 255,
              "counts did not saturate at 255");
    env.end_test();
  endtask

  // Bank 1 commits a few chain fails in compare mode first. Every output of
  // bank 0 then fails in each compressed compare pattern, well past 255, and
  // the chain counts must not move.
  task automatic test_out_saturation();
    int unsigned value;
    int          chain_counts [CHAINS];
    int          fails_before;
    env.begin_test("output fail count saturation");
    env.reg_write(OFF_CTRL, 1);
    env.set_bank(0, W, 1);
    env.set_map(0, 1'b1, 1'b1, 2, 0);
    env.nmap[0].compress = 1'b1;
    env.nmap[0].channels = 4'd1;
    env.nmap[0].qlog = 2'd1;
    env.set_bank(1, W, 1);
    env.set_map(1, 1'b1, 1'b1, 2, 0);
    env.ticks(2);
    env.write_length(0, 1);
    env.write_length(1, 1);
    start_traffic();
    env.idle_percent = 0;
    env.request_idle_percent = 0;
    env.mask_percent = 100;
    run_traffic(3, 1, 100, 0, 0, 1);
    foreach (chain_counts[c]) chain_counts[c] = env.fail_count[c];
    env.check(chain_counts[0] > 0 && chain_counts[0] < 255, "no chain count to hold");
    run_traffic(300, 1, 100, 0, 0, 0);
    stop_traffic();
    env.check_registers();
    env.check(env.out_fail_count[0] == 255 && env.out_fail_count[1] == 255,
              "output counts did not saturate at 255");

    // Further output fails leave both counts as they are
    start_traffic();
    fails_before = env.stat_fails;
    run_traffic(8, 1, 100, 0, 0, 0);
    env.check(env.stat_fails > fails_before, "no output fail after saturation");
    env.mask_percent = 85;
    env.idle_percent = 30;
    env.request_idle_percent = 30;
    stop_traffic();
    env.check_registers();
    for (int j = 0; j < 2; j++) begin
      env.reg_read(OFF_OUT_FAIL_COUNT + 4 * j, value);
      env.check(value == 255, $sformatf("OUT_FAIL_COUNT[%0d] %0d past saturation", j, value));
    end
    foreach (chain_counts[c]) begin
      env.reg_read(OFF_FAIL_COUNT + 4 * c, value);
      env.check(value == chain_counts[c], $sformatf(
                "FAIL_COUNT[%0d] %0d moved from %0d", c, value, chain_counts[c]));
    end
    env.end_test();
  endtask

  // PSN runs on by 2^16 - 8 packets, as it would over frames in a bank that
  // leaves this node out, so skipped packets reuse window entries of the same
  // index after the wrap.
  task automatic test_skip_after_wrap();
    env.begin_test("skipped entries after PSN wrap");
    env.set_bank(0, 2 * W, 8);
    env.set_map(0, 1'b1, 1'b0, W, W / 2);
    env.set_bank(1, 2 * W, 8);
    env.set_map(1, 1'b0, 1'b0, 1, 0);
    env.ticks(2);
    env.program_lengths(0, 1'b0);
    start_traffic();
    for (int round = 0; round < 3; round++) begin
      env.wait_commands();
      env.snapshot_cores();
      env.add_frame(0, 1'b1, 8, 0, 1'b1, 1'b0, 1'b1, -1, 0);
      env.wait_quiet();
      env.next_psn += 65536 - 8;
      env.add_frame(0, 1'b1, 8, 0, 1'b1, 1'b1, 1'b0, round, 0);
      env.wait_quiet();
    end
    stop_traffic();
    env.end_test();
  endtask

  // Every shift compares, so a fail that commits while unload is invalid
  // shows in the replies, the fail counts and cmp_fail.
  task automatic test_timeout_unload();
    int fails_before;
    int latencies[2][2] = '{'{T_TO + 1, 1}, '{1, T_TO + 1}};
    env.begin_test("unload invalid after a capture timeout");
    env.set_bank(0, 3 * W, 4);
    env.set_map(0, 1'b1, 1'b1, W, 0);
    env.set_bank(1, 3 * W, 4);
    env.set_map(1, 1'b0, 1'b0, 1, 0);
    env.ticks(2);
    for (int c = 0; c < CHAINS; c++) env.write_length(c, (c < W) ? 4 : 0);
    start_traffic();
    env.mask_percent = 100;
    foreach (latencies[i]) begin
      capture_once(1, 1);
      capture_once(latencies[i][0], latencies[i][1]);
      env.wait_quiet();
      env.check_registers();

      env.add_pattern(0, 1, 1'b1, -1, 100, -1);
      env.wait_quiet();
      env.check_registers();

      fails_before = env.stat_fails;
      env.add_pattern(0, 1, 1'b1, -1, 100, -1);
      env.wait_quiet();
      env.check(env.stat_fails > fails_before, "stimulus made no fail once unload was valid");
      env.check_registers();
    end
    env.mask_percent = 85;
    stop_traffic();
    env.end_test();
  endtask

  // Packets of P_MAX / 2 and more, with the slot at the start of the packet,
  // so beats that end one packet carry the next packet's slot.
  task automatic test_wide_packets();
    int plens[2] = '{P_MAX / 2 + 5, P_MAX - 3};
    env.begin_test("slots in packets of P_MAX / 2 and more");
    for (int i = 0; i < 2; i++) begin
      env.set_bank(0, plens[i], env.random(2, 5));
      env.set_map(0, 1'b1, 1'b0, env.random(1, CHAINS), 0);
      env.set_bank(1, plens[1-i], env.random(2, 5));
      env.set_map(1, 1'b1, 1'b1, env.random(1, CHAINS), env.random(0, 2 * W));
      env.ticks(2);
      env.program_lengths(i, 1'b0);
      start_traffic();
      run_traffic(4, 3, 10, 10, 10, -1);
      stop_traffic();
      env.check_registers();
    end
    env.end_test();
  endtask

  initial begin
    env = new(vif);
    env.do_reset();

    test_registers();
    test_xmask_registers();
    test_lencheck();
    test_traffic("stream mode", 6, 1'b0, 1'b0, 0, 0, 10, 1'b0);
    test_traffic("compare mode", 6, 1'b1, 1'b1, 8, 0, 15, 1'b0);
    test_traffic("mixed modes with overruns", 6, 1'b1, 1'b0, 8, 25, 10, 1'b0);
    test_compressed("compressed stream", 6, 1'b0, 0, 10, 10);
    test_compressed("compressed compare", 8, 1'b1, 10, 15, 10);
    test_bank_switch();
    test_count_kinds();
    test_unknown_masked();
    test_unknown_then_masked();
    test_phase_near_p();
    test_timeout();
    test_disabled_bank();
    test_log_and_clear();
    test_clear_at_first();
    test_saturation();
    test_out_saturation();
    test_skip_after_wrap();
    test_timeout_unload();
    test_wide_packets();

    $display("shifts %0d, fails %0d, commits %0d, replies %0d, captures %0d, timeouts %0d",
             env.stat_shifts, env.stat_fails, env.stat_commits, env.stat_replies,
             env.stat_captures, env.stat_timeouts);
    $display("%0d passed, %0d failed", env.passed, env.failed);
    if (env.failed != 0) $fatal(1, "%0d tests failed", env.failed);
    $finish;
  end

endmodule
