// ============================================================================
// tb_spare_order_tests.svh : spare row order after redundancy analysis
// ============================================================================

class tb_spare_order_tests extends tb_mem_tests;

  // --------------------------------------------------------------------------
  // Map, program and fuse registers
  // --------------------------------------------------------------------------

  // Row 179 fails first (in r0), row 58 later (in r1)
  localparam int        EARLY_ROW      = 179;
  localparam int        LATE_ROW       = 58;

  // up(w0, r0); up(w1, r1)
  localparam bit [31:0] ELEMENT_ZERO   = 32'h0000_0102;
  localparam bit [31:0] ELEMENT_ONE    = 32'h0000_0B02;

  localparam bit [11:0] FUSE_CTRL      = 12'h000;
  localparam bit [31:0] CTRL_PROGRAM   = 32'h2;
  localparam int        FUSE_LATENCY   = 4;
  localparam int        PROGRAM_LIMIT  = 60000;

  function new(tb_env env);
    super.new(env);
  endfunction

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------

  task automatic run(string name);
    case (name)
      "spare_row_order": spare_row_order();
      default: log.error($sformatf("test %s is not a spare order test", name));
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Steps
  // --------------------------------------------------------------------------

  function void stuck_row(int memory, int row, bit value);
    sw_mem_fault_pkg::fault_t fault;
    fault.kind = sw_mem_fault_pkg::FAULT_STUCK;
    fault.value = value;
    fault.aggressor = '{sw_mem_fault_pkg::SPACE_MAIN, 0, 0, 0, 0};
    fault.rise = 1'b0;
    fault.pattern = '0;
    for (int c = 0; c < geom_cols(memory); c++) begin
      for (int b = 0; b < 16; b++) begin
        fault.victim = fault_cell(sw_mem_fault_pkg::SPACE_MAIN, 0, row, c, b);
        memory_state(memory).faults.push_back(fault);
      end
    end
  endfunction

  function tb_march row_march();
    bit [31:0] words[MEM_ELEMENTS];
    tb_march march = new();
    foreach (words[e]) words[e] = 0;
    words[0] = ELEMENT_ZERO;
    words[1] = ELEMENT_ONE;
    march.load(words);
    return march;
  endfunction

  // Records of the one insertion that a run wrote at header_word, read from
  // copy A and copy B of the array
  function void burned_records(int header_word, output tb_fuse_record_t records[$],
                               output string problem);
    sw_efuse_pkg::efuse_state die = sw_efuse_pkg::state;
    int half = FUSE_WORDS / 2;
    bit [55:0] header;
    bit [55:0] data;
    bit [55:0] other;
    bit [55:0] words[$];
    records.delete();
    problem = "";
    for (int copy = 0; copy < 2; copy++) begin
      if (tb_fuse_code::decode(die.read_value(copy * half + header_word), header)
          == WORD_UNCORRECTABLE || !tb_fuse_code::header_valid(header, header_word, half)) begin
        problem = $sformatf("copy %s has no valid header at word %0d", copy ? "B" : "A",
                            header_word);
        return;
      end
    end
    for (int i = 1; i <= tb_fuse_code::count_of(header); i++) begin
      if (tb_fuse_code::decode(die.read_value(header_word + i), data) == WORD_UNCORRECTABLE) begin
        problem = $sformatf("data word %0d of copy A is uncorrectable", header_word + i);
        return;
      end
      if (tb_fuse_code::decode(die.read_value(half + header_word + i), other) == WORD_UNCORRECTABLE
          || other != data) begin
        problem = $sformatf("data word %0d differs between the copies", header_word + i);
        return;
      end
      words.push_back(data);
      for (int r = 0; r < 2; r++) begin
        bit [19:0] packed_record = data[20*r+:20];
        tb_fuse_record_t record;
        if (!packed_record[19]) continue;
        record.memory  = int'(packed_record[18:11]);
        record.spare   = int'(packed_record[10:9]);
        record.address = int'(packed_record[8:0]);
        records.push_back(record);
      end
    end
    if (header[31:0] != tb_fuse_code::crc(words))
      problem = $sformatf("header CRC 0x%08h, the data words give 0x%08h", header[31:0],
                          tb_fuse_code::crc(words));
  endfunction

  // --------------------------------------------------------------------------
  // Two full rows, the higher one failing first
  // --------------------------------------------------------------------------

  task automatic spare_row_order();
    group_plan_t plans[GROUPS];
    sw_repair_t expected = '0;
    tb_fuse_record_t records[$];
    int group = rng.range(0, GROUPS - 1);
    int memory = pick(group, 1, 0);
    int rows_seen[2] = '{-1, -1};
    bit [31:0] status;
    bit [31:0] info;
    string problem;
    int header_word;
    int waited = 0;

    if (geom_rows(memory) != 256 || geom_cols(memory) != 4)
      log.error($sformatf("memory %0d is %0dx%0d, not 256x4", memory, geom_rows(memory),
                          geom_cols(memory)));
    $display("SPARE_ORDER: group %0d memory %0d, row %0d stuck at 1, row %0d stuck at 0", group,
             memory, EARLY_ROW, LATE_ROW);
    sw_efuse_pkg::state.set_latency(FUSE_LATENCY);
    mem_power_up();
    stuck_row(memory, EARLY_ROW, 1'b1);
    stuck_row(memory, LATE_ROW, 1'b0);

    // Destructive run over this memory alone
    foreach (plans[g]) plans[g] = plan_of(null, 3, 4'h1);
    plans[group].march = row_march();
    plans[group].select = 32'(1) << local_of(memory);
    map_kind[memory] = MAP_FULL_ROWS;
    run_round(plans, "two full rows");

    // Lowest address to the lowest spare index
    expected.row_en[0] = 1'b1;
    expected.row_addr[0] = 9'(LATE_ROW);
    expected.row_en[1] = 1'b1;
    expected.row_addr[1] = 9'(EARLY_ROW);
    check_ports(memory, expected, "repair port after the run");
    env.apb.check(bist_reg(group, BIST_REPAIR + 12'(4 * local_of(memory))), repair_word(expected),
                  "REPAIR after the run");
    env.apb.check(bist_reg(group, BIST_RESULT + 12'(4 * local_of(memory))),
                  (32'(2 * geom_cols(memory)) << 8) | CODE_REPAIRED,
                  "RESULT after the run");

    // Programming run on the blank array
    env.apb.write(FUSE_BASE + 20'(FUSE_CTRL), CTRL_PROGRAM);
    do begin
      env.apb.read(FUSE_BASE + 20'(FUSE_STATUS), status);
      waited++;
    end while (status[0] && waited < PROGRAM_LIMIT / 8);
    if (status[0] || !status[3] || status[4] || status[5])
      log.error($sformatf("fuse STATUS 0x%08h after PROGRAM", status));
    env.apb.read(FUSE_BASE + 20'(12'h018), info);
    header_word = int'(info[31:24]);
    if (header_word != 0) log.error($sformatf("insertion header at word %0d of a blank array",
                                              header_word));
    burned_records(header_word, records, problem);
    if (problem != "") log.error({"burned image: ", problem});
    if (records.size() != 2) log.error($sformatf("%0d records burned, expected 2", records.size()));
    foreach (records[r]) begin
      $display("SPARE_ORDER: burned memory %0d spare %0d address %0d", records[r].memory,
               records[r].spare, records[r].address);
      if (records[r].memory != memory || records[r].spare > 1)
        log.error($sformatf("burned record for memory %0d spare %0d", records[r].memory,
                            records[r].spare));
      else rows_seen[records[r].spare] = records[r].address;
    end
    if (rows_seen[0] != LATE_ROW || rows_seen[1] != EARLY_ROW)
      log.error($sformatf(
                "burned spare row 0 = row %0d, spare row 1 = row %0d, expected %0d and %0d",
                rows_seen[0], rows_seen[1], LATE_ROW, EARLY_ROW));

    memory_state(memory).clear_faults();
  endtask
endclass
