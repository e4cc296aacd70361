// ============================================================================
// sw_fuse_regs.sv : fuse controller register window
// ============================================================================

module sw_fuse_regs #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    parameter type cfg_req_t = sw_pkg::sw_cfg_req_t,
    parameter type cfg_rsp_t = sw_pkg::sw_cfg_rsp_t,
    localparam int unsigned FUSE_WORDS = CFG.fuse_bits / 64,
    localparam int unsigned FUSE_ADDR_W = $clog2(FUSE_WORDS),
    localparam int unsigned IRQ_W = 5,
    localparam int unsigned WDATA_W = (FUSE_ADDR_W > IRQ_W) ? FUSE_ADDR_W : IRQ_W
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  cfg_req_t                   cfg_req,
    output cfg_rsp_t                   cfg_rsp,
    output logic                       load_start,
    output logic                       program_start,
    output logic                       image_start,
    output logic     [FUSE_ADDR_W-1:0] image_index,
    input  logic                       busy,
    input  logic                       transparent_busy,
    input  logic                       load_done,
    input  logic                       load_fail,
    input  logic                       program_done,
    input  logic                       program_fail,
    input  logic                       full,
    input  logic                       image_valid,
    input  logic     [            7:0] next_free,
    input  logic     [           31:0] error_counts,
    input  logic     [           31:0] load_info,
    input  logic     [           31:0] program_info,
    input  logic     [           63:0] image_word,
    input  logic     [      IRQ_W-1:0] events,
    output logic                       irq
);

  import sw_pkg::*;

  localparam int unsigned OFFSET_W = 12;
  localparam logic [SW_ADDR_W-OFFSET_W-1:0] WINDOW = SW_BASE_FUSE[SW_ADDR_W-1:OFFSET_W];

  localparam logic [OFFSET_W-1:0] OFF_CTRL = 12'h000;
  localparam logic [OFFSET_W-1:0] OFF_STATUS = 12'h004;
  localparam logic [OFFSET_W-1:0] OFF_IRQ_STATUS = 12'h008;
  localparam logic [OFFSET_W-1:0] OFF_IRQ_ENABLE = 12'h00C;
  localparam logic [OFFSET_W-1:0] OFF_ERRORS = 12'h010;
  localparam logic [OFFSET_W-1:0] OFF_LOAD_INFO = 12'h014;
  localparam logic [OFFSET_W-1:0] OFF_PROGRAM_INFO = 12'h018;
  localparam logic [OFFSET_W-1:0] OFF_LOAD_REFUSED = 12'h01C;
  localparam logic [OFFSET_W-1:0] OFF_IMAGE_INDEX = 12'h020;
  localparam logic [OFFSET_W-1:0] OFF_IMAGE_LOW = 12'h024;
  localparam logic [OFFSET_W-1:0] OFF_IMAGE_HIGH = 12'h028;

  // --------------------------------------------------------------------------
  // Request capture
  // --------------------------------------------------------------------------

  logic                held;
  logic                accept;
  logic                access_valid;
  logic                access_write;
  logic [OFFSET_W-1:0] access_offset;
  logic [ WDATA_W-1:0] access_wdata;
  logic                access_strb;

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
      access_wdata  <= cfg_req.wdata[WDATA_W-1:0];
      access_strb   <= cfg_req.strb[0];
    end
  end

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------

  logic is_ctrl;
  logic is_status;
  logic is_irq_status;
  logic is_irq_enable;
  logic is_errors;
  logic is_load_info;
  logic is_program_info;
  logic is_load_refused;
  logic is_image_index;
  logic is_image_low;
  logic is_image_high;
  logic writable;
  logic mapped;
  logic refused;
  logic decode_err;
  logic do_write;

  assign is_ctrl = access_offset == OFF_CTRL;
  assign is_status = access_offset == OFF_STATUS;
  assign is_irq_status = access_offset == OFF_IRQ_STATUS;
  assign is_irq_enable = access_offset == OFF_IRQ_ENABLE;
  assign is_errors = access_offset == OFF_ERRORS;
  assign is_load_info = access_offset == OFF_LOAD_INFO;
  assign is_program_info = access_offset == OFF_PROGRAM_INFO;
  assign is_load_refused = access_offset == OFF_LOAD_REFUSED;
  assign is_image_index = access_offset == OFF_IMAGE_INDEX;
  assign is_image_low = access_offset == OFF_IMAGE_LOW;
  assign is_image_high = access_offset == OFF_IMAGE_HIGH;

  assign writable = is_ctrl || is_irq_status || is_irq_enable || is_image_index;
  assign mapped = writable || is_status || is_errors || is_load_info || is_program_info ||
      is_load_refused || is_image_low || is_image_high;

  // A start is refused while an operation runs, and programming also needs a
  // finished load without the flag, because only such a load tells which
  // records the image holds. A load is also refused while a BIST group runs a
  // transparent test, because its broadcast would remap the memory under test.
  logic load_blocked;

  assign load_blocked = access_write && is_ctrl && access_strb && access_wdata[0] &&
      transparent_busy;

  always_comb begin
    refused = 1'b0;
    if (access_write && is_ctrl && access_strb) begin
      if ((access_wdata[0] || access_wdata[1]) && busy) refused = 1'b1;
      if (load_blocked) refused = 1'b1;
      if (access_wdata[1] && (!load_done || load_fail)) refused = 1'b1;
      if (access_wdata[0] && access_wdata[1]) refused = 1'b1;
    end
    if (access_write && is_image_index && access_strb && busy) refused = 1'b1;
  end

  assign decode_err = !mapped || (access_write && !writable) || (access_offset[1:0] != 2'b00) ||
      refused;
  assign do_write = access_valid && access_write && !decode_err;

  // --------------------------------------------------------------------------
  // Control and interrupt registers
  // --------------------------------------------------------------------------

  logic [IRQ_W-1:0] irq_status;
  logic [IRQ_W-1:0] irq_enable;
  logic [IRQ_W-1:0] irq_clear;

  assign irq_clear = (do_write && is_irq_status && access_strb) ? access_wdata[IRQ_W-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status    <= '0;
      irq_enable    <= '0;
      load_start    <= 1'b0;
      program_start <= 1'b0;
      image_start   <= 1'b0;
      image_index   <= '0;
    end else begin
      irq_status    <= (irq_status & ~irq_clear) | events;
      load_start    <= do_write && is_ctrl && access_strb && access_wdata[0];
      program_start <= do_write && is_ctrl && access_strb && access_wdata[1];
      image_start   <= do_write && is_image_index && access_strb;
      if (do_write && is_irq_enable && access_strb) irq_enable <= access_wdata[IRQ_W-1:0];
      if (do_write && is_image_index && access_strb) begin
        image_index <= access_wdata[FUSE_ADDR_W-1:0];
      end
    end
  end

  assign irq = |(irq_status & irq_enable);

  // --------------------------------------------------------------------------
  // Refused loads
  // --------------------------------------------------------------------------

  logic [7:0] refused_loads;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_loads <= '0;
    end else if (access_valid && load_blocked && refused_loads != 8'hFF) begin
      refused_loads <= refused_loads + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Read data and answer
  // --------------------------------------------------------------------------

  logic [31:0] read_value;

  always_comb begin
    read_value = '0;
    if (is_status) begin
      read_value[0]    = busy;
      read_value[1]    = load_done;
      read_value[2]    = load_fail;
      read_value[3]    = program_done;
      read_value[4]    = program_fail;
      read_value[5]    = full;
      read_value[6]    = image_valid;
      read_value[7]    = |load_info[23:16];
      read_value[15:8] = next_free;
    end
    if (is_irq_status) read_value[IRQ_W-1:0] = irq_status;
    if (is_irq_enable) read_value[IRQ_W-1:0] = irq_enable;
    if (is_errors) read_value = error_counts;
    if (is_load_info) read_value = load_info;
    if (is_program_info) read_value = program_info;
    if (is_load_refused) read_value[7:0] = refused_loads;
    if (is_image_index) read_value[FUSE_ADDR_W-1:0] = image_index;
    if (is_image_low) read_value = image_word[31:0];
    if (is_image_high) read_value = image_word[63:32];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_rsp <= '0;
    end else begin
      cfg_rsp       <= '0;
      cfg_rsp.ready <= access_valid;
      cfg_rsp.err   <= access_valid && decode_err;
      cfg_rsp.rdata <= (access_valid && !decode_err && !access_write) ? read_value : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_rsp.ready |=> !cfg_rsp.ready);
  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {load_start, program_start, image_start}
  ));
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_start || program_start || image_start |-> !busy);
  a_no_load_in_transparent_test :
  assert property (@(posedge clk) disable iff (!rst_n) load_start |-> $past(!transparent_busy));
`endif

endmodule
