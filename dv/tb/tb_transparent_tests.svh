// ============================================================================
// tb_transparent_tests.svh : transparent in-field March tests at the top level
// ============================================================================

class tb_transparent_tests extends tb_mem_tests;

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------

  localparam bit [11:0] BIST_HOLD_LIMIT   = 12'h024;
  localparam bit [11:0] BIST_SIG_PREDICT  = 12'h028;
  localparam bit [11:0] BIST_SIG_TEST     = 12'h02C;
  localparam bit [11:0] BIST_TSUMMARY     = 12'h030;
  localparam bit [11:0] FUSE_CTRL         = 12'h000;
  localparam bit [11:0] FUSE_LOAD_REFUSED = 12'h01C;

  localparam bit [31:0] CTRL_START        = 32'h0000_0001;
  localparam bit [31:0] CTRL_ABORT        = 32'h0000_0002;
  localparam bit [31:0] CTRL_TRANSPARENT  = 32'h0000_0004;

  localparam int        HOLD_LIMIT_RESET  = 1024;
  localparam int        HOLD_LIMIT_FLOOR  = 8;

  // --------------------------------------------------------------------------
  // Plans and outcomes
  // --------------------------------------------------------------------------

  typedef enum int {
    END_RUN,
    END_TIMEOUT,
    END_LOST,
    END_ABORT,
    END_NOT_TESTED
  } ending_e;

  typedef enum int {
    ABORT_NONE,
    ABORT_WAIT_LOW,
    ABORT_WAIT_HIGH,
    ABORT_PREDICT,
    ABORT_TEST,
    ABORT_BOUNDARY,
    ABORT_FIRST_TEST,
    ABORT_LIMIT,
    ABORT_AT_GRANT,
    ABORT_AFTER_LAST,
    ABORT_THEN_LOST
  } abort_point_e;

  typedef struct {
    tb_march   march;
    bit [3:0]  backgrounds;
    bit [31:0] select;
    int        hold_limit;
  } tp_plan_t;

  ending_e             ending     [MEMS];
  tb_transparent_model models     [MEMS];
  int                  tp_seen    [10];
  int                  abort_seen [11];
  int                  intact_seen[2];
  int                  phase_seen [16];
  int                  raise_memory = -1;
  int                  raise_cycles;

  // Cycles in the owners' numbering: a request logged at edge e was issued
  // in cycle e - 1, and hold_ack set at edge e is high in cycle e.
  // abort_delay is the number of cycles from PSEL of the last ABORT write to
  // its t_A, used to time the next one.
  abort_point_e        abort_point;
  int                  abort_memory;
  int                  abort_after;
  longint              abort_start;
  longint              abort_done;
  longint              abort_delay = -1;
  bit                  abort_sent;
  longint              phase_gap   = -1;
  longint              grant_gap   = -1;
  longint              abort_latency;
  longint              abort_planned;

  function new(tb_env env);
    super.new(env);
  endfunction

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------

  task automatic run(string name);
    worked_example();
    case (name)
      "transparent_keep": transparent_keep();
      "transparent_programs": transparent_programs();
      "transparent_read_first": transparent_read_first();
      "transparent_faults": transparent_faults();
      "transparent_abort": transparent_abort();
      "transparent_hold": transparent_hold();
      "transparent_intact": transparent_intact();
      "transparent_conflicts": transparent_conflicts();
      "transparent_geometry": transparent_geometry();
      "transparent_cycles": transparent_cycles();
      "destructive_abort": destructive_abort();
      "infield_campaign": infield_campaign();
      default: log.error($sformatf("test %s is not a transparent test", name));
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Worked example of the specification
  // --------------------------------------------------------------------------

  // The model runs the normative 2 x 2 example and must give its streams,
  // write data and signatures
  function void worked_example();
    localparam bit [15:0] WRITES[20] = '{
        16'hEDCB, 16'h5432, 16'hF0F0, 16'h7FFE, 16'h8001, 16'h0F0F, 16'hABCD, 16'h1234,
        16'hB89E, 16'hFE98, 16'h5A5A, 16'h2AAB, 16'hD554, 16'hA5A5, 16'h0167, 16'h4761,
        16'h1234, 16'hABCD, 16'h0F0F, 16'h8001};
    localparam bit [31:0] MISRS[20] = '{
        32'h0000_1234, 32'h0000_8FA5, 32'h0001_1045, 32'h0002_A08B, 32'h0005_C117,
        32'h000B_8D21, 32'h0017_B18F, 32'h002F_712A, 32'h005E_F060, 32'h00BD_4B0D,
        32'h017A_9915, 32'h02F5_B22B, 32'h05EB_E457, 32'h0BD7_C7A1, 32'h17AF_248F,
        32'h2F5E_5B2A, 32'h5EBC_A460, 32'hBD79_E30D, 32'h7AB3_C912, 32'hF567_1225};
    localparam bit [15:0] CONTENTS[4] = '{16'h1234, 16'hABCD, 16'h0F0F, 16'h8001};
    sw_mem_fault_pkg::mem_state state = new(2, 2, 32'h5eed_0000);
    tb_transparent_model        model;
    tb_march                    march = program_of('{32'h0000_0C02, 32'h0000_0612});
    bit                  [31:0] signature = 0;
    string                      wrong = "";
    for (int i = 0; i < 4; i++)
      state.store[sw_mem_fault_pkg::word_key(sw_mem_fault_pkg::SPACE_MAIN, 0, i % 2, i / 2)] =
          CONTENTS[i];
    model = new(2, 2, march, 4'b0011, state, '0);
    model.run();
    for (int i = 0; i < 20; i++) begin
      tb_tp_request_t read = model.requests[20+2*i];
      tb_tp_request_t write = model.requests[21+2*i];
      int             row = (i / 4 == 1 || i / 4 == 3) ? 1 - i % 2 : i % 2;
      int             col = (i / 4 == 1 || i / 4 == 3) ? 1 - (i % 4) / 2 : (i % 4) / 2;
      signature = misr_step(signature, CONTENTS[col*2+row]);
      if (signature != MISRS[i]) wrong = $sformatf("MISR after row %0d", i);
      if (model.requests[i].row != row || model.requests[i].col != col ||
          model.requests[i].offset != i)
        wrong = $sformatf("prediction read %0d", i);
      if (read.we || read.row != row || read.col != col || read.offset != 3 * i)
        wrong = $sformatf("test read %0d", i);
      if (!write.we || write.wdata != WRITES[i] || write.offset != 3 * i + 2)
        wrong = $sformatf("test write %0d", i);
    end
    if (model.requests.size() != 60 || model.predict_length() != 20 || model.test_length() != 60 ||
        model.predict_cycles != 20 || model.test_cycles != 60)
      wrong = "phase lengths";
    if (model.sig_predict != 32'hF567_1225 || model.sig_test != 32'hF567_1225) wrong = "signatures";
    for (int i = 0; i < 4; i++)
      if (model.state.word(sw_mem_fault_pkg::word_key(sw_mem_fault_pkg::SPACE_MAIN, 0, i % 2, i / 2))
          != CONTENTS[i])
        wrong = "contents after the restore";
    if (wrong != "") log.error({"model: the worked example differs in ", wrong});
  endfunction

  // --------------------------------------------------------------------------
  // Owners
  // --------------------------------------------------------------------------

  function sw_mem_fault_pkg::mem_owner owner_of(int memory);
    return sw_mem_fault_pkg::mem_db::owner(memory);
  endfunction

  // Random handshake delays and functional traffic on a memory
  function void busy_owner(int memory, bit traffic = 1);
    sw_mem_fault_pkg::mem_owner owner = owner_of(memory);
    owner.reseed({rng.next(), rng.next()});
    owner.behave(sw_mem_fault_pkg::OWNER_FOLLOW, rng.range(0, 2), rng.range(2, 9),
                 rng.range(0, 2), rng.range(2, 9));
    owner.access_pct = rng.range(20, 80);
    if (!owner.known) begin
      int r_addr[2];
      int c_addr[2];
      for (int s = 0; s < 2; s++) begin
        r_addr[s] = int'(expected_repair[memory].row_addr[s]);
        c_addr[s] = int'(expected_repair[memory].col_addr[s]);
      end
      owner.learn(memory_state(memory), expected_repair[memory].row_en, r_addr,
                  expected_repair[memory].col_en, c_addr);
    end
    owner.traffic = traffic;
  endfunction

  function void quiet_owners();
    foreach (sw_mem_fault_pkg::mem_db::owners[m]) sw_mem_fault_pkg::mem_db::owners[m].traffic = 0;
  endfunction

  // Reads every word through the owner's port and compares it with what
  // the owner holds, or with the model's copy where the memory has faults
  task automatic sweep(int memory, string what, sw_mem_fault_pkg::mem_state expected = null);
    sw_mem_fault_pkg::mem_owner owner = owner_of(memory);
    int rows = geom_rows(memory);
    int cols = geom_cols(memory);
    int waited = 0;
    while (owner.phase != sw_mem_fault_pkg::OWNED && waited < 2000) begin
      @(negedge env.vif.clk);
      waited++;
    end
    if (owner.phase != sw_mem_fault_pkg::OWNED) begin
      log.error($sformatf("%s: memory %0d owner never got the memory back", what, memory));
      return;
    end
    owner.start_sweep();
    waited = 0;
    while (owner.sweep && waited < rows * cols + 50) begin
      @(negedge env.vif.clk);
      waited++;
    end
    if (owner.sweep || owner.swept.size() != rows * cols) begin
      log.error($sformatf("%s: memory %0d sweep read %0d of %0d words", what, memory,
                          owner.swept.size(), rows * cols));
      return;
    end
    for (int r = 0; r < rows; r++) begin
      for (int c = 0; c < cols; c++) begin
        int          key = sw_mem_fault_pkg::word_key(sw_mem_fault_pkg::SPACE_MAIN, 0, r, c);
        logic [15:0] want;
        if (expected != null) want = expected.read(word_of_model(expected, memory, r, c));
        else if (owner.shadow.exists(key)) want = owner.shadow[key];
        else continue;
        if (owner.swept[key] !== want) begin
          log.error($sformatf("%s: memory %0d row %0d column group %0d reads %h, expected %h",
                              what, memory, r, c, owner.swept[key], want));
          return;
        end
      end
    end
  endtask

  function int word_of_model(sw_mem_fault_pkg::mem_state state, int memory, int row, int col);
    int r_addr[2];
    int c_addr[2];
    for (int s = 0; s < 2; s++) begin
      r_addr[s] = int'(expected_repair[memory].row_addr[s]);
      c_addr[s] = int'(expected_repair[memory].col_addr[s]);
    end
    return state.resolve(0, row, col, expected_repair[memory].row_en, r_addr,
                         expected_repair[memory].col_en, c_addr);
  endfunction

  // --------------------------------------------------------------------------
  // Programs and memories
  // --------------------------------------------------------------------------

  function tb_march program_of(bit [31:0] list[$]);
    bit [31:0] words[MEM_ELEMENTS];
    tb_march   march = new();
    foreach (words[e]) words[e] = (e < list.size()) ? list[e] : 0;
    march.load(words);
    return march;
  endfunction

  // Element word from March notation: "w0", "r1" and so on
  function bit [31:0] element(string ops, bit down = 0, bit fast_col = 0);
    bit [31:0] word = (32'(down) << 4) | (32'(fast_col) << 5);
    int count = 0;
    for (int i = 0; i + 1 < ops.len(); i += 2) begin
      if (ops[i] == "w") word |= 32'h1 << (8 + 2 * count);
      if (ops[i+1] == "1") word |= 32'h1 << (9 + 2 * count);
      count++;
    end
    return word | 32'(count);
  endfunction

  // Any March program. The reads may expect anything, because the
  // transparent run never compares one.
  function tb_march any_march(int max_elements, int max_ops);
    bit [31:0] list[$];
    int elements = rng.range(1, max_elements);
    for (int e = 0; e < elements; e++) begin
      int count = rng.range(1, max_ops);
      bit [31:0] word = 32'(count) | (32'(rng.flip()) << 4) | (32'(rng.flip()) << 5);
      for (int k = 0; k < count; k++)
        word |= (32'(rng.flip()) << (8 + 2 * k)) | (32'(rng.flip()) << (9 + 2 * k));
      list.push_back(word);
    end
    return program_of(list);
  endfunction

  // Three elements, with an added read, a gap, a write and a restore, at
  // 8 cycles per address against 18 for March C-
  function tb_march short_program();
    return program_of('{element("w0"), element("r0w1"), element("r1w0", 1)});
  endfunction

  // The large build's runs cost several times more per cycle, so some tests
  // run less there
  function bit large_build();
    return GROUPS > 2;
  endfunction

  // The tests run the first and the last group. A large-build run costs
  // about three times as much per cycle with eight groups busy as with two,
  // which outweighs the shorter run.
  function int tp_group(int index);
    return (index == 0) ? 0 : GROUPS - 1;
  endfunction

  // The n-th memory of the 128 x 2 class, four to a group
  function int spread_memory(int index);
    return small_memory(tp_group(index / 4), index % 4);
  endfunction

  // The n-th memory of a group with 128 rows and 2 column groups
  function int small_memory(int group, int index);
    return pick(group, 3, index);
  endfunction

  function tp_plan_t tp_plan(tb_march march, bit [3:0] backgrounds, int hold_limit = 1024);
    tp_plan_t plan;
    plan.march = march;
    plan.backgrounds = backgrounds;
    plan.select = 0;
    plan.hold_limit = hold_limit;
    return plan;
  endfunction

  function void add(ref tp_plan_t plans[GROUPS], input int memory, ending_e planned = END_RUN);
    plans[group_of(memory)].select[local_of(memory)] = 1'b1;
    ending[memory] = planned;
  endfunction

  function bit [31:0] ctrl_of(tp_plan_t plan, bit transparent = 1);
    return (32'(plan.backgrounds) << 8) | (32'd3 << 4) | (transparent ? CTRL_TRANSPARENT : 0);
  endfunction

  function tb_transparent_model model_of(int memory, tp_plan_t plan,
                                         sw_mem_fault_pkg::mem_state snapshot);
    tb_transparent_model model = new(geom_rows(memory), geom_cols(memory), plan.march,
                                     plan.backgrounds, snapshot, expected_repair[memory]);
    return model;
  endfunction

  function int limit_of(tp_plan_t plan);
    return (plan.hold_limit < HOLD_LIMIT_FLOOR) ? HOLD_LIMIT_FLOOR : plan.hold_limit;
  endfunction

  // --------------------------------------------------------------------------
  // One transparent run of every planned group
  // --------------------------------------------------------------------------

  task automatic write_tp_plan(int group, tp_plan_t plan);
    for (int e = 0; e < MEM_ELEMENTS; e++)
      env.apb.write(bist_reg(group, BIST_PROGRAM + 12'(4 * e)), plan.march.words[e]);
    env.apb.write(bist_reg(group, BIST_CTRL), ctrl_of(plan));
    env.apb.write(bist_reg(group, BIST_MEM_SELECT), plan.select);
    env.apb.write(bist_reg(group, BIST_HOLD_LIMIT), plan.hold_limit);
    env.apb.write(bist_reg(group, BIST_IRQ_STATUS), 1);
    env.apb.write(bist_reg(group, BIST_IRQ_ENABLE), 1);
  endtask

  function longint tp_budget(tp_plan_t plan, int group);
    longint budget = 2000;
    for (int i = 0; i < int'(SW_CFG.mems_per_group); i++) begin
      int m = group * int'(SW_CFG.mems_per_group) + i;
      tb_transparent_model model;
      if (!plan.select[i]) continue;
      model = model_of(m, plan, null);
      budget += model.predict_length() + model.test_length() + limit_of(plan) + 200;
    end
    return budget;
  endfunction

  // Cycle in which a turn's request was issued
  function longint request_cycle(sw_mem_fault_pkg::mem_turn turn, int index);
    return turn.accesses[index].edge_number - 1;
  endfunction

  // Sends CTRL.ABORT so that it takes effect at the planned point. Once
  // abort_delay is known the write is timed to the cycle, and abort_planned
  // holds the t_A aimed at.
  task automatic abort_watch(tp_plan_t plan);
    sw_mem_fault_pkg::mem_owner owner = owner_of(abort_memory);
    tb_transparent_model        model = model_of(abort_memory, plan, null);
    longint                     limit = tp_budget(plan, group_of(abort_memory));
    longint                     begun = env.cycle;
    longint                     fire = -1;
    longint                     delay = (abort_delay >= 0) ? abort_delay : 2;
    int                         count = int'(model.predict_length());
    bit                         ready = 0;
    bit [31:0]                  status;
    bit [31:0]                  unused;
    bit                         error;
    tb_tp_element_t             order[$];
    model.test_order(-1, order);
    abort_planned = -1;
    abort_latency = -1;
    while (!ready && env.cycle - begun < limit) begin
      sw_mem_fault_pkg::mem_turn turn;
      @(negedge env.vif.clk);
      turn = owner.current;
      if (fire < 0) begin
        longint t_abort = -1;
        case (abort_point)
          ABORT_WAIT_LOW: begin
            // The turn before ends, then the limit runs with hold_ack high
            sw_mem_fault_pkg::mem_turn previous = owner_of(abort_memory - 4).last_turn();
            if (previous != null && previous.hold_fall >= 0)
              fire = previous.hold_fall + int'(SW_CFG.mems_per_group) + 20;
          end
          ABORT_WAIT_HIGH, ABORT_LIMIT, ABORT_AT_GRANT: begin
            if (turn != null && turn.hold_rise >= 0) begin
              // hold rises in T0 + 1 where hold_ack is low at T0, and the
              // owner sees it one cycle later
              longint t0 = turn.hold_rise - 2;
              case (abort_point)
                ABORT_LIMIT: t_abort = t0 + limit_of(plan) - 1;
                ABORT_AT_GRANT: t_abort = t0 + 2 + owner.ack_min;
                default: t_abort = t0 + 8 + rng.range(0, limit_of(plan) - 16);
              endcase
            end
          end
          ABORT_PREDICT: begin
            if (turn != null && turn.accesses.size() >= abort_after) fire = owner.edge_count;
          end
          ABORT_FIRST_TEST: begin
            // In the cycle before the first test request, from the gap
            // between the phases that an earlier full run showed
            if (turn != null && turn.accesses.size() > 0 && phase_gap >= 0)
              t_abort = request_cycle(turn, 0) + count - 1 + phase_gap - 1;
          end
          default: begin
            if (turn != null && turn.accesses.size() > count) begin
              longint t_t = request_cycle(turn, count);
              case (abort_point)
                // The first request of a later instance is due in t_A + 1
                ABORT_BOUNDARY:
                  t_abort = t_t + first_offset(abort_memory, plan, rng.range(1, order.size() - 1)) - 1;
                ABORT_AFTER_LAST: t_abort = t_t + model.test_length();
                // In the cycle in which the owner drops hold_ack
                ABORT_THEN_LOST: t_abort = turn.ack_rise + owner.drop_after;
                default: t_abort = t_t + rng.range(20, int'(model.test_length()) / 2) - 1;
              endcase
            end
          end
        endcase
        if (t_abort >= 0) begin
          fire = t_abort - delay;
          if (abort_delay >= 0) abort_planned = t_abort;
        end
        if (fire >= 0 && fire < owner.edge_count) begin
          log.error($sformatf("abort %s: the planned cycle passed %0d cycles ago",
                              abort_point.name(), owner.edge_count - fire));
          fire = owner.edge_count;
          abort_planned = -1;
        end
      end
      ready = fire >= 0 && owner.edge_count >= fire;
    end
    if (!ready) begin
      log.error($sformatf("abort: memory %0d never reached the planned point", abort_memory));
      return;
    end
    abort_start = owner.edge_count;
    env.apb.transfer(1, bist_reg(group_of(abort_memory), BIST_CTRL), CTRL_ABORT, unused, error,
                     4'hF, 1);
    if (error) log.error("abort: the ABORT write was refused");
    abort_done = owner.edge_count;
    abort_sent = 1;
    abort_delay = abort_cycle() - abort_start;

    // A second ABORT while the first completes an element is accepted
    if (abort_point == ABORT_TEST) env.apb.write(bist_reg(group_of(abort_memory), BIST_CTRL), CTRL_ABORT);

    // DONE by t_A + 8 where the memory is given back at once, else within
    // 7 cycles of hold falling
    if (abort_delay >= 0 && abort_point != ABORT_AFTER_LAST) begin
      longint deadline = abort_cycle() + 8;
      if (owner.current != null && owner.current.accesses.size() > count) begin
        longint waited = 0;
        while (owner.current.hold_fall < 0 && waited < limit) begin
          @(negedge env.vif.clk);
          waited++;
        end
        deadline = owner.current.hold_fall - 1 + 7;
      end
      while (owner.edge_count < deadline) @(negedge env.vif.clk);
      env.apb.transfer(0, bist_reg(group_of(abort_memory), BIST_STATUS), 0, status, error, 4'hF, 1);
      if (status[0] || !status[1] || !status[4])
        log.error($sformatf("abort %s: STATUS %h at the DONE deadline", abort_point.name(), status));
    end
  endtask

  // Test-phase offset of the first request of an issued instance
  function longint first_offset(int memory, tp_plan_t plan, int due_instance);
    tb_transparent_model model = model_of(memory, plan, memory_state(memory).copy());
    model.run();
    foreach (model.requests[i])
      if (model.requests[i].phase == 1 && model.requests[i].element == due_instance)
        return model.requests[i].offset;
    return 0;
  endfunction

  task automatic tp_round(ref tp_plan_t plans[GROUPS], input string what, bit check = 1);
    longint accesses_before[MEMS];
    longint idle_before;
    longint begun;
    for (int g = 0; g < GROUPS; g++) if (plans[g].select != 0) write_tp_plan(g, plans[g]);
    settle_chains({what, ": before the run"});
    for (int m = 0; m < MEMS; m++) begin
      sw_mem_fault_pkg::mem_owner owner = owner_of(m);
      accesses_before[m] = memory_state(m).accesses;
      owner.clear_turns();
      owner.current = null;
    end
    idle_before = idle_requests();
    abort_sent = 0;

    begun = env.cycle;
    for (int g = 0; g < GROUPS; g++) begin
      if (plans[g].select == 0) continue;
      env.apb.write(bist_reg(g, BIST_CTRL), ctrl_of(plans[g]) | CTRL_START);
    end

    if (raise_memory >= 0) begin
      owner_of(raise_memory).raise(raise_cycles);
      raise_memory = -1;
    end

    // The abort write must not wait behind a STATUS poll, so the poll
    // starts once it has gone out
    if (abort_point != ABORT_NONE) begin
      tp_plan_t watched = plans[group_of(abort_memory)];
      abort_watch(watched);
    end
    for (int g = 0; g < GROUPS; g++) begin
      bit [31:0] status;
      longint    limit = tp_budget(plans[g], g);
      longint    polled = env.cycle;
      if (plans[g].select == 0) continue;
      // A transparent run shows PHASE 12 to 15 in a turn, and between and
      // after the turns the selection (1 and 2) and finishing (11) values
      do begin
        env.apb.read(bist_reg(g, BIST_STATUS), status);
        if (status[0] && !(status[19:16] inside {1, 2, 11, 12, 13, 14, 15}))
          log.error($sformatf("%s: group %0d STATUS.PHASE %0d in a transparent run", what, g,
                              status[19:16]));
        if (status[0]) phase_seen[status[19:16]]++;
      end while ((status[0] || !status[1]) && env.cycle - polled < limit);
      if (status[0] || !status[1])
        log.error($sformatf("%s: group %0d still busy after %0d cycles", what, g, limit));
    end
    log.note($sformatf("%s: all groups done after %0d cycles", what, env.cycle - begun));

    if (check) begin
      for (int g = 0; g < GROUPS; g++) if (plans[g].select != 0) check_tp_group(g, plans[g], what);
      for (int m = 0; m < MEMS; m++) begin
        sw_mem_fault_pkg::mem_owner owner = owner_of(m);
        bit selected = plans[group_of(m)].select[local_of(m)];
        longint logged = 0;
        foreach (owner.turns[t]) logged += owner.turns[t].accesses.size();
        if (memory_state(m).accesses - accesses_before[m] != logged)
          log.error($sformatf("%s: memory %0d took %0d test accesses, %0d of them under hold",
                              what, m, memory_state(m).accesses - accesses_before[m], logged));
        if (!selected && owner.turns.size() != 0)
          log.error($sformatf("%s: hold rose on memory %0d outside the run", what, m));
      end
      if (idle_requests() != idle_before)
        log.error($sformatf("%s: %0d requests with en low held other fields", what,
                            idle_requests() - idle_before));
    end
    abort_point = ABORT_NONE;
  endtask

  // --------------------------------------------------------------------------
  // Checks of one memory
  // --------------------------------------------------------------------------

  // Compares the logged requests with the model's, each phase timed from
  // its own first request, and returns the cycles of the first and last
  // request of each phase
  function bit check_stream(string label, sw_mem_fault_pkg::mem_turn turn,
                            tb_transparent_model model, output longint first[2],
                            output longint last[2]);
    first = '{-1, -1};
    last = '{-1, -1};
    if (turn.accesses.size() != model.requests.size())
      log.error($sformatf("%s: %0d requests, the model issues %0d", label, turn.accesses.size(),
                          model.requests.size()));
    foreach (turn.accesses[i]) begin
      sw_mem_fault_pkg::test_access_t seen = turn.accesses[i];
      tb_tp_request_t want;
      longint cycle = seen.edge_number - 1;
      if (i >= model.requests.size()) break;
      want = model.requests[i];
      if (first[want.phase] < 0) first[want.phase] = cycle - want.offset;
      last[want.phase] = cycle;
      if (seen.we != want.we || seen.row != want.row || seen.col != want.col ||
          seen.spare_sel != 0 || (want.we ? seen.wdata !== want.wdata : seen.wdata !== 0) ||
          cycle != first[want.phase] + want.offset) begin
        log.error($sformatf(
                  "%s: request %0d (%s phase) %s row %0d col %0d data %h in cycle t_a + %0d, the model %s row %0d col %0d data %h in t_a + %0d",
                  label, i, want.phase ? "test" : "prediction", seen.we ? "write" : "read",
                  seen.row, seen.col, seen.wdata, cycle - turn.ack_rise,
                  want.we ? "write" : "read", want.row, want.col, want.wdata,
                  first[want.phase] + want.offset - turn.ack_rise));
        return 0;
      end
    end
    return turn.accesses.size() == model.requests.size();
  endfunction

  function void same_contents(string label, sw_mem_fault_pkg::mem_state design_side,
                              sw_mem_fault_pkg::mem_state model_side);
    string difference = compare_state(design_side, model_side);
    if (difference != "") log.error({label, ": ", difference});
  endfunction

  // Instance of the test phase that has a request or gap due in the cycle
  // at the given offset from the first test request, or -1 past the end
  function int instance_at(tb_transparent_model full, longint offset);
    int found = -1;
    foreach (full.requests[i]) begin
      if (full.requests[i].phase != 1) continue;
      if (full.requests[i].offset > offset) break;
      found = full.requests[i].element;
    end
    if (offset >= full.test_length()) return -1;
    return found;
  endfunction

  // Judges one memory and returns its expected result code
  function int check_tp_memory(int m, tp_plan_t plan, string what, ref bit [31:0] latest_sig[2]);
    sw_mem_fault_pkg::mem_owner owner = owner_of(m);
    sw_mem_fault_pkg::mem_turn  turn = owner.last_turn();
    tb_transparent_model        full;
    tb_transparent_model        model;
    string                      label;
    longint                     first[2];
    longint                     last[2];
    longint                     t_f;
    longint                     t_a;
    int                         code;
    int                         limit = limit_of(plan);
    bit                         want_intact;

    label = $sformatf("%s: memory %0d (%0dx%0d)", what, m, geom_rows(m), geom_cols(m));
    if (owner.turns.size() > 1)
      log.error($sformatf("%s: hold rose %0d times", label, owner.turns.size()));
    if (ending[m] == END_NOT_TESTED) begin
      if (turn != null) log.error({label, ": hold rose after the abort"});
      return MEM_NOT_TESTED;
    end
    t_f = (turn != null && turn.hold_fall >= 0) ? turn.hold_fall - 1 : -1;
    if (turn != null && t_f < 0) log.error({label, ": hold never fell"});

    // Endings in a hold wait issue nothing. hold_ack may rise once the
    // limit has passed.
    if (turn == null || turn.ack_rise < 0 || ending[m] == END_TIMEOUT) begin
      latest_sig = '{0, 0};
      if (ending[m] != END_TIMEOUT && ending[m] != END_ABORT) begin
        log.error({label, ": the owner never raised hold_ack"});
        return MEM_NOT_TESTED;
      end
      if (turn != null) begin
        if (turn.accesses.size() != 0) log.error({label, ": requests without hold_ack"});
        if (!turn.intact) log.error({label, ": intact low as hold fell, nothing was written"});
        intact_seen[turn.intact]++;
        if (ending[m] == END_TIMEOUT && t_f - (turn.hold_rise - 1) != limit - 1)
          log.error($sformatf("%s: hold fell %0d cycles after it rose, expected L - 1 = %0d",
                              label, t_f - (turn.hold_rise - 1), limit - 1));
        if (ending[m] == END_ABORT) begin
          check_abort_cycle(label, t_f - 1);
          abort_latency = 1;
          abort_seen[ABORT_WAIT_HIGH]++;
        end
      end else if (ending[m] == END_ABORT) abort_seen[ABORT_WAIT_LOW]++;
      return (ending[m] == END_TIMEOUT) ? MEM_HOLD_TIMEOUT : MEM_ABORTED;
    end
    t_a = turn.ack_rise;
    if (turn.granted == null) begin
      log.error({label, ": no contents taken at the grant"});
      return MEM_NOT_TESTED;
    end

    // The full run times every request
    full = model_of(m, plan, turn.granted.copy());
    full.run();
    model = model_of(m, plan, turn.granted.copy());
    case (ending[m])
      END_RUN: begin
        model.run();
        code = model.result();
      end
      END_LOST: begin
        // Requests up to the cycle in which hold_ack fell
        longint t_p = (turn.accesses.size() > 0) ? request_cycle(turn, 0) : -1;
        longint t_t = (turn.accesses.size() > full.predict_count) ?
            request_cycle(turn, full.predict_count) : -1;
        int allowed = 0;
        foreach (full.requests[i]) begin
          longint due;
          if (full.requests[i].phase == 0) due = t_p + full.requests[i].offset;
          else if (t_t >= 0) due = t_t + full.requests[i].offset;
          else break;
          if (t_p < 0 || due > turn.ack_drop) break;
          allowed++;
        end
        if (t_f != turn.ack_drop + 1)
          log.error($sformatf("%s: hold low %0d cycles after hold_ack fell, expected 1", label,
                              t_f - turn.ack_drop));
        model.run(allowed);
        code = MEM_HOLD_LOST;
        if (abort_sent && abort_memory == m && abort_planned >= 0 && abort_cycle() != abort_planned)
          log.error($sformatf("%s: t_A %0d cycles from the planned cycle", label,
                              abort_cycle() - abort_planned));
      end
      END_ABORT: begin
        code = MEM_ABORTED;
        if (turn.accesses.size() <= full.predict_count) begin
          // Before the test phase the memory ends at once
          longint t_abort = t_f - 1;
          check_abort_cycle(label, t_abort);
          if (turn.accesses.size() > 0 && request_cycle(turn, turn.accesses.size() - 1) > t_abort)
            log.error({label, ": a request after t_A in the prediction phase"});
          model.run(turn.accesses.size());
          abort_latency = t_f - t_abort;
          abort_seen[ABORT_PREDICT]++;
        end else begin
          longint t_t = request_cycle(turn, full.predict_count);
          int     due_instance;
          due_instance = instance_at(full, abort_cycle() + 1 - t_t);
          if (abort_planned >= 0 && abort_planned != abort_cycle())
            log.error({label, ": the abort write left at another cycle than planned"});
          log.note($sformatf("%s: t_A is %0d cycles into the test phase, instance %0d completes",
                             label, abort_cycle() - t_t, due_instance));
          model.run(-1, (due_instance < 0 || due_instance >= full.elements.size()) ? -1 : due_instance);
          abort_latency = t_f - abort_cycle();
          if (abort_latency > longint'(model.rows) * model.cols * (max_cycles(full) + 3) + 8)
            log.error($sformatf("%s: hold low %0d cycles after t_A, above the bound", label,
                                abort_latency));
          abort_seen[ABORT_TEST]++;
        end
      end
      default: code = MEM_NOT_TESTED;
    endcase
    models[m] = model;
    if (!check_stream(label, turn, model, first, last)) begin
      latest_sig = '{model.sig_predict, model.sig_test};
      return code;
    end

    // Timing of the turn
    if (first[0] >= 0 && (first[0] - t_a < 1 || first[0] - t_a > 6))
      log.error($sformatf("%s: first prediction read in t_a + %0d", label, first[0] - t_a));
    if (ending[m] == END_RUN) begin
      if (full.requests.size() == 0) begin
        if (t_f - t_a < 2 || t_f - t_a > 12)
          log.error($sformatf("%s: hold fell %0d cycles after t_a with nothing issued", label,
                              t_f - t_a));
      end else begin
        if (last[0] - first[0] + 1 != full.predict_length())
          log.error($sformatf("%s: prediction phase of %0d cycles, N_P is %0d", label,
                              last[0] - first[0] + 1, full.predict_length()));
        if (last[1] - first[1] + 1 != full.test_length())
          log.error($sformatf("%s: test phase of %0d cycles, N_T is %0d", label,
                              last[1] - first[1] + 1, full.test_length()));
        if (first[1] - last[0] < 1 || first[1] - last[0] > 8)
          log.error($sformatf("%s: first test request %0d cycles after the last prediction read",
                              label, first[1] - last[0]));
        else phase_gap = first[1] - last[0];
        grant_gap = first[0] - t_a;
      end
    end
    if (ending[m] != END_LOST && turn.accesses.size() > full.predict_count &&
        (t_f - request_cycle(turn, turn.accesses.size() - 1) < 2 ||
         t_f - request_cycle(turn, turn.accesses.size() - 1) > 8))
      log.error($sformatf("%s: hold fell %0d cycles after the last test request", label,
                          t_f - request_cycle(turn, turn.accesses.size() - 1)));

    // Contents as hold fell, and intact
    if (t_f >= 0) begin
      same_contents(label, turn.released, model.state);
      want_intact = code == MEM_PASS || code == MEM_ABORTED;
      if (turn.intact != want_intact)
        log.error($sformatf("%s: intact %0b as hold fell, expected %0b for %s", label, turn.intact,
                            want_intact, transparent_result_name(code)));
      intact_seen[turn.intact]++;
    end
    latest_sig = '{model.sig_predict, model.sig_test};
    return code;
  endfunction

  function int max_cycles(tb_transparent_model model);
    int most = 0;
    foreach (model.elements[i]) if (model.cycles_of(model.elements[i]) > most)
      most = model.cycles_of(model.elements[i]);
    return most;
  endfunction

  // PREADY of a CTRL write is high two cycles after the write takes effect,
  // and the write returns at the edge after PREADY, so t_A is three cycles
  // before abort_done
  function longint abort_cycle();
    return abort_done - 3;
  endfunction

  function void check_abort_cycle(string label, longint t_abort);
    if (!abort_sent) begin
      log.error({label, ": ended as aborted without an abort"});
      return;
    end
    if (t_abort != abort_cycle())
      log.error($sformatf("%s: the memory ended as for t_A %0d cycles after PREADY, not 2 before",
                          label, t_abort - (abort_done - 1)));
    if (abort_planned >= 0 && t_abort != abort_planned)
      log.error($sformatf("%s: t_A %0d cycles from the planned cycle", label,
                          t_abort - abort_planned));
  endfunction

  // --------------------------------------------------------------------------
  // Checks of one group
  // --------------------------------------------------------------------------

  function bit [31:0] tsummary_of(int counts[10]);
    return {2'b00, 6'(counts[MEM_ABORTED]), 6'(counts[MEM_HOLD_LOST]), 6'(counts[MEM_HOLD_TIMEOUT]),
            6'(counts[MEM_FAIL]), 6'(counts[MEM_PASS])};
  endfunction

  task automatic check_tp_group(int g, tp_plan_t plan, string what);
    int        counts[10] = '{default: 0};
    bit [31:0] latest[2] = '{0, 0};
    int        last = 0;
    bit        bad;
    bit        aborted = abort_sent;
    bit [31:0] status;
    bit [31:0] result;
    for (int i = 0; i < int'(SW_CFG.mems_per_group); i++) begin
      int m = g * int'(SW_CFG.mems_per_group) + i;
      int code;
      // Outside the run, RESULT is read for the memories next to a tested
      // one, which keeps the large build's 32 memories per group cheap
      if (!plan.select[i]) begin
        if ((i > 0 && plan.select[i-1]) || (i + 1 < int'(SW_CFG.mems_per_group) && plan.select[i+1]))
          env.apb.check(bist_reg(g, BIST_RESULT + 12'(4 * i)), 0,
                        $sformatf("%s: RESULT of memory %0d outside the run", what, m));
        continue;
      end
      code = check_tp_memory(m, plan, what, latest);
      if (code != MEM_NOT_TESTED) last = i;
      counts[code]++;
      tp_seen[code]++;
      env.apb.read(bist_reg(g, BIST_RESULT + 12'(4 * i)), result);
      if (result !== 32'(code))
        log.error($sformatf("%s: memory %0d RESULT %h, expected %0d (%s)", what, m, result, code,
                            transparent_result_name(code)));
    end
    if (g != group_of(abort_memory)) aborted = 0;
    bad = counts[MEM_FAIL] > 0 || counts[MEM_HOLD_LOST] > 0;
    env.apb.read(bist_reg(g, BIST_STATUS), status);
    if (status[0] || !status[1] || status[2] != bad || !status[3] || status[4] != aborted ||
        status[12:8] != 5'(last) || status[19:16] != 0)
      log.error($sformatf(
                "%s: group %0d STATUS %h, expected DONE, BAD %0b, TRANSPARENT, ABORTED %0b, MEMORY %0d",
                what, g, status, bad, aborted, last));
    env.apb.check(bist_reg(g, BIST_TSUMMARY), tsummary_of(counts),
                  $sformatf("%s: group %0d TSUMMARY", what, g));
    env.apb.check(bist_reg(g, BIST_SUMMARY), 0, $sformatf("%s: group %0d SUMMARY", what, g));
    env.apb.check(bist_reg(g, BIST_FAILS), 0, $sformatf("%s: group %0d FAILS", what, g));
    env.apb.check(bist_reg(g, BIST_INTERMITTENTS), 0,
                  $sformatf("%s: group %0d INTERMITTENTS", what, g));
    env.apb.check(bist_reg(g, BIST_SIG_PREDICT), latest[0],
                  $sformatf("%s: group %0d SIG_PREDICT", what, g));
    env.apb.check(bist_reg(g, BIST_SIG_TEST), latest[1], $sformatf("%s: group %0d SIG_TEST", what, g));
    env.apb.check(bist_reg(g, BIST_CTRL), ctrl_of(plan), $sformatf("%s: group %0d CTRL", what, g));
    env.apb.check(bist_reg(g, BIST_IRQ_STATUS), 1, $sformatf("%s: group %0d IRQ_STATUS", what, g));
    env.apb.write(bist_reg(g, BIST_IRQ_STATUS), 1);
    check_all_ports({what, ": repair ports"});
  endtask

  // Every memory of a run reads back what its owner holds, or a faulty one
  // what the model predicts
  task automatic sweep_all(tp_plan_t plans[GROUPS], string what);
    quiet_owners();
    env.wait_cycles(20);
    for (int m = 0; m < MEMS; m++) begin
      if (!plans[group_of(m)].select[local_of(m)]) continue;
      if (memory_state(m).faults.size() != 0) begin
        if (models[m] != null) sweep(m, what, models[m].state.copy());
      end else if (owner_of(m).known) sweep(m, what);
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic tp_power_up();
    mem_power_up();
    foreach (ending[m]) ending[m] = END_RUN;
    abort_point = ABORT_NONE;
    abort_memory = -1;
  endtask

  function void clear_plans(ref tp_plan_t plans[GROUPS], input tb_march march,
                            bit [3:0] backgrounds, int hold_limit = 1024);
    for (int g = 0; g < GROUPS; g++) plans[g] = tp_plan(march, backgrounds, hold_limit);
  endfunction

  // The abort tests poll STATUS only once the abort has gone out, so they
  // pass phases = 0
  function void report(string what, bit phases = 1);
    if (phases && (phase_seen[13] == 0 || phase_seen[14] == 0))
      log.error($sformatf("%s: STATUS.PHASE never read PREDICT and TEST in a run", what));
    log.note($sformatf(
             "%s: PASS %0d FAIL %0d HOLD_TIMEOUT %0d HOLD_LOST %0d ABORTED %0d, intact high %0d low %0d",
             what, tp_seen[MEM_PASS], tp_seen[MEM_FAIL], tp_seen[MEM_HOLD_TIMEOUT],
             tp_seen[MEM_HOLD_LOST], tp_seen[MEM_ABORTED], intact_seen[1], intact_seen[0]));
  endfunction

  function void expect_codes(string what, int codes[$]);
    foreach (codes[i])
      if (tp_seen[codes[i]] == 0)
        log.error($sformatf("%s: no memory ended %s", what, transparent_result_name(codes[i])));
  endfunction

  // --------------------------------------------------------------------------
  // Random contents kept over a passing run
  // --------------------------------------------------------------------------

  task automatic transparent_keep();
    tp_plan_t plans[GROUPS];
    tp_power_up();
    clear_plans(plans, march_c_minus(), 4'b0001);
    for (int k = 0; k < 2; k++) begin
      int g = tp_group(k);
      for (int i = 0; i < 3; i++) begin
        add(plans, small_memory(g, i));
        busy_owner(small_memory(g, i));
      end
      // A neighbour outside the run keeps its own traffic
      busy_owner(small_memory(g, 3));
    end
    tp_round(plans, "keep");
    sweep_all(plans, "keep");
    sweep(small_memory(0, 3), "keep, memory outside the run");
    report("transparent_keep");
    expect_codes("transparent_keep", '{MEM_PASS});
  endtask

  // --------------------------------------------------------------------------
  // March C- and random programs over every background
  // --------------------------------------------------------------------------

  task automatic transparent_programs();
    tp_plan_t plans[GROUPS];
    bit [3:0] masks[$] = '{4'b0001, 4'b0010, 4'b0100, 4'b1000, 4'b1111};
    tp_power_up();
    foreach (masks[r]) begin
      for (int k = 0; k < 2; k++) begin
        int      g = tp_group(k);
        tb_march march = ((r + k) % 2 == 0) ? march_c_minus() : any_march(4, 4);
        plans[g] = tp_plan(march, masks[r]);
        add(plans, small_memory(g, r % 4));
        busy_owner(small_memory(g, r % 4));
        log.note($sformatf("round %0d group %0d: %s, backgrounds %b", r, g, march.describe(),
                           masks[r]));
      end
      tp_round(plans, $sformatf("programs round %0d", r));
      sweep_all(plans, $sformatf("programs round %0d", r));
      for (int g = 0; g < GROUPS; g++) plans[g].select = 0;
    end

    // BACKGROUNDS of zero runs the solid background, and a single
    // write-only element over one background issues nothing
    for (int k = 0; k < 2; k++) begin
      int g = tp_group(k);
      plans[g] = tp_plan((k == 0) ? short_program() : program_of('{element("w1w0")}),
                         (k == 0) ? 4'b0000 : 4'b0100);
      add(plans, small_memory(g, 0));
      busy_owner(small_memory(g, 0));
    end
    tp_round(plans, "programs, zero backgrounds and an empty program");
    sweep_all(plans, "programs, zero backgrounds and an empty program");
    report("transparent_programs");
    expect_codes("transparent_programs", '{MEM_PASS});
  endtask

  // --------------------------------------------------------------------------
  // Read-first programs and a read that expects the inverse (RT-1)
  // --------------------------------------------------------------------------

  task automatic transparent_read_first();
    tp_plan_t plans[GROUPS];
    tb_march  read_first = program_of('{element("r0w1"), element("r1w0", 1), element("r0")});
    // The read of element 1 expects the inverse of what element 0 wrote
    tb_march  inverse_read = program_of('{element("w0"), element("r1w1"), element("r0w0", 1),
                                          element("r1")});
    tp_power_up();
    for (int round = 0; round < 2; round++) begin
      for (int k = 0; k < 2; k++) begin
        int g = tp_group(k);
        plans[g] = tp_plan(round == 0 ? read_first : inverse_read,
                           round == 0 ? 4'b0011 : 4'b0100 << k);
        add(plans, small_memory(g, round));
        busy_owner(small_memory(g, round));
      end
      tp_round(plans, $sformatf("read first round %0d", round));
      sweep_all(plans, $sformatf("read first round %0d", round));
      for (int g = 0; g < GROUPS; g++) plans[g].select = 0;
    end
    report("transparent_read_first");
    expect_codes("transparent_read_first", '{MEM_PASS});
  endtask

  // --------------------------------------------------------------------------
  // Faults
  // --------------------------------------------------------------------------

  task automatic fault_on(int memory, sw_mem_fault_pkg::fault_kind_e kind, bit spare);
    sw_mem_fault_pkg::cell_t victim;
    if (spare) begin
      int element = rng.range(0, 3);
      int address = (element < 2) ? rng.range(0, geom_rows(memory) - 1)
                                  : rng.range(0, geom_cols(memory) - 1);
      victim = spare_cell(memory, element, address);
      repair_write(memory, element, 1, address);
      // A spare row word lies in the spare row at every column group, a
      // spare column word at every row
      if (element < 2) victim.col = rng.range(0, geom_cols(memory) - 1);
      else victim.row = rng.range(0, geom_rows(memory) - 1);
    end else victim = main_cell(memory);
    if (kind == sw_mem_fault_pkg::FAULT_COUPLING) begin
      sw_mem_fault_pkg::cell_t aggressor = main_cell(memory);
      if (aggressor.row == victim.row && aggressor.col == victim.col)
        aggressor.row = (victim.row + 1) % geom_rows(memory);
      add_fault(memory, kind, victim, aggressor);
    end else add_fault(memory, kind, victim);
  endtask

  task automatic transparent_faults();
    tp_plan_t                     plans[GROUPS];
    sw_mem_fault_pkg::fault_kind_e kinds[4] = '{sw_mem_fault_pkg::FAULT_STUCK,
                                                sw_mem_fault_pkg::FAULT_TRANSITION,
                                                sw_mem_fault_pkg::FAULT_COUPLING,
                                                sw_mem_fault_pkg::FAULT_INTERMITTENT};
    int                           detected = 0;
    int                           solid = 0;
    tp_power_up();
    // Two runs of two groups take every kind in main cells and in spares
    for (int round = 0; round < 2; round++) begin
      clear_plans(plans, march_c_minus(), (round == 0) ? 4'b0001 : 4'b0010);
      for (int k = 0; k < 2; k++) begin
        int g = tp_group(k);
        for (int i = 0; i < 4; i++) begin
          int m = small_memory(g, i);
          int kind = (i + 2 * k + round) % 4;
          bit spare = (k + round) % 2;
          memory_state(m).clear_faults();
          clear_spares(m);
          fault_on(m, kinds[kind], spare);
          add(plans, m);
          owner_of(m).forget();
          owner_of(m).behave(sw_mem_fault_pkg::OWNER_FOLLOW, 0, 3, 0, 3);
        end
      end
      tp_round(plans, $sformatf("faults round %0d", round));
      for (int m = 0; m < MEMS; m++) begin
        bit [31:0] result;
        sw_mem_fault_pkg::fault_kind_e kind;
        if (!plans[group_of(m)].select[local_of(m)]) continue;
        kind = memory_state(m).faults[0].kind;
        env.apb.read(bist_reg(group_of(m), BIST_RESULT + 12'(4 * local_of(m))), result);
        log.note($sformatf("memory %0d: %s fault in the %s gives %s", m, kind.name(),
                           memory_state(m).faults[0].victim.space == sw_mem_fault_pkg::SPACE_MAIN ?
                           "main array" : "enabled spare", transparent_result_name(result[3:0])));
        if (kind == sw_mem_fault_pkg::FAULT_STUCK || kind == sw_mem_fault_pkg::FAULT_TRANSITION) begin
          solid++;
          if (result[3:0] != MEM_FAIL)
            log.error($sformatf("memory %0d: %s fault not detected", m, kind.name()));
        end
        if (result[3:0] == MEM_FAIL) detected++;
      end
      sweep_all(plans, $sformatf("faults round %0d", round));
      for (int m = 0; m < MEMS; m++) begin
        if (!plans[group_of(m)].select[local_of(m)]) continue;
        memory_state(m).clear_faults();
        clear_spares(m);
        owner_of(m).forget();
      end
    end
    report("transparent_faults");
    log.note($sformatf("transparent_faults: %0d of the memories failed, %0d of them solid faults",
                       detected, solid));
    expect_codes("transparent_faults", '{MEM_FAIL});
  endtask

  // --------------------------------------------------------------------------
  // Abort at every point of a memory's turn
  // --------------------------------------------------------------------------

  task automatic transparent_abort();
    tp_plan_t     plans[GROUPS];
    abort_point_e points[$] = '{ABORT_PREDICT, ABORT_WAIT_HIGH, ABORT_LIMIT, ABORT_AT_GRANT,
                                ABORT_WAIT_LOW, ABORT_TEST, ABORT_BOUNDARY, ABORT_FIRST_TEST,
                                ABORT_AFTER_LAST, ABORT_THEN_LOST};
    int           first = small_memory(0, 0);
    int           target = small_memory(0, 1);
    int           after = small_memory(0, 2);
    tp_power_up();
    // The large build runs the points that the test plan requires, and the
    // memory ahead of the aborted one only where the point needs its turn
    if (large_build())
      points = '{ABORT_PREDICT, ABORT_WAIT_HIGH, ABORT_WAIT_LOW, ABORT_TEST, ABORT_BOUNDARY};
    foreach (points[p]) begin
      string               what = $sformatf("abort %s", points[p].name());
      tb_transparent_model model;
      clear_plans(plans, short_program(), 4'b0001, 400);
      if (points[p] == ABORT_BOUNDARY) plans[0].backgrounds = 4'b0110;
      for (int g = 0; g < GROUPS; g++) plans[g].select = 0;
      if (!large_build() || points[p] == ABORT_WAIT_LOW) add(plans, first);
      add(plans, target, END_ABORT);
      add(plans, after, END_NOT_TESTED);
      busy_owner(first);
      busy_owner(target);
      busy_owner(after);
      model = model_of(target, plans[0], null);
      abort_point = points[p];
      abort_memory = target;
      abort_after = rng.range(10, int'(model.predict_length()) - 10);
      case (points[p])
        ABORT_WAIT_LOW: begin
          // The owner still holds hold_ack high from before the turn
          owner_of(target).behave(sw_mem_fault_pkg::OWNER_KEEP_HIGH, 0, 2, 0, 0);
          owner_of(target).raise();
        end
        ABORT_WAIT_HIGH, ABORT_LIMIT:
          owner_of(target).behave(sw_mem_fault_pkg::OWNER_STALL, 0, 0, 0, 0);
        ABORT_AT_GRANT: begin
          int delay = rng.range(2, 20);
          owner_of(target).behave(sw_mem_fault_pkg::OWNER_FOLLOW, delay, delay, 0, 2);
        end
        ABORT_AFTER_LAST: begin
          // The memory keeps PASS and the run ends after it
          ending[target] = END_RUN;
          ending[after] = END_NOT_TESTED;
        end
        ABORT_THEN_LOST: begin
          // hold_ack falls in t_A in the first test instance, and
          // HOLD_LOST takes precedence
          ending[target] = END_LOST;
          owner_of(target).behave(sw_mem_fault_pkg::OWNER_DROP_EARLY, 0, 0, 0, 2,
                                  int'(grant_gap + model.predict_length() - 1 + phase_gap) + 200);
        end
        default: ;
      endcase
      tp_round(plans, what);
      if (!abort_sent) log.error({what, ": no abort was sent"});
      else if (abort_latency >= 0)
        log.note($sformatf("%s: hold low %0d cycles after t_A", what, abort_latency));
      if (points[p] != ABORT_PREDICT && points[p] != ABORT_WAIT_LOW && abort_planned < 0)
        log.error({what, ": the abort was not timed to a planned cycle"});
      owner_of(target).behave(sw_mem_fault_pkg::OWNER_FOLLOW, 0, 2, 0, 2);
      sweep_all(plans, what);
    end
    report("transparent_abort", 0);
    if (abort_seen[ABORT_WAIT_LOW] == 0 || abort_seen[ABORT_WAIT_HIGH] == 0 ||
        abort_seen[ABORT_PREDICT] == 0 || abort_seen[ABORT_TEST] == 0)
      log.error("transparent_abort: a memory did not end aborted in each hold wait, the prediction and the test phase");
    expect_codes("transparent_abort", '{MEM_PASS, MEM_ABORTED});
  endtask

  // --------------------------------------------------------------------------
  // Owners that stall, hold hold_ack high or drop it early (RT-3)
  // --------------------------------------------------------------------------

  task automatic transparent_hold();
    tp_plan_t            plans[GROUPS];
    int                  stall = spread_memory(0);
    int                  high = spread_memory(1);
    int                  early = spread_memory(2);
    int                  normal = spread_memory(3);
    int                  just_in = spread_memory(4);
    int                  just_out = spread_memory(5);
    int                  limit = rng.range(60, 200);
    tb_transparent_model model;
    tp_power_up();

    // An owner that stalls, one that keeps hold_ack high after its release,
    // one that drops it early, and hold_ack rising in the last cycle of the
    // limit and one cycle later
    clear_plans(plans, short_program(), 4'b0001, limit);
    for (int g = 0; g < GROUPS; g++) plans[g].select = 0;
    add(plans, stall, END_TIMEOUT);
    add(plans, high);
    add(plans, early, END_LOST);
    add(plans, normal);
    add(plans, just_in);
    add(plans, just_out, END_TIMEOUT);
    foreach (plans[g]) if (plans[g].select != 0) foreach (plans[g].select[i])
      if (plans[g].select[i]) busy_owner(g * int'(SW_CFG.mems_per_group) + i);
    owner_of(stall).behave(sw_mem_fault_pkg::OWNER_STALL, 0, 0, 0, 0);
    owner_of(high).behave(sw_mem_fault_pkg::OWNER_KEEP_HIGH, 0, 3, 0, 0);
    model = model_of(early, plans[0], null);
    owner_of(early).behave(sw_mem_fault_pkg::OWNER_DROP_EARLY, 0, 3, 0, 3,
                           rng.flip() ? rng.range(10, int'(model.predict_length()) - 10) :
                                        int'(model.predict_length()) + rng.range(20, 1000));
    // hold rises in T0 + 1 and the owner sees it one cycle later
    owner_of(just_in).behave(sw_mem_fault_pkg::OWNER_FOLLOW, limit - 3, limit - 3, 0, 3);
    owner_of(just_out).behave(sw_mem_fault_pkg::OWNER_FOLLOW, limit - 2, limit - 2, 0, 3);
    tp_round(plans, "hold first run");

    // The owner that kept hold_ack high times out without hold rising, and
    // a limit below the floor acts as 8
    ending[stall] = END_RUN;
    ending[early] = END_RUN;
    ending[high] = END_TIMEOUT;
    ending[just_out] = END_TIMEOUT;
    owner_of(stall).behave(sw_mem_fault_pkg::OWNER_FOLLOW, 0, 3, 0, 3);
    owner_of(early).behave(sw_mem_fault_pkg::OWNER_FOLLOW, 0, 3, 0, 3);
    owner_of(just_in).behave(sw_mem_fault_pkg::OWNER_FOLLOW, 0, 3, 0, 3);
    owner_of(just_out).behave(sw_mem_fault_pkg::OWNER_STALL, 0, 0, 0, 0);
    plans[group_of(just_out)].hold_limit = 3;
    tp_round(plans, "hold second run");
    if (owner_of(high).turns.size() != 0) log.error("hold rose while hold_ack stayed high");
    env.apb.check(bist_reg(group_of(just_out), BIST_HOLD_LIMIT), 3,
                  "HOLD_LIMIT below the floor reads back");
    owner_of(high).behave(sw_mem_fault_pkg::OWNER_FOLLOW, 0, 3, 0, 3);
    owner_of(just_out).behave(sw_mem_fault_pkg::OWNER_FOLLOW, 0, 3, 0, 3);
    sweep_all(plans, "hold second run");

    // hold_ack falls in the cycle of the last test request and in the next
    // one, with every request issued, from the gaps that the runs showed
    for (int g = 0; g < GROUPS; g++) begin
      plans[g].select = 0;
      plans[g].hold_limit = 1024;
    end
    add(plans, stall, END_LOST);
    add(plans, early, END_LOST);

    // hold_ack still high at T0 from the previous turn, falling within the
    // limit
    add(plans, normal);
    // Raised as the run starts, past the turns ahead of it, short of the limit
    raise_memory = normal;
    raise_cycles = 2 * int'(model.predict_length() + model.test_length() + 100) +
        rng.range(100, 300);
    if (grant_gap < 0 || phase_gap < 0) log.error("hold: no full run measured the gaps");
    else begin
      longint last = grant_gap + model.predict_length() - 1 + phase_gap + model.test_length() - 1;
      owner_of(stall).behave(sw_mem_fault_pkg::OWNER_DROP_EARLY, 0, 3, 0, 3, int'(last));
      owner_of(early).behave(sw_mem_fault_pkg::OWNER_DROP_EARLY, 0, 3, 0, 3, int'(last) + 1);
    end
    tp_round(plans, "hold third run");
    for (int i = 0; i < 2; i++) begin
      int                        m = (i == 0) ? stall : early;
      sw_mem_fault_pkg::mem_turn turn = owner_of(m).last_turn();
      if (turn == null || turn.accesses.size() != model.request_count())
        log.error($sformatf("hold third run: memory %0d did not issue every request", m));
    end
    owner_of(stall).behave(sw_mem_fault_pkg::OWNER_FOLLOW, 0, 3, 0, 3);
    owner_of(early).behave(sw_mem_fault_pkg::OWNER_FOLLOW, 0, 3, 0, 3);
    // hold rises in the cycle after the first one with hold_ack low
    if (owner_of(normal).last_turn() == null ||
        owner_of(normal).last_turn().hold_rise != owner_of(normal).last_turn().ack_low + 2)
      log.error("hold third run: hold did not rise right after hold_ack fell");
    report("transparent_hold");
    expect_codes("transparent_hold", '{MEM_PASS, MEM_HOLD_TIMEOUT, MEM_HOLD_LOST});
  endtask

  // --------------------------------------------------------------------------
  // intact at every end of a hold, rst_n in mid-test (RT-2)
  // --------------------------------------------------------------------------

  task automatic transparent_intact();
    tp_plan_t plans[GROUPS];
    int       members[4];
    bit [31:0] status;
    sw_mem_fault_pkg::mem_turn turn;
    tp_power_up();

    // PASS, FAIL, HOLD_TIMEOUT after hold rose and HOLD_LOST in one run
    clear_plans(plans, program_of('{element("w0"), element("r0w1"), element("r1")}), 4'b0001, 100);
    for (int g = 0; g < GROUPS; g++) plans[g].select = 0;
    foreach (members[i]) begin
      members[i] = spread_memory(i);
      busy_owner(members[i], i != 1);
    end
    add(plans, members[0]);
    add(plans, members[1]);
    fault_on(members[1], sw_mem_fault_pkg::FAULT_STUCK, 0);
    add(plans, members[2], END_TIMEOUT);
    owner_of(members[2]).behave(sw_mem_fault_pkg::OWNER_STALL, 0, 0, 0, 0);
    add(plans, members[3], END_LOST);
    owner_of(members[3]).behave(sw_mem_fault_pkg::OWNER_DROP_EARLY, 0, 2, 0, 2, 300);
    tp_round(plans, "intact");
    memory_state(members[1]).clear_faults();
    owner_of(members[2]).behave(sw_mem_fault_pkg::OWNER_FOLLOW, 0, 2, 0, 2);
    owner_of(members[3]).behave(sw_mem_fault_pkg::OWNER_FOLLOW, 0, 2, 0, 2);
    if (intact_seen[0] == 0 || intact_seen[1] == 0) log.error("intact: one level never seen");

    // trst_n alone does not touch a run
    clear_plans(plans, short_program(), 4'b0001);
    for (int g = 0; g < GROUPS; g++) plans[g].select = 0;
    add(plans, members[0]);
    busy_owner(members[0]);
    fork
      begin
        env.wait_cycles(600);
        tap.vif.trst_n = 0;
        env.wait_cycles(20);
        tap.vif.trst_n = 1;
      end
    join_none
    tp_round(plans, "trst_n pulse");

    // rst_n in mid-test drops hold with intact low
    write_tp_plan(0, plans[0]);
    owner_of(members[0]).clear_turns();
    env.apb.write(bist_reg(0, BIST_CTRL), ctrl_of(plans[0]) | CTRL_START);
    env.wait_cycles(rng.range(300, 3000));
    env.apb.read(bist_reg(0, BIST_STATUS), status);
    log.note($sformatf("rst_n in phase %0d", status[19:16]));
    @(negedge env.vif.clk);
    env.vif.rst_n = 0;
    env.wait_cycles(4);
    turn = owner_of(members[0]).last_turn();
    if (turn == null || turn.hold_fall < 0) log.error("rst_n: hold did not fall");
    else if (turn.intact) log.error("rst_n: intact high as hold fell in reset");
    else intact_seen[0]++;
    foreach (expected_repair[m]) expected_repair[m] = '0;
    check_all_ports("in reset");
    owner_of(members[0]).forget();
    env.release_reset();
    env.wait_cycles(20);
    env.apb.write(bist_reg(0, BIST_CTRL), CTRL_TRANSPARENT | 32'h0000_0130 | CTRL_START, 1);
    if (env.vif.repair_done === 1'b1) log.error("rst_n: the power-up load ended before the START");
    begin
      int cycles;
      wait_repair_done(POWERUP_LIMIT, cycles);
    end
    env.apb.check(bist_reg(0, BIST_STATUS), 0, "STATUS after rst_n");
    env.apb.check(bist_reg(0, BIST_TSUMMARY), 0, "TSUMMARY after rst_n");
    env.apb.check(bist_reg(0, BIST_HOLD_LIMIT), HOLD_LIMIT_RESET, "HOLD_LIMIT after rst_n");

    // A new run after the reset passes on whatever the memory holds
    busy_owner(members[0]);
    tp_round(plans, "after rst_n");
    sweep_all(plans, "after rst_n");
    report("transparent_intact");
    expect_codes("transparent_intact", '{MEM_PASS, MEM_FAIL, MEM_HOLD_TIMEOUT, MEM_HOLD_LOST});
  endtask

  // --------------------------------------------------------------------------
  // Fuse load, START and register refusals
  // --------------------------------------------------------------------------

  task automatic transparent_conflicts();
    tp_plan_t  plans[GROUPS];
    bit [31:0] refused;
    bit [31:0] status;
    int        memory = small_memory(0, 0);
    tp_power_up();
    clear_plans(plans, march_c_minus(), 4'b0001);
    for (int g = 0; g < GROUPS; g++) plans[g].select = 0;
    add(plans, memory);
    busy_owner(memory);
    write_tp_plan(0, plans[0]);
    settle_chains("conflicts: before the run");
    owner_of(memory).clear_turns();
    env.apb.read(FUSE_BASE + 20'(FUSE_LOAD_REFUSED), refused);

    // A fuse load and register writes during the run
    env.apb.write(bist_reg(0, BIST_CTRL), ctrl_of(plans[0]) | CTRL_START);
    env.wait_cycles(50);
    env.apb.write(FUSE_BASE + 20'(FUSE_CTRL), 32'h1, 1);
    env.apb.read(FUSE_BASE + 20'(FUSE_STATUS), status);
    if (status[0]) log.error("fuse controller busy after a refused load");
    env.apb.check(FUSE_BASE + 20'(FUSE_LOAD_REFUSED), refused + 1,
                  "fuse LOAD_REFUSED after one refusal");
    env.apb.write(bist_reg(0, BIST_PROGRAM), 32'h0000_0001, 1);
    env.apb.write(bist_reg(0, BIST_MEM_SELECT), 32'h0, 1);
    env.apb.write(bist_reg(0, BIST_HOLD_LIMIT), 32'h10, 1);
    env.apb.write(bist_reg(0, BIST_CTRL), ctrl_of(plans[0]) | CTRL_START, 1);
    env.apb.write(bist_reg(0, BIST_CTRL), CTRL_START | CTRL_ABORT, 1);
    env.apb.write(bist_reg(0, BIST_REPAIR_WRITE), 32'h0001_0400, 1);

    // A fuse programming run and a raw fuse read are allowed
    env.apb.write(FUSE_BASE + 20'(FUSE_CTRL), 32'h2);
    begin
      int waited = 0;
      do begin
        env.apb.read(FUSE_BASE + 20'(FUSE_STATUS), status);
        waited++;
      end while (status[0] && waited < 2000);
      if (status[0]) log.error("conflicts: the fuse programming run never ended");
    end
    env.apb.write(FUSE_BASE + 20'(12'h020), 32'h1);
    env.apb.read(bist_reg(0, BIST_STATUS), status);
    if (!status[0]) log.error("conflicts: the run ended before the fuse accesses were done");
    begin
      bit [31:0] done_status;
      wait_group_idle(0, int'(tp_budget(plans[0], 0)), done_status);
    end
    env.apb.write(bist_reg(0, BIST_CTRL), CTRL_START | CTRL_ABORT | ctrl_of(plans[0]), 1);
    env.apb.check(bist_reg(0, BIST_STATUS), 32'h0000_0002, "STATUS after START with ABORT while idle",
                  32'h0000_0003);
    env.apb.check(bist_reg(0, BIST_PROGRAM), march_c_minus().words[0], "PROGRAM after refusals");
    env.apb.check(bist_reg(0, BIST_MEM_SELECT), plans[0].select, "MEM_SELECT after refusals");
    env.apb.check(bist_reg(0, BIST_HOLD_LIMIT), plans[0].hold_limit, "HOLD_LIMIT after refusals");
    check_tp_group(0, plans[0], "conflicts");
    check_all_ports("conflicts: after the run");

    // A transparent START while a load runs
    env.apb.write(FUSE_BASE + 20'(FUSE_CTRL), 32'h1);
    env.apb.write(bist_reg(0, BIST_CTRL), ctrl_of(plans[0]) | CTRL_START, 1);
    env.apb.check(bist_reg(0, BIST_STATUS), 32'h0000_0000, "STATUS after a refused start",
                  32'h0000_0001);
    begin
      int waited = 0;
      do begin
        env.apb.read(FUSE_BASE + 20'(FUSE_STATUS), status);
        waited++;
      end while (status[0] && waited < 5000);
    end
    env.apb.check(FUSE_BASE + 20'(FUSE_LOAD_REFUSED), refused + 1,
                  "fuse LOAD_REFUSED kept over a load");

    // A transparent START while the chain holds a record
    env.apb.write(bist_reg(0, BIST_REPAIR_WRITE), 32'(local_of(memory)) | (32'h1 << 10) |
                  (32'h5 << 16));
    env.apb.write(bist_reg(0, BIST_CTRL), ctrl_of(plans[0]) | CTRL_START, 1);
    env.apb.check(bist_reg(0, BIST_STATUS), 32'h0000_0000, "STATUS after a start refused by the chain",
                  32'h0000_0001);
    expected_repair[memory].row_en[0] = 1;
    expected_repair[memory].row_addr[0] = 9'd5;
    quiet_owners();
    settle_chains("conflicts: record after the refused start");

    // The spare row moved a row, so the owner takes the memory as it reads now
    owner_of(memory).forget();
    busy_owner(memory);

    // The run from an idle chain goes ahead behind the record
    tp_round(plans, "conflicts behind a record");
    sweep_all(plans, "conflicts");
    clear_spares(memory);
    report("transparent_conflicts");
  endtask

  // --------------------------------------------------------------------------
  // Every geometry class in one group, back-to-back runs on one memory
  // --------------------------------------------------------------------------

  task automatic transparent_geometry();
    tp_plan_t plans[GROUPS];
    tp_power_up();
    clear_plans(plans, large_build() ? program_of('{element("r0")}) :
                       program_of('{element("w0"), element("r0w1"), element("r1", 1)}), 4'b0001);
    for (int g = 0; g < GROUPS; g++) plans[g].select = 0;
    for (int c = 0; c < 4; c++) begin
      add(plans, pick(0, c, 0));
      busy_owner(pick(0, c, 0));
    end
    tp_round(plans, "geometry");

    // The large build's read-only run writes nothing, and the contents as
    // hold fell were compared, so the owner reads back the smallest memory
    if (large_build()) begin
      quiet_owners();
      sweep(pick(0, 3, 0), "geometry");
    end else sweep_all(plans, "geometry");

    // The same small memory twice, the second run right behind the first
    for (int g = 0; g < GROUPS; g++) plans[g].select = 0;
    plans[0].march = short_program();
    add(plans, small_memory(0, 1));
    busy_owner(small_memory(0, 1));
    tp_round(plans, "back to back first");
    tp_round(plans, "back to back second");
    sweep_all(plans, "back to back");
    report("transparent_geometry");
    expect_codes("transparent_geometry", '{MEM_PASS});
  endtask

  // --------------------------------------------------------------------------
  // Cycle counts (RT-5)
  // --------------------------------------------------------------------------

  task automatic transparent_cycles();
    tp_plan_t plans[GROUPS];
    int       largest = pick(0, 0, 0);
    tp_power_up();

    // Four backgrounds and a write-only element in mid-program, and on the
    // large build the largest memory under the reset program in the next
    // group at the same time
    clear_plans(plans, program_of('{element("w1"), element("r1w0"), element("w1w1", 1),
                                    element("r1w0r0", 0, 1)}), 4'b1111);
    for (int g = 0; g < GROUPS; g++) plans[g].select = 0;
    add(plans, small_memory(1, 2));
    busy_owner(small_memory(1, 2));
    if ($test$plusargs("LARGEST")) begin
      plans[0] = tp_plan(march_c_minus(), 4'b0001);
      add(plans, largest);
      busy_owner(largest);
    end
    tp_round(plans, "cycles");
    if (models[largest] != null) begin
      if (models[largest].predict_length() != 20480 || models[largest].test_length() != 53248)
        log.error("cycles: the model's phase lengths for 512 x 8 differ from the specification's table");
      log.note($sformatf("largest memory %0d x %0d: prediction %0d, test %0d cycles",
                         geom_rows(largest), geom_cols(largest), models[largest].predict_length(),
                         models[largest].test_length()));
    end else if ($test$plusargs("LARGEST")) log.error("cycles: the largest memory was not checked");
    quiet_owners();
    sweep(small_memory(1, 2), "cycles");
    report("transparent_cycles");
    expect_codes("transparent_cycles", '{MEM_PASS});
  endtask

  // --------------------------------------------------------------------------
  // ABORT in a destructive run
  // --------------------------------------------------------------------------

  task automatic destructive_abort();
    group_plan_t plans[GROUPS];
    tb_mem_model model;
    bit          unused;
    bit   [31:0] status;
    bit   [31:0] unused_data;
    bit          error;
    int          summary[5] = '{default: 0};
    int          first = pick(0, 3, 0);
    int          second = pick(0, 3, 1);
    int          third = pick(0, 3, 2);
    int          point = rng.range(50, 2000);
    longint      t_abort;
    longint      frozen;
    sw_mem_fault_pkg::mem_owner owner = owner_of(second);
    mem_power_up();
    for (int g = 0; g < GROUPS; g++) plans[g] = plan_of(march_c_minus(), 2, 4'b0001);
    add_memory(plans, first, MAP_SPARSE, 0, unused);
    add_memory(plans, second, MAP_FULL_ROWS, 0, unused);
    add_memory(plans, third, MAP_SPARSE, 0, unused);
    write_plan(0, plans[0]);
    settle_chains("destructive abort: before the run");
    model = new(first, geom_rows(first), geom_cols(first), plans[0].march, plans[0].repeats,
                plans[0].backgrounds, memory_state(first).copy(), expected_repair[first]);
    model.spare_test();
    model.main_test();
    frozen = memory_state(second).accesses;

    // hold_ack high on a memory of a destructive run is ignored
    owner_of(first).behave(sw_mem_fault_pkg::OWNER_KEEP_HIGH, 0, 0, 0, 0);
    owner_of(first).raise();
    for (int m = 0; m < MEMS; m++) owner_of(m).clear_turns();
    env.apb.write(bist_reg(0, BIST_CTRL), (32'd2 << 4) | (32'h1 << 8) | CTRL_START);

    // Abort in the spare test of the second memory
    begin
      longint begun = env.cycle;
      while (memory_state(second).accesses - frozen < point && env.cycle - begun < 200000)
        @(negedge env.vif.clk);
    end
    abort_start = owner.edge_count;
    env.apb.transfer(1, bist_reg(0, BIST_CTRL), CTRL_ABORT, unused_data, error, 4'hF, 1);
    abort_done = owner.edge_count;
    if (error) log.error("destructive abort: the ABORT write was refused");

    // The spare test issues a request in every cycle, so the last one is
    // in t_A, two cycles before PREADY
    env.wait_cycles(10);
    t_abort = abort_cycle();
    if (owner.last_test_edge - 1 != t_abort)
      log.error($sformatf("destructive abort: last request %0d cycles after t_A",
                          owner.last_test_edge - 1 - t_abort));
    while (owner.edge_count < t_abort + 41) @(negedge env.vif.clk);
    env.apb.read(bist_reg(0, BIST_STATUS), status);
    if (status[0] || !status[1] || !status[4] || status[3] || status[12:8] != 5'(local_of(second)))
      log.error($sformatf("destructive abort: STATUS %h 40 cycles after t_A, expected DONE, ABORTED, MEMORY %0d",
                          status, local_of(second)));
    if (owner.last_test_edge - 1 != t_abort)
      log.error("destructive abort: a test access more than 10 cycles after the abort");

    for (int m = 0; m < MEMS; m++)
      if (owner_of(m).turns.size() != 0)
        log.error($sformatf("destructive abort: hold rose on memory %0d", m));
    owner_of(first).behave(sw_mem_fault_pkg::OWNER_FOLLOW, 0, 0, 0, 0);

    // Results: the first memory stands, the second is ABORTED before its
    // spare test ended, the third untested
    check_memory(first, model, "destructive abort", summary);
    env.apb.check(bist_reg(0, BIST_RESULT + 12'(4 * local_of(second))), MEM_ABORTED,
                  "destructive abort: RESULT of the aborted memory");
    env.apb.check(bist_reg(0, BIST_RESULT + 12'(4 * local_of(third))), 0,
                  "destructive abort: RESULT of the memory after it");
    env.apb.check(bist_reg(0, BIST_FAILS), model.solid, "destructive abort: FAILS");
    env.apb.check(bist_reg(0, BIST_INTERMITTENTS), model.intermittent,
                  "destructive abort: INTERMITTENTS");
    env.apb.check(bist_reg(0, BIST_SUMMARY), {8'(summary[4]), 8'(summary[3]), 8'(summary[2]),
                                              8'(summary[1])}, "destructive abort: SUMMARY");
    env.apb.check(bist_reg(0, BIST_TSUMMARY), 32'(1) << 24, "destructive abort: TSUMMARY");
    env.apb.check(bist_reg(0, BIST_SIG_PREDICT), 0, "destructive abort: SIG_PREDICT");
    env.apb.check(bist_reg(0, BIST_SIG_TEST), 0, "destructive abort: SIG_TEST");
    env.apb.check(bist_reg(0, BIST_IRQ_STATUS), 1, "destructive abort: IRQ_STATUS");
    if (status[2] != (summary[MEM_UNREPAIRABLE] + summary[MEM_VERIFY_FAIL] > 0))
      log.error("destructive abort: STATUS.BAD does not follow the first memory");
    settle_chains("destructive abort: records taken stand");

    // ABORT while idle is accepted and aborts nothing, then a full run
    env.apb.write(bist_reg(0, BIST_IRQ_STATUS), 1);
    env.apb.write(bist_reg(0, BIST_CTRL), CTRL_ABORT | (32'd2 << 4) | (32'h1 << 8));
    env.apb.read(bist_reg(0, BIST_STATUS), status);
    if (!status[4]) log.error("destructive abort: ABORT while idle changed STATUS.ABORTED");
    plans[0].select = 32'h1 << local_of(first);
    run_round(plans, "after the abort");
    env.apb.read(bist_reg(0, BIST_STATUS), status);
    if (status[4]) log.error("destructive abort: START did not clear STATUS.ABORTED");
  endtask

  // --------------------------------------------------------------------------
  // Campaign over random contents and fault maps
  // --------------------------------------------------------------------------

  // The same maps run transparent, then destructive. The figure is the share
  // of faulty maps that each run finds. A fault-free memory that fails or
  // loses a word fails the campaign.
  task automatic infield_campaign();
    int target;
    int faulty = 0;
    int found_transparent = 0;
    int found_destructive = 0;
    int fault_free = 0;
    int fault_free_bad = 0;
    int round = 0;
    int seen_kind[MAP_KINDS];
    int found_kind[MAP_KINDS];
    if (!$value$plusargs("MAPS=%d", target)) target = 400;
    strict = 0;
    tp_power_up();
    while (faulty + fault_free < target) begin
      tp_plan_t    tplans[GROUPS];
      group_plan_t dplans[GROUPS];
      bit          fails[MEMS];
      bit          unused;
      for (int g = 0; g < GROUPS; g++) begin
        bit [3:0] backgrounds = random_backgrounds(1);
        tplans[g] = tp_plan(march_c_minus(), backgrounds);
        dplans[g] = plan_of(march_c_minus(), 2, backgrounds);
        for (int i = 0; i < 4; i++) begin
          int m = small_memory(g, i);
          make_map(m, rng.percent(25) ? MAP_CLEAN : random_kind(1, 0), 0, unused);
          add(tplans, m);
          dplans[g].select[local_of(m)] = 1'b1;
        end
      end
      settle_chains($sformatf("campaign round %0d maps", round));
      for (int m = 0; m < MEMS; m++) begin
        if (!tplans[group_of(m)].select[local_of(m)]) continue;
        owner_of(m).forget();
        busy_owner(m, memory_state(m).faults.size() == 0);
      end

      // Transparent run with its full checks
      tp_round(tplans, $sformatf("campaign round %0d transparent", round));
      for (int m = 0; m < MEMS; m++) begin
        bit [31:0] result;
        int        errors = log.errors;
        if (!tplans[group_of(m)].select[local_of(m)]) continue;
        env.apb.read(bist_reg(group_of(m), BIST_RESULT + 12'(4 * local_of(m))), result);
        fails[m] = result[3:0] == MEM_FAIL;
        quiet_owners();
        if (memory_state(m).faults.size() == 0) begin
          fault_free++;
          sweep(m, $sformatf("campaign round %0d", round));
          if (result[3:0] != MEM_PASS || log.errors != errors) fault_free_bad++;
        end else begin
          faulty++;
          seen_kind[map_kind[m]]++;
          if (fails[m]) begin
            found_transparent++;
            found_kind[map_kind[m]]++;
          end
        end
      end

      // Destructive run of the same maps
      run_round(dplans, $sformatf("campaign round %0d destructive", round));
      for (int m = 0; m < MEMS; m++) begin
        bit [31:0] result;
        if (!dplans[group_of(m)].select[local_of(m)] || memory_state(m).faults.size() == 0) continue;
        env.apb.read(bist_reg(group_of(m), BIST_RESULT + 12'(4 * local_of(m))), result);
        if (result[3:0] != MEM_CLEAN) found_destructive++;
      end
      for (int m = 0; m < MEMS; m++) owner_of(m).forget();
      round++;
    end
    foreach (seen_kind[k]) begin
      map_kind_e kind = map_kind_e'(k);
      if (seen_kind[k] > 0)
        log.note($sformatf("%s: %0d maps, %0d failed the transparent run", kind.name(),
                           seen_kind[k], found_kind[k]));
    end
    $display("INFIELD_DETECTION: transparent %0d/%0d = %.2f%%, destructive %0d/%0d = %.2f%% of faulty maps, %0d fault-free maps, %0d of them failed or lost a word",
             found_transparent, faulty, faulty ? 100.0 * found_transparent / faulty : 0.0,
             found_destructive, faulty, faulty ? 100.0 * found_destructive / faulty : 0.0,
             fault_free, fault_free_bad);
    if (faulty == 0 || fault_free == 0) log.error("infield_campaign: a map class was never drawn");
    if (fault_free_bad != 0)
      log.error($sformatf("infield_campaign: %0d fault-free memories failed or lost a word",
                          fault_free_bad));
  endtask

endclass
