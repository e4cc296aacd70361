// ============================================================================
// sw_src_pins.sv : in-system source pin wait bound
// ============================================================================

module sw_src_pins #(
    localparam int unsigned TIMEOUT_W = 16
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 busy,
    input  logic                 active,
    input  logic                 frame_ready,
    input  logic                 pins_idle,
    input  logic                 pin_beat,
    input  logic                 run_end,
    input  logic [TIMEOUT_W-1:0] pin_timeout,
    output logic                 pins_cut,
    output logic                 pins_off
);

  localparam logic [TIMEOUT_W-1:0] LIMIT_MIN = TIMEOUT_W'(8);

  logic                 waiting;
  logic [TIMEOUT_W-1:0] limit;
  logic [TIMEOUT_W-1:0] wait_count;

  // Once the pins are given up the run no longer waits for them, so the
  // count stays at zero and the pulse comes once per run.
  assign waiting = busy && frame_ready && !active && !pins_idle && !pins_off;
  assign limit = (pin_timeout < LIMIT_MIN) ? LIMIT_MIN : pin_timeout;

  // The cycle that would make the count reach the limit is the cut cycle
  assign pins_cut = waiting && !pin_beat && ((TIMEOUT_W + 1)'(wait_count) + 1'b1 ==
                                             (TIMEOUT_W + 1)'(limit));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count <= '0;
    end else if (!waiting || pin_beat || pins_cut) begin
      wait_count <= '0;
    end else begin
      wait_count <= wait_count + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pins_off <= 1'b0;
    end else if (run_end) begin
      pins_off <= 1'b0;
    end else if (pins_cut) begin
      pins_off <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_cut_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      pins_cut |-> waiting && !pin_beat && (wait_count == limit - 1'b1));
  a_count_below_limit :
  assert property (@(posedge clk) disable iff (!rst_n) wait_count < limit);
  a_off_only_busy :
  assert property (@(posedge clk) disable iff (!rst_n) pins_off |-> busy);
  a_off_after_cut :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(pins_off) |-> $past(pins_cut));
  a_one_cut_per_run :
  assert property (@(posedge clk) disable iff (!rst_n) pins_off |-> !pins_cut);
  a_off_not_active_start :
  assert property (@(posedge clk) disable iff (!rst_n) pins_cut |-> !active);
`endif

endmodule
