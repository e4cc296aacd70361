// ============================================================================
// sw_node_cmp.sv : node compare, fail counts and fail log
// ============================================================================

module sw_node_cmp #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    localparam int unsigned CHAINS = CFG.max_chains,
    localparam int unsigned CH_MAX = CFG.max_channels,
    localparam int unsigned INDEX_W = sw_pkg::SW_PATLEN_W,
    localparam int unsigned PATTERN_W = 16,
    localparam int unsigned LOG_DEPTH = 32,
    localparam int unsigned LOG_ADDR_W = $clog2(LOG_DEPTH),
    localparam int unsigned LOG_COUNT_W = LOG_ADDR_W + 1,
    localparam int unsigned LOG_W = PATTERN_W + INDEX_W + 1 + CHAINS,
    localparam int unsigned COUNT_W = 8
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                shift,
    input  logic                                compress,
    input  logic [     CHAINS-1:0]              scan_out,
    input  logic [     CHAINS-1:0]              xmask,
    input  logic [            1:0]              qlog,
    input  logic [     CHAINS-1:0]              resp_enable,
    input  logic [     CHAINS-1:0]              expected,
    input  logic [     CHAINS-1:0]              mask,
    input  logic [    INDEX_W-1:0]              shift_index,
    input  logic                                pattern_start,
    input  logic                                verdict,
    input  logic                                commit,
    input  logic                                unload_valid,
    output logic [     CHAINS-1:0]              resp,
    output logic [     CHAINS-1:0]              fail,
    output logic [     CH_MAX-1:0]              outputs,
    output logic [     CH_MAX-1:0]              out_fail,
    output logic                                cmp_fail,
    input  logic                                clear,
    output logic [     CHAINS-1:0][COUNT_W-1:0] fail_count,
    output logic [     CH_MAX-1:0][COUNT_W-1:0] out_fail_count,
    output logic                                log_full,
    output logic [LOG_COUNT_W-1:0]              log_count,
    input  logic                                log_rd_en,
    input  logic [ LOG_ADDR_W-1:0]              log_rd_entry,
    output logic [      LOG_W-1:0]              log_rd_data
);

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  logic [  PATTERN_W-1:0] pattern;
  logic [     CHAINS-1:0] pending;
  logic [     CHAINS-1:0] counted;
  logic [     CH_MAX-1:0] out_pending;
  logic [     CH_MAX-1:0] out_counted;
  logic [LOG_COUNT_W-1:0] log_tentative;

  logic [  PATTERN_W-1:0] pattern_now;
  logic [     CHAINS-1:0] counted_now;
  logic [     CHAINS-1:0] pending_now;
  logic [     CH_MAX-1:0] out_counted_now;
  logic [     CH_MAX-1:0] out_pending_now;
  logic                   log_write;
  logic [LOG_COUNT_W-1:0] log_tentative_now;
  logic                   commit_now;

  // --------------------------------------------------------------------------
  // Response and compare
  // --------------------------------------------------------------------------

  assign resp = shift ? (scan_out & resp_enable) : '0;
  assign fail = (shift && unload_valid && !compress) ?
      (resp_enable & mask & (scan_out ^ expected)) : '0;

  // --------------------------------------------------------------------------
  // Compactor and compressed compare
  // --------------------------------------------------------------------------

  // Expected values and masks of the outputs arrive on the low chain bits
  logic [CH_MAX-1:0] compacted;
  logic [CH_MAX-1:0] out_enable;

  sw_node_compact #(
      .CFG(CFG)
  ) u_compact (
      .response(resp),
      .xmask   (xmask),
      .qlog    (qlog),
      .outputs (compacted)
  );

  always_comb begin
    for (int unsigned j = 0; j < CH_MAX; j++) begin
      out_enable[j] = (j < (1 << qlog));
    end
  end

  assign outputs = compress ? compacted : '0;
  assign out_fail = (shift && unload_valid && compress) ?
      (out_enable & mask[CH_MAX-1:0] & (compacted ^ expected[CH_MAX-1:0])) : '0;

  // --------------------------------------------------------------------------
  // Pattern and pending results
  // --------------------------------------------------------------------------

  assign pattern_now = pattern_start ? pattern + 1'b1 : pattern;
  assign counted_now = pattern_start ? '0 : counted;
  assign pending_now = pending | fail;
  assign out_counted_now = pattern_start ? '0 : out_counted;
  assign out_pending_now = out_pending | out_fail;
  assign commit_now = verdict && commit && unload_valid;

  assign log_write = (|fail || |out_fail) && (log_tentative < LOG_COUNT_W'(LOG_DEPTH));
  assign log_tentative_now = log_write ? log_tentative + 1'b1 : log_tentative;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pattern       <= '0;
      pending       <= '0;
      counted       <= '0;
      out_pending   <= '0;
      out_counted   <= '0;
      log_tentative <= '0;
      log_count     <= '0;
      cmp_fail      <= 1'b0;
    end else if (clear) begin
      pattern       <= '0;
      pending       <= '0;
      counted       <= '0;
      out_pending   <= '0;
      out_counted   <= '0;
      log_tentative <= '0;
      log_count     <= '0;
      cmp_fail      <= 1'b0;
    end else begin
      pattern  <= pattern_now;
      cmp_fail <= commit_now && (|pending_now || |out_pending_now);

      if (verdict) begin
        pending     <= '0;
        out_pending <= '0;
        if (commit_now) begin
          counted       <= counted_now | pending_now;
          out_counted   <= out_counted_now | out_pending_now;
          log_tentative <= log_tentative_now;
          log_count     <= log_tentative_now;
        end else begin
          counted       <= counted_now;
          out_counted   <= out_counted_now;
          log_tentative <= log_count;
        end
      end else begin
        pending       <= pending_now;
        counted       <= counted_now;
        out_pending   <= out_pending_now;
        out_counted   <= out_counted_now;
        log_tentative <= log_tentative_now;
      end
    end
  end

  assign log_full = (log_count == LOG_COUNT_W'(LOG_DEPTH));

  // --------------------------------------------------------------------------
  // Fail counts
  // --------------------------------------------------------------------------

  for (genvar c = 0; c < CHAINS; c++) begin : g_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fail_count[c] <= '0;
      end else if (clear) begin
        fail_count[c] <= '0;
      end else if (commit_now && pending_now[c] && !counted_now[c]) begin
        if (fail_count[c] != '1) fail_count[c] <= fail_count[c] + 1'b1;
      end
    end
  end

  for (genvar j = 0; j < CH_MAX; j++) begin : g_out_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_fail_count[j] <= '0;
      end else if (clear) begin
        out_fail_count[j] <= '0;
      end else if (commit_now && out_pending_now[j] && !out_counted_now[j]) begin
        if (out_fail_count[j] != '1) out_fail_count[j] <= out_fail_count[j] + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Fail log storage
  // --------------------------------------------------------------------------

  // A shift cycle holds chain fails or output fails, never both
  logic [CHAINS-1:0] log_vector;

  assign log_vector = compress ? CHAINS'(out_fail) : fail;

  sw_ram_1r1w #(
      .WIDTH(LOG_W),
      .DEPTH(LOG_DEPTH)
  ) u_log (
      .clk    (clk),
      .wr_en  (log_write && !clear),
      .wr_addr(log_tentative[LOG_ADDR_W-1:0]),
      .wr_data({pattern_now, shift_index, compress, log_vector}),
      .rd_en  (log_rd_en),
      .rd_addr(log_rd_entry),
      .rd_data(log_rd_data)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  function automatic logic [CHAINS-1:0] unknown_chains(input logic [CHAINS-1:0] value);
    for (int unsigned c = 0; c < CHAINS; c++) unknown_chains[c] = $isunknown(value[c]);
  endfunction

  a_log_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) log_count <= LOG_COUNT_W'(LOG_DEPTH));
  a_log_tentative_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) log_tentative >= log_count);
  a_fail_needs_compare :
  assert property (@(posedge clk) disable iff (!rst_n) (fail & ~mask) == '0);
  a_no_chain_fail_compressed :
  assert property (@(posedge clk) disable iff (!rst_n) compress |-> fail == '0);
  a_out_fail_inside_q :
  assert property (@(posedge clk) disable iff (!rst_n) (out_fail & ~out_enable) == '0);
  a_no_out_fail_uncompressed :
  assert property (@(posedge clk) disable iff (!rst_n) !compress |-> out_fail == '0);
  a_known_compressed_compare :
  assert property (@(posedge clk) disable iff (!rst_n) shift && compress && (unknown_chains(
      scan_out & resp_enable
  ) & ~xmask) == '0 |-> !$isunknown(
      {outputs, out_fail}
  ));
  a_cmp_fail_after_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_fail |-> $past(verdict));
  a_log_frozen_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) log_full && !clear |=> log_count == $past(
      log_count
  ));
`endif

endmodule
