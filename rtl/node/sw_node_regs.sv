// ============================================================================
// sw_node_regs.sv : node registers, chain lengths and length check
// ============================================================================

module sw_node_regs #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    parameter int unsigned INDEX = 0,
    parameter type bank_t = sw_build_pkg::bank_t,
    parameter type nmap_t = sw_build_pkg::nmap_t,
    parameter type xmask_wr_t = sw_build_pkg::xmask_wr_t,
    parameter type cfg_req_t = sw_pkg::sw_cfg_req_t,
    parameter type cfg_rsp_t = sw_pkg::sw_cfg_rsp_t,
    localparam int unsigned CHAINS = CFG.max_chains,
    localparam int unsigned CH_MAX = CFG.max_channels,
    localparam int unsigned LEN_W = sw_pkg::SW_CHAINLEN_W,
    localparam int unsigned LOG_DEPTH = 32,
    localparam int unsigned LOG_ADDR_W = $clog2(LOG_DEPTH),
    localparam int unsigned LOG_COUNT_W = LOG_ADDR_W + 1,
    localparam int unsigned LOG_W = 33 + CHAINS,
    localparam int unsigned COUNT_W = 8
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  cfg_req_t                                 cfg_req,
    output cfg_rsp_t                                 cfg_rsp,
    input  logic                                     any_in_use,
    output logic                                     len_written,
    output logic      [     CHAINS-1:0][  LEN_W-1:0] chain_len,
    input  logic                                     unload_valid,
    input  logic                                     timeout_sticky,
    input  logic                                     log_full,
    input  logic      [LOG_COUNT_W-1:0]              log_count,
    input  logic      [     CHAINS-1:0][COUNT_W-1:0] fail_count,
    input  logic      [     CH_MAX-1:0][COUNT_W-1:0] out_fail_count,
    output logic                                     log_rd_en,
    output logic      [ LOG_ADDR_W-1:0]              log_rd_entry,
    input  logic      [      LOG_W-1:0]              log_rd_data,
    output logic                                     clear,
    output logic                                     clear_timeout,
    input  bank_t     [            1:0]              bank,
    input  nmap_t     [            1:0]              nmap,
    input  logic                                     lencheck_start,
    input  logic                                     lencheck_bank,
    output logic                                     lencheck_ok,
    input  xmask_wr_t                                xmask_wr,
    output logic      [            1:0][ CHAINS-1:0] xmask
);

  import sw_pkg::*;

  localparam int unsigned OFFSET_W = SW_NODE_SPAN_W;
  localparam int unsigned CHAIN_W = $clog2(CHAINS);
  localparam int unsigned LC_INDEX_W = CHAIN_W + 1;
  localparam int unsigned OUT_W = (CH_MAX > 1) ? $clog2(CH_MAX) : 1;
  localparam logic [SW_ADDR_W-OFFSET_W-1:0] WINDOW = SW_BASE_NODE[SW_ADDR_W-1:OFFSET_W] +
      (SW_ADDR_W - OFFSET_W)'(INDEX);
  localparam logic [SW_ADDR_W-OFFSET_W-1:0] SCHED_WINDOW = SW_BASE_SCHED[SW_ADDR_W-1:OFFSET_W];

  localparam logic [OFFSET_W-1:0] OFF_STATUS = 12'h000;
  localparam logic [OFFSET_W-1:0] OFF_CTRL = 12'h004;
  localparam logic [OFFSET_W-1:0] OFF_CHAIN_LEN = 12'h100;
  localparam logic [OFFSET_W-1:0] OFF_FAIL_COUNT = 12'h400;
  localparam logic [OFFSET_W-1:0] OFF_OUT_FAIL_COUNT = 12'h500;
  localparam logic [OFFSET_W-1:0] OFF_LOG = 12'h800;

  typedef enum logic [1:0] {
    LOG_INFO    = 2'd0,
    LOG_FAIL_LO = 2'd1,
    LOG_FAIL_HI = 2'd2,
    LOG_KIND    = 2'd3
  } log_word_e;

  // --------------------------------------------------------------------------
  // Request capture
  // --------------------------------------------------------------------------

  logic                held;
  logic                own_window;
  logic                xmask_read;
  logic                accept;
  logic                access_valid;
  logic                access_xmask;
  logic                access_xmask_bank;
  logic                access_xmask_half;
  logic                access_write;
  logic [OFFSET_W-1:0] access_offset;
  logic [   LEN_W-1:0] access_wdata;
  logic [ LEN_W/8-1:0] access_strb;

  // XMASK_LO and XMASK_HI of this node sit in the slot scheduler's window
  // (bank offset 0x200 + 8n). The node answers their reads, and the
  // scheduler answers their writes.
  assign own_window = (cfg_req.addr[SW_ADDR_W-1:OFFSET_W] == WINDOW);
  assign xmask_read = !cfg_req.write && (cfg_req.addr[SW_ADDR_W-1:OFFSET_W] == SCHED_WINDOW) &&
      !cfg_req.addr[11] && cfg_req.addr[9] && (cfg_req.addr[1:0] == 2'b00) &&
      (cfg_req.addr[8:3] == 6'(INDEX));

  // The request stays valid until the ready has come back through the merge
  // tree, so only the first cycle of each request is taken.
  assign accept = cfg_req.valid && !held && (own_window || xmask_read);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held    <= 1'b0;
      access_valid <= 1'b0;
    end else begin
      held    <= accept || (held && cfg_req.valid);
      access_valid <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      access_write      <= cfg_req.write;
      access_offset     <= cfg_req.addr[OFFSET_W-1:0];
      access_wdata      <= cfg_req.wdata[LEN_W-1:0];
      access_strb       <= cfg_req.strb[LEN_W/8-1:0];
      access_xmask      <= xmask_read;
      access_xmask_bank <= cfg_req.addr[10];
      access_xmask_half <= cfg_req.addr[2];
    end
  end

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------

  logic                    is_status;
  logic                    is_ctrl;
  logic                    is_len;
  logic                    is_count;
  logic                    is_out_count;
  logic                    is_log;
  logic                    misaligned;
  logic      [CHAIN_W-1:0] chain_sel;
  logic      [  OUT_W-1:0] output_sel;
  log_word_e               log_word;
  logic                    decode_err;
  logic                    len_write;
  logic                    len_refused;
  logic                    len_accept;

  assign misaligned = (access_offset[1:0] != 2'b00);
  assign chain_sel = access_offset[CHAIN_W+1:2];
  assign output_sel = access_offset[OUT_W+1:2];
  assign is_status = !access_xmask && (access_offset == OFF_STATUS);
  assign is_ctrl = !access_xmask && (access_offset == OFF_CTRL);
  assign is_len = !access_xmask && !misaligned &&
      (access_offset[OFFSET_W-1:8] == OFF_CHAIN_LEN[OFFSET_W-1:8]) &&
      ({1'b0, access_offset[7:2]} < 7'(CHAINS));
  assign is_count = !access_xmask && !misaligned &&
      (access_offset[OFFSET_W-1:8] == OFF_FAIL_COUNT[OFFSET_W-1:8]) &&
      ({1'b0, access_offset[7:2]} < 7'(CHAINS));
  assign is_out_count = !access_xmask && !misaligned &&
      (access_offset[OFFSET_W-1:8] == OFF_OUT_FAIL_COUNT[OFFSET_W-1:8]) &&
      ({1'b0, access_offset[7:2]} < 7'(CH_MAX));
  assign log_word = log_word_e'(access_offset[3:2]);
  assign is_log = !access_xmask && !misaligned &&
      (access_offset[OFFSET_W-1:9] == OFF_LOG[OFFSET_W-1:9]);

  assign len_write = access_valid && access_write && is_len;
  assign len_refused = len_write && any_in_use;
  assign len_accept = len_write && !any_in_use;

  always_comb begin
    decode_err = 1'b1;
    if (access_xmask) decode_err = 1'b0;
    else if (is_status || is_count || is_out_count || is_log) decode_err = access_write;
    else if (is_ctrl || is_len) decode_err = 1'b0;
  end

  assign log_rd_en = access_valid && !access_write && is_log;
  assign log_rd_entry = access_offset[LOG_ADDR_W+3:4];

  // --------------------------------------------------------------------------
  // Writes
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear         <= 1'b0;
      clear_timeout <= 1'b0;
      len_written   <= 1'b0;
    end else begin
      clear         <= access_valid && access_write && is_ctrl && access_wdata[0];
      clear_timeout <= access_valid && access_write && is_ctrl && access_wdata[1];
      len_written   <= len_accept;
    end
  end

  for (genvar c = 0; c < CHAINS; c++) begin : g_len
    for (genvar b = 0; b < LEN_W / 8; b++) begin : g_byte
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          chain_len[c][8*b+:8] <= '0;
        end else if (len_accept && (chain_sel == CHAIN_W'(c)) && access_strb[b]) begin
          chain_len[c][8*b+:8] <= access_wdata[8*b+:8];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // X-masks
  // --------------------------------------------------------------------------

  // The slot scheduler has already applied the bank rules to the write.
  // Chains from CHAINS up are not stored, so XMASK_HI holds nothing in the
  // small build.
  logic xmask_take;

  assign xmask_take = xmask_wr.valid && (32'(xmask_wr.node) == INDEX);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xmask <= '0;
    end else if (xmask_take) begin
      for (int c = 0; c < CHAINS; c++) begin
        if (((c >= 32) == xmask_wr.half) && xmask_wr.strb[(c%32)/8])
          xmask[xmask_wr.bank][c] <= xmask_wr.data[c%32];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------

  logic                  answer_valid;
  logic                  answer_err;
  logic                  answer_log;
  logic                  answer_log_live;
  log_word_e             answer_log_word;
  logic      [     31:0] answer_rdata;
  logic      [     31:0] direct_rdata;
  logic      [     31:0] log_rdata;
  logic      [LOG_W-1:0] log_wide;
  logic      [     63:0] log_fail;
  logic      [     63:0] xmask_wide;

  assign xmask_wide = 64'(xmask[access_xmask_bank]);

  always_comb begin
    direct_rdata = '0;
    if (!access_write) begin
      if (access_xmask) begin
        direct_rdata = access_xmask_half ? xmask_wide[63:32] : xmask_wide[31:0];
      end else if (is_status) begin
        direct_rdata[0]    = unload_valid;
        direct_rdata[1]    = timeout_sticky;
        direct_rdata[2]    = log_full;
        direct_rdata[13:8] = 6'(log_count);
      end else if (is_len) begin
        direct_rdata[LEN_W-1:0] = chain_len[chain_sel];
      end else if (is_count) begin
        direct_rdata[COUNT_W-1:0] = fail_count[chain_sel];
      end else if (is_out_count) begin
        direct_rdata[COUNT_W-1:0] = out_fail_count[output_sel];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_valid <= 1'b0;
    end else begin
      answer_valid <= access_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (access_valid) begin
      answer_err      <= decode_err || misaligned || len_refused;
      answer_log      <= log_rd_en;
      answer_log_live <= ({1'b0, log_rd_entry} < log_count);
      answer_log_word <= log_word;
      answer_rdata    <= direct_rdata;
    end
  end

  // Log entry layout: pattern number, shift index, OUTPUTS, fail vector
  assign log_wide = log_rd_data;
  assign log_fail = 64'(log_wide[CHAINS-1:0]);

  always_comb begin
    log_rdata = '0;
    if (answer_log_live) begin
      case (answer_log_word)
        LOG_INFO: log_rdata = log_wide[LOG_W-1-:32];
        LOG_FAIL_LO: log_rdata = log_fail[31:0];
        LOG_FAIL_HI: log_rdata = log_fail[63:32];
        LOG_KIND: log_rdata = 32'(log_wide[CHAINS]);
        default: log_rdata = '0;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_rsp <= '0;
    end else if (answer_valid) begin
      cfg_rsp.ready <= 1'b1;
      cfg_rsp.err   <= answer_err;
      cfg_rsp.rdata <= answer_log ? log_rdata : answer_rdata;
    end else begin
      cfg_rsp <= '0;
    end
  end

  // --------------------------------------------------------------------------
  // Chain length check
  // --------------------------------------------------------------------------

  logic                  check_run;
  logic [LC_INDEX_W-1:0] check_index;
  logic                  check_bank;
  logic                  check_pending;
  logic [     LEN_W-1:0] check_len;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_run     <= 1'b0;
      check_index   <= '0;
      check_bank    <= 1'b0;
      check_pending <= 1'b0;
      check_len     <= '0;
      lencheck_ok   <= 1'b1;
    end else if (lencheck_start) begin
      check_run     <= 1'b1;
      check_index   <= '0;
      check_bank    <= lencheck_bank;
      check_pending <= 1'b0;
      lencheck_ok   <= 1'b1;
    end else begin
      check_pending <= check_run && nmap[check_bank].enable &&
          ({1'b0, check_index} < {1'b0, nmap[check_bank].count});
      check_len <= chain_len[check_index[CHAIN_W-1:0]];
      if (check_run) begin
        check_index <= check_index + 1'b1;
        if (check_index == LC_INDEX_W'(CHAINS - 1)) check_run <= 1'b0;
      end
      if (check_pending && (check_len > bank[check_bank].patlen)) lencheck_ok <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_rsp.ready |=> !cfg_rsp.ready);
  a_quiet_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_rsp.ready |-> cfg_rsp == '0);
  a_ready_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_rsp.ready |-> held);
  a_refused_no_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) len_refused |=> !len_written);
`endif

endmodule
