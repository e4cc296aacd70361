// ============================================================================
// tb_bira_late.sv : BIRA testbench with fails during allocation
// ============================================================================

module tb_bira_late;

  tb_bira #(.LATE_ONLY(1'b1)) u_bench ();

endmodule
