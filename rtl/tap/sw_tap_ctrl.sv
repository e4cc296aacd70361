// ============================================================================
// sw_tap_ctrl.sv : IEEE 1149.1 TAP controller
// ============================================================================

module sw_tap_ctrl (
    input  logic tck,
    input  logic trst_n,
    input  logic tms,
    output logic test_logic_reset,
    output logic capture_dr,
    output logic shift_dr,
    output logic update_dr,
    output logic capture_ir,
    output logic shift_ir,
    output logic update_ir
);

  // Encoding as commonly used for 1149.1 controllers
  typedef enum logic [3:0] {
    TEST_LOGIC_RESET = 4'hF,
    RUN_TEST_IDLE    = 4'hC,
    SELECT_DR_SCAN   = 4'h7,
    CAPTURE_DR       = 4'h6,
    SHIFT_DR         = 4'h2,
    EXIT1_DR         = 4'h1,
    PAUSE_DR         = 4'h3,
    EXIT2_DR         = 4'h0,
    UPDATE_DR        = 4'h5,
    SELECT_IR_SCAN   = 4'h4,
    CAPTURE_IR       = 4'hE,
    SHIFT_IR         = 4'hA,
    EXIT1_IR         = 4'h9,
    PAUSE_IR         = 4'hB,
    EXIT2_IR         = 4'h8,
    UPDATE_IR        = 4'hD
  } tap_state_e;

  tap_state_e state;
  tap_state_e state_next;

  // --------------------------------------------------------------------------
  // Next state
  // --------------------------------------------------------------------------

  always_comb begin
    unique case (state)
      TEST_LOGIC_RESET: state_next = tms ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
      RUN_TEST_IDLE:    state_next = tms ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      SELECT_DR_SCAN:   state_next = tms ? SELECT_IR_SCAN : CAPTURE_DR;
      CAPTURE_DR:       state_next = tms ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR:         state_next = tms ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR:         state_next = tms ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR:         state_next = tms ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR:         state_next = tms ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR:        state_next = tms ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      SELECT_IR_SCAN:   state_next = tms ? TEST_LOGIC_RESET : CAPTURE_IR;
      CAPTURE_IR:       state_next = tms ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR:         state_next = tms ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR:         state_next = tms ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR:         state_next = tms ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR:         state_next = tms ? UPDATE_IR : SHIFT_IR;
      UPDATE_IR:        state_next = tms ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      default:          state_next = TEST_LOGIC_RESET;
    endcase
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      state <= TEST_LOGIC_RESET;
    end else begin
      state <= state_next;
    end
  end

  // --------------------------------------------------------------------------
  // State decode
  // --------------------------------------------------------------------------

  assign test_logic_reset = (state == TEST_LOGIC_RESET);
  assign capture_dr       = (state == CAPTURE_DR);
  assign shift_dr         = (state == SHIFT_DR);
  assign update_dr        = (state == UPDATE_DR);
  assign capture_ir       = (state == CAPTURE_IR);
  assign shift_ir         = (state == SHIFT_IR);
  assign update_ir        = (state == UPDATE_IR);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Some simulators test disable iff only at clock edges, so a reset pulse
  // between two edges would fail the two-cycle properties. The flag clears
  // with the reset and masks the first two edges after it.
  logic [1:0] settled;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) settled <= '0;
    else settled <= {settled[0], 1'b1};
  end

  a_state_known :
  assert property (@(posedge tck) disable iff (!trst_n || !settled[1]) !$isunknown(state));
  a_five_tms_reset :
  assert property (@(posedge tck) disable iff (!trst_n || !settled[1]) tms [* 5] |=> state == TEST_LOGIC_RESET);
  a_shift_dr_entry :
  assert property (@(posedge tck) disable iff (!trst_n || !settled[1])
      state_next == SHIFT_DR |-> state inside {CAPTURE_DR, SHIFT_DR, EXIT2_DR});
  a_shift_ir_entry :
  assert property (@(posedge tck) disable iff (!trst_n || !settled[1])
      state_next == SHIFT_IR |-> state inside {CAPTURE_IR, SHIFT_IR, EXIT2_IR});
  a_update_dr_exit :
  assert property (@(posedge tck) disable iff (!trst_n || !settled[1])
      state == UPDATE_DR |=> state inside {SELECT_DR_SCAN, RUN_TEST_IDLE});
  a_update_dr_entry :
  assert property (@(posedge tck) disable iff (!trst_n || !settled[1])
      state_next == UPDATE_DR |-> state inside {EXIT1_DR, EXIT2_DR});
`endif

endmodule
