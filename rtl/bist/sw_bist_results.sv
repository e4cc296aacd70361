// ============================================================================
// sw_bist_results.sv : BIST group results, totals and summaries
// ============================================================================

module sw_bist_results
  import sw_bist_pkg::*;
#(
    parameter  int unsigned MEMS     = 16,
    localparam int unsigned MEM_W    = $clog2(MEMS),
    localparam int unsigned COUNT_W  = 8,
    localparam int unsigned TCOUNT_W = 6
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             clear,
    input  logic                             fail_valid,
    input  logic                             fail_intermittent,
    input  logic                             record,
    input  logic                             transparent,
    input  logic [  MEM_W-1:0]               mem,
    input  logic [ CODE_W-1:0]               code,
    input  logic [COUNT_W-1:0]               solid_count,
    input  logic [COUNT_W-1:0]               intermittent_count,
    input  logic [        3:0]               spare_bad,
    output logic [   MEMS-1:0][        23:0] mem_result,
    output logic [       31:0]               fail_total,
    output logic [       31:0]               intermittent_total,
    output logic [        3:0][ COUNT_W-1:0] outcome_count,
    output logic [        4:0][TCOUNT_W-1:0] transparent_count,
    output logic                             any_bad
);

  // --------------------------------------------------------------------------
  // Fail totals
  // --------------------------------------------------------------------------

  // The totals count one cycle late, which keeps the phase decode out of
  // their carry chains.
  logic count_solid;
  logic count_intermittent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_solid        <= 1'b0;
      count_intermittent <= 1'b0;
    end else begin
      count_solid        <= fail_valid && !fail_intermittent;
      count_intermittent <= fail_valid && fail_intermittent;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_total         <= '0;
      intermittent_total <= '0;
    end else if (clear) begin
      fail_total         <= '0;
      intermittent_total <= '0;
    end else begin
      if (count_intermittent) intermittent_total <= intermittent_total + 1'b1;
      if (count_solid) fail_total <= fail_total + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Memory records
  // --------------------------------------------------------------------------

  // A transparent record holds the code alone
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_result        <= '0;
      outcome_count     <= '0;
      transparent_count <= '0;
      any_bad           <= 1'b0;
    end else if (clear) begin
      mem_result        <= '0;
      outcome_count     <= '0;
      transparent_count <= '0;
      any_bad           <= 1'b0;
    end else if (record) begin
      if (transparent) mem_result[mem] <= 24'(code);
      else mem_result[mem] <= {intermittent_count, solid_count, spare_bad, code};
      case (code)
        CODE_CLEAN: outcome_count[0] <= outcome_count[0] + 1'b1;
        CODE_REPAIRED: outcome_count[1] <= outcome_count[1] + 1'b1;
        CODE_UNREPAIRABLE: outcome_count[2] <= outcome_count[2] + 1'b1;
        CODE_VERIFY_FAIL: outcome_count[3] <= outcome_count[3] + 1'b1;
        CODE_PASS: transparent_count[0] <= transparent_count[0] + 1'b1;
        CODE_FAIL: transparent_count[1] <= transparent_count[1] + 1'b1;
        CODE_HOLD_TIMEOUT: transparent_count[2] <= transparent_count[2] + 1'b1;
        CODE_HOLD_LOST: transparent_count[3] <= transparent_count[3] + 1'b1;
        default: transparent_count[4] <= transparent_count[4] + 1'b1;
      endcase
      if ((code == CODE_UNREPAIRABLE) || (code == CODE_VERIFY_FAIL) || (code == CODE_FAIL) ||
          (code == CODE_HOLD_LOST)) begin
        any_bad <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_code_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      record |-> (code >= CODE_CLEAN) && (code <= CODE_ABORTED));
  a_transparent_codes :
  assert property (@(posedge clk) disable iff (!rst_n) record && transparent |-> code >= CODE_PASS);
  a_counts_below_memories :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(transparent_count[0]) + 32'(transparent_count[1]) + 32'(transparent_count[2]) +
       32'(transparent_count[3]) + 32'(transparent_count[4]) +
       32'(outcome_count[0]) + 32'(outcome_count[1]) + 32'(outcome_count[2]) +
       32'(outcome_count[3])) <= MEMS);
`endif

endmodule
