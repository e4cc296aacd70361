// ============================================================================
// tb_fuse.sv : fuse controller unit testbench top
// ============================================================================

module tb_fuse;

  import sw_pkg::*;
  import tb_fuse_pkg::*;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  fuse_if #(
      .GROUPS (GROUPS),
      .LOCAL_W(LOCAL_W),
      .ADDR_W (SW_MEM_ROW_W)
  ) vif (
      .clk(clk)
  );

  // --------------------------------------------------------------------------
  // Design and array
  // --------------------------------------------------------------------------

  sw_build_pkg::fuse_req_t fuse_req;
  sw_build_pkg::fuse_rsp_t fuse_rsp;

  sw_fuse_ctrl #(
      .CFG       (CFG),
      .fuse_req_t(sw_build_pkg::fuse_req_t),
      .fuse_rsp_t(sw_build_pkg::fuse_rsp_t),
      .cfg_req_t (sw_cfg_req_t),
      .cfg_rsp_t (sw_cfg_rsp_t)
  ) u_dut (
      .clk             (clk),
      .rst_n           (vif.rst_n),
      .fuse_req        (fuse_req),
      .fuse_rsp        (fuse_rsp),
      .rec_valid       (vif.rec_valid),
      .rec_ready       (vif.rec_ready),
      .rec_mem         (vif.rec_mem),
      .rec_elem        (vif.rec_elem),
      .rec_addr        (vif.rec_addr),
      .collect_start   (vif.collect_start),
      .collect_busy    (vif.collect_busy),
      .col_valid       (vif.col_valid),
      .col_ready       (vif.col_ready),
      .col_mem         (vif.col_mem),
      .col_elem        (vif.col_elem),
      .col_addr        (vif.col_addr),
      .cfg_req         (vif.cfg_req),
      .cfg_rsp         (vif.cfg_rsp),
      .transparent_busy(vif.transparent_busy),
      .load_done       (vif.load_done),
      .load_fail       (vif.load_fail),
      .irq             (vif.irq)
  );

  sw_efuse_model #(
      .CFG             (CFG),
      .fuse_req_t      (sw_build_pkg::fuse_req_t),
      .fuse_rsp_t      (sw_build_pkg::fuse_rsp_t),
      .MAX_READ_LATENCY(SLOW_LATENCY)
  ) u_efuse (
      .clk  (clk),
      .rst_n(vif.rst_n),
      .req  (fuse_req),
      .rsp  (fuse_rsp),
      .cut  (vif.cut)
  );

  // --------------------------------------------------------------------------
  // Register view in every cycle
  // --------------------------------------------------------------------------

  // A register read samples once every few cycles, so it can miss a field
  // that lags BUSY by a cycle. These show what a read would return in each
  // cycle.
  always_comb begin
    vif.status_now = '0;
    vif.status_now[ST_BUSY]         = u_dut.u_regs.busy;
    vif.status_now[ST_LOAD_DONE]    = u_dut.u_regs.load_done;
    vif.status_now[ST_LOAD_FAIL]    = u_dut.u_regs.load_fail;
    vif.status_now[ST_PROGRAM_DONE] = u_dut.u_regs.program_done;
    vif.status_now[ST_PROGRAM_FAIL] = u_dut.u_regs.program_fail;
    vif.status_now[ST_FULL]         = u_dut.u_regs.full;
    vif.status_now[ST_IMAGE_VALID]  = u_dut.u_regs.image_valid;
    vif.status_now[ST_FALLBACK]     = |u_dut.u_regs.load_info[23:16];
    vif.status_now[15:8]            = u_dut.u_regs.next_free;
    vif.program_info_now            = u_dut.u_regs.program_info;
  end

  // --------------------------------------------------------------------------
  // Cycle count and watchdog
  // --------------------------------------------------------------------------

  initial vif.cycle = 0;

  always @(posedge clk) begin
    vif.cycle <= vif.cycle + 1;
    if (vif.cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", vif.cycle);
  end

  // --------------------------------------------------------------------------
  // Test program
  // --------------------------------------------------------------------------

  initial begin
    fuse_env env;
    vif.rst_n            = 1'b0;
    vif.cfg_req          = '0;
    vif.transparent_busy = 1'b0;
    vif.rec_ready        = '0;
    vif.collect_busy     = '0;
    vif.col_valid        = '0;
    vif.col_mem          = '0;
    vif.col_elem         = '0;
    vif.col_addr         = '0;
    void'($urandom(32'(tb_seed())));
    wait (sw_efuse_pkg::state != null);
    env = new(vif);
    env.run_all();
    $display("%0d passed, %0d failed", env.passed, env.failed);
    if (env.failed != 0) $fatal(1, "fuse unit tests failed");
    $finish;
  end

  function automatic int tb_seed();
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    return seed;
  endfunction

endmodule
