// ============================================================================
// tb_psn.sv : top-level testbench of the scan path
// ============================================================================

module tb_psn;

  timeunit 1ns; timeprecision 1ps;

  import sw_pkg::*;
  import sw_build_pkg::*;
  import sw_tb_pkg::*;

  // --------------------------------------------------------------------------
  // Clocks and design
  // --------------------------------------------------------------------------

  logic clk = 1'b0;

  always #6.25 clk = ~clk;

  sw_tb_if bus (.clk(clk));
  sw_tap_if tap_pins ();

  sw_mem_req_t [MEMS-1:0] mem_req;
  sw_mem_rsp_t [MEMS-1:0] mem_rsp;
  fuse_req_t              fuse_req;
  fuse_rsp_t              fuse_rsp;
  logic                   fuse_cut;

  sw_psn dut (
      .clk          (clk),
      .rst_n        (bus.rst_n),
      .tck          (tap_pins.tck),
      .trst_n       (tap_pins.trst_n),
      .tms          (tap_pins.tms),
      .tdi          (tap_pins.tdi),
      .tdo          (tap_pins.tdo),
      .tdo_en       (tap_pins.tdo_en),
      .pkt_in_valid (bus.pkt_in_valid),
      .pkt_in_data  (bus.pkt_in_data),
      .pkt_out_valid(bus.pkt_out_valid),
      .pkt_out_data (bus.pkt_out_data),
      .apb_req      (bus.apb_req),
      .apb_rsp      (bus.apb_rsp),
      .core_req     (bus.core_req),
      .core_rsp     (bus.core_rsp),
      .mem_req      (mem_req),
      .mem_rsp      (mem_rsp),
      .repair       (bus.repair),
      .fuse_req     (fuse_req),
      .fuse_rsp     (fuse_rsp),
      .axi_req      (bus.axi_req),
      .axi_rsp      (bus.axi_rsp),
      .irq          (bus.irq),
      .repair_done  (bus.repair_done),
      .repair_fail  (bus.repair_fail)
  );

  // Reset with the design, as the AXI4 port requires
  sw_axi_mem_model memory (
      .clk    (clk),
      .rst_n  (bus.rst_n),
      .axi_req(bus.axi_req),
      .axi_rsp(bus.axi_rsp)
  );

  // --------------------------------------------------------------------------
  // Memories and eFuse array
  // --------------------------------------------------------------------------

  // Geometry class is the memory index mod 4, as the memory path expects
  for (genvar m = 0; m < MEMS; m++) begin : g_memory
    sw_mem_model #(
        .CFG      (SW_CFG),
        .MEM_ID   (m),
        .mem_req_t(sw_mem_req_t),
        .mem_rsp_t(sw_mem_rsp_t),
        .repair_t (sw_repair_t)
    ) u_memory (
        .clk   (clk),
        .req   (mem_req[m]),
        .rsp   (mem_rsp[m]),
        .repair(bus.repair[m])
    );
  end

  // Blank image at the slowest read latency that the fuse controller allows
  sw_efuse_model #(
      .CFG             (SW_CFG),
      .fuse_req_t      (fuse_req_t),
      .fuse_rsp_t      (fuse_rsp_t),
      .MAX_READ_LATENCY(150)
  ) u_efuse (
      .clk  (clk),
      .rst_n(bus.rst_n),
      .req  (fuse_req),
      .rsp  (fuse_rsp),
      .cut  (fuse_cut)
  );

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------

  tb_env       env;
  tb_test_base tests;
  string       test_name;
  int          seed;
  longint      watchdog;
  bit          done;

  localparam int unsigned MEMORY_WORDS = 1 << 20;

  task automatic finish_test(string reason = "");
    done = 1;
    if (reason != "") env.log.error(reason);
    $display("RECORD FRAMES: %0d", env.board.record_frames);
    $display(
        "SUMMARY: %0d cycles, %0d egress frames, %0d records, %0d captures, %0d shifts of node 0",
        env.cycle, env.board.frames_checked, env.board.matched.size(), env.model.captures_done,
        env.cores.shift_total[0]);
    if (env.log.errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %s (%0d errors)", test_name, env.log.first_error, env.log.errors);
      $fatal(1, "test failed");
    end
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = int'($urandom() % 100000);
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 4_000_000;
    void'($urandom(seed));
    $display("TEST %s seed %0d build W=%0d nodes=%0d", test_name, seed, W, NODES);
    // A real falling edge, so the asynchronous reset acts before the first clock edge
    // even when the random initial state already holds rst_n low
    tap_pins.tck = 1'b0;
    tap_pins.tms = 1'b1;
    tap_pins.tdi = 1'b0;
    tap_pins.trst_n = 1'b1;
    bus.rst_n = 1'b1;
    #1;
    tap_pins.trst_n = 1'b0;
    bus.rst_n = 1'b0;
    env = new(bus, test_name, seed, tap_pins);
    memory.store = new(0, MEMORY_WORDS);
    env.source.store = memory.store;
    // Exactly one test object is built, here. Every object built advances this
    // thread's random state, which later randomize() and $urandom calls draw from.
    tests = tb_test_registry::create(env, test_name);
    env.board.debug = $test$plusargs("DEBUG");
    env.model.debug = env.board.debug;
    #100 tap_pins.trst_n = 1'b1;
    if (tests != null) tests.run(test_name);
    finish_test();
  end

  // Every falling edge: sample the design, then drive it
  always @(negedge clk) begin
    if (env != null && !done) begin
      env.step();
      if (env.cycle > watchdog) finish_test($sformatf("watchdog after %0d cycles", watchdog));
    end
  end

  // TCK runs free with TMS high until a test takes the TAP pins
  always #25 if (env == null || !env.tap_driven) tap_pins.tck = ~tap_pins.tck;

  // TDO and its enable move on the falling edge of TCK only
  always @(tap_pins.tdo or tap_pins.tdo_en) begin
    if (env != null && !done && env.tap_driven && tap_pins.trst_n === 1'b1 && tap_pins.tck === 1'b1)
      env.log.error("tdo or tdo_en changed while TCK was high");
  end

  // --------------------------------------------------------------------------
  // Repair ports
  // --------------------------------------------------------------------------

  // An enabled spare holds an address inside its memory, a disabled one reads
  // zero, and reset disables every spare.
  for (genvar m = 0; m < MEMS; m++) begin : g_repair_check
    localparam int unsigned ROWS = int'(SW_CFG.geom_rows[m%4]);
    localparam int unsigned COLS = int'(SW_CFG.geom_cols[m%4]);
    for (genvar s = 0; s < 2; s++) begin : g_spare
      a_row_addr :
      assert property (@(posedge clk)
          (bus.repair[m].row_en[s] ? int'(bus.repair[m].row_addr[s]) < ROWS
                                   : bus.repair[m].row_addr[s] == '0));
      a_col_addr :
      assert property (@(posedge clk)
          (bus.repair[m].col_en[s] ? int'(bus.repair[m].col_addr[s]) < COLS
                                   : bus.repair[m].col_addr[s] == '0));
    end
    a_reset :
    assert property (@(posedge clk) !bus.rst_n |-> bus.repair[m] == '0);
  end

  // --------------------------------------------------------------------------
  // Pin checks
  // --------------------------------------------------------------------------

  // The eFuse model cuts a burn only when a test arms it
  always @(negedge clk) begin
    if (bus.rst_n && env != null && !done) begin
      if (fuse_cut !== 1'b0 && sw_efuse_pkg::state.cut_burn < 0)
        env.log.error("eFuse burn cut without a test asking for it");
      while (sw_efuse_pkg::state.problems.size() > 0)
        env.log.error({"eFuse port: ", sw_efuse_pkg::state.problems.pop_front()});
      if (!env.tap_driven && tap_pins.tdo_en !== 1'b0)
        env.log.error("tdo_en high while the TAP is held in Test-Logic-Reset");
    end
    if (env != null && !done)
      while (sw_mem_fault_pkg::mem_owner::problems.size() > 0)
        env.log.error({"owner of ", sw_mem_fault_pkg::mem_owner::problems.pop_front()});
  end

  // --------------------------------------------------------------------------
  // Hold handshake
  // --------------------------------------------------------------------------

  // One memory of a group at a time holds hold high
  for (genvar g = 0; g < GROUPS; g++) begin : g_hold_check
    logic [SW_CFG.mems_per_group-1:0] holds;
    for (genvar i = 0; i < SW_CFG.mems_per_group; i++) begin : g_member
      assign holds[i] = mem_req[g*SW_CFG.mems_per_group+i].hold;
    end
    a_one_hold :
    assert property (@(posedge clk) disable iff (!bus.rst_n) $onehot0(holds));
  end

endmodule
