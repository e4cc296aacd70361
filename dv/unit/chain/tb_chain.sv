// ============================================================================
// tb_chain.sv : repair register chain unit testbench
// ============================================================================

module tb_chain;

  import sw_pkg::*;

  localparam sw_cfg_t CFG = sw_build_pkg::SW_CFG;
  localparam int unsigned MEMS = CFG.mems_per_group;
  localparam int unsigned MEM_W = $clog2(MEMS);
  localparam int unsigned ADDR_W = SW_MEM_ROW_W;
  localparam int unsigned WRITERS = 3;
  localparam int unsigned ELEMS = 4;
  localparam int unsigned SPARES_ALL = MEMS * ELEMS;
  localparam int unsigned WATCHDOG = 20000;

  // A collect may visit a spare up to this many cycles before the previous
  // record was presented, as the depth of its visit pipeline is not fixed.
  localparam int unsigned VISIT_SLACK = 2;

  typedef struct {
    int unsigned taken;
    int unsigned mem;
    int unsigned elem;
    bit          enable;
    int unsigned addr;
  } record_t;

  typedef struct {
    int unsigned mem;
    int unsigned elem;
    int unsigned addr;
    int unsigned shown;
  } collected_t;

  typedef sw_repair_t [MEMS-1:0] ports_t;

  // ==========================================================================
  // Pins
  // ==========================================================================

  logic                                    clk;
  logic                                    rst_n;
  logic       [WRITERS-1:0]                wr_valid;
  logic       [WRITERS-1:0]                wr_ready;
  logic       [WRITERS-1:0][    MEM_W-1:0] wr_mem;
  logic       [WRITERS-1:0][          1:0] wr_elem;
  logic       [WRITERS-1:0]                wr_enable;
  logic       [WRITERS-1:0][   ADDR_W-1:0] wr_addr;
  logic                                    busy;
  logic                                    collect_start;
  logic                                    collect_busy;
  logic                                    col_valid;
  logic                                    col_ready;
  logic       [  MEM_W-1:0]                col_mem;
  logic       [        1:0]                col_elem;
  logic       [ ADDR_W-1:0]                col_addr;
  sw_repair_t [   MEMS-1:0]                repair;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  sw_repair_chain #(
      .CFG     (CFG),
      .repair_t(sw_repair_t),
      .WRITERS (WRITERS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_mem       (wr_mem),
      .wr_elem      (wr_elem),
      .wr_enable    (wr_enable),
      .wr_addr      (wr_addr),
      .busy         (busy),
      .collect_start(collect_start),
      .collect_busy (collect_busy),
      .col_valid    (col_valid),
      .col_ready    (col_ready),
      .col_mem      (col_mem),
      .col_elem     (col_elem),
      .col_addr     (col_addr),
      .repair       (repair)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================

  int unsigned cycle_count;
  int unsigned released_at;
  int unsigned last_taken;
  bit          any_taken;
  sw_repair_t  model       [MEMS];
  record_t     pending     [$];
  ports_t      history     [$];
  int unsigned history_base;
  int          errors;
  int          taken_count [WRITERS];
  string       first_error;

  // Collect state
  collected_t  collected    [$];
  bit          collect_open;
  bit          collect_watch;
  int unsigned collect_begin;
  int unsigned collect_end;
  int unsigned ready_percent;

  function automatic void error(string text);
    if (errors < 20) $display("ERROR at cycle %0d: %s", cycle_count, text);
    if (errors == 0) first_error = text;
    errors++;
  endfunction

  function automatic void apply(record_t record);
    if (record.elem < 2) begin
      model[record.mem].row_en[record.elem]   = record.enable;
      model[record.mem].row_addr[record.elem] = record.enable ? ADDR_W'(record.addr) : '0;
    end else begin
      model[record.mem].col_en[record.elem-2] = record.enable;
      model[record.mem].col_addr[record.elem-2] =
          record.enable ? SW_MEM_COL_W'(record.addr) : '0;
    end
  endfunction

  function automatic bit spare_on(sw_repair_t port, int unsigned elem, output int unsigned addr);
    if (elem < 2) begin
      addr = port.row_addr[elem];
      return port.row_en[elem];
    end
    addr = port.col_addr[elem-2];
    return port.col_en[elem-2];
  endfunction

  // Signals are sampled at the edge that closes the cycle. A record taken in
  // cycle t shows at port m in cycle t + 2 + m.
  always @(posedge clk) begin : monitor
    record_t     keep   [$];
    ports_t      view;
    int unsigned writer;

    keep.delete();
    if (!rst_n) begin
      foreach (model[m]) model[m] = '0;
      pending.delete();
      any_taken    = 1'b0;
      collect_open = 1'b0;
      released_at  = cycle_count + 1;
      if (wr_ready !== '0) error($sformatf("wr_ready %b in reset", wr_ready));
    end else begin

      // Ports against the model
      for (int m = 0; m < MEMS; m++) begin
        if (repair[m] !== model[m])
          error($sformatf("memory %0d port %h, model %h", m, repair[m], model[m]));
        view[m] = model[m];
      end
      if (collect_watch) history.push_back(view);
      watch_collect();

      // Writer priority
      if (cycle_count == released_at) begin
        if (wr_ready !== '0) error($sformatf("wr_ready %b in the first cycle after reset", wr_ready));
      end else begin
        for (int w = 0; w < WRITERS; w++) begin
          logic expect_ready;
          expect_ready = 1'b1;
          for (int lower = 0; lower < w; lower++) if (wr_valid[lower]) expect_ready = 1'b0;
          if (wr_ready[w] !== expect_ready)
            error($sformatf("wr_ready[%0d] %b, writers valid %b", w, wr_ready[w], wr_valid));
        end
      end

      // Taken record
      writer = WRITERS;
      for (int w = WRITERS - 1; w >= 0; w--) if (wr_valid[w] && wr_ready[w]) writer = w;
      if (writer < WRITERS) begin
        record_t record;
        record.taken  = cycle_count;
        record.mem    = wr_mem[writer];
        record.elem   = wr_elem[writer];
        record.enable = wr_enable[writer];
        record.addr   = wr_addr[writer];
        pending.push_back(record);
        taken_count[writer]++;
        last_taken = cycle_count;
        any_taken  = 1'b1;
      end

      // Busy while a record is in the chain, low once every record is out
      if (any_taken && cycle_count == last_taken + 1 && busy !== 1'b1)
        error("busy low in the cycle after a record was taken");
      if (busy !== 1'b0 && (!any_taken || cycle_count > last_taken + MEMS + 2))
        error("busy with no record in the chain");

      // Records due at their port in the next cycle
      foreach (pending[n]) begin
        if (pending[n].taken + 2 + pending[n].mem == cycle_count + 1) apply(pending[n]);
        else keep.push_back(pending[n]);
      end
      pending = keep;
    end
    cycle_count++;
  end

  // ==========================================================================
  // Writers
  // ==========================================================================

  int unsigned        seed;

  // Writers whose record was taken at the edge just passed
  logic [WRITERS-1:0] taken_at_edge;

  always @(posedge clk) taken_at_edge <= wr_valid & wr_ready & {WRITERS{rst_n}};

  function automatic int unsigned draw(int unsigned limit);
    return $urandom() % limit;
  endfunction

  task automatic cycle();
    @(negedge clk);
  endtask

  task automatic reset(int unsigned length);
    rst_n = 1'b0;
    repeat (length) cycle();
    rst_n = 1'b1;
    cycle();
  endtask

  // One writer's records, each held until taken
  task automatic write_records(int unsigned writer, int unsigned count, int unsigned gap_percent,
                               bit col_only_low);
    for (int n = 0; n < count; n++) begin
      int unsigned elem;
      int unsigned waited;
      elem              = draw(ELEMS);
      wr_valid[writer]  = 1'b1;
      wr_mem[writer]    = MEM_W'(draw(MEMS));
      wr_elem[writer]   = 2'(elem);
      wr_enable[writer] = draw(4) != 0;
      wr_addr[writer]   = ADDR_W'((elem >= 2 && col_only_low) ? draw(8) : draw(1 << ADDR_W));
      waited            = 0;
      do begin
        cycle();
        waited++;
      end while (!taken_at_edge[writer] && waited <= WATCHDOG);
      if (waited > WATCHDOG) error($sformatf("watchdog: writer %0d never taken", writer));
      wr_valid[writer] = 1'b0;
      wr_mem[writer]   = MEM_W'(draw(MEMS));
      wr_addr[writer]  = ADDR_W'(draw(1 << ADDR_W));
      while (draw(100) < gap_percent) cycle();
    end
  endtask


  // ==========================================================================
  // Collect
  // ==========================================================================


  // Collected records in order, with the cycle each was first shown
  function automatic void watch_collect();
    if (col_valid === 1'b1 && collect_busy !== 1'b1) error("col_valid without collect_busy");
    if (col_valid !== 1'b1) return;
    if (collect_open) begin
      if (collected[$].mem != col_mem || collected[$].elem != col_elem ||
          collected[$].addr != col_addr)
        error("collected record changed before it was taken");
    end else begin
      collected.push_back('{mem: col_mem, elem: col_elem, addr: col_addr, shown: cycle_count});
      collect_open = 1'b1;
    end
    if (col_ready === 1'b1) collect_open = 1'b0;
  endfunction

  function automatic bit seen_in(int unsigned mem, int unsigned elem, bit enable,
                                 int unsigned addr, int unsigned low, int unsigned high);
    for (int unsigned c = low; c <= high; c++) begin
      int unsigned found_addr;
      bit          found_on;
      if (c < history_base || c - history_base >= history.size()) continue;
      found_on = spare_on(history[c-history_base][mem], elem, found_addr);
      if (found_on == enable && (!enable || found_addr == addr)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Every spare is either collected with a state it had while it could be
  // visited, or was disabled at some cycle of that span.
  function automatic void judge_collect(string label, bit idle);
    collected_t  records[$];
    int unsigned next;
    int unsigned low;
    int unsigned high;

    records = collected;
    next = 0;
    low  = collect_begin;
    for (int unsigned s = 0; s < SPARES_ALL; s++) begin
      int unsigned mem;
      int unsigned elem;
      mem  = s / ELEMS;
      elem = s % ELEMS;
      high = (next < records.size()) ? records[next].shown : collect_end;
      if (next < records.size() && records[next].mem == mem && records[next].elem == elem) begin
        if (!seen_in(mem, elem, 1'b1, records[next].addr, low, high))
          error($sformatf("%s: collected memory %0d element %0d address %0d, never held", label,
                          mem, elem, records[next].addr));
        low = (records[next].shown > VISIT_SLACK + collect_begin) ?
            records[next].shown - VISIT_SLACK : collect_begin;
        next++;
      end else if (!seen_in(mem, elem, 1'b0, 0, low, high)) begin
        error($sformatf("%s: memory %0d element %0d enabled but not collected", label, mem, elem));
      end
    end
    if (next != records.size())
      error($sformatf("%s: %0d collected records out of order or repeated", label,
                      records.size() - next));
    if (collect_end - collect_begin < 4 * MEMS)
      error($sformatf("%s: collect took %0d cycles, at least %0d", label,
                      collect_end - collect_begin, 4 * MEMS));
    if (idle) $display("%s: %0d records collected", label, records.size());
  endfunction

  task automatic collect(string label, bit idle, bit restart);
    int unsigned waited;
    collected.delete();
    history.delete();
    history_base  = cycle_count;
    collect_watch = 1'b1;
    collect_begin = cycle_count;
    collect_start = 1'b1;
    cycle();
    collect_start = 1'b0;
    waited        = 0;
    while (collect_busy !== 1'b0 && waited < WATCHDOG) begin
      col_ready = draw(100) < ready_percent;
      if (restart && waited == 2 * MEMS) collect_start = 1'b1;
      cycle();
      collect_start = 1'b0;
      waited++;
    end
    col_ready     = 1'b0;
    collect_end   = cycle_count;
    collect_watch = 1'b0;
    if (waited >= WATCHDOG) error($sformatf("%s: watchdog, collect never ended", label));
    judge_collect(label, idle);
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  int passed;
  int failed;

  task automatic verdict(string label);
    repeat (MEMS + 4) cycle();
    if (errors == 0) begin
      passed++;
      $display("PASS %s", label);
    end else begin
      failed++;
      $display("FAIL %s: %0d errors, first: %s", label, errors, first_error);
    end
    errors = 0;
  endtask

  task automatic idle_writers();
    wr_valid  = '0;
    wr_mem    = '0;
    wr_elem   = '0;
    wr_enable = '0;
    wr_addr   = '0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("repair chain testbench: %0d memories, seed %0d", MEMS, seed);
    idle_writers();
    collect_start = 1'b0;
    col_ready     = 1'b0;
    ready_percent = 100;

    // A falling edge, so that the asynchronous reset takes the random state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    cycle();

    // Reset and single records
    reset(3);
    for (int w = 0; w < WRITERS; w++) write_records(w, 8, 50, 1'b1);
    verdict("single records from each writer");

    // Fuse writer against the analysis writer
    fork
      write_records(0, 40, 30, 1'b0);
      write_records(1, 40, 10, 1'b0);
      write_records(2, 20, 10, 1'b0);
    join
    verdict("fuse and analysis writers in the same cycles");

    // Collect of a settled chain
    write_records(0, 3 * MEMS, 0, 1'b1);
    repeat (MEMS + 4) cycle();
    ready_percent = 100;
    collect("collect while idle, output always ready", 1'b1, 1'b0);
    verdict("collect while idle");
    ready_percent = 40;
    collect("collect while idle, output stalled", 1'b1, 1'b0);
    verdict("collect while idle with backpressure");

    // Collect during a broadcast
    ready_percent = 70;
    fork
      collect("collect during a broadcast", 1'b0, 1'b0);
      write_records(0, 3 * MEMS, 20, 1'b1);
      write_records(1, 2 * MEMS, 40, 1'b1);
    join
    verdict("collect during a broadcast");

    ready_percent = 100;
    fork
      collect("collect during a broadcast, output ready", 1'b0, 1'b0);
      write_records(1, 4 * MEMS, 0, 1'b1);
    join
    verdict("collect during a back-to-back broadcast");

    // A second start is ignored
    ready_percent = 60;
    collect("collect with a second start", 1'b0, 1'b1);
    verdict("collect start while a collect runs");

    // Reset in mid-broadcast and mid-collect
    fork
      begin
        fork
          collect("collect cut by reset", 1'b0, 1'b0);
          write_records(0, 4 * MEMS, 0, 1'b1);
        join_none
        repeat (MEMS + 5) cycle();
        disable fork;
        idle_writers();
        col_ready     = 1'b0;
        collect_watch = 1'b0;
        reset(2);
      end
    join
    for (int m = 0; m < MEMS; m++)
      if (repair[m] !== '0) error($sformatf("memory %0d port %h after reset", m, repair[m]));
    if (collect_busy !== 1'b0 || col_valid !== 1'b0) error("collect still running after reset");
    write_records(2, 1, 0, 1'b1);
    verdict("reset in mid-broadcast and mid-collect");

    // Record in the first cycle after reset
    wr_valid[1] = 1'b1;
    wr_mem[1]   = '0;
    wr_elem[1]  = 2'd0;
    wr_enable[1] = 1'b1;
    wr_addr[1]  = ADDR_W'(5);
    rst_n       = 1'b0;
    cycle();
    rst_n = 1'b1;
    cycle();
    cycle();
    wr_valid[1] = 1'b0;
    verdict("record offered through reset and its first cycle");

    $display("taken records: fuse %0d, analysis %0d, registers %0d", taken_count[0],
             taken_count[1], taken_count[2]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "repair chain testbench failed");
    $finish;
  end

endmodule
