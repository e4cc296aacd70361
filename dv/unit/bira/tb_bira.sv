// ============================================================================
// tb_bira.sv : BIRA unit testbench top
// ============================================================================

module tb_bira #(
    parameter bit LATE_ONLY = 1'b0
);

  import tb_bira_pkg::*;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  bira_if vif (.clk(clk));

  sw_bira #(
      .CFG     (sw_build_pkg::SW_CFG),
      .repair_t(sw_pkg::sw_repair_t)
  ) u_dut (
      .clk       (clk),
      .rst_n     (vif.rst_n),
      .start     (vif.start),
      .rows      (vif.rows),
      .cols      (vif.cols),
      .row_avail (vif.row_avail),
      .col_avail (vif.col_avail),
      .applied   (vif.applied),
      .fail_valid(vif.fail_valid),
      .fail_row  (vif.fail_row),
      .fail_col  (vif.fail_col),
      .test_done (vif.test_done),
      .busy      (vif.busy),
      .done      (vif.done),
      .result    (vif.result),
      .rec       (vif.rec)
  );

  initial begin
    bira_env env;
    vif.rst_n      = 1'b0;
    vif.start      = 1'b0;
    vif.rows       = '0;
    vif.cols       = '0;
    vif.row_avail  = '0;
    vif.col_avail  = '0;
    vif.applied    = '0;
    vif.fail_valid = 1'b0;
    vif.fail_row   = '0;
    vif.fail_col   = '0;
    vif.test_done  = 1'b0;
    env            = new(vif);
    env.late_only  = LATE_ONLY;
    env.run();
    if (env.failed != 0) $fatal(1, "BIRA unit testbench failed");
    $finish;
  end

endmodule
