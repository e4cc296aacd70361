// ============================================================================
// sw_tap_mailbox.sv : segment-insertion bit with its mailbox
// ============================================================================

module sw_tap_mailbox
  import sw_pkg::*;
#(
    parameter  int unsigned                 OFFSET_W = SW_NODE_SPAN_W,
    parameter  logic        [SW_ADDR_W-1:0] BASE     = '0,
    localparam int unsigned                 DATA_W   = 32,
    localparam int unsigned                 CRC_W    = 8,
    localparam int unsigned                 SEG_W    = 2 + OFFSET_W + DATA_W
) (
    input  logic                 tck,
    input  logic                 trst_n,
    input  logic                 clear,
    input  logic                 capture,
    input  logic                 shift,
    input  logic                 update,
    input  logic                 si,
    output logic                 so,
    input  logic                 clk_in_reset,
    output logic                 busy,
    output logic                 req_write,
    output logic [SW_ADDR_W-1:0] req_addr,
    output logic [   DATA_W-1:0] req_data,
    input  logic                 result_load,
    input  logic                 result_lost,
    input  logic                 result_err,
    input  logic [    CRC_W-1:0] result_crc,
    input  logic [   DATA_W-1:0] result_data
);

  // --------------------------------------------------------------------------
  // Segment fields, counted from the TDO end
  // --------------------------------------------------------------------------

  localparam int unsigned GO_BIT = 0;
  localparam int unsigned WRITE_BIT = 1;
  localparam int unsigned ADDR_LSB = 2;
  localparam int unsigned DATA_LSB = ADDR_LSB + OFFSET_W;
  localparam int unsigned RESET_BIT = CRC_W;
  localparam int unsigned LOST_BIT = CRC_W + 1;

  logic                open;
  logic                sib_bit;
  logic [   SEG_W-1:0] segment;
  logic                hold_write;
  logic                hold_error;
  logic [OFFSET_W-1:0] hold_addr;
  logic [  DATA_W-1:0] hold_data;
  logic [OFFSET_W-1:0] status_field;
  logic                take;

  // --------------------------------------------------------------------------
  // Shift path
  // --------------------------------------------------------------------------

  always_comb begin
    status_field            = busy ? '0 : hold_addr;
    status_field[RESET_BIT] = clk_in_reset;
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      sib_bit <= 1'b0;
      segment <= '0;
    end else if (capture) begin
      sib_bit <= open;
      if (open) begin
        segment <= {busy ? {DATA_W{1'b0}} : hold_data, status_field, !busy && hold_error, busy};
      end
    end else if (shift) begin
      if (open) begin
        sib_bit <= segment[0];
        segment <= {si, segment[SEG_W-1:1]};
      end else begin
        sib_bit <= si;
      end
    end
  end

  assign so   = sib_bit;

  // --------------------------------------------------------------------------
  // Update and result
  // --------------------------------------------------------------------------

  // A request only enters through a segment that was in the path during
  // the scan, so the old value of open qualifies it.
  assign take = update && open && segment[GO_BIT] && !busy;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      open       <= 1'b0;
      busy       <= 1'b0;
      hold_write <= 1'b0;
      hold_error <= 1'b0;
      hold_addr  <= '0;
      hold_data  <= '0;
    end else if (clear) begin
      open       <= 1'b0;
      busy       <= 1'b0;
      hold_write <= 1'b0;
      hold_error <= 1'b0;
      hold_addr  <= '0;
      hold_data  <= '0;
    end else begin
      if (update) open <= sib_bit;

      // The result overwrites the request in place, as the request is no
      // longer needed once the clk side has answered.
      if (take) begin
        busy       <= 1'b1;
        hold_write <= segment[WRITE_BIT];
        hold_error <= 1'b0;
        hold_addr  <= segment[ADDR_LSB+:OFFSET_W];
        hold_data  <= segment[DATA_LSB+:DATA_W];
      end else if (result_load) begin
        busy                 <= 1'b0;
        hold_error           <= result_err || result_lost;
        hold_addr            <= '0;
        hold_addr[CRC_W-1:0] <= result_lost ? '0 : result_crc;
        hold_addr[LOST_BIT]  <= result_lost;
        hold_data            <= result_lost ? '0 : result_data;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Request to the crossing
  // --------------------------------------------------------------------------

  assign req_write = hold_write;
  assign req_addr  = BASE | SW_ADDR_W'(hold_addr);
  assign req_data  = hold_data;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Some simulators test disable iff only at clock edges, so a reset pulse
  // between two edges would fail the two-cycle properties. The flag clears
  // with the reset and masks the first two edges after it. The reset itself
  // is named too, because a synchronized reset that starts low has no falling
  // edge to clear the flag before the first clock edge.
  logic [1:0] settled;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) settled <= '0;
    else settled <= {settled[0], 1'b1};
  end

  initial begin
    a_status_fits : assert (OFFSET_W > LOST_BIT && OFFSET_W <= SW_ADDR_W);
  end

  a_result_when_busy :
  assert property (@(posedge tck) disable iff (!trst_n || !settled[1]) result_load |-> busy);
  a_request_held :
  assert property (@(posedge tck) disable iff (!trst_n || !settled[1])
      busy && !result_load && !clear |=> busy && $stable(
      {hold_write, hold_addr, hold_data}
  ));
  a_take_idle :
  assert property (@(posedge tck) disable iff (!trst_n || !settled[1]) take |-> !result_load);
`endif

endmodule
