// ============================================================================
// sw_bist_hold.sv : hold handshake with a memory's functional owner
// ============================================================================

module sw_bist_hold (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        waiting,
    input  logic        running,
    input  logic        drop,
    input  logic        drop_intact,
    input  logic        hold_ack,
    input  logic [15:0] limit,
    output logic        hold,
    output logic        intact,
    output logic        granted,
    output logic        timeout,
    output logic        lost
);

  // --------------------------------------------------------------------------
  // Wait for the owner
  // --------------------------------------------------------------------------

  // One count from the first cycle of the memory's turn bounds the wait for
  // hold_ack low and the wait for its rise.
  logic [15:0] elapsed;

  // The count is one in the first cycle of the turn
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) elapsed <= 16'd1;
    else if (waiting) elapsed <= elapsed + 1'b1;
    else elapsed <= 16'd1;
  end

  assign granted = waiting && hold && hold_ack;
  assign timeout = waiting && !granted && (elapsed == limit);
  assign lost = running && hold && !hold_ack;

  // --------------------------------------------------------------------------
  // hold and intact
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold   <= 1'b0;
      intact <= 1'b0;
    end else begin
      intact <= 1'b0;
      if (drop) begin
        hold   <= 1'b0;
        intact <= hold && drop_intact;
      end else if (waiting && !hold && !hold_ack && !timeout) begin
        hold <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_rise_while_ack_low :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(hold) |-> $past(!hold_ack));
  a_intact_as_hold_falls :
  assert property (@(posedge clk) disable iff (!rst_n) intact |-> !hold && $past(hold));
  a_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) waiting |-> elapsed <= limit);
  a_lost_needs_hold :
  assert property (@(posedge clk) disable iff (!rst_n) lost |-> hold && !granted);
`endif

endmodule
