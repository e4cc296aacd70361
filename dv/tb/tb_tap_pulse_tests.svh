// ============================================================================
// tb_tap_pulse_tests.svh : TAP mailboxes across short rst_n pulses
// ============================================================================

class tb_tap_pulse_tests extends tb_test_base;

  // --------------------------------------------------------------------------
  // Registers and sweep
  // --------------------------------------------------------------------------

  localparam bit [11:0] CHAIN_LEN_0      = 12'h100;
  localparam bit [11:0] HOLD_LIMIT       = 12'h024;
  localparam bit [31:0] NODE_DATA        = 32'h0000_0100;
  localparam bit [31:0] GROUP_DATA       = 32'h0000_0200;
  localparam bit [31:0] CHAIN_LEN_RESET  = 32'h0000_0000;
  localparam bit [31:0] HOLD_LIMIT_RESET = 32'h0000_0400;

  localparam int        FUSE_LATENCY     = 4;
  localparam int        LOAD_TCK_LIMIT   = 4000;
  localparam int        IDLE_AFTER_LOAD  = 54;
  localparam int        EXTRA_POLLS      = 8;

  // Fewer clk cycles than one TCK period, so the first operation cannot have
  // returned its result and the second one is still pending
  localparam int        SURELY_PENDING   = 4;

  typedef enum int {
    DONE_BEFORE,
    DONE_AFTER,
    LOST,
    BROKEN
  } outcome_e;

  int          node;
  int          group;
  int unsigned node_box;
  int unsigned group_box;
  bit [19:0]   node_address;
  bit [19:0]   group_address;
  int          seen[string];
  int          points;
  int          node_lost;
  int          group_lost;
  string       row;
  string       first_seen[int];
  int          first_width[int];

  function new(tb_env env);
    super.new(env);
  endfunction

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------

  task automatic run(string name);
    case (name)
      "tap_rst_pulse_sweep": tap_rst_pulse_sweep();
      "tap_rst_pulse_twice": tap_rst_pulse_twice();
      "tap_rst_first_update": tap_rst_first_update();
      default: log.error($sformatf("test %s is not a TAP pulse test", name));
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Common steps
  // --------------------------------------------------------------------------

  // Node 0 and group 1 on the small build as in the reported case, any pair
  // on the large one
  task automatic bring_up();
    int unsigned boxes[$];
    bit next_open[];
    bit length_ok;
    if (NODES == 48) begin
      node  = rng.range(0, NODES - 1);
      group = rng.range(0, int'(SW_CFG.num_groups) - 1);
    end else begin
      node  = 0;
      group = 1;
    end
    node_box      = tap.node_mailbox(node);
    group_box     = tap.group_mailbox(group);
    node_address  = node_reg(node, CHAIN_LEN_0);
    group_address = bist_reg(group, HOLD_LIMIT);
    $display("TAP_PULSE: node %0d (SIB %0d, 0x%05h), group %0d (SIB %0d, 0x%05h)", node,
             node_box, node_address, group, group_box, group_address);

    sw_efuse_pkg::state.set_latency(FUSE_LATENCY);
    power_up();
    wait_load_clk();
    env.take_tap();
    boxes = '{node_box, group_box};
    open_list(boxes, next_open);
    tap.set_sibs(next_open, length_ok);
    if (!length_ok) log.error("SIBs of the node and the group not opened");
  endtask

  task automatic wait_load_clk();
    int waited = 0;
    while (env.vif.repair_done !== 1'b1 && waited < 4 * LOAD_TCK_LIMIT) begin
      @(negedge env.vif.clk);
      waited++;
    end
    if (env.vif.repair_done !== 1'b1) log.error("power-up fuse load did not end");
  endtask

  // TCK keeps running in Run-Test/Idle until the fuse load after the release
  // has ended
  task automatic idle_through_load(string what);
    int waited = 0;
    while (env.vif.repair_done !== 1'b1 && waited < LOAD_TCK_LIMIT) begin
      tap.clock_tms(1'b0);
      waited++;
    end
    if (env.vif.repair_done !== 1'b1)
      log.error($sformatf("%s: fuse load not ended %0d TCK cycles after the release", what,
                          LOAD_TCK_LIMIT));
  endtask

  // Falls at the first falling clk edge after the call plus delay cycles
  task automatic pulse(int delay, int width);
    #1;
    repeat (delay + 1) @(negedge env.vif.clk);
    env.vif.rst_n = 1'b0;
    repeat (width) @(negedge env.vif.clk);
    env.vif.rst_n = 1'b1;
  endtask

  function sw_tap_mb_cmd_t node_cmd();
    return op(1, CHAIN_LEN_0, NODE_DATA);
  endfunction

  function sw_tap_mb_cmd_t group_cmd();
    return op(1, HOLD_LIMIT, GROUP_DATA);
  endfunction

  // Shifts GO into both mailboxes and stops in Exit1-DR. Both must be idle.
  task automatic shift_both(string what);
    sw_tap_mb_cmd_t cmd[] = new[tap.mailboxes];
    sw_tap_mb_status_t status[];
    bit length_ok;
    cmd[node_box]  = node_cmd();
    cmd[group_box] = group_cmd();
    tap.shift_config(tap.open, cmd, status, length_ok);
    if (!length_ok) log.error($sformatf("%s: CONFIG path length wrong", what));
    if (status[node_box].busy || status[group_box].busy)
      log.error($sformatf("%s: mailbox still BUSY before GO (node %0b, group %0b)", what,
                          status[node_box].busy, status[group_box].busy));
  endtask

  // Captures until neither mailbox is busy, within a fixed bound
  task automatic collect(string what, output sw_tap_mb_status_t status[]);
    bit length_ok;
    int polls = 0;
    tap.rti(IDLE_AFTER_LOAD);
    tap.capture(status, length_ok);
    while ((status[node_box].busy || status[group_box].busy) && polls < EXTRA_POLLS) begin
      tap.rti(12);
      tap.capture(status, length_ok);
      polls++;
    end
    if (!length_ok) log.error($sformatf("%s: CONFIG path length wrong", what));
    if (status[node_box].busy)
      log.error($sformatf("%s: node mailbox still BUSY after %0d polls", what, polls + 1));
    if (status[group_box].busy)
      log.error($sformatf("%s: group mailbox still BUSY after %0d polls", what, polls + 1));
  endtask

  // Outcome of one mailbox from its capture and its register. A lost write
  // must leave the reset value; a completed one carries its own data and CRC.
  function outcome_e judge(sw_tap_mb_status_t status, bit [19:0] address, bit [31:0] written,
                           bit [31:0] reset_value, bit [31:0] register_value, string who,
                           string what);
    string name = $sformatf("%s: %s mailbox", what, who);
    if (status.busy) return BROKEN;
    if (status.reset) log.error($sformatf("%s: RESET set after the release", name));
    if (!status.spare_zero) log.error($sformatf("%s: unlisted status bits set", name));
    if (status.lost) begin
      if (!status.error) log.error($sformatf("%s: LOST without ERROR", name));
      if (register_value !== reset_value) begin
        log.error($sformatf(
                  "%s: LOST, yet the register reads 0x%08h after the release (reset value 0x%08h)",
                  name, register_value, reset_value));
        return BROKEN;
      end
      return LOST;
    end
    if (status.error) begin
      log.error($sformatf("%s: ERROR without LOST", name));
      return BROKEN;
    end
    if (status.data !== written || status.crc !== readback_crc(address, written)) begin
      log.error($sformatf(
                "%s: completed with data 0x%08h CRC 0x%02h, its own are 0x%08h and 0x%02h",
                name, status.data, status.crc, written, readback_crc(address, written)));
      return BROKEN;
    end
    if (register_value === written) return DONE_AFTER;
    if (register_value === reset_value) return DONE_BEFORE;
    log.error($sformatf("%s: register reads 0x%08h, neither 0x%08h nor the reset value", name,
                        register_value, written));
    return BROKEN;
  endfunction

  // Judges both mailboxes after the last release. Operations run lowest SIB
  // first, one at a time, so the node's operation never lands after the group's.
  task automatic judge_point(string what, int resets, bit group_pending, int fall = -1,
                             int width = 0);
    sw_tap_mb_status_t status[];
    bit [31:0] chain_len;
    bit [31:0] hold_limit;
    outcome_e node_end;
    outcome_e group_end;
    string key;

    collect(what, status);
    env.apb.read(node_address, chain_len);
    env.apb.read(group_address, hold_limit);
    node_end = judge(status[node_box], node_address, NODE_DATA, CHAIN_LEN_RESET, chain_len, "node",
                     what);
    group_end = judge(status[group_box], group_address, GROUP_DATA, HOLD_LIMIT_RESET, hold_limit,
                      "group", what);
    key = $sformatf("%s/%s", node_end.name(), group_end.name());
    row = {row, " ", letter(node_end), letter(group_end)};
    if (!seen.exists(key)) seen[key] = 0;
    seen[key]++;
    points++;
    if (node_end == LOST) node_lost++;
    if (group_end == LOST) group_lost++;
    if (node_end == BROKEN || group_end == BROKEN) return;

    // What had happened before rst_n fell does not depend on the width
    if (fall >= 0) begin
      string state = {letter(node_end), letter(group_end)};
      if (!first_seen.exists(fall)) begin
        first_seen[fall]  = state;
        first_width[fall] = width;
      end else if (first_seen[fall] != state) begin
        log.error($sformatf("%s: node and group ended %s, with width %0d they ended %s", what,
                            state, first_width[fall], first_seen[fall]));
      end
    end

    if (node_end == DONE_AFTER && group_end != DONE_AFTER)
      log.error($sformatf("%s: node written after the release, group %s", what, group_end.name()));
    if (resets == 1) begin
      if (node_end == LOST && group_end != DONE_AFTER)
        log.error($sformatf("%s: node LOST, the pending group operation ended %s", what,
                            group_end.name()));
      if (group_end != DONE_AFTER && node_end != DONE_BEFORE)
        log.error($sformatf("%s: group %s while the node's operation ended %s", what,
                            group_end.name(), node_end.name()));
    end
    if (group_pending && group_end != DONE_AFTER)
      log.error($sformatf("%s: group operation pending at the reset ended %s, HOLD_LIMIT 0x%08h",
                          what, group_end.name(), hold_limit));
  endtask

  function string letter(outcome_e outcome);
    case (outcome)
      DONE_BEFORE: return "B";
      DONE_AFTER: return "A";
      LOST: return "L";
      default: return "X";
    endcase
  endfunction

  function void report(string test);
    string line = "";
    foreach (seen[key]) line = {line, $sformatf(" %s=%0d", key, seen[key])};
    $display("TAP_PULSE: %s, %0d points, node/group outcomes:%s", test, points, line);
  endfunction

  // --------------------------------------------------------------------------
  // rst_n falling 0 to 48 clk cycles after the Update-DR
  // --------------------------------------------------------------------------

  task automatic tap_rst_pulse_sweep();
    int widths[$];
    int last_fall;
    int fall_step;
    bring_up();
    if (!$value$plusargs("FALL_LAST=%d", last_fall)) last_fall = 48;
    if (!$value$plusargs("FALL_STEP=%d", fall_step)) fall_step = 1;
    widths = '{20, 2, 3, 4, 5};
    foreach (widths[w]) begin
      row = "";
      for (int fall = 0; fall <= last_fall; fall += fall_step) begin
        string what = $sformatf("fall %0d width %0d", fall, widths[w]);
        bit done = 0;
        shift_both(what);
        tap.update();
        fork
          begin
            pulse(fall, widths[w]);
            done = 1;
          end
        join_none
        while (!done) tap.clock_tms(1'b0);
        idle_through_load(what);
        judge_point(what, 1, fall < SURELY_PENDING, fall, widths[w]);
      end
      $display("TAP_PULSE: width %2d, node and group from fall 0 by %0d:%s", widths[w], fall_step,
               row);
    end
    report("tap_rst_pulse_sweep");
    if (node_lost == 0) log.error("no point caught the node's operation in progress");
    if (group_lost == 0) log.error("no point caught the group's operation in progress");
    check_tap_counters("tap_rst_pulse_sweep");
  endtask

  // --------------------------------------------------------------------------
  // Second short pulse while the first one's recovery is under way
  // --------------------------------------------------------------------------

  task automatic tap_rst_pulse_twice();
    int falls[$] = '{2, 12, 40};
    int gaps[$] = '{0, 1, 2, 3, 4, 6, 8, 12, 16, 24};
    int widths[$];
    bring_up();
    widths = (NODES == 48) ? '{2} : '{2, 5};
    if (NODES == 48) gaps = '{0, 3, 8, 16};
    foreach (falls[f]) begin
      foreach (gaps[g]) begin
        foreach (widths[w]) begin
          string what = $sformatf("fall %0d width %0d, again %0d cycles later width %0d",
                                  falls[f], 2, gaps[g], widths[w]);
          bit done = 0;
          shift_both(what);
          tap.update();
          fork
            begin
              pulse(falls[f], 2);
              pulse(gaps[g], widths[w]);
              done = 1;
            end
          join_none
          while (!done) tap.clock_tms(1'b0);
          idle_through_load(what);
          judge_point(what, 2, 0);
        end
      end
    end
    report("tap_rst_pulse_twice");
    check_tap_counters("tap_rst_pulse_twice");
  endtask

  // --------------------------------------------------------------------------
  // Update-DR in the first TCK cycle after the clk domain leaves reset
  // --------------------------------------------------------------------------

  // The scan waits in Exit1-DR with TCK stopped while a short pulse passes,
  // and Update-DR follows clk edge 2 of the release by 0 to 3 clk cycles.
  // With TCK running in Pause-DR instead, Exit2-DR and Update-DR follow as
  // soon as the pulse has ended.
  task automatic tap_rst_first_update();
    int widths[$] = '{2, 3, 5, 20};
    bring_up();
    foreach (widths[w]) begin
      for (int mode = 0; mode < 2; mode++) begin
        for (int offset = 0; offset < 4; offset++) begin
          string what = $sformatf("width %0d, TCK %s, Update-DR %0d clk after edge 2", widths[w],
                                  mode ? "running in Pause-DR" : "stopped", offset);
          sw_tap_mb_status_t status[];
          bit [31:0] chain_len;
          bit [31:0] hold_limit;
          bit done = 0;
          if (mode == 1 && offset > 0) continue;
          shift_both(what);
          if (mode == 1) tap.clock_tms(1'b0);
          fork
            begin
              pulse(0, widths[w]);
              done = 1;
            end
          join_none
          if (mode == 1) begin
            while (!done) tap.clock_tms(1'b0);
            tap.clock_tms(1'b1);
          end else begin
            wait (done);
            repeat (2) @(posedge env.vif.clk);
            #1;
            repeat (offset) @(posedge env.vif.clk);
          end
          tap.update();
          idle_through_load(what);
          collect(what, status);
          env.apb.read(node_address, chain_len);
          env.apb.read(group_address, hold_limit);
          check_result(node_box, node_cmd(), status[node_box], 0, what);
          check_result(group_box, group_cmd(), status[group_box], 0, what);
          if (chain_len !== NODE_DATA)
            log.error($sformatf("%s: CHAIN_LEN reads 0x%08h, written 0x%08h", what, chain_len,
                                NODE_DATA));
          if (hold_limit !== GROUP_DATA)
            log.error($sformatf("%s: HOLD_LIMIT reads 0x%08h, written 0x%08h", what, hold_limit,
                                GROUP_DATA));
          points++;
        end
      end
    end
    $display("TAP_PULSE: tap_rst_first_update, %0d points", points);
    check_tap_counters("tap_rst_first_update");
  endtask
endclass
