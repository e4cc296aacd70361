// ============================================================================
// sw_src_regs.sv : in-system source register window
// ============================================================================

module sw_src_regs #(
    parameter type cfg_req_t = sw_pkg::sw_cfg_req_t,
    parameter type cfg_rsp_t = sw_pkg::sw_cfg_rsp_t,
    localparam int unsigned COUNT_W = 16,
    localparam int unsigned RETRY_W = 4,
    localparam int unsigned CODE_W = 3,
    localparam int unsigned TIMEOUT_W = 16,
    localparam int unsigned WADDR_W = sw_pkg::SW_AXI_ADDR_W - 2
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  cfg_req_t                 cfg_req,
    output cfg_rsp_t                 cfg_rsp,
    output logic                     start,
    output logic                     abort,
    output logic     [  WADDR_W-1:0] base_addr,
    output logic     [  COUNT_W-1:0] frame_count,
    output logic     [  RETRY_W-1:0] retry_limit,
    output logic     [TIMEOUT_W-1:0] pin_timeout,
    input  logic                     busy,
    input  logic                     active,
    input  logic                     run_done,
    input  logic                     run_error,
    input  logic                     run_aborted,
    input  logic     [   CODE_W-1:0] error_code,
    input  logic     [  WADDR_W-1:0] error_addr,
    input  logic     [  COUNT_W-1:0] frames_sent,
    input  logic                     refetch,
    input  logic                     check_fail,
    input  logic                     resp_fail,
    input  logic                     pins_cut,
    output logic                     irq
);

  import sw_pkg::*;

  localparam int unsigned OFFSET_W = 12;
  localparam logic [SW_ADDR_W-OFFSET_W-1:0] WINDOW = SW_BASE_SRC[SW_ADDR_W-1:OFFSET_W];

  localparam logic [OFFSET_W-1:0] OFF_CTRL = 12'h000;
  localparam logic [OFFSET_W-1:0] OFF_STATUS = 12'h004;
  localparam logic [OFFSET_W-1:0] OFF_IRQ_STATUS = 12'h008;
  localparam logic [OFFSET_W-1:0] OFF_IRQ_ENABLE = 12'h00C;
  localparam logic [OFFSET_W-1:0] OFF_BASE = 12'h010;
  localparam logic [OFFSET_W-1:0] OFF_COUNT = 12'h014;
  localparam logic [OFFSET_W-1:0] OFF_RETRY = 12'h018;
  localparam logic [OFFSET_W-1:0] OFF_ERR_ADDR = 12'h01C;
  localparam logic [OFFSET_W-1:0] OFF_SENT = 12'h020;
  localparam logic [OFFSET_W-1:0] OFF_REFETCHES = 12'h024;
  localparam logic [OFFSET_W-1:0] OFF_CHECK_ERRORS = 12'h028;
  localparam logic [OFFSET_W-1:0] OFF_RESP_ERRORS = 12'h02C;
  localparam logic [OFFSET_W-1:0] OFF_PIN_TIMEOUT = 12'h030;

  localparam logic [RETRY_W-1:0] RETRY_RESET = 4'd3;
  localparam logic [TIMEOUT_W-1:0] PIN_TIMEOUT_RESET = 16'd1024;

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] new_value,
                                        logic [3:0] strb);
    logic [31:0] value;
    value = old_value;
    for (int b = 0; b < 4; b++) begin
      if (strb[b]) value[8*b+:8] = new_value[8*b+:8];
    end
    return value;
  endfunction

  // --------------------------------------------------------------------------
  // Request capture
  // --------------------------------------------------------------------------

  logic                held;
  logic                accept;
  logic                access_valid;
  logic                access_write;
  logic [OFFSET_W-1:0] access_offset;
  logic [        31:0] access_wdata;
  logic [         3:0] access_strb;

  // The request stays valid until its ready has been seen, so only its first
  // cycle is taken.
  assign accept = cfg_req.valid && !held && (cfg_req.addr[SW_ADDR_W-1:OFFSET_W] == WINDOW);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held         <= 1'b0;
      access_valid <= 1'b0;
    end else begin
      held         <= accept || (held && cfg_req.valid);
      access_valid <= accept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_write  <= 1'b0;
      access_offset <= '0;
      access_wdata  <= '0;
      access_strb   <= '0;
    end else if (accept) begin
      access_write  <= cfg_req.write;
      access_offset <= cfg_req.addr[OFFSET_W-1:0];
      access_wdata  <= cfg_req.wdata;
      access_strb   <= cfg_req.strb;
    end
  end

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------

  logic is_ctrl;
  logic is_status;
  logic is_irq_status;
  logic is_irq_enable;
  logic is_base;
  logic is_count;
  logic is_retry;
  logic is_err_addr;
  logic is_sent;
  logic is_refetches;
  logic is_check_errors;
  logic is_resp_errors;
  logic is_pin_timeout;
  logic read_only;
  logic writable;
  logic decode_err;
  logic start_bit;
  logic abort_bit;
  logic refused;
  logic do_write;

  assign is_ctrl = (access_offset == OFF_CTRL);
  assign is_status = (access_offset == OFF_STATUS);
  assign is_irq_status = (access_offset == OFF_IRQ_STATUS);
  assign is_irq_enable = (access_offset == OFF_IRQ_ENABLE);
  assign is_base = (access_offset == OFF_BASE);
  assign is_count = (access_offset == OFF_COUNT);
  assign is_retry = (access_offset == OFF_RETRY);
  assign is_err_addr = (access_offset == OFF_ERR_ADDR);
  assign is_sent = (access_offset == OFF_SENT);
  assign is_refetches = (access_offset == OFF_REFETCHES);
  assign is_check_errors = (access_offset == OFF_CHECK_ERRORS);
  assign is_resp_errors = (access_offset == OFF_RESP_ERRORS);
  assign is_pin_timeout = (access_offset == OFF_PIN_TIMEOUT);

  assign read_only = is_status || is_err_addr || is_sent || is_refetches || is_check_errors ||
      is_resp_errors;
  assign writable = is_ctrl || is_irq_status || is_irq_enable || is_base || is_count || is_retry ||
      is_pin_timeout;
  assign decode_err = !(writable || (read_only && !access_write));

  assign start_bit = access_strb[0] && access_wdata[0];
  assign abort_bit = access_strb[0] && access_wdata[1];

  // Run settings are frozen while a run is busy
  assign refused = access_write && busy && (is_base || is_count || is_retry || is_pin_timeout ||
      (is_ctrl && start_bit)) || (access_write && is_ctrl && start_bit && frame_count == '0);

  assign do_write = access_valid && access_write && !decode_err && !refused;

  // --------------------------------------------------------------------------
  // Run settings and commands
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_addr   <= '0;
      frame_count <= '0;
      retry_limit <= RETRY_RESET;
      pin_timeout <= PIN_TIMEOUT_RESET;
    end else if (do_write) begin
      if (is_base) base_addr <= WADDR_W'(merge({base_addr, 2'b00}, access_wdata, access_strb) >> 2);
      if (is_count) frame_count <= COUNT_W'(merge(32'(frame_count), access_wdata, access_strb));
      if (is_retry) retry_limit <= RETRY_W'(merge(32'(retry_limit), access_wdata, access_strb));
      if (is_pin_timeout) begin
        pin_timeout <= TIMEOUT_W'(merge(32'(pin_timeout), access_wdata, access_strb));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start <= 1'b0;
      abort <= 1'b0;
    end else begin
      start <= do_write && is_ctrl && start_bit;
      abort <= do_write && is_ctrl && abort_bit && !start_bit && busy;
    end
  end

  // --------------------------------------------------------------------------
  // Status and interrupts
  // --------------------------------------------------------------------------

  localparam int unsigned IRQ_W = 3;

  logic              done_flag;
  logic              error_flag;
  logic              aborted_flag;
  logic              pin_cut_flag;
  logic [CODE_W-1:0] code;
  logic [ IRQ_W-1:0] irq_status;
  logic [ IRQ_W-1:0] irq_enable;
  logic [ IRQ_W-1:0] irq_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_flag    <= 1'b0;
      error_flag   <= 1'b0;
      aborted_flag <= 1'b0;
      pin_cut_flag <= 1'b0;
      code         <= '0;
    end else if (start) begin
      done_flag    <= 1'b0;
      error_flag   <= 1'b0;
      aborted_flag <= 1'b0;
      pin_cut_flag <= 1'b0;
      code         <= '0;
    end else begin
      if (run_done) done_flag <= 1'b1;
      if (run_error) begin
        error_flag <= 1'b1;
        code       <= error_code;
      end
      if (run_aborted) aborted_flag <= 1'b1;
      if (pins_cut) pin_cut_flag <= 1'b1;
    end
  end

  assign irq_clear = (do_write && is_irq_status && access_strb[0]) ? access_wdata[IRQ_W-1:0] : '0;

  // A clear loses to an event in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      irq        <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | {run_aborted, run_error, run_done};
      if (do_write && is_irq_enable && access_strb[0]) irq_enable <= access_wdata[IRQ_W-1:0];
      irq <= |(irq_status & irq_enable);
    end
  end

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------

  logic [31:0] refetches;
  logic [31:0] check_errors;
  logic [31:0] resp_errors;
  logic [31:0] failed_frame;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refetches    <= '0;
      check_errors <= '0;
      resp_errors  <= '0;
      failed_frame <= '0;
    end else if (start) begin
      refetches    <= '0;
      check_errors <= '0;
      resp_errors  <= '0;
      failed_frame <= '0;
    end else begin
      if (refetch) refetches <= refetches + 1'b1;
      if (check_fail) check_errors <= check_errors + 1'b1;
      if (resp_fail) resp_errors <= resp_errors + 1'b1;
      if (run_error) failed_frame <= {error_addr, 2'b00};
    end
  end

  // --------------------------------------------------------------------------
  // Read data and answer
  // --------------------------------------------------------------------------

  logic [31:0] rdata;

  always_comb begin
    rdata = '0;
    if (!access_write) begin
      if (is_status) begin
        rdata[0]    = busy;
        rdata[1]    = active;
        rdata[2]    = done_flag;
        rdata[3]    = error_flag;
        rdata[4]    = aborted_flag;
        rdata[5]    = pin_cut_flag;
        rdata[10:8] = code;
      end else if (is_irq_status) rdata[IRQ_W-1:0] = irq_status;
      else if (is_irq_enable) rdata[IRQ_W-1:0] = irq_enable;
      else if (is_base) rdata = {base_addr, 2'b00};
      else if (is_count) rdata = 32'(frame_count);
      else if (is_retry) rdata = 32'(retry_limit);
      else if (is_err_addr) rdata = failed_frame;
      else if (is_sent) rdata = 32'(frames_sent);
      else if (is_refetches) rdata = refetches;
      else if (is_check_errors) rdata = check_errors;
      else if (is_resp_errors) rdata = resp_errors;
      else if (is_pin_timeout) rdata = 32'(pin_timeout);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_rsp <= '0;
    end else if (access_valid) begin
      cfg_rsp.ready <= 1'b1;
      cfg_rsp.err   <= decode_err || refused;
      cfg_rsp.rdata <= rdata;
    end else begin
      cfg_rsp <= '0;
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
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy && frame_count != '0);
  a_pin_timeout_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) busy && $past(
      busy
  ) |-> $stable(
      pin_timeout
  ));
  a_pin_cut_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) pins_cut |-> busy);
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {run_done, run_error, run_aborted}
  ));
`endif

endmodule
