// ============================================================================
// sw_node_decomp.sv : node ring generator and phase shifter
// ============================================================================

module sw_node_decomp #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    localparam int unsigned CHAINS = CFG.max_chains,
    localparam int unsigned CH_MAX = CFG.max_channels
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              advance,
    input  logic              first,
    input  logic [CH_MAX-1:0] channels,
    output logic [CHAINS-1:0] stimulus
);

  import sw_pkg::*;

  localparam int unsigned RING_W = SW_RING_W;
  localparam int unsigned TAPS = 3;

  // --------------------------------------------------------------------------
  // Ring term
  // --------------------------------------------------------------------------

  logic [RING_W-1:0] state;
  logic [RING_W-1:0] base;
  logic [RING_W-1:0] shifted;

  // Multiply by x modulo the characteristic polynomial
  assign shifted = {state[RING_W-2:0], 1'b0} ^ ({RING_W{state[RING_W-1]}} & SW_RING_POLY);

  assign base = first ? '0 : shifted;

  // --------------------------------------------------------------------------
  // Channel term
  // --------------------------------------------------------------------------

  logic [RING_W-1:0] inject;

  always_comb begin
    inject = '0;
    for (int unsigned i = 0; i < CH_MAX; i++) begin
      inject[SW_RING_INJECT[i][0]] ^= channels[i];
      inject[SW_RING_INJECT[i][1]] ^= channels[i];
    end
  end

  // --------------------------------------------------------------------------
  // Phase shifter
  // --------------------------------------------------------------------------

  // The two terms are summed last. Only the channel bits of a row and that
  // final XOR then lie between the slot assembly and the chain inputs.
  logic [CHAINS-1:0] ring_term;
  logic [CHAINS-1:0] channel_term;

  always_comb begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      ring_term[c]    = 1'b0;
      channel_term[c] = 1'b0;
      for (int unsigned t = 0; t < TAPS; t++) begin
        ring_term[c] ^= base[SW_RING_PHASE[c][t]];
        channel_term[c] ^= inject[SW_RING_PHASE[c][t]];
      end
    end
  end

  assign stimulus = ring_term ^ channel_term;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) state <= '0;
    else if (advance) state <= base ^ inject;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    a_table_rows : assert (CH_MAX <= SW_RING_CHANNELS && CHAINS <= SW_RING_CHAINS);
  end
  a_hold_without_advance :
  assert property (@(posedge clk) disable iff (!rst_n) !advance |=> $stable(state));
  a_known_state :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(state));
  a_known_stimulus :
  assert property (@(posedge clk) disable iff (!rst_n) advance && !$isunknown(
      channels
  ) && !$isunknown(
      first
  ) |-> !$isunknown(
      stimulus
  ));
`endif

endmodule
