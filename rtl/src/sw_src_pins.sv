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
    input  logic                 pins_held,
    input  logic                 pin_beat,
    input  logic                 pins_framed,
    input  logic [          1:0] pins_framed_late,
    input  logic                 run_end,
    input  logic [TIMEOUT_W-1:0] pin_timeout,
    output logic                 pins_cut,
    output logic                 pins_off
);

  localparam logic [TIMEOUT_W-1:0] LIMIT_MIN = TIMEOUT_W'(8);

  logic                 waiting;
  logic                 framed_beat;
  logic [TIMEOUT_W-1:0] limit;
  logic [TIMEOUT_W-1:0] wait_count;
  logic                 run_over;

  // The framer is not idle while it takes a pin beat or holds pin state.
  // The two terms are used here in place of pins_idle, because pins_held
  // comes from framer registers and keeps the idle decode off this path.
  // Once the pins are given up the run no longer waits for them, so the
  // count stays at zero and the pulse comes once per run.
  assign waiting = busy && frame_ready && !active && !pins_off && (pin_beat || pins_held);
  assign framed_beat = pin_beat && pins_framed;
  assign limit = (pin_timeout < LIMIT_MIN) ? LIMIT_MIN : pin_timeout;

  // The cycle that would make the count reach the limit is the cut cycle.
  // A beat found inside a frame after the fact restarted the count at most
  // three cycles ago, which the least limit of 8 keeps from being reached.
  assign pins_cut = waiting && !framed_beat && (pins_framed_late == '0) &&
                    ((TIMEOUT_W + 1)'(wait_count) + 1'b1 == (TIMEOUT_W + 1)'(limit));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count <= '0;
    end else if (!waiting || framed_beat || pins_cut) begin
      wait_count <= '0;
    end else if ((pins_framed_late != '0) && (wait_count >= TIMEOUT_W'(pins_framed_late))) begin
      wait_count <= TIMEOUT_W'(pins_framed_late);
    end else begin
      wait_count <= wait_count + 1'b1;
    end
  end

  // The pins stay unseen after an abort until the framer has let go of
  // them, so no pin beat meets a fill beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pins_off <= 1'b0;
      run_over <= 1'b0;
    end else if (pins_cut) begin
      pins_off <= 1'b1;
      run_over <= run_end;
    end else if (pins_off) begin
      if (run_end) run_over <= 1'b1;
      if ((run_over || run_end) && !pins_held) begin
        pins_off <= 1'b0;
        run_over <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_cut_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      pins_cut |-> waiting && !framed_beat && (wait_count == limit - 1'b1));
  a_count_below_limit :
  assert property (@(posedge clk) disable iff (!rst_n) wait_count < limit);
  a_off_until_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      pins_off && (pins_held || !(run_over || run_end)) |=> pins_off);
  a_off_released :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      pins_off
  ) |-> $past(
      !pins_held && (run_over || run_end)
  ));
  a_off_after_cut :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(pins_off) |-> $past(pins_cut));
  a_one_cut_per_run :
  assert property (@(posedge clk) disable iff (!rst_n) pins_off |-> !pins_cut);
  a_off_not_active_start :
  assert property (@(posedge clk) disable iff (!rst_n) pins_cut |-> !active);
`endif

endmodule
