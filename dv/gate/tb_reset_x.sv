// ============================================================================
// tb_reset_x.sv : control outputs known after reset from X
// ============================================================================

module tb_reset_x;

  timeunit 1ns; timeprecision 1ps;

  import sw_pkg::*;
  import sw_build_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  localparam int unsigned SYNC_STAGES  = 2;
  localparam int unsigned HOLD_CYCLES  = 32;
  localparam int unsigned CHECK_CYCLES = 4000;
  localparam int unsigned SECOND_DELAY = 600;

  // --------------------------------------------------------------------------
  // Clocks, resets and idle inputs
  // --------------------------------------------------------------------------

  logic clk = 1'b0;
  logic tck = 1'b0;
  logic clocks_on = 1'b0;
  logic rst_n;
  logic trst_n;

  always #6.25 if (clocks_on) clk = ~clk;
  always #25 if (clocks_on) tck = ~tck;

  logic                    tdo;
  logic                    tdo_en;
  logic                    pkt_out_valid;
  logic [       W-1:0]     pkt_out_data;
  sw_apb_rsp_t             apb_rsp;
  core_req_t   [NODES-1:0] core_req;
  sw_mem_req_t [ MEMS-1:0] mem_req;
  sw_repair_t  [ MEMS-1:0] repair;
  fuse_req_t               fuse_req;
  fuse_rsp_t               fuse_rsp;
  sw_axi_req_t             axi_req;
  logic                    irq;
  logic                    repair_done;
  logic                    repair_fail;
  logic                    fuse_cut;

  // TMS high keeps the TAP in Test-Logic-Reset
  sw_psn dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .tck          (tck),
      .trst_n       (trst_n),
      .tms          (1'b1),
      .tdi          (1'b0),
      .tdo          (tdo),
      .tdo_en       (tdo_en),
      .pkt_in_valid (1'b0),
      .pkt_in_data  ('0),
      .pkt_out_valid(pkt_out_valid),
      .pkt_out_data (pkt_out_data),
      .apb_req      ('0),
      .apb_rsp      (apb_rsp),
      .core_req     (core_req),
      .core_rsp     ('0),
      .mem_req      (mem_req),
      .mem_rsp      ('0),
      .repair       (repair),
      .fuse_req     (fuse_req),
      .fuse_rsp     (fuse_rsp),
      .axi_req      (axi_req),
      .axi_rsp      ('0),
      .irq          (irq),
      .repair_done  (repair_done),
      .repair_fail  (repair_fail)
  );

  // Blank fuse image, so the power-up load runs inside the window
  sw_efuse_model #(
      .CFG             (SW_CFG),
      .fuse_req_t      (fuse_req_t),
      .fuse_rsp_t      (fuse_rsp_t),
      .MAX_READ_LATENCY(150)
  ) u_efuse (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (fuse_req),
      .rsp  (fuse_rsp),
      .cut  (fuse_cut)
  );

  // --------------------------------------------------------------------------
  // Control outputs
  // --------------------------------------------------------------------------

  int unsigned errors;
  int unsigned checks;
  int unsigned unknown_before_reset;

  function automatic void expect_known(logic value, string name, string phase);
    checks++;
    if ($isunknown(value)) begin
      errors++;
      if (errors <= 20) $error("%s is %b %s", name, value, phase);
    end
  endfunction

  // Every valid, ready, request, enable, select, capture and interrupt of clk
  function automatic void check_clk_domain(string phase);
    expect_known(irq, "irq", phase);
    expect_known(pkt_out_valid, "pkt_out_valid", phase);
    expect_known(apb_rsp.pready, "apb_rsp.pready", phase);
    expect_known(apb_rsp.pslverr, "apb_rsp.pslverr", phase);
    for (int n = 0; n < NODES; n++) begin
      expect_known(core_req[n].shift, $sformatf("core_req[%0d].shift", n), phase);
      expect_known(core_req[n].capture_req, $sformatf("core_req[%0d].capture_req", n), phase);
    end
    for (int m = 0; m < MEMS; m++) begin
      expect_known(mem_req[m].en, $sformatf("mem_req[%0d].en", m), phase);
      expect_known(mem_req[m].we, $sformatf("mem_req[%0d].we", m), phase);
      expect_known(^mem_req[m].spare_sel, $sformatf("mem_req[%0d].spare_sel", m), phase);
      for (int s = 0; s < SW_SPARES; s++) begin
        expect_known(repair[m].row_en[s], $sformatf("repair[%0d].row_en[%0d]", m, s), phase);
        expect_known(repair[m].col_en[s], $sformatf("repair[%0d].col_en[%0d]", m, s), phase);
      end
    end
    expect_known(fuse_req.read, "fuse_req.read", phase);
    expect_known(fuse_req.burn, "fuse_req.burn", phase);
    expect_known(axi_req.arvalid, "axi_req.arvalid", phase);
    expect_known(axi_req.rready, "axi_req.rready", phase);
    expect_known(repair_done, "repair_done", phase);
    expect_known(repair_fail, "repair_fail", phase);
  endfunction

  function automatic void check_tck_domain(string phase);
    expect_known(tdo_en, "tdo_en", phase);
  endfunction

  // --------------------------------------------------------------------------
  // Checkers
  // --------------------------------------------------------------------------

  // Each domain is checked from the first cycle after its synchronizer has
  // released, at every falling edge, to the end of the run.
  bit          clk_checking;
  bit          tck_checking;
  int unsigned clk_edges_after_release;
  int unsigned tck_edges_after_release;

  always @(posedge clk) if (rst_n === 1'b1) clk_edges_after_release++;
  always @(posedge tck) if (trst_n === 1'b1) tck_edges_after_release++;

  always @(negedge clk) begin
    if (clk_edges_after_release >= SYNC_STAGES) begin
      clk_checking = 1'b1;
      check_clk_domain($sformatf("%0d clk cycles after rst_n rose", clk_edges_after_release));
    end
  end

  always @(negedge tck) begin
    if (tck_edges_after_release >= SYNC_STAGES) begin
      tck_checking = 1'b1;
      check_tck_domain($sformatf("%0d tck cycles after trst_n rose", tck_edges_after_release));
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  task automatic release_clk_reset();
    @(negedge clk);
    rst_n = 1'b1;
    $display("[%0t] rst_n released", $time);
  endtask

  task automatic release_tck_reset();
    @(negedge tck);
    trst_n = 1'b1;
    $display("[%0t] trst_n released", $time);
  endtask

  initial begin
    bit tap_first;
    tap_first = $test$plusargs("TAP_FIRST");

    // Both resets high and the clocks stopped, so the netlist still holds X
    rst_n  = 1'b1;
    trst_n = 1'b1;
    #2;
    unknown_before_reset = 0;
    for (int n = 0; n < NODES; n++) unknown_before_reset += $isunknown(core_req[n].shift);
    unknown_before_reset += $isunknown(pkt_out_valid) + $isunknown(apb_rsp.pready)
        + $isunknown(axi_req.arvalid) + $isunknown(irq) + $isunknown(tdo_en);
    $display("[%0t] %0d control outputs unknown before reset", $time, unknown_before_reset);
    if (unknown_before_reset == 0) begin
      $error("no control output is unknown before reset, so the run did not start from X");
      errors++;
    end

    // Hold both resets with the clocks running
    rst_n  = 1'b0;
    trst_n = 1'b0;
    #2 clocks_on = 1'b1;
    repeat (HOLD_CYCLES) @(posedge clk);

    if (tap_first) begin
      release_tck_reset();
      repeat (SECOND_DELAY) @(posedge clk);
      release_clk_reset();
    end else begin
      release_clk_reset();
      repeat (SECOND_DELAY) @(posedge clk);
      release_tck_reset();
    end

    wait (clk_checking && tck_checking);
    repeat (CHECK_CYCLES) @(posedge clk);
    @(negedge clk);

    $display("SUMMARY: %0d checks, %0d unknown, repair_done %b, repair_fail %b", checks, errors,
             repair_done, repair_fail);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED reset_x");
      $finish;
    end else begin
      $display("TEST FAILED reset_x: %0d unknown control outputs", errors);
      $fatal(1, "test failed");
    end
  end

endmodule
