// ============================================================================
// tb_tap.sv : TAP and configuration network unit testbench
// ============================================================================

module tb_tap;

  import sw_pkg::*;
  import tb_tap_pkg::*;

  localparam sw_cfg_t CFG = sw_build_pkg::SW_CFG;
  localparam int unsigned NODES = CFG.num_nodes;
  localparam int unsigned GROUPS = CFG.num_groups;
  localparam int unsigned MAILBOXES = 1 + NODES + GROUPS;
  localparam realtime CLK_PERIOD = 12.5;
  localparam int unsigned LATENCY_MAX = 24;
  localparam int unsigned SLOW_LATENCY = 40;
  localparam int unsigned SWEEP_LATENCY = 8;
  localparam int unsigned CYCLE_LIMIT = 8_000_000;

  typedef struct {
    bit        write;
    bit [19:0] addr;
    bit [31:0] wdata;
    bit [31:0] rdata;
    bit        err;
    realtime   at;
  } bus_txn_t;

  logic        clk;
  logic        rst_n;
  sw_cfg_req_t cfg_req;
  sw_cfg_rsp_t cfg_rsp;
  sw_tap_if tap ();
  sw_tap_driver driver;

  int unsigned  passed;
  int unsigned  failed;

  // --------------------------------------------------------------------------
  // Clock with random phase and cycle watchdog
  // --------------------------------------------------------------------------

  int unsigned  clk_cycles;

  initial begin
    clk = 1'b0;
    #($urandom_range(0, 12_000) * 1ps);
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  always @(posedge clk) begin
    clk_cycles++;
    if (clk_cycles > CYCLE_LIMIT) $fatal(1, "watchdog: %0d clk cycles", clk_cycles);
  end

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------

  sw_tap_cfg #(
      .CFG      (CFG),
      .cfg_req_t(sw_cfg_req_t),
      .cfg_rsp_t(sw_cfg_rsp_t)
  ) u_dut (
      .tck    (tap.tck),
      .trst_n (tap.trst_n),
      .tms    (tap.tms),
      .tdi    (tap.tdi),
      .tdo    (tap.tdo),
      .tdo_en (tap.tdo_en),
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg_req(cfg_req),
      .cfg_rsp(cfg_rsp)
  );

  // --------------------------------------------------------------------------
  // Configuration bus model
  // --------------------------------------------------------------------------

  bit          [31:0] register_file[bit [19:0]];
  bus_txn_t           bus_log      [$];
  int unsigned        latency_min;
  int unsigned        latency_max;
  int unsigned        bus_errors;
  bit                 serving;
  int unsigned        countdown;
  sw_cfg_req_t        held;
  realtime            held_at;
  bit                 ready_given;

  function automatic void bus_error(string what);
    bus_errors++;
    $display("bus error %0t: %s", $realtime, what);
  endfunction

  function automatic bit [31:0] default_value(bit [19:0] addr);
    return {addr[15:0], ~addr[15:0]} ^ 32'h5A5A_0F0F;
  endfunction

  function automatic bit error_window(bit [19:0] addr);
    return addr >= SW_BASE_BIST;
  endfunction

  task automatic answer();
    bus_txn_t txn;
    txn.write = held.write;
    txn.addr  = held.addr;
    txn.wdata = held.wdata;
    txn.err   = error_window(held.addr);
    txn.rdata = '0;
    txn.at    = held_at;
    if (!txn.err && held.write) register_file[held.addr] = held.wdata;
    else if (!txn.err)
      txn.rdata = register_file.exists(
          held.addr
      ) ? register_file[held.addr] : default_value(
          held.addr
      );
    if (held.strb != (held.write ? 4'hF : 4'h0)) bus_error("byte strobes");
    bus_log.push_back(txn);
    cfg_rsp.ready <= 1'b1;
    cfg_rsp.err   <= txn.err;
    cfg_rsp.rdata <= txn.rdata;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_rsp <= '0;
      serving     = 1'b0;
      ready_given = 1'b0;
    end else begin
      cfg_rsp <= '0;
      if (ready_given && cfg_req.valid) bus_error("valid held after ready");
      ready_given = cfg_rsp.ready;
      if (serving) begin
        if (cfg_req !== held) bus_error("request changed while waiting");
        countdown--;
        if (countdown == 0) begin
          serving = 1'b0;
          answer();
        end
      end else if (cfg_req.valid && !cfg_rsp.ready) begin
        held      = cfg_req;
        held_at   = $realtime;
        countdown = $urandom_range(latency_min, latency_max) - 1;
        if (countdown == 0) answer();
        else serving = 1'b1;
      end
    end
  end

  // No transfer may reach the bus while the clk domain is in reset
  always @(negedge clk) begin
    if (clk_cycles > 0 && !rst_n && cfg_req.valid !== 1'b0) bus_error("valid during rst_n");
  end

  // --------------------------------------------------------------------------
  // Controller state against the driver's model
  // --------------------------------------------------------------------------

  int unsigned state_errors;
  bit          reset_seen;

  // The controller starts from any state until its first reset
  always @(negedge tap.trst_n) reset_seen = 1'b1;

  always @(negedge tap.tck) begin
    if (reset_seen && tap.trst_n && 4'(u_dut.u_ctrl.state) != 4'(driver.state)) state_errors++;
  end

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $realtime, what);
    end
  endfunction

  function automatic bit random_window_offset(int unsigned index, output bit [19:0] offset);
    if (index == 0) begin
      do offset = 20'($urandom) & 20'hF_FFFC; while (error_window(offset));
    end else begin
      offset = 20'($urandom) & 20'h0_0FFC;
    end
    return 1'b1;
  endfunction

  function automatic int unsigned random_working_mailbox();
    return $urandom_range(0, NODES);
  endfunction

  function automatic int unsigned group_mailbox(int unsigned group);
    return 1 + NODES + group;
  endfunction

  task automatic expect_bus(int unsigned log_mark, bit write, bit [19:0] addr, bit [31:0] data,
                            string what);
    check(bus_log.size() == log_mark + 1, {what, ": one bus transfer"});
    if (bus_log.size() == log_mark + 1) begin
      check(bus_log[log_mark].write == write && bus_log[log_mark].addr == addr, {
            what, ": bus address and direction"});
      if (write) check(bus_log[log_mark].wdata == data, {what, ": bus write data"});
    end
  endtask

  // Latest start of the first transfer after a release, as the interface
  // specification gives it
  function automatic realtime first_request_limit(realtime fall_at, realtime release_at);
    realtime after_fall = fall_at + 12 * driver.tck_period;
    realtime after_release = release_at + 8 * driver.tck_period;
    return ((after_fall > after_release) ? after_fall : after_release) + 10 * CLK_PERIOD;
  endfunction

  // Transfers to the mailbox's address since log_mark
  function automatic int unsigned transfers(int unsigned index, bit [19:0] offset,
                                            int unsigned log_mark);
    bit [19:0] addr = driver.full_address(index, offset);
    int unsigned count = 0;
    for (int unsigned n = log_mark; n < bus_log.size(); n++) if (bus_log[n].addr == addr) count++;
    return count;
  endfunction

  // Waits for the clk side to put the request on the bus
  task automatic wait_valid(string what);
    int unsigned cycles = 0;
    while (!cfg_req.valid && cycles < 200) begin
      @(posedge clk);
      cycles++;
    end
    check(cfg_req.valid, {what, ": request reached the bus"});
  endtask

  // Ends at a random point of the last cycle, so that resets land anywhere
  task automatic wait_clk(int unsigned cycles);
    repeat (cycles) @(posedge clk);
    #($urandom_range(0, 12_000) * 1ps);
  endtask

  // --------------------------------------------------------------------------
  // IDCODE, BYPASS and unused codes
  // --------------------------------------------------------------------------

  task automatic read_idcode(output bit [31:0] value);
    bit in [$];
    bit out[$];
    repeat (32) in.push_back(1'($urandom));
    driver.dr_scan(in, out);
    foreach (out[i]) value[i] = out[i];
  endtask

  task automatic test_idcode();
    bit [31:0] value;
    bit [ 3:0] captured;

    driver.trst_reset($urandom_range(2, 100) * 1.0);
    read_idcode(value);
    check(value == CFG.idcode, $sformatf("IDCODE after trst_n, read %h", value));

    driver.ir_scan(driver.IR_BYPASS, captured);
    driver.tms_reset();
    read_idcode(value);
    check(value == CFG.idcode, $sformatf("IDCODE after TMS reset, read %h", value));

    driver.ir_scan(driver.IR_IDCODE, captured);
    check(captured == 4'b0001, $sformatf("IR capture %b", captured));
    read_idcode(value);
    check(value == CFG.idcode, $sformatf("IDCODE via IR, read %h", value));
  endtask

  task automatic check_one_bit_delay(string what);
    bit in [$];
    bit out[$];
    bit ok;
    repeat (24) in.push_back(1'($urandom));
    driver.dr_scan(in, out);
    ok = (out[0] == 1'b0);
    for (int i = 1; i < in.size(); i++) if (out[i] !== in[i-1]) ok = 1'b0;
    check(ok, what);
  endtask

  task automatic test_bypass();
    bit [3:0] captured;
    driver.ir_scan(driver.IR_BYPASS, captured);
    check_one_bit_delay("BYPASS one-bit delay");
    for (int code = 0; code < 16; code++) begin
      if (code == driver.IR_IDCODE || code == driver.IR_CONFIG) continue;
      driver.ir_scan(4'(code), captured);
      check_one_bit_delay($sformatf("unused code %b acts as BYPASS", 4'(code)));
    end
  endtask

  // --------------------------------------------------------------------------
  // SIB network
  // --------------------------------------------------------------------------

  task automatic test_sib_paths();
    bit                next_open [] = new[MAILBOXES];
    sw_tap_mb_status_t status    [];
    bit                length_ok;
    bit                ok;

    driver.ensure_config();
    driver.capture(status, length_ok);
    check(length_ok && driver.path_length() == MAILBOXES, "closed network is one bit per SIB");

    repeat (6) begin
      foreach (next_open[i]) next_open[i] = ($urandom_range(0, 3) == 0);
      driver.set_sibs(next_open, length_ok);
      check(length_ok, "path length log_mark SIB update");
      driver.capture(status, length_ok);
      check(length_ok, $sformatf("path length %0d after SIB update", driver.path_length()));
      ok = 1'b1;
      foreach (status[i]) if (status[i].sib != next_open[i]) ok = 1'b0;
      check(ok, "SIB capture shows open state");
    end

    driver.close_all();
    driver.capture(status, length_ok);
    check(length_ok && driver.path_length() == MAILBOXES, "network closed again");
  endtask

  // --------------------------------------------------------------------------
  // Mailbox transfers
  // --------------------------------------------------------------------------

  task automatic test_write_read(int unsigned rounds);
    repeat (rounds) begin
      int unsigned              index = random_working_mailbox();
      bit                [19:0] offset;
      bit                [19:0] addr;
      bit                [31:0] data = $urandom;
      sw_tap_mb_status_t        result;
      bit                       crc_ok;
      int unsigned              log_mark;
      void'(random_window_offset(index, offset));
      addr = driver.full_address(index, offset);

      log_mark = bus_log.size();
      driver.mailbox_write(index, offset, data, result, crc_ok);
      check(!result.busy && !result.error && !result.lost, $sformatf(
            "write mailbox %0d done without error", index));
      check(crc_ok && result.data == data, $sformatf("write mailbox %0d CRC readback", index));
      check(result.spare_zero && !result.reset, "write status bits");
      expect_bus(log_mark, 1'b1, addr, data, "mailbox write");

      log_mark = bus_log.size();
      driver.mailbox_read(index, offset, result, crc_ok);
      check(!result.busy && !result.error && crc_ok, $sformatf(
            "read mailbox %0d done with CRC", index));
      check(result.data == data, $sformatf("read back %h, wrote %h", result.data, data));
      expect_bus(log_mark, 1'b0, addr, '0, "mailbox read");
    end
    driver.close_all();
  endtask

  task automatic test_busy_capture();
    int unsigned              index = random_working_mailbox();
    bit                [19:0] offset;
    bit                [31:0] data = $urandom;
    sw_tap_mb_cmd_t           cmd                              [] = new[MAILBOXES];
    sw_tap_mb_status_t        status                           [];
    sw_tap_mb_status_t        result;
    bit                       length_ok;
    int unsigned              polls;

    void'(random_window_offset(index, offset));
    cmd[index] = '{go: 1'b1, write: 1'b1, offset: offset, data: data};
    driver.issue(cmd, length_ok);
    driver.capture(status, length_ok);
    check(status[index].busy, "capture right after update shows busy");
    check(status[index].data == '0 && status[index].crc == '0, "busy capture hides stale data");
    driver.poll(index, 1, result, polls);
    check(!result.busy && !result.error, $sformatf("polling ends done after %0d polls", polls));
    check(driver.crc_matches(index, offset, result) && result.data == data, "CRC after polling");
    driver.close_all();
  endtask

  task automatic test_many_mailboxes(int unsigned count);
    int unsigned       chosen    [                  $];
    sw_tap_mb_cmd_t    cmd       [] = new[MAILBOXES];
    sw_tap_mb_status_t status    [                 ];
    bit                length_ok;
    int unsigned       log_mark;
    int unsigned       cycles;
    bit                ok;

    while (chosen.size() < count) begin
      int unsigned index = random_working_mailbox();
      if (!cmd[index].go) begin
        void'(random_window_offset(index, cmd[index].offset));
        cmd[index].go    = 1'b1;
        cmd[index].write = 1'($urandom);
        cmd[index].data  = $urandom;
        chosen.push_back(index);
      end
    end
    chosen.sort();

    log_mark = bus_log.size();
    driver.issue(cmd, length_ok);
    cycles = count * driver.rti_per_mailbox(LATENCY_MAX + 1, CLK_PERIOD);
    driver.rti(cycles);
    driver.capture(status, length_ok);

    ok = 1'b1;
    foreach (chosen[n]) if (status[chosen[n]].busy) ok = 1'b0;
    check(ok, $sformatf("%0d mailboxes done after %0d Run-Test/Idle cycles", count, cycles));

    check(bus_log.size() == log_mark + count, "one bus transfer per mailbox");
    foreach (chosen[n]) begin
      int unsigned index = chosen[n];
      bit [19:0] addr = driver.full_address(index, cmd[index].offset);
      if (bus_log.size() > log_mark + n) begin
        bus_txn_t txn = bus_log[log_mark+n];
        check(txn.addr == addr && txn.write == cmd[index].write, $sformatf(
              "mailbox %0d served in network order", index));
        check(status[index].data == (txn.write ? txn.wdata : txn.rdata), $sformatf(
              "mailbox %0d result data", index));
      end
      check(driver.crc_matches(index, cmd[index].offset, status[index]) && !status[index].error,
            $sformatf("mailbox %0d CRC", index));
    end
    driver.close_all();
  endtask

  task automatic test_error_window();
    sw_tap_mb_status_t        result;
    bit                       crc_ok;
    int unsigned              log_mark;
    bit                [31:0] data;

    for (int unsigned group = 0; group < GROUPS; group++) begin
      int unsigned index = group_mailbox(group);
      bit [19:0] offset = 20'($urandom) & 20'h0_0FFC;
      data = $urandom;
      log_mark = bus_log.size();
      driver.mailbox_write(index, offset, data, result, crc_ok);
      check(!result.busy && result.error && !result.lost && crc_ok && result.data == data,
            $sformatf("BIST group %0d write answers with error", group));
      expect_bus(log_mark, 1'b1, driver.full_address(index, offset), data, "BIST window write");
      check(bus_log[log_mark].addr[19:12] == 8'(8'h40 + group), "BIST group address window");
      driver.mailbox_read(index, offset, result, crc_ok);
      check(!result.busy && result.error && crc_ok, "BIST group read answers with error");
    end

    driver.mailbox_read(0, 20'h6_0010, result, crc_ok);
    check(result.error && crc_ok, "global mailbox error from fuse window");
    driver.close_all();
  endtask

  // --------------------------------------------------------------------------
  // Resets in mid-handshake
  // --------------------------------------------------------------------------

  task automatic issue_one(int unsigned index, bit write, bit [19:0] offset, bit [31:0] data);
    sw_tap_mb_cmd_t cmd[] = new[MAILBOXES];
    bit length_ok;
    cmd[index] = '{go: 1'b1, write: write, offset: offset, data: data};
    driver.issue(cmd, length_ok);
  endtask

  task automatic check_after_tap_reset(string what);
    bit [31:0] value;
    sw_tap_mb_status_t status[];
    bit length_ok;
    read_idcode(value);
    check(value == CFG.idcode, {what, ": IDCODE in the first cycle after reset"});
    driver.capture(status, length_ok);
    check(length_ok && driver.path_length() == MAILBOXES, {what, ": SIBs closed"});
  endtask

  task automatic check_access(string what);
    int unsigned              index = random_working_mailbox();
    bit                [19:0] offset;
    bit                [31:0] data = $urandom;
    sw_tap_mb_status_t        result;
    bit                       crc_ok;
    void'(random_window_offset(index, offset));
    driver.mailbox_write(index, offset, data, result, crc_ok);
    check(!result.busy && !result.error && crc_ok, {what, ": write works"});
    driver.mailbox_read(index, offset, result, crc_ok);
    check(!result.busy && !result.error && crc_ok && result.data == data, {what, ": read back works"
          });
    driver.close_all();
  endtask

  task automatic test_trst_mid(bit tck_running);
    int unsigned        index = random_working_mailbox();
    bit          [19:0] offset;
    bit          [31:0] data = $urandom;
    int unsigned        log_mark;
    int unsigned        delay;

    latency_min = SLOW_LATENCY;
    latency_max = SLOW_LATENCY;
    void'(random_window_offset(index, offset));
    log_mark = bus_log.size();
    issue_one(index, 1'b1, offset, data);
    delay = $urandom_range(0, SLOW_LATENCY + 8);

    if (tck_running) begin
      fork
        driver.rti(60 + SLOW_LATENCY);
        begin
          wait_valid("trst_n with TCK running");
          wait_clk(delay);
          driver.trst_reset($urandom_range(2, 200) * 1.0);
        end
      join
      check(driver.state == driver.RUN_TEST_IDLE, "trst_n with TCK running");
    end else begin
      driver.rti(2);
      wait_valid("trst_n alone");
      wait_clk(delay);
      driver.trst_reset($urandom_range(2, 200) * 1.0);
      check_after_tap_reset("trst_n alone");
    end

    wait_clk(SLOW_LATENCY + 16);
    check(bus_log.size() == log_mark + 1, "clk side finishes a request it has taken");
    latency_min = 1;
    latency_max = LATENCY_MAX;
    check_access("after trst_n alone");
  endtask

  // A bus slower than a full TAP reset and re-issue lets a new request meet
  // the clk side still busy with the request the reset abandoned
  task automatic test_trst_slow_bus();
    int unsigned              index = random_working_mailbox();
    int unsigned              other = random_working_mailbox();
    bit                [19:0] offset;
    bit                [19:0] other_offset;
    bit                [31:0] other_data = $urandom;
    sw_tap_mb_status_t        result;
    bit                       crc_ok;
    int unsigned              log_mark;

    latency_min = 600;
    latency_max = 600;
    void'(random_window_offset(index, offset));
    void'(random_window_offset(other, other_offset));
    if (other_offset == offset) other_offset ^= 20'h0_0010;
    log_mark = bus_log.size();
    issue_one(index, 1'b1, offset, $urandom);
    driver.rti(2);
    wait_valid("slow bus");
    driver.trst_reset($urandom_range(2, 100) * 1.0);
    driver.mailbox_write(other, other_offset, other_data, result, crc_ok);
    check(!result.busy && !result.error && crc_ok && result.data == other_data,
          "request after trst_n waits for the abandoned one");
    check(bus_log.size() == log_mark + 2, "abandoned and new request each on the bus once");
    latency_min = 1;
    latency_max = LATENCY_MAX;
    driver.close_all();
  endtask

  task automatic test_rst_mid();
    int unsigned              index = random_working_mailbox();
    int unsigned              other;
    bit                [19:0] offset;
    bit                [19:0] other_offset;
    bit                [31:0] data = $urandom;
    bit                [31:0] other_data = $urandom;
    sw_tap_mb_status_t        result;
    sw_tap_mb_status_t        status                           [];
    bit                       length_ok;
    int unsigned              log_mark;
    int unsigned              polls;
    realtime                  fall_at;
    realtime                  release_at;

    latency_min = SLOW_LATENCY;
    latency_max = SLOW_LATENCY;
    void'(random_window_offset(index, offset));
    log_mark = bus_log.size();
    issue_one(index, 1'b1, offset, data);
    driver.rti(2);
    wait_valid("rst_n alone");
    wait_clk($urandom_range(0, SLOW_LATENCY - 10));
    rst_n = 1'b0;
    fall_at = $realtime;

    driver.poll(index, 2, result, polls);
    check(!result.busy && result.error && result.lost && result.reset,
          "rst_n alone: operation in flight reported lost");
    check(bus_log.size() == log_mark, "rst_n alone: no transfer completed");

    // A request made during the reset waits for the release
    do other = random_working_mailbox(); while (other == index);
    void'(random_window_offset(other, other_offset));
    issue_one(other, 1'b1, other_offset, other_data);
    driver.rti(20);
    driver.capture(status, length_ok);
    check(status[other].busy && status[other].reset, "request during rst_n waits with RESET");

    latency_min = 1;
    latency_max = LATENCY_MAX;
    log_mark = bus_log.size();
    rst_n = 1'b1;
    release_at = $realtime;
    driver.poll(other, 1, result, polls);
    check(!result.busy && !result.error && !result.reset && result.data == other_data,
          "request waiting in rst_n completes at release");
    check(driver.crc_matches(other, other_offset, result), "CRC of request after rst_n");
    expect_bus(log_mark, 1'b1, driver.full_address(other, other_offset), other_data,
               "first transfer after rst_n");
    if (bus_log.size() > log_mark) begin
      $display("RST_FIRST_REQUEST: long rst_n, %0.1f ns after the release",
               bus_log[log_mark].at - release_at);
      check(bus_log[log_mark].at <= first_request_limit(fall_at, release_at), $sformatf(
            "first request %0.1f ns after a long rst_n", bus_log[log_mark].at - release_at));
    end
    driver.close_all();
    check_access("after rst_n alone");
  endtask

  task automatic test_rst_pulse();
    int unsigned              index = random_working_mailbox();
    bit                [19:0] offset;
    bit                [31:0] data = $urandom;
    sw_tap_mb_status_t        result;
    int unsigned              polls;
    int unsigned              release_mark;

    latency_min = SLOW_LATENCY;
    latency_max = SLOW_LATENCY;
    void'(random_window_offset(index, offset));
    issue_one(index, 1'b1, offset, data);
    driver.rti(2);
    wait_valid("short rst_n");
    wait_clk($urandom_range(0, 2));
    rst_n = 1'b0;
    #($urandom_range(1, 30) * 1.0);
    rst_n = 1'b1;
    release_mark = bus_log.size();
    driver.poll(index, 2, result, polls);
    check(!result.busy, "short rst_n pulse: no wait forever");
    check(result.lost && result.error, "short rst_n pulse: operation on the bus reported lost");
    check(transfers(index, offset, release_mark) == 0,
          "short rst_n pulse: lost operation not performed after the release");
    driver.close_all();
    latency_min = 1;
    latency_max = LATENCY_MAX;
    check_access("after short rst_n");
  endtask

  // --------------------------------------------------------------------------
  // Short rst_n pulses against queued operations
  // --------------------------------------------------------------------------

  typedef struct {
    int unsigned index;
    bit [19:0]   offset;
    bit [31:0]   data;
  } queued_op_t;

  // Node 0 ahead of BIST group 1, as in the network order
  function automatic void reset_ops(int unsigned count, output queued_op_t ops[$]);
    queued_op_t op;
    ops.delete();
    if (count > 1) begin
      op = '{index: 1, offset: 20'h0_0100, data: 32'h0000_0100};
      ops.push_back(op);
    end
    op = '{index: group_mailbox(GROUPS > 1 ? 1 : 0), offset: 20'h0_0010, data: 32'h0000_0200};
    ops.push_back(op);
  endfunction

  task automatic rst_pulse_clk(int unsigned width);
    rst_n = 1'b0;
    repeat (width) @(posedge clk);
    #($urandom_range(100, 12_000) * 1ps);
    rst_n = 1'b1;
  endtask

  task automatic issue_ops(const ref queued_op_t ops[$]);
    sw_tap_mb_cmd_t cmd[] = new[MAILBOXES];
    bit length_ok;
    foreach (ops[n]) cmd[ops[n].index] = '{go: 1'b1, write: 1'b1, offset: ops[n].offset,
                                            data: ops[n].data};
    driver.issue(cmd, length_ok);
  endtask

  task automatic poll_ops(const ref queued_op_t ops[$], output sw_tap_mb_status_t status[]);
    bit          length_ok;
    bit          busy;
    int unsigned polls = 0;
    do begin
      driver.capture(status, length_ok);
      busy = 1'b0;
      foreach (ops[n]) if (status[ops[n].index].busy) busy = 1'b1;
      if (busy) driver.rti(4);
      polls++;
    end while (busy && polls < 100);
    if (busy) driver.poll_timeouts++;
  endtask

  int unsigned ops_lost;
  int unsigned ops_done;
  realtime     first_request_max;
  realtime     first_request_fall_max;

  // A lost operation is not performed after the release that ended it, and
  // every other one is performed once with its own result
  task automatic check_op(queued_op_t op, sw_tap_mb_status_t result, int unsigned issue_mark,
                          int unsigned release_mark, string what);
    bit [19:0] addr = driver.full_address(op.index, op.offset);
    check(!result.busy, {what, ": done"});
    if (result.lost) begin
      ops_lost++;
      check(result.error && result.data == '0 && result.crc == '0, {what, ": lost with ERROR"});
      check(transfers(op.index, op.offset, release_mark) == 0, {
            what, ": lost operation not performed after the release"});
      check(transfers(op.index, op.offset, issue_mark) <= 1, {what, ": performed at most once"});
    end else begin
      ops_done++;
      check(transfers(op.index, op.offset, issue_mark) == 1, {what, ": performed once"});
      check(result.data == op.data && driver.crc_matches(op.index, op.offset, result), {
            what, ": own data and CRC"});
      check(result.error == error_window(addr) && !result.reset, {what, ": status as answered"});
    end
  endtask

  // rst_n falls position clk cycles after Update-DR and stays low for width
  // cycles. A second pulse follows the first release after gap cycles when
  // second_width is not zero.
  task automatic rst_case(int unsigned count, int unsigned position, int unsigned width,
                          int unsigned gap, int unsigned second_width, string what);
    queued_op_t        ops         [$];
    sw_tap_mb_status_t status      [];
    int unsigned       issue_mark;
    int unsigned       release_mark;
    realtime           fall_at;
    realtime           release_at;

    reset_ops(count, ops);
    issue_mark = bus_log.size();
    issue_ops(ops);
    fork
      driver.rti(54);
      begin
        @(posedge tap.tck);
        repeat (position) @(posedge clk);
        #($urandom_range(100, 12_000) * 1ps);
        fall_at = $realtime;
        rst_pulse_clk(width);
        release_mark = bus_log.size();
        release_at = $realtime;
        if (second_width != 0) begin
          repeat (gap) @(posedge clk);
          #($urandom_range(100, 12_000) * 1ps);
          rst_pulse_clk(second_width);
          release_mark = bus_log.size();
        end
      end
    join
    poll_ops(ops, status);

    foreach (ops[n]) begin
      check_op(ops[n], status[ops[n].index], issue_mark, release_mark, $sformatf(
               "%s, mailbox %0d, rst_n at %0d for %0d", what, ops[n].index, position, width));
    end
    if (count > 1 && second_width == 0) begin
      check(!(status[ops[0].index].lost && status[ops[1].index].lost), $sformatf(
            "%s, rst_n at %0d for %0d: pending operation not lost", what, position, width));

      // The pending operation is the first on the bus after the release
      if (status[ops[0].index].lost && !status[ops[1].index].lost && bus_log.size() > release_mark)
      begin
        realtime delay = bus_log[release_mark].at - release_at;
        realtime since_fall = bus_log[release_mark].at - fall_at;
        if (delay > first_request_max) first_request_max = delay;
        if (since_fall > first_request_fall_max) first_request_fall_max = since_fall;
        check(bus_log[release_mark].at <= first_request_limit(fall_at, release_at), $sformatf(
              "%s, rst_n at %0d for %0d: first request %0.1f ns after the release", what,
              position, width, delay));
      end
    end
  endtask

  task automatic test_rst_sweep(int unsigned count);
    int unsigned widths[5] = '{2, 3, 4, 5, 20};
    string       label = (count > 1) ? "two operations" : "one operation";

    latency_min = SWEEP_LATENCY;
    latency_max = SWEEP_LATENCY;
    ops_lost    = 0;
    ops_done    = 0;
    first_request_max = 0;
    first_request_fall_max = 0;
    for (int unsigned position = 0; position <= 48; position++) begin
      foreach (widths[w]) begin
        rst_case(count, position, widths[w], 0, 0, label);
      end
    end
    $display("rst_n sweep, %s: %0d lost, %0d completed", label, ops_lost, ops_done);
    if (count > 1)
      $display("RST_FIRST_REQUEST: short rst_n, %0.1f ns after the release, %0.1f ns after the fall",
               first_request_max, first_request_fall_max);
    latency_min = 1;
    latency_max = LATENCY_MAX;
    driver.close_all();
    check_access("after the rst_n sweep");
  endtask

  // A second pulse lands in each phase of the resynchronization
  task automatic test_rst_twice();
    latency_min = SWEEP_LATENCY;
    latency_max = SWEEP_LATENCY;
    ops_lost    = 0;
    ops_done    = 0;
    for (int unsigned position = 0; position <= 48; position += 4) begin
      for (int unsigned gap = 0; gap <= 40; gap += 2) begin
        rst_case(2, position, $urandom_range(2, 5), gap, $urandom_range(1, 3), "second rst_n");
      end
    end
    $display("second rst_n: %0d lost, %0d completed", ops_lost, ops_done);
    latency_min = 1;
    latency_max = LATENCY_MAX;
    driver.close_all();
    check_access("after repeated rst_n");
  endtask

  // trst_n lands in each phase of the resynchronization, so no mailbox is
  // left to read. The operation in progress must still stay off the bus.
  task automatic test_rst_then_trst();
    queued_op_t ops[$];

    latency_min = SWEEP_LATENCY;
    latency_max = SWEEP_LATENCY;
    for (int unsigned position = 0; position <= 48; position += 6) begin
      for (int unsigned gap = 0; gap <= 60; gap += 3) begin
        int unsigned issue_mark;
        int unsigned release_mark;
        string       what = $sformatf("trst_n %0d after rst_n at %0d", gap, position);

        reset_ops(2, ops);
        issue_mark = bus_log.size();
        issue_ops(ops);
        fork
          driver.rti(54);
          begin
            @(posedge tap.tck);
            repeat (position) @(posedge clk);
            #($urandom_range(100, 12_000) * 1ps);
            rst_pulse_clk($urandom_range(2, 5));
            release_mark = bus_log.size();
            repeat (gap) @(posedge clk);
            #($urandom_range(100, 12_000) * 1ps);
            driver.trst_reset($urandom_range(2, 200) * 1.0);
          end
        join
        wait_clk(100);

        check(transfers(ops[0].index, ops[0].offset, release_mark) == 0, {
              what, ": first operation not performed after the release"});
        check(transfers(ops[1].index, ops[1].offset, issue_mark) <= 1, {
              what, ": second operation performed at most once"});
        check_after_tap_reset(what);
      end
    end
    latency_min = 1;
    latency_max = LATENCY_MAX;
    check_access("after rst_n and trst_n");
  endtask

  task automatic test_both_mid();
    int unsigned        index = random_working_mailbox();
    bit          [19:0] offset;
    bit          [31:0] data = $urandom;
    realtime            width;

    latency_min = SLOW_LATENCY;
    latency_max = SLOW_LATENCY;
    void'(random_window_offset(index, offset));
    issue_one(index, 1'b1, offset, data);
    driver.rti(2);
    wait_valid("both resets");
    wait_clk($urandom_range(0, SLOW_LATENCY));
    width = $urandom_range(20, 400) * 1.0;
    fork
      begin
        rst_n = 1'b0;
        #(width);
        rst_n = 1'b1;
      end
      driver.trst_reset(width);
    join
    latency_min = 1;
    latency_max = LATENCY_MAX;
    check_after_tap_reset("both resets");
    check_access("after both resets");
  endtask

  task automatic test_tms_reset_mid();
    int unsigned        index = random_working_mailbox();
    bit          [19:0] offset;
    bit          [31:0] data = $urandom;
    int unsigned        log_mark;

    latency_min = SLOW_LATENCY;
    latency_max = SLOW_LATENCY;
    void'(random_window_offset(index, offset));
    log_mark = bus_log.size();
    issue_one(index, 1'b1, offset, data);
    driver.rti(2);
    wait_valid("TMS reset");
    driver.tms_reset();
    check_after_tap_reset("Test-Logic-Reset by TMS");
    wait_clk(SLOW_LATENCY + 16);
    check(bus_log.size() == log_mark + 1, "TMS reset: clk side finishes its request");
    latency_min = 1;
    latency_max = LATENCY_MAX;
    check_access("after TMS reset");
  endtask

  task automatic test_random_tms();
    bit tdo;
    repeat (400) driver.clock(1'($urandom), 1'($urandom), tdo);
    driver.tms_reset();

    // The walk can issue random mailbox requests, and one may still be on
    // the bus after the reset
    wait_clk(2 * LATENCY_MAX + 32);
    check_after_tap_reset("random TMS walk");
  endtask

  // --------------------------------------------------------------------------
  // Suite
  // --------------------------------------------------------------------------

  task automatic run_suite(realtime tck_period);
    $display("suite: TCK period %0.1f ns, clk period %0.1f ns", tck_period, CLK_PERIOD);
    driver.set_tck_period(tck_period);
    #($urandom_range(0, int'(tck_period * 1000.0)) * 1ps);
    latency_min = 1;
    latency_max = LATENCY_MAX;

    $display("%0t idcode", $realtime);
    test_idcode();
    $display("%0t bypass", $realtime);
    test_bypass();
    $display("%0t sib paths", $realtime);
    test_sib_paths();
    $display("%0t write read 4", $realtime);
    test_write_read(4);
    $display("%0t busy capture", $realtime);
    test_busy_capture();
    $display("%0t many mailboxes 1", $realtime);
    test_many_mailboxes(1);
    $display("%0t many mailboxes", $realtime);
    test_many_mailboxes((NODES + 1 < 6) ? NODES + 1 : 6);
    $display("%0t error window", $realtime);
    test_error_window();
    $display("%0t trst mid tck stopped", $realtime);
    test_trst_mid(1'b0);
    $display("%0t trst mid tck running", $realtime);
    test_trst_mid(1'b1);
    $display("%0t trst slow bus", $realtime);
    test_trst_slow_bus();
    $display("%0t rst mid", $realtime);
    test_rst_mid();
    $display("%0t rst pulse", $realtime);
    test_rst_pulse();
    $display("%0t rst sweep, two operations", $realtime);
    test_rst_sweep(2);
    $display("%0t rst sweep, one operation", $realtime);
    test_rst_sweep(1);
    $display("%0t rst twice", $realtime);
    test_rst_twice();
    $display("%0t rst then trst", $realtime);
    test_rst_then_trst();
    $display("%0t both mid", $realtime);
    test_both_mid();
    $display("%0t tms reset mid", $realtime);
    test_tms_reset_mid();
    $display("%0t random tms", $realtime);
    test_random_tms();

    check(driver.tdo_en_errors == 0, $sformatf(
          "tdo_en only in Shift states (%0d errors)", driver.tdo_en_errors));
    check(driver.tdo_unknown == 0, "TDO known while shifting");
    check(driver.poll_timeouts == 0, "no mailbox poll timed out");
    check(reset_seen, "controller state compared after a trst_n reset");
    check(state_errors == 0, $sformatf(
          "controller follows the 1149.1 model (%0d errors)", state_errors));
    check(bus_errors == 0, $sformatf("configuration bus protocol (%0d errors)", bus_errors));
  endtask

  initial begin
    realtime slow_period;

    rst_n       = 1'b0;
    latency_min = 1;
    latency_max = LATENCY_MAX;
    driver      = new(tap, NODES, GROUPS);
    driver.start();

    // A real falling edge of trst_n as well, so that a run that starts at X
    // leaves no TAP flop unknown
    #1 tap.trst_n = 1'b0;
    #(99.0);
    rst_n = 1'b1;
    tap.trst_n = 1'b1;

    check(sw_tap_driver::crc8(20'h1_0004, 32'h1234_5678) == 8'h2A, "CRC-8 reference vector");
    run_suite(50.0);
    slow_period = $urandom_range(51, 200) * 1.0 + $urandom_range(0, 9) * 0.1;
    run_suite(slow_period);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "TAP unit testbench failed");
    $finish;
  end

endmodule
