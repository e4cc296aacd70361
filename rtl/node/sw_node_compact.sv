// ============================================================================
// sw_node_compact.sv : node XOR compactor with X-mask
// ============================================================================

module sw_node_compact #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    localparam int unsigned CHAINS = CFG.max_chains,
    localparam int unsigned CH_MAX = CFG.max_channels
) (
    input  logic [CHAINS-1:0] response,
    input  logic [CHAINS-1:0] xmask,
    input  logic [       1:0] qlog,
    output logic [CH_MAX-1:0] outputs
);

  localparam int unsigned LEVELS = $clog2(CH_MAX);

  // --------------------------------------------------------------------------
  // Masking
  // --------------------------------------------------------------------------

  // The mask is applied with an AND ahead of every XOR, so that a masked chain
  // driving X leaves the outputs known in a four-state simulator.
  logic [CHAINS-1:0] kept;

  assign kept = response & ~xmask;

  // --------------------------------------------------------------------------
  // Fold tree
  // --------------------------------------------------------------------------

  // Level l holds the 2^l sums for q = 2^l. The widest level sums the chains
  // of each residue mod CH_MAX, and each narrower level folds the upper half
  // of the one above onto its lower half.
  logic [LEVELS:0][CH_MAX-1:0] fold;

  always_comb begin
    fold = '0;
    for (int unsigned c = 0; c < CHAINS; c++) begin
      fold[LEVELS][c%CH_MAX] ^= kept[c];
    end
    for (int l = int'(LEVELS) - 1; l >= 0; l--) begin
      for (int unsigned j = 0; j < (1 << l); j++) begin
        fold[l][j] = fold[l+1][j] ^ fold[l+1][j+(1<<l)];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output select
  // --------------------------------------------------------------------------

  // A q above CH_MAX fails bank validation. Such a map gives zero outputs.
  always_comb begin
    outputs = '0;
    for (int unsigned l = 0; l <= LEVELS; l++) begin
      if (qlog == 2'(l)) outputs = fold[l];
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    a_channels_power_of_two : assert (CH_MAX == (1 << LEVELS) && CH_MAX <= 8);
  end
  a_outputs_below_q :
  assert final ((32'(outputs) >> (1 << qlog)) == '0 || $isunknown(qlog));
  a_known_outputs :
  assert final ($isunknown(response & ~xmask) || $isunknown(qlog) || !$isunknown(outputs));
`endif

endmodule
