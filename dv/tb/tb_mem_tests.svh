// ============================================================================
// tb_mem_tests.svh : memory test and repair tests at the top level
// ============================================================================

class tb_mem_tests extends tb_test_base;

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------

  localparam bit [11:0] BIST_IRQ_STATUS = 12'h008;
  localparam bit [11:0] BIST_IRQ_ENABLE = 12'h00C;
  localparam bit [11:0] BIST_REPAIR_WRITE = 12'h014;
  localparam bit [11:0] BIST_FAILS = 12'h018;
  localparam bit [11:0] BIST_INTERMITTENTS = 12'h01C;
  localparam bit [11:0] BIST_SUMMARY = 12'h020;
  localparam bit [11:0] BIST_PROGRAM = 12'h040;
  localparam bit [11:0] BIST_REPAIR = 12'h200;

  // March C- as held in PROGRAM after reset
  localparam bit [31:0] MARCH_C_MINUS[6] = '{
      32'h0000_0101,
      32'h0000_0C02,
      32'h0000_0602,
      32'h0000_0C12,
      32'h0000_0612,
      32'h0000_0001
  };

  localparam int unsigned CODE_CLEAN = 1;

  // Fault map kinds
  typedef enum int {
    MAP_CLEAN,
    MAP_SPARSE,
    MAP_FULL_ROWS,
    MAP_FULL_COLS,
    MAP_EXACT,
    MAP_PLUS_ONE,
    MAP_BAD_SPARE_ROW,
    MAP_BAD_SPARE_COL,
    MAP_BAD_CROSSING,
    MAP_ENABLED_FAILS,
    MAP_HIDDEN,
    MAP_TRANSITION,
    MAP_COUPLING,
    MAP_INTERMITTENT,
    MAP_DIAGONAL,
    MAP_DENSE,
    MAP_WEAK_SPARE,
    MAP_LATE_CROSSING,
    MAP_KINDS
  } map_kind_e;

  // Group set-up of one round
  typedef struct {
    tb_march    march;
    int         repeats;
    bit [3:0]   backgrounds;
    bit [31:0]  select;
  } group_plan_t;

  sw_repair_t     expected_repair[MEMS];
  map_kind_e      map_kind       [MEMS];
  bit             strict = 1;
  int             maps;
  int             repairable_maps;
  int             repaired_maps;
  int             unsafe_maps;
  int             code_seen      [5];
  int             kind_seen      [MAP_KINDS];
  int             kind_repairable[MAP_KINDS];
  int             kind_repaired  [MAP_KINDS];
  int             order_seen     [4];
  int             background_seen[4];
  int             solid_seen;
  int             intermittent_seen;
  int             hidden_seen;

  function new(tb_env env);
    super.new(env);
  endfunction

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------

  task automatic run(string name);
    case (name)
      "mem_smoke": mem_smoke();
      "mem_march": mem_march();
      "mem_confirm": mem_confirm();
      "mem_corners": mem_corners();
      "mem_soft_repair": mem_soft_repair();
      "mem_reset": mem_reset();
      "mem_campaign": mem_campaign();
      default: log.error($sformatf("test %s is not a memory test", name));
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Common steps
  // --------------------------------------------------------------------------

  task automatic wait_repair_done(int limit, output int cycles);
    cycles = 0;
    while (env.vif.repair_done !== 1'b1 && cycles < limit) begin
      @(negedge env.vif.clk);
      cycles++;
    end
    if (env.vif.repair_done !== 1'b1)
      log.error($sformatf("repair_done not high %0d cycles after reset", limit));
  endtask

  // --------------------------------------------------------------------------
  // Power-up load on a blank image, then one repair by BIST
  // --------------------------------------------------------------------------

  task automatic mem_smoke();
    sw_mem_fault_pkg::mem_state        memory;
    sw_mem_fault_pkg::fault_t          fault;
    sw_repair_t                        expected;
    int                                candidates                    [$];
    int                                faulty;
    int                                clean;
    int                                fails;
    int                                cycles;
    bit                         [31:0] status;
    bit                         [31:0] value;
    int unsigned                       half = SW_CFG.fuse_bits / 128;

    // Reset and power-up load
    env.vif.rst_n = 0;
    env.start();
    env.wait_cycles(8);
    if (env.vif.repair_done !== 1'b0 || env.vif.repair_fail !== 1'b0)
      log.error("repair_done or repair_fail high in reset");
    env.release_reset();
    env.wait_cycles(2);
    if (env.vif.repair_done !== 1'b0) log.error("repair_done high as the load starts");
    wait_repair_done(POWERUP_LIMIT, cycles);
    log.note($sformatf("power-up load done after %0d cycles", cycles + 2));
    if (env.vif.repair_fail !== 1'b0) log.error("repair_fail set by a blank image");
    check_ports(-1, '0, "blank image");
    env.apb.check(FUSE_BASE + 20'(FUSE_STATUS), 32'h0000_0002, "fuse STATUS after the load");
    env.apb.check(FUSE_BASE + 20'(FUSE_ERRORS), 0, "fuse ERRORS after the load");
    env.apb.check(FUSE_BASE + 20'(FUSE_LOAD_INFO), half << 24, "fuse LOAD_INFO after the load");

    // Group 0 at reset
    env.apb.check(bist_reg(0, BIST_CTRL), CTRL_RESET, "CTRL at reset");
    env.apb.check(bist_reg(0, BIST_STATUS), 0, "STATUS at reset");
    env.apb.check(bist_reg(0, BIST_MEM_SELECT), (64'd1 << SW_CFG.mems_per_group) - 1,
                  "MEM_SELECT at reset");
    for (int e = 0; e < 16; e++)
      env.apb.check(bist_reg(0, BIST_PROGRAM + 12'(4 * e)), (e < 6) ? MARCH_C_MINUS[e] : 0,
                    $sformatf("PROGRAM[%0d] at reset", e));

    // The smallest geometry keeps the run short
    for (int m = 3; m < int'(SW_CFG.mems_per_group); m += 4) candidates.push_back(m);
    candidates.shuffle();
    faulty = candidates[0];
    clean = candidates[1];

    // One stuck-at cell in the main array of the faulty memory
    memory = sw_mem_fault_pkg::mem_db::get(faulty, geom_rows(faulty), geom_cols(faulty));
    fault = '{
        kind: sw_mem_fault_pkg::FAULT_STUCK,
        victim: '{
            space: sw_mem_fault_pkg::SPACE_MAIN,
            index: 0,
            row: rng.range(0, geom_rows(faulty) - 1),
            col: rng.range(0, geom_cols(faulty) - 1),
            bit_index: rng.range(0, 15)
        },
        value: 1'(rng.range(0, 1)),
        aggressor: '{
            space: sw_mem_fault_pkg::SPACE_MAIN,
            index: 0,
            row: 0,
            col: 0,
            bit_index: 0
        },
        rise: 1'b0,
        pattern: '0
    };
    memory.clear_faults();
    memory.faults.push_back(fault);
    log.note($sformatf(
             "memory %0d: bit %0d of row %0d column group %0d stuck at %0d, memory %0d clean",
             faulty,
             fault.victim.bit_index,
             fault.victim.row,
             fault.victim.col,
             fault.value,
             clean
             ));

    // March C- reads the cell at 0 three times and at 1 twice
    fails = fault.value ? 3 : 2;

    // One fail is covered by spare column group 0 alone
    expected = '0;
    expected.col_en[0] = 1'b1;
    expected.col_addr[0] = 3'(fault.victim.col);

    // Run on the two memories with the reset march
    env.apb.write(bist_reg(0, BIST_IRQ_ENABLE), 1);
    env.apb.write(bist_reg(0, BIST_MEM_SELECT), (32'd1 << faulty) | (32'd1 << clean));
    env.apb.write(bist_reg(0, BIST_CTRL), CTRL_RESET | 32'h1);
    env.apb.read(bist_reg(0, BIST_STATUS), status);
    if (!status[0]) log.error("group 0 not busy after START");
    if (env.vif.irq !== 1'b0) log.error("irq high during the run");
    wait_group_idle(0, RUN_LIMIT, status);

    // Results
    if (status[2]) log.error("STATUS.BAD set");
    if (status[12:8] != 5'(faulty > clean ? faulty : clean))
      log.error($sformatf("STATUS.MEMORY %0d", status[12:8]));
    if (status[19:16] != 0) log.error($sformatf("STATUS.PHASE %0d when idle", status[19:16]));
    env.apb.check(bist_reg(0, BIST_RESULT + 12'(4 * faulty)), (fails << 8) | CODE_REPAIRED,
                  $sformatf("RESULT of faulty memory %0d", faulty));
    env.apb.check(bist_reg(0, BIST_RESULT + 12'(4 * clean)), CODE_CLEAN, $sformatf(
                  "RESULT of clean memory %0d", clean));
    env.apb.check(bist_reg(0, BIST_FAILS), fails, "FAILS");
    env.apb.check(bist_reg(0, BIST_INTERMITTENTS), 0, "INTERMITTENTS");
    env.apb.check(bist_reg(0, BIST_SUMMARY), 32'h0000_0101, "SUMMARY");
    env.apb.check(bist_reg(0, BIST_REPAIR + 12'(4 * faulty)),
                  (32'h1 << 23) | (32'(fault.victim.col) << 20), "REPAIR of the faulty memory");
    check_ports(faulty, expected, "after the run");

    // Interrupt and its clear
    if (env.vif.irq !== 1'b1) log.error("irq low after the run with IRQ_ENABLE.DONE set");
    env.apb.check(bist_reg(0, BIST_IRQ_STATUS), 1, "IRQ_STATUS after the run");
    env.apb.write(bist_reg(0, BIST_IRQ_STATUS), 1);
    env.wait_cycles(2);
    if (env.vif.irq !== 1'b0) log.error("irq high after IRQ_STATUS.DONE was cleared");

    memory.clear_faults();
  endtask

  // ==========================================================================
  // Memory path with the reference model
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Addressing and state
  // --------------------------------------------------------------------------

  function int group_of(int memory);
    return memory / int'(SW_CFG.mems_per_group);
  endfunction

  function int local_of(int memory);
    return memory % int'(SW_CFG.mems_per_group);
  endfunction

  function sw_mem_fault_pkg::mem_state memory_state(int memory);
    return sw_mem_fault_pkg::mem_db::get(memory, geom_rows(memory), geom_cols(memory));
  endfunction

  // Memory of a group with the given geometry class, the n-th of its kind
  function int pick(int group, int geometry, int index);
    return group * int'(SW_CFG.mems_per_group) + 4 * index + geometry;
  endfunction

  function bit [31:0] repair_word(sw_repair_t repair);
    return {
      4'h0,
      repair.col_en[1],
      repair.col_addr[1],
      repair.col_en[0],
      repair.col_addr[0],
      repair.row_en[1],
      repair.row_addr[1],
      repair.row_en[0],
      repair.row_addr[0]
    };
  endfunction

  function void check_all_ports(string what);
    for (int m = 0; m < MEMS; m++) begin
      if (env.vif.repair[m] !== expected_repair[m])
        log.error($sformatf("%s: memory %0d repair port %h, expected %h", what, m,
                            env.vif.repair[m], expected_repair[m]));
    end
  endfunction

  function longint idle_requests();
    longint total = 0;
    for (int m = 0; m < MEMS; m++) total += memory_state(m).idle_requests;
    return total;
  endfunction

  task automatic mem_power_up();
    int cycles;
    env.vif.rst_n = 0;
    env.start();
    env.wait_cycles(8);
    env.release_reset();
    wait_repair_done(POWERUP_LIMIT, cycles);
    foreach (expected_repair[m]) expected_repair[m] = '0;
    for (int m = 0; m < MEMS; m++) memory_state(m).clear_faults();
    check_all_ports("after the power-up load");
  endtask

  // --------------------------------------------------------------------------
  // Repair records from the registers
  // --------------------------------------------------------------------------

  task automatic repair_write(int memory, int element, bit enable, int address);
    bit [31:0] value;
    value = 32'(local_of(memory)) | (32'(element) << 8) | (32'(enable) << 10) |
        (32'(address) << 16);
    env.apb.write(bist_reg(group_of(memory), BIST_REPAIR_WRITE), value);
    if (element < 2) begin
      expected_repair[memory].row_en[element] = enable;
      expected_repair[memory].row_addr[element] = enable ? 9'(address) : 9'd0;
    end else begin
      expected_repair[memory].col_en[element-2] = enable;
      expected_repair[memory].col_addr[element-2] = enable ? 3'(address) : 3'd0;
    end
  endtask

  task automatic settle_chains(string what);
    env.wait_cycles(int'(SW_CFG.mems_per_group) + 4);
    check_all_ports(what);
  endtask

  task automatic clear_spares(int memory);
    for (int s = 0; s < 2; s++) begin
      if (expected_repair[memory].row_en[s]) repair_write(memory, s, 0, 0);
      if (expected_repair[memory].col_en[s]) repair_write(memory, 2 + s, 0, 0);
    end
  endtask

  // --------------------------------------------------------------------------
  // Faults
  // --------------------------------------------------------------------------

  function sw_mem_fault_pkg::cell_t fault_cell(sw_mem_fault_pkg::space_e space, int index, int row,
                                         int col, int bit_index = -1);
    sw_mem_fault_pkg::cell_t location;
    location.space = space;
    location.index = index;
    location.row = row;
    location.col = col;
    location.bit_index = (bit_index < 0) ? rng.range(0, 15) : bit_index;
    return location;
  endfunction

  function sw_mem_fault_pkg::cell_t main_cell(int memory);
    return fault_cell(sw_mem_fault_pkg::SPACE_MAIN, 0, rng.range(0, geom_rows(memory) - 1),
                rng.range(0, geom_cols(memory) - 1));
  endfunction

  function void add_fault(int memory, sw_mem_fault_pkg::fault_kind_e kind,
                          sw_mem_fault_pkg::cell_t victim,
                          sw_mem_fault_pkg::cell_t aggressor =
                              '{sw_mem_fault_pkg::SPACE_MAIN, 0, 0, 0, 0},
                          bit [31:0] pattern = 0);
    sw_mem_fault_pkg::fault_t fault;
    fault.kind = kind;
    fault.victim = victim;
    fault.value = rng.flip();
    fault.aggressor = aggressor;
    fault.rise = rng.flip();
    fault.pattern = (pattern != 0) ? pattern : rng.next();
    if (kind == sw_mem_fault_pkg::FAULT_INTERMITTENT && fault.pattern == 0) fault.pattern = 1;
    memory_state(memory).faults.push_back(fault);
  endfunction

  function void add_stuck(int memory, sw_mem_fault_pkg::cell_t victim);
    add_fault(memory, sw_mem_fault_pkg::FAULT_STUCK, victim);
  endfunction

  function void add_cells(int memory, int count);
    repeat (count) add_stuck(memory, main_cell(memory));
  endfunction

  function void add_row(int memory, int row, int groups);
    int first = rng.range(0, geom_cols(memory) - groups);
    for (int c = first; c < first + groups; c++)
      add_stuck(memory, fault_cell(sw_mem_fault_pkg::SPACE_MAIN, 0, row, c));
  endfunction

  function void add_column(int memory, int col, int count);
    repeat (count)
      add_stuck(memory, fault_cell(sw_mem_fault_pkg::SPACE_MAIN, 0, rng.range(0, geom_rows(memory) - 1),
                             col));
  endfunction

  // A word that spare element e reads in place of the main array
  function sw_mem_fault_pkg::cell_t spare_cell(int memory, int element, int address);
    if (element < 2)
      return fault_cell(sw_mem_fault_pkg::SPACE_SPARE_ROW, element, 0,
                  rng.range(0, geom_cols(memory) - 1));
    return fault_cell(sw_mem_fault_pkg::SPACE_SPARE_COL, element - 2, rng.range(0, geom_rows(memory) - 1),
                0);
  endfunction

  // Faults for one memory, and spares preloaded through the registers.
  // Returns 1 where the map is built to be unrepairable.
  task automatic make_map(int memory, map_kind_e kind, bit preload, output bit unrepairable);
    int rows = geom_rows(memory);
    int cols = geom_cols(memory);
    unrepairable = 0;
    memory_state(memory).clear_faults();
    clear_spares(memory);
    map_kind[memory] = kind;
    case (kind)
      MAP_CLEAN: ;
      MAP_SPARSE: add_cells(memory, rng.range(1, 4));
      MAP_FULL_ROWS: begin
        repeat (rng.range(1, 2)) add_row(memory, rng.range(0, rows - 1), cols);
        if (rng.flip()) add_cells(memory, 1);
      end
      MAP_FULL_COLS: begin
        repeat (rng.range(1, 2)) add_column(memory, rng.range(0, cols - 1), rng.range(3, 8));
        if (rng.flip()) add_cells(memory, 1);
      end
      MAP_EXACT: begin
        int col_a = rng.range(0, cols - 1);
        int col_b = (col_a + 1) % cols;
        add_row(memory, rng.range(0, rows / 2 - 1), cols);
        add_row(memory, rng.range(rows / 2, rows - 1), cols);
        add_column(memory, col_a, 4);
        add_column(memory, col_b, 4);
      end
      MAP_PLUS_ONE: begin
        // Three rows that each fail in more groups than the column spares hold
        int first = rng.range(0, rows - 3);
        for (int r = 0; r < 3; r++) begin
          if (cols > 2) add_row(memory, first + r, 3);
          else add_row(memory, first + r, cols);
        end
        if (cols <= 2) begin
          for (int c = 0; c < 2; c++)
            add_stuck(memory, fault_cell(sw_mem_fault_pkg::SPACE_SPARE_COL, c, rng.range(0, rows - 1), 0));
        end
        unrepairable = 1;
      end
      MAP_BAD_SPARE_ROW: begin
        add_stuck(memory, spare_cell(memory, rng.range(0, 1), 0));
        add_cells(memory, rng.range(1, 3));
      end
      MAP_BAD_SPARE_COL: begin
        add_stuck(memory, spare_cell(memory, rng.range(2, 3), 0));
        add_cells(memory, rng.range(1, 3));
      end
      MAP_BAD_CROSSING: begin
        add_stuck(memory, fault_cell(sw_mem_fault_pkg::SPACE_CROSS, rng.range(0, 3), 0, 0));
        add_cells(memory, rng.range(1, 3));
      end
      MAP_ENABLED_FAILS: begin
        int element = rng.range(0, 3);
        int address = (element < 2) ? rng.range(0, rows - 1) : rng.range(0, cols - 1);
        repair_write(memory, element, 1, address);
        add_stuck(memory, spare_cell(memory, element, address));
        add_cells(memory, rng.range(0, 2));
      end
      MAP_HIDDEN: begin
        // Spare row 1 holds a row and fails in every group, so only spare
        // row 0 is left and it would be hidden behind spare row 1
        int row = rng.range(0, rows - 1);
        repair_write(memory, 1, 1, row);
        for (int c = 0; c < cols; c++)
          add_stuck(memory, fault_cell(sw_mem_fault_pkg::SPACE_SPARE_ROW, 1, 0, c));
        if (rng.flip()) add_cells(memory, 1);
        unrepairable = cols > 2;
      end
      MAP_TRANSITION: begin
        repeat (rng.range(1, 3)) add_fault(memory, sw_mem_fault_pkg::FAULT_TRANSITION, main_cell(memory));
      end
      MAP_COUPLING: begin
        repeat (rng.range(1, 2)) begin
          sw_mem_fault_pkg::cell_t victim = main_cell(memory);
          sw_mem_fault_pkg::cell_t aggressor = main_cell(memory);
          if (aggressor.row == victim.row && aggressor.col == victim.col)
            aggressor.row = (victim.row + 1) % rows;
          add_fault(memory, sw_mem_fault_pkg::FAULT_COUPLING, victim, aggressor);
        end
      end
      MAP_INTERMITTENT: begin
        repeat (rng.range(1, 2)) add_fault(memory, sw_mem_fault_pkg::FAULT_INTERMITTENT, main_cell(memory));
        if (rng.flip()) add_cells(memory, 1);
      end
      MAP_DIAGONAL: begin
        int start = rng.range(0, rows - 8);
        int count = rng.range(3, 6);
        for (int i = 0; i < count; i++)
          add_stuck(memory, fault_cell(sw_mem_fault_pkg::SPACE_MAIN, 0, start + i, i % cols));
      end
      MAP_DENSE: add_cells(memory, rng.range(8, 20));
      MAP_LATE_CROSSING: begin
        // A crossing that fails only on its sixth read. With March C- and
        // two backgrounds that read comes from the spare row region, because
        // each region runs every background before the next region starts.
        add_fault(memory, sw_mem_fault_pkg::FAULT_INTERMITTENT,
                  fault_cell(sw_mem_fault_pkg::SPACE_CROSS, rng.range(0, 3), 0, 0),
                  '{sw_mem_fault_pkg::SPACE_MAIN, 0, 0, 0, 0}, 32'h0000_0020);
        add_cells(memory, 1);
      end
      MAP_WEAK_SPARE: begin
        // A row that needs a spare row, and a cell of spare row 0 that
        // starts to fail only after its eighth read, so it passes the spare
        // test and fails the verify pass
        add_row(memory, rng.range(0, rows - 1), cols);
        add_fault(memory, sw_mem_fault_pkg::FAULT_INTERMITTENT,
                  fault_cell(sw_mem_fault_pkg::SPACE_SPARE_ROW, 0, 0, rng.range(0, cols - 1)),
                  '{sw_mem_fault_pkg::SPACE_MAIN, 0, 0, 0, 0}, 32'hFFFF_FF00);
      end
      default: ;
    endcase

    // An enabled spare without faults, kept through the run
    if (preload && kind != MAP_ENABLED_FAILS && kind != MAP_HIDDEN && rng.percent(30)) begin
      int element = rng.range(0, 3);
      repair_write(memory, element, 1,
                   (element < 2) ? rng.range(0, rows - 1) : rng.range(0, cols - 1));
    end
  endtask

  function map_kind_e random_kind(bit intermittent = 1, bit clean = 1);
    map_kind_e kind;
    do kind = map_kind_e'(rng.range(0, int'(MAP_KINDS) - 1));
    while ((!intermittent && kind == MAP_INTERMITTENT) || (!clean && kind == MAP_CLEAN));
    return kind;
  endfunction

  // --------------------------------------------------------------------------
  // Programs
  // --------------------------------------------------------------------------

  function tb_march march_c_minus();
    bit [31:0] words[MEM_ELEMENTS];
    tb_march march = new();
    foreach (words[e]) words[e] = (e < 6) ? MARCH_C_MINUS[e] : 0;
    march.load(words);
    return march;
  endfunction

  // Every read expects what the march wrote last, so a memory without
  // faults passes
  function tb_march random_march(int max_elements, int max_ops);
    bit [31:0] words[MEM_ELEMENTS];
    tb_march march = new();
    int elements = rng.range(2, max_elements);
    bit polarity = 0;
    foreach (words[e]) words[e] = 0;
    for (int e = 0; e < elements; e++) begin
      int count = (e == 0) ? 1 : rng.range(1, max_ops);
      bit [31:0] word = 32'(count) | (32'(rng.flip()) << 4) | (32'(rng.flip()) << 5);
      for (int k = 0; k < count; k++) begin
        bit is_write = (e == 0) || (k > 0 && rng.flip());
        if (is_write) begin
          polarity = rng.flip();
          word |= (32'h1 << (8 + 2 * k)) | (32'(polarity) << (9 + 2 * k));
        end else begin
          word |= 32'(polarity) << (9 + 2 * k);
        end
      end
      words[e] = word;
    end
    march.load(words);
    return march;
  endfunction

  // Write, read and write the inverse, read the inverse, each element in
  // its own random order, so that every stuck-at and transition fault shows
  function tb_march short_march();
    bit [31:0] words[MEM_ELEMENTS];
    tb_march   march = new();
    bit        polarity = rng.flip();
    foreach (words[e]) words[e] = 0;
    words[0] = 32'h0000_0101 | (32'(polarity) << 9);
    words[1] = 32'h0000_0402 | (32'(polarity) << 9) | (32'(!polarity) << 11);
    words[2] = 32'h0000_0001 | (32'(!polarity) << 9);
    for (int e = 0; e < 3; e++) words[e] |= (32'(rng.flip()) << 4) | (32'(rng.flip()) << 5);
    march.load(words);
    return march;
  endfunction

  function bit [3:0] random_backgrounds(int most);
    bit [3:0] mask;
    do begin
      mask = 4'(rng.next());
    end while (mask == 0 || $countones(mask) > most);
    return mask;
  endfunction

  // --------------------------------------------------------------------------
  // One run of every group
  // --------------------------------------------------------------------------

  function string compare_state(sw_mem_fault_pkg::mem_state design_side,
                                sw_mem_fault_pkg::mem_state model_side);
    foreach (design_side.store[key])
      if (design_side.word(key) !== model_side.word(key))
        return $sformatf("word %h holds %h, the model %h", key, design_side.word(key),
                         model_side.word(key));
    foreach (model_side.store[key])
      if (design_side.word(key) !== model_side.word(key))
        return $sformatf("word %h holds %h, the model %h", key, design_side.word(key),
                         model_side.word(key));
    foreach (model_side.read_count[key])
      if (!design_side.read_count.exists(key) || design_side.read_count[key] != model_side.read_count[key])
        return $sformatf("word %h read a different number of times", key);
    return "";
  endfunction

  task automatic write_plan(int group, group_plan_t plan);
    for (int e = 0; e < MEM_ELEMENTS; e++)
      env.apb.write(bist_reg(group, BIST_PROGRAM + 12'(4 * e)), plan.march.words[e]);
    env.apb.write(bist_reg(group, BIST_CTRL), (32'(plan.repeats) << 4) |
                  (32'(plan.backgrounds) << 8));
    env.apb.write(bist_reg(group, BIST_MEM_SELECT), plan.select);
    env.apb.write(bist_reg(group, BIST_IRQ_STATUS), 1);
    env.apb.write(bist_reg(group, BIST_IRQ_ENABLE), 1);
  endtask

  task automatic check_program(int group, group_plan_t plan);
    for (int e = 0; e < MEM_ELEMENTS; e++)
      env.apb.check(bist_reg(group, BIST_PROGRAM + 12'(4 * e)), plan.march.stored(e),
                    $sformatf("group %0d PROGRAM[%0d]", group, e));
  endtask

  // Writes that a busy group must refuse without effect. The run's own
  // checks show that the program, the selection and the ports are unchanged.
  task automatic refuse_while_busy(group_plan_t plans[GROUPS]);
    for (int g = 0; g < GROUPS; g++) begin
      if (plans[g].select == 0) continue;
      env.apb.write(bist_reg(g, BIST_PROGRAM), 32'h0000_0001, 1);
      env.apb.write(bist_reg(g, BIST_MEM_SELECT), 32'h0, 1);
      env.apb.write(bist_reg(g, BIST_CTRL), 32'h0000_0701, 1);
      env.apb.write(bist_reg(g, BIST_REPAIR_WRITE), 32'h0001_0400, 1);
    end
  endtask

  task automatic run_round(group_plan_t plans[GROUPS], input string what, bit refusals = 0);
    tb_mem_model models [int];
    longint      accesses_before[MEMS];
    longint      idle_before;
    longint      started;
    longint      budget = 20000;

    // Set-up and snapshots
    for (int g = 0; g < GROUPS; g++) if (plans[g].select != 0) write_plan(g, plans[g]);
    settle_chains({what, ": before the run"});
    for (int m = 0; m < MEMS; m++) begin
      int g = group_of(m);
      accesses_before[m] = memory_state(m).accesses;
      if (!plans[g].select[local_of(m)]) continue;
      models[m] = new(m, geom_rows(m), geom_cols(m), plans[g].march, plans[g].repeats,
                      plans[g].backgrounds, memory_state(m).copy(), expected_repair[m]);
    end
    idle_before = idle_requests();

    // Predict everything up to the analysis
    foreach (models[m]) begin
      models[m].spare_test();
      models[m].main_test();
      budget += 4 * (models[m].accesses + models[m].confirm_cycles);
    end

    // Start every group and wait
    started = env.cycle;
    for (int g = 0; g < GROUPS; g++) begin
      if (plans[g].select == 0) continue;
      env.apb.write(bist_reg(g, BIST_CTRL), (32'(plans[g].repeats) << 4) |
                    (32'(plans[g].backgrounds) << 8) | 32'h1);
      for (int e = 0; e < plans[g].march.elements; e++)
        order_seen[2 * plans[g].march.down[e] + plans[g].march.fast_col[e]]++;
      for (int b = 0; b < 4; b++) if (plans[g].backgrounds[b]) background_seen[b]++;
    end
    if (refusals) refuse_while_busy(plans);
    for (int g = 0; g < GROUPS; g++) begin
      bit [31:0] status;
      if (plans[g].select == 0) continue;
      wait_group_idle(g, int'(budget), status);
    end
    log.note($sformatf("%s: all groups done after %0d cycles", what, env.cycle - started));

    for (int g = 0; g < GROUPS; g++) if (plans[g].select != 0) check_group(g, plans[g], models, what);

    // Memories outside the run
    for (int m = 0; m < MEMS; m++) begin
      if (models.exists(m)) continue;
      if (memory_state(m).accesses != accesses_before[m])
        log.error($sformatf("%s: memory %0d outside the run was accessed", what, m));
    end
    if (idle_requests() != idle_before)
      log.error($sformatf("%s: %0d requests with en low were not all zero", what,
                          idle_requests() - idle_before));
    check_all_ports({what, ": after the run"});
  endtask

  task automatic check_group(int g, group_plan_t plan, tb_mem_model models[int], string what);
    int        solid_total = 0;
    int        intermittent_total = 0;
    int        summary[5] = '{default: 0};
    int        last = 0;
    bit        bad = 0;
    bit [31:0] status;
    for (int i = 0; i < int'(SW_CFG.mems_per_group); i++) begin
      int m = g * int'(SW_CFG.mems_per_group) + i;
      if (!plan.select[i]) begin
        env.apb.check(bist_reg(g, BIST_RESULT + 12'(4 * i)), 0,
                      $sformatf("%s: RESULT of memory %0d outside the run", what, m));
        continue;
      end
      last = i;
      check_memory(m, models[m], what, summary);
      solid_total += models[m].solid;
      intermittent_total += models[m].intermittent;
    end
    bad = summary[MEM_UNREPAIRABLE] > 0 || summary[MEM_VERIFY_FAIL] > 0;
    env.apb.read(bist_reg(g, BIST_STATUS), status);
    if (status[0] || !status[1] || status[2] != bad || status[12:8] != 5'(last) || status[19:16] != 0)
      log.error($sformatf("%s: group %0d STATUS %h, expected DONE, BAD %0b, MEMORY %0d", what, g,
                          status, bad, last));
    env.apb.check(bist_reg(g, BIST_CTRL), (32'(plan.repeats) << 4) | (32'(plan.backgrounds) << 8),
                  $sformatf("%s: group %0d CTRL", what, g));
    env.apb.check(bist_reg(g, BIST_MEM_SELECT), plan.select,
                  $sformatf("%s: group %0d MEM_SELECT", what, g));
    env.apb.check(bist_reg(g, BIST_FAILS), solid_total, $sformatf("%s: group %0d FAILS", what, g));
    env.apb.check(bist_reg(g, BIST_INTERMITTENTS), intermittent_total,
                  $sformatf("%s: group %0d INTERMITTENTS", what, g));
    env.apb.check(bist_reg(g, BIST_SUMMARY), {8'(summary[4]), 8'(summary[3]), 8'(summary[2]),
                                              8'(summary[1])},
                  $sformatf("%s: group %0d SUMMARY", what, g));
    env.apb.check(bist_reg(g, BIST_IRQ_STATUS), 1, $sformatf("%s: group %0d IRQ_STATUS", what, g));
    env.apb.write(bist_reg(g, BIST_IRQ_STATUS), 1);
  endtask

  // Judges one memory and counts it for the repair rate
  task automatic check_memory(int m, tb_mem_model model, string what, ref int summary[5]);
    sw_repair_t repair_now = env.vif.repair[m];
    bit         changed = repair_now !== expected_repair[m];
    bit         repairable = model.search();
    bit         safe = 1;
    int         expected_code;
    string      reason = "";
    string      label;
    bit [31:0]  result;
    sw_mem_fault_pkg::mem_state design_side = memory_state(m);

    label = $sformatf("%s: memory %0d (%s, %0dx%0d)", what, m, map_kind[m].name(), model.rows,
                      model.cols);
    env.apb.read(bist_reg(group_of(m), BIST_RESULT + 12'(4 * local_of(m))), result);

    if (model.fails.size() == 0) begin
      expected_code = MEM_CLEAN;
      if (changed) reason = "repair port changed on a clean memory";
    end else if (changed) begin
      reason = model.check_repair(repair_now);
      model.verify_failed = model.verify(repair_now);
      expected_code = model.verify_failed ? MEM_VERIFY_FAIL : MEM_REPAIRED;
      if (!repairable && reason == "") reason = "repaired a map that the search finds unrepairable";
    end else begin
      expected_code = MEM_UNREPAIRABLE;
    end
    if (reason != "") safe = 0;
    if (result[2:0] == MEM_REPAIRED && (model.fails.size() == 0 || !changed || model.verify_failed))
      safe = 0;

    // Repair rate
    if (model.fails.size() != 0) begin
      maps++;
      kind_seen[map_kind[m]]++;
      if (repairable) begin
        repairable_maps++;
        kind_repairable[map_kind[m]]++;
        if (changed && reason == "") begin
          repaired_maps++;
          kind_repaired[map_kind[m]]++;
        end
      end
      if (!safe) unsafe_maps++;
    end

    if (reason != "") log.error($sformatf("%s: %s (port %h, applied %h, fails%s)", label, reason,
                                          repair_now, model.applied, model.describe_fails()));

    // A safe repair in the wrong spare order still counts as repaired
    if (changed && reason == "" && model.order_error(repair_now) != "")
      log.error($sformatf("%s: %s (port %h, applied %h, fails%s)", label,
                          model.order_error(repair_now), repair_now, model.applied,
                          model.describe_fails()));
    if (repairable && !changed && model.fails.size() != 0) begin
      if (strict)
        log.error($sformatf("%s: left unrepaired, the search repairs it (fails%s)", label,
                            model.describe_fails()));
      else
        log.note($sformatf("%s: left unrepaired, the search repairs it (fails%s)", label,
                           model.describe_fails()));
    end
    if (result !== model.result_word(expected_code))
      log.error($sformatf("%s: RESULT %h, expected %h (%s, %0d solid, %0d intermittent, spares failed %b)",
                          label, result, model.result_word(expected_code),
                          mem_result_name(expected_code), model.solid, model.intermittent,
                          model.spare_failed));
    env.apb.check(bist_reg(group_of(m), BIST_REPAIR + 12'(4 * local_of(m))), repair_word(repair_now),
                  {label, ": REPAIR"});

    // The design's memory must hold what the model's copy holds
    if (design_side.accesses - model.state.accesses != model.accesses)
      log.error($sformatf("%s: %0d accesses, the model issued %0d", label,
                          design_side.accesses - model.state.accesses, model.accesses));
    else begin
      string difference = compare_state(design_side, model.state);
      if (difference != "") log.error({label, ": ", difference});
    end

    if (result[2:0] <= 4) code_seen[result[2:0]]++;
    if (model.solid > 0) solid_seen++;
    if (model.intermittent > 0) intermittent_seen++;
    if (model.hidden()) hidden_seen++;
    summary[result[2:0] <= 4 ? result[2:0] : 0]++;
    expected_repair[m] = repair_now;
  endtask

  // --------------------------------------------------------------------------
  // Plans
  // --------------------------------------------------------------------------

  function group_plan_t plan_of(tb_march march, int repeats, bit [3:0] backgrounds);
    group_plan_t plan;
    plan.march = march;
    plan.repeats = repeats;
    plan.backgrounds = backgrounds;
    plan.select = 0;
    return plan;
  endfunction

  task automatic add_memory(ref group_plan_t plans[GROUPS], input int memory, map_kind_e kind,
                            bit preload, output bit unrepairable);
    plans[group_of(memory)].select[local_of(memory)] = 1'b1;
    make_map(memory, kind, preload, unrepairable);
  endtask

  function void report_cover(string what);
    string text = $sformatf("%s: results clean %0d repaired %0d unrepairable %0d verify_fail %0d",
                            what, code_seen[1], code_seen[2], code_seen[3], code_seen[4]);
    text = {text, $sformatf(", orders up/row %0d up/col %0d down/row %0d down/col %0d",
                            order_seen[0], order_seen[1], order_seen[2], order_seen[3])};
    text = {text, $sformatf(", backgrounds %0d %0d %0d %0d, solid %0d intermittent %0d hidden %0d",
                            background_seen[0], background_seen[1], background_seen[2],
                            background_seen[3], solid_seen, intermittent_seen, hidden_seen)};
    log.note(text);
  endfunction

  // --------------------------------------------------------------------------
  // Random maps, programs, backgrounds and both orders in every group
  // --------------------------------------------------------------------------

  task automatic mem_march();
    group_plan_t plans[GROUPS];
    bit          unused;
    mem_power_up();
    for (int round = 0; round < 3; round++) begin
      for (int g = 0; g < GROUPS; g++) begin
        plans[g] = plan_of(random_march(4, 3), rng.range(0, 3), random_backgrounds(2));
        add_memory(plans, pick(g, 3, rng.range(0, 3)), random_kind(), 1, unused);
        add_memory(plans, pick(g, 1, rng.range(0, 3)), random_kind(), 1, unused);
        if (round == 0) begin
          // Once each, the two larger classes with a two-operation march
          bit [31:0] words[MEM_ELEMENTS] = '{0: 32'h0000_0101, 1: 32'h0000_0031, default: 0};
          plans[g].march = new();
          plans[g].march.load(words);
          plans[g].backgrounds = 4'b0001 << (g % 4);
          add_memory(plans, pick(g, (g % 2 == 0) ? 0 : 2, 0), MAP_SPARSE, 0, unused);
        end
      end
      for (int g = 0; g < GROUPS; g++) begin
        // An element past the end, with a count of 7 that reads back as 6
        bit [31:0] words[MEM_ELEMENTS] = plans[g].march.words;
        words[MEM_ELEMENTS-1] = 32'h0000_0107;
        plans[g].march.load(words);
        write_plan(g, plans[g]);
        check_program(g, plans[g]);
        log.note($sformatf("round %0d group %0d: %s, R %0d, backgrounds %b, memories %h", round, g,
                           plans[g].march.describe(), plans[g].repeats, plans[g].backgrounds,
                           plans[g].select));
      end
      run_round(plans, $sformatf("round %0d", round), round == 1);
      for (int g = 0; g < GROUPS; g++) check_program(g, plans[g]);
    end
    report_cover("mem_march");
    if (order_seen[0] == 0 || order_seen[3] == 0 && order_seen[2] == 0)
      log.error("mem_march: an address order was not used");
  endtask

  // --------------------------------------------------------------------------
  // Repeat-to-confirm with intermittent, coupling and transition faults
  // --------------------------------------------------------------------------

  task automatic mem_confirm();
    group_plan_t plans[GROUPS];
    bit          unused;
    int          repeat_values[$] = '{0, 7, 1, 4, 2, 6, 3, 5};
    int          next = 0;
    mem_power_up();
    for (int round = 0; round < (GROUPS >= 4 ? 1 : 4 / GROUPS); round++) begin
      for (int g = 0; g < GROUPS; g++) begin
        plans[g] = plan_of(march_c_minus(), repeat_values[next % 8], random_backgrounds(2));
        next++;
        add_memory(plans, pick(g, 3, 0), MAP_INTERMITTENT, 0, unused);
        add_memory(plans, pick(g, 3, 1), MAP_INTERMITTENT, 0, unused);
        add_memory(plans, pick(g, 3, 2), MAP_COUPLING, 0, unused);
        if (round == 0 && g == 0) begin
          plans[g].backgrounds = 4'b0011;
          add_memory(plans, pick(g, 3, 3), MAP_LATE_CROSSING, 0, unused);
        end else begin
          add_memory(plans, pick(g, 3, 3), MAP_TRANSITION, 0, unused);
        end
      end
      run_round(plans, $sformatf("round %0d", round));
    end
    report_cover("mem_confirm");
    if (intermittent_seen == 0) log.error("mem_confirm: no intermittent fail was predicted");
    if (solid_seen == 0) log.error("mem_confirm: no solid fail was predicted");
  endtask

  // --------------------------------------------------------------------------
  // Failing spares, spares plus one, an enabled spare that now fails
  // --------------------------------------------------------------------------

  task automatic mem_corners();
    group_plan_t plans[GROUPS];
    map_kind_e   kinds[$] = '{MAP_BAD_SPARE_ROW, MAP_PLUS_ONE, MAP_ENABLED_FAILS, MAP_HIDDEN,
                              MAP_BAD_CROSSING, MAP_EXACT, MAP_BAD_SPARE_COL, MAP_WEAK_SPARE};
    int          built_unrepairable[$];
    int          next = 0;
    mem_power_up();
    for (int round = 0; round < 2; round++) begin
      for (int g = 0; g < GROUPS; g++)
        plans[g] = plan_of(march_c_minus(), 3, 4'b0001);
      // Every kind on both a two-group and a four-group memory
      foreach (kinds[k]) begin
        int g = (k + round) % GROUPS;
        int memory = pick(g, (k % 2 == round) ? 3 : 1, (k / 2) % 4);
        bit unrepairable;
        if (plans[g].select[local_of(memory)]) memory = pick(g, (k % 2 == round) ? 1 : 3, (k / 2) % 4);
        if (plans[g].select[local_of(memory)]) continue;
        add_memory(plans, memory, kinds[k], 0, unrepairable);
        if (unrepairable) built_unrepairable.push_back(memory);
      end
      run_round(plans, $sformatf("round %0d", round));
      foreach (built_unrepairable[i]) begin
        int m = built_unrepairable[i];
        if (expected_repair[m] != '0 && map_kind[m] == MAP_PLUS_ONE)
          log.error($sformatf("memory %0d: a map one line over the spares was repaired", m));
      end
      built_unrepairable.delete();
    end
    report_cover("mem_corners");
    if (code_seen[MEM_UNREPAIRABLE] == 0) log.error("mem_corners: no memory ended UNREPAIRABLE");
    if (code_seen[MEM_REPAIRED] == 0) log.error("mem_corners: no memory ended REPAIRED");
    if (code_seen[MEM_VERIFY_FAIL] == 0) log.error("mem_corners: no memory ended VERIFY_FAIL");
  endtask

  // --------------------------------------------------------------------------
  // Soft repair kept, checked by a second run, then removed
  // --------------------------------------------------------------------------

  task automatic mem_soft_repair();
    group_plan_t plans[GROUPS];
    bit          unused;
    map_kind_e   kinds[$] = '{MAP_SPARSE, MAP_FULL_ROWS, MAP_FULL_COLS, MAP_EXACT};
    int          tested[$];
    mem_power_up();
    for (int g = 0; g < GROUPS; g++) begin
      // Two backgrounds where the build is small enough to afford them
      plans[g] = plan_of(march_c_minus(), 3, (GROUPS > 2) ? 4'b0001 : 4'b0011);
      for (int i = 0; i < 2; i++) begin
        int memory = pick(g, (i == 0) ? 3 : 1, rng.range(0, 3));
        add_memory(plans, memory, kinds[rng.range(0, 3)], 0, unused);
        tested.push_back(memory);
      end
    end
    run_round(plans, "first run");
    foreach (tested[i])
      if (expected_repair[tested[i]] == '0)
        log.error($sformatf("memory %0d: no repair after the first run", tested[i]));

    // The same faults behind the kept repair read clean
    run_round(plans, "second run");
    foreach (tested[i]) begin
      bit [31:0] result;
      env.apb.read(bist_reg(group_of(tested[i]), BIST_RESULT + 12'(4 * local_of(tested[i]))), result);
      if (result[2:0] != MEM_CLEAN)
        log.error($sformatf("memory %0d: %s on the second run behind its repair", tested[i],
                            mem_result_name(result[2:0])));
    end

    // Without the repair the faults are seen again
    foreach (tested[i]) clear_spares(tested[i]);
    run_round(plans, "third run");
    report_cover("mem_soft_repair");
  endtask

  // --------------------------------------------------------------------------
  // Reset in mid-test
  // --------------------------------------------------------------------------

  task automatic mem_reset();
    group_plan_t plans[GROUPS];
    bit          unused;
    longint      frozen[MEMS];
    bit [31:0]   status;
    bit [31:0]   data;
    bit          error;
    int          cycles;
    mem_power_up();
    for (int g = 0; g < GROUPS; g++) begin
      plans[g] = plan_of(march_c_minus(), 2, 4'b0001);
      add_memory(plans, pick(g, 3, 0), MAP_SPARSE, 0, unused);
      add_memory(plans, pick(g, 3, 1), MAP_FULL_ROWS, 0, unused);
      add_memory(plans, pick(g, 1, 0), MAP_ENABLED_FAILS, 0, unused);
      write_plan(g, plans[g]);
    end
    settle_chains("before the run");
    for (int g = 0; g < GROUPS; g++)
      env.apb.write(bist_reg(g, BIST_CTRL), (32'(plans[g].repeats) << 4) |
                    (32'(plans[g].backgrounds) << 8) | 32'h1);

    // Into the spare test, the main test or the repair of the first memory
    env.wait_cycles(rng.range(500, 15000));
    env.apb.read(bist_reg(0, BIST_STATUS), status);
    if (!status[0]) log.error("group 0 not busy when the reset comes");
    log.note($sformatf("reset in phase %0d of memory %0d", status[19:16], status[12:8]));
    @(negedge env.vif.clk);
    env.vif.rst_n = 0;
    @(negedge env.vif.clk);
    for (int m = 0; m < MEMS; m++) frozen[m] = memory_state(m).accesses;
    env.wait_cycles(10);
    for (int m = 0; m < MEMS; m++)
      if (memory_state(m).accesses != frozen[m])
        log.error($sformatf("memory %0d accessed while rst_n is low", m));
    foreach (expected_repair[m]) expected_repair[m] = '0;
    check_all_ports("in reset");

    // A register access in the first cycle after the release
    env.release_reset();
    env.apb.transfer(0, bist_reg(0, BIST_STATUS), 0, data, error, 4'hF, 1);
    if (error || data != 0) log.error($sformatf("STATUS %h after reset, error %0b", data, error));
    wait_repair_done(POWERUP_LIMIT, cycles);
    check_all_ports("after the reset");
    for (int g = 0; g < GROUPS; g++) begin
      env.apb.check(bist_reg(g, BIST_CTRL), CTRL_RESET, $sformatf("group %0d CTRL after reset", g));
      env.apb.check(bist_reg(g, BIST_SUMMARY), 0, $sformatf("group %0d SUMMARY after reset", g));
      env.apb.check(bist_reg(g, BIST_FAILS), 0, $sformatf("group %0d FAILS after reset", g));
      env.apb.check(bist_reg(g, BIST_MEM_SELECT), (64'd1 << SW_CFG.mems_per_group) - 1,
                    $sformatf("group %0d MEM_SELECT after reset", g));
      for (int i = 0; i < int'(SW_CFG.mems_per_group); i++)
        if (plans[g].select[i])
          env.apb.check(bist_reg(g, BIST_RESULT + 12'(4 * i)), 0,
                        $sformatf("group %0d RESULT[%0d] after reset", g, i));
      for (int e = 0; e < 16; e++)
        env.apb.check(bist_reg(g, BIST_PROGRAM + 12'(4 * e)), (e < 6) ? MARCH_C_MINUS[e] : 0,
                      $sformatf("group %0d PROGRAM[%0d] after reset", g, e));
    end

    for (int m = 0; m < MEMS; m++)
      if (memory_state(m).accesses != frozen[m])
        log.error($sformatf("memory %0d accessed after the reset without a run", m));

    // The whole run again from the contents the reset left, the enabled
    // spare now gone
    run_round(plans, "after reset");
    report_cover("mem_reset");
  endtask

  // --------------------------------------------------------------------------
  // Repair rate over a fixed-seed campaign of random maps
  // --------------------------------------------------------------------------

  task automatic mem_campaign();
    group_plan_t plans[GROUPS];
    bit          unused;
    int          target;
    int          round = 0;
    real         rate;
    if (!$value$plusargs("MAPS=%d", target)) target = 1000;
    strict = 0;
    mem_power_up();
    while (maps < target) begin
      for (int g = 0; g < GROUPS; g++) begin
        plans[g] = plan_of(short_march(), rng.range(0, 2), random_backgrounds(1));
        for (int i = 0; i < 4; i++) begin
          add_memory(plans, pick(g, 3, i), random_kind(1, 0), 1, unused);
          add_memory(plans, pick(g, 1, i), random_kind(1, 0), 1, unused);
        end
      end
      run_round(plans, $sformatf("round %0d", round));
      round++;
    end
    report_cover("mem_campaign");
    foreach (kind_seen[k]) begin
      map_kind_e kind = map_kind_e'(k);
      log.note($sformatf("%s: %0d maps, %0d repairable, %0d repaired", kind.name(), kind_seen[k],
                         kind_repairable[k], kind_repaired[k]));
    end
    rate = (repairable_maps == 0) ? 0.0 : 100.0 * repaired_maps / repairable_maps;
    $display("MEM_REPAIR_RATE: %0d/%0d = %.2f%% of repairable maps repaired, %0d unsafe, %0d maps with fails",
             repaired_maps, repairable_maps, rate, unsafe_maps, maps);
    if (repairable_maps == 0) log.error("mem_campaign: no repairable map");
    if (rate < 99.0) log.error($sformatf("mem_campaign: repair rate %.2f%% below 99%%", rate));
    if (unsafe_maps != 0) log.error($sformatf("mem_campaign: %0d unsafe repairs", unsafe_maps));
    for (int c = MEM_CLEAN; c <= MEM_VERIFY_FAIL; c++)
      if (code_seen[c] == 0) log.error($sformatf("mem_campaign: no %s result", mem_result_name(c)));
    for (int i = 0; i < 4; i++) begin
      if (order_seen[i] == 0) log.error($sformatf("mem_campaign: address order %0d not used", i));
      if (background_seen[i] == 0) log.error($sformatf("mem_campaign: background %0d not used", i));
    end
    if (intermittent_seen == 0) log.error("mem_campaign: no intermittent fail");
    if (hidden_seen == 0) log.error("mem_campaign: no spare hidden behind an enabled one");
  endtask

endclass
