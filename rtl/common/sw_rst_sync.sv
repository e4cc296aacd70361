// ============================================================================
// sw_rst_sync.sv : reset synchronizer, asynchronous assert
// ============================================================================

module sw_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  logic [STAGES-1:0] stage;

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      stage <= '0;
    end else begin
      stage <= {stage[STAGES-2:0], 1'b1};
    end
  end

`ifndef SYNTHESIS
  // A simulation that starts with the output low gives the flops behind it
  // no falling edge, so they would keep their start values until the first
  // clock edge. The output is held high through the active region of time 0
  // and drops with the nonblocking update, when every process is waiting.
  logic power_up;

  initial begin
    power_up = 1'b1;
    power_up <= 1'b0;
  end

  assign rst_n_out = stage[STAGES-1] | power_up;

  a_release_sync :
  assert property (@(posedge clk) $rose(rst_n_out) |-> $past(rst_n_in));
`else
  assign rst_n_out = stage[STAGES-1];
`endif

endmodule
