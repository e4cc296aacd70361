// ============================================================================
// tb_egress.sv : egress unit testbench top
// ============================================================================

module tb_egress;

  import tb_egress_pkg::*;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  egress_if vif (.clk(clk));

  sw_egress #(
      .CFG      (sw_build_pkg::SW_CFG),
      .ebeat_t  (sw_build_pkg::ebeat_t),
      .eunload_t(sw_build_pkg::eunload_t),
      .ecredit_t(sw_build_pkg::ecredit_t),
      .reply_t  (sw_build_pkg::reply_t)
  ) u_dut (
      .clk         (clk),
      .rst_n       (vif.rst_n),
      .in          (vif.in),
      .unload      (vif.unload),
      .reply       (vif.reply),
      .credit      (vif.credit),
      .rec_valid   (vif.rec_valid),
      .rec         (vif.rec),
      .out_valid   (vif.out_valid),
      .out_data    (vif.out_data),
      .in_use      (vif.in_use),
      .last_record (vif.last_record),
      .events      (vif.events)
  );

  // Cycle watchdog
  localparam longint WATCHDOG = 2_000_000;

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: egress bench still running after %0d cycles", WATCHDOG);
  end

  initial begin
    egress_env env;
    vif.rst_n        = 1'b0;
    vif.in           = '0;
    vif.unload       = '0;
    vif.rec_valid    = 1'b0;
    vif.rec          = '0;
    vif.reply        = '0;
    env              = new(vif);
    env.run();
    if (env.failed != 0) $fatal(1, "egress unit testbench failed");
    $finish;
  end

endmodule
