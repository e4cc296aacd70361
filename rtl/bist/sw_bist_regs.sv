// ============================================================================
// sw_bist_regs.sv : BIST group register window
// ============================================================================

module sw_bist_regs #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    parameter int unsigned GROUP = 0,
    parameter type repair_t = sw_pkg::sw_repair_t,
    parameter type cfg_req_t = sw_pkg::sw_cfg_req_t,
    parameter type cfg_rsp_t = sw_pkg::sw_cfg_rsp_t,
    localparam int unsigned MEMS = CFG.mems_per_group,
    localparam int unsigned MEM_W = $clog2(MEMS),
    localparam int unsigned ELEMENTS = 16,
    localparam int unsigned ELEM_W = 20,
    localparam int unsigned REPEAT_W = 3,
    localparam int unsigned PHASE_W = 4,
    localparam int unsigned ADDR_W = sw_pkg::SW_MEM_ROW_W
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  cfg_req_t                            cfg_req,
    output cfg_rsp_t                            cfg_rsp,
    output logic                                start,
    output logic                                abort,
    output logic                                transparent,
    output logic     [        15:0]             hold_limit,
    output logic     [REPEAT_W-1:0]             repeats,
    output logic     [         3:0]             backgrounds,
    output logic     [    MEMS-1:0]             mem_select,
    output logic     [ELEMENTS-1:0][ELEM_W-1:0] program_word,
    input  logic                                busy,
    input  logic                                finished,
    input  logic                                fuse_loading,
    input  logic                                chain_busy,
    input  logic     [   MEM_W-1:0]             current_mem,
    input  logic     [ PHASE_W-1:0]             phase,
    input  logic                                any_bad,
    input  logic     [        31:0]             fail_total,
    input  logic     [        31:0]             intermittent_total,
    input  logic     [        31:0]             summary,
    input  logic     [        31:0]             sig_predict,
    input  logic     [        31:0]             sig_test,
    input  logic     [        31:0]             tsummary,
    input  logic                                run_transparent,
    input  logic                                run_aborted,
    input  logic     [    MEMS-1:0][      23:0] mem_result,
    input  repair_t  [    MEMS-1:0]             repair,
    output logic                                rec_valid,
    input  logic                                rec_ready,
    output logic     [   MEM_W-1:0]             rec_mem,
    output logic     [         1:0]             rec_elem,
    output logic                                rec_enable,
    output logic     [  ADDR_W-1:0]             rec_addr,
    output logic                                done_irq
);

  import sw_pkg::*;

  localparam int unsigned OFFSET_W = 12;
  localparam logic [SW_ADDR_W-OFFSET_W-1:0] WINDOW = SW_BASE_BIST[SW_ADDR_W-1:OFFSET_W] +
      (SW_ADDR_W - OFFSET_W)'(GROUP);

  localparam logic [OFFSET_W-1:0] OFF_CTRL = 12'h000;
  localparam logic [OFFSET_W-1:0] OFF_STATUS = 12'h004;
  localparam logic [OFFSET_W-1:0] OFF_IRQ_STATUS = 12'h008;
  localparam logic [OFFSET_W-1:0] OFF_IRQ_ENABLE = 12'h00C;
  localparam logic [OFFSET_W-1:0] OFF_MEM_SELECT = 12'h010;
  localparam logic [OFFSET_W-1:0] OFF_REPAIR_WRITE = 12'h014;
  localparam logic [OFFSET_W-1:0] OFF_FAILS = 12'h018;
  localparam logic [OFFSET_W-1:0] OFF_INTERMITTENTS = 12'h01C;
  localparam logic [OFFSET_W-1:0] OFF_SUMMARY = 12'h020;
  localparam logic [OFFSET_W-1:0] OFF_HOLD_LIMIT = 12'h024;
  localparam logic [OFFSET_W-1:0] OFF_SIG_PREDICT = 12'h028;
  localparam logic [OFFSET_W-1:0] OFF_SIG_TEST = 12'h02C;
  localparam logic [OFFSET_W-1:0] OFF_TSUMMARY = 12'h030;
  localparam logic [OFFSET_W-1:0] OFF_PROGRAM = 12'h040;
  localparam logic [OFFSET_W-1:0] OFF_RESULT = 12'h100;
  localparam logic [OFFSET_W-1:0] OFF_REPAIR = 12'h200;

  // March C- in element order
  localparam logic [ELEMENTS-1:0][ELEM_W-1:0] MARCH_C_MINUS = {
    {10{20'h0_0000}}, 20'h0_0001, 20'h0_0612, 20'h0_0C12, 20'h0_0602, 20'h0_0C02, 20'h0_0101
  };

  localparam logic [ELEM_W-1:0] ELEM_MASK = 20'hF_FF37;
  localparam logic [REPEAT_W-1:0] REPEATS_RESET = 3'd3;
  localparam logic [15:0] HOLD_LIMIT_RESET = 16'd1024;
  localparam logic [15:0] HOLD_LIMIT_MIN = 16'd8;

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

  logic             misaligned;
  logic             is_ctrl;
  logic             is_status;
  logic             is_irq_status;
  logic             is_irq_enable;
  logic             is_select;
  logic             is_repair_write;
  logic             is_fails;
  logic             is_intermittents;
  logic             is_summary;
  logic             is_hold_limit;
  logic             is_sig_predict;
  logic             is_sig_test;
  logic             is_tsummary;
  logic             is_program;
  logic             is_result;
  logic             is_repair;
  logic             read_only;
  logic             config_write;
  logic             decode_err;
  logic             refused;
  logic [      3:0] program_index;
  logic [MEM_W-1:0] mem_index;
  logic             mem_in_range;

  assign misaligned = (access_offset[1:0] != 2'b00);
  assign program_index = access_offset[5:2];
  assign mem_index = access_offset[MEM_W+1:2];
  assign mem_in_range = ({1'b0, access_offset[7:2]} < 7'(MEMS));

  assign is_ctrl = (access_offset == OFF_CTRL);
  assign is_status = (access_offset == OFF_STATUS);
  assign is_irq_status = (access_offset == OFF_IRQ_STATUS);
  assign is_irq_enable = (access_offset == OFF_IRQ_ENABLE);
  assign is_select = (access_offset == OFF_MEM_SELECT);
  assign is_repair_write = (access_offset == OFF_REPAIR_WRITE);
  assign is_fails = (access_offset == OFF_FAILS);
  assign is_intermittents = (access_offset == OFF_INTERMITTENTS);
  assign is_summary = (access_offset == OFF_SUMMARY);
  assign is_hold_limit = (access_offset == OFF_HOLD_LIMIT);
  assign is_sig_predict = (access_offset == OFF_SIG_PREDICT);
  assign is_sig_test = (access_offset == OFF_SIG_TEST);
  assign is_tsummary = (access_offset == OFF_TSUMMARY);
  assign is_program = !misaligned && (access_offset[OFFSET_W-1:6] == OFF_PROGRAM[OFFSET_W-1:6]);
  assign is_result = !misaligned && mem_in_range &&
      (access_offset[OFFSET_W-1:8] == OFF_RESULT[OFFSET_W-1:8]);
  assign is_repair = !misaligned && mem_in_range &&
      (access_offset[OFFSET_W-1:8] == OFF_REPAIR[OFFSET_W-1:8]);

  assign read_only = is_status || is_fails || is_intermittents || is_summary || is_sig_predict ||
      is_sig_test || is_tsummary || is_result || is_repair;

  always_comb begin
    decode_err = 1'b1;
    if (read_only) decode_err = access_write;
    else if (is_ctrl || is_irq_status || is_irq_enable || is_select || is_hold_limit ||
             is_program) begin
      decode_err = 1'b0;
    end else if (is_repair_write) decode_err = 1'b0;
  end

  // Configuration and repair writes are refused while the group is busy, except
  // a CTRL write that sets ABORT without START, which only aborts.
  logic empty_program;
  logic ctrl_start;
  logic ctrl_abort;
  logic abort_only;

  assign config_write = access_write &&
      (is_ctrl || is_select || is_hold_limit || is_program || is_repair_write);
  assign empty_program = (program_word[0][2:0] == 3'd0);
  assign ctrl_start = access_write && is_ctrl && access_strb[0] && access_wdata[0];
  assign ctrl_abort = access_write && is_ctrl && access_strb[0] && access_wdata[1];
  assign abort_only = ctrl_abort && !ctrl_start;

  // A start is refused while element 0 has no operation, and a transparent
  // start while a fuse load runs or the chain still carries a record.
  assign refused = (config_write && busy && !abort_only) || (ctrl_start && ctrl_abort) ||
      (ctrl_start && empty_program) ||
      (ctrl_start && access_wdata[2] && (fuse_loading || chain_busy));

  // --------------------------------------------------------------------------
  // Writes
  // --------------------------------------------------------------------------

  logic do_write;
  logic irq_done;
  logic irq_enable;
  logic done_flag;
  logic [15:0] hold_limit_value;

  assign do_write = access_valid && access_write && !decode_err && !refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start            <= 1'b0;
      abort            <= 1'b0;
      transparent      <= 1'b0;
      repeats          <= REPEATS_RESET;
      backgrounds      <= 4'b0001;
      mem_select       <= '1;
      hold_limit_value <= HOLD_LIMIT_RESET;
      program_word     <= MARCH_C_MINUS;
      irq_enable       <= 1'b0;
    end else begin
      start <= 1'b0;
      abort <= 1'b0;
      if (do_write && is_ctrl && busy) abort <= 1'b1;
      if (do_write && is_ctrl && !busy) begin
        if (access_strb[0]) begin
          start       <= access_wdata[0];
          transparent <= access_wdata[2];
          repeats     <= access_wdata[6:4];
        end
        if (access_strb[1]) backgrounds <= access_wdata[11:8];
      end
      if (do_write && is_select) begin
        for (int b = 0; b < MEMS / 8; b++) begin
          if (access_strb[b]) mem_select[8*b+:8] <= access_wdata[8*b+:8];
        end
      end
      if (do_write && is_hold_limit) begin
        if (access_strb[0]) hold_limit_value[7:0] <= access_wdata[7:0];
        if (access_strb[1]) hold_limit_value[15:8] <= access_wdata[15:8];
      end
      if (do_write && is_program) begin
        logic [ELEM_W-1:0] value;
        value = program_word[program_index];
        if (access_strb[0]) value[7:0] = access_wdata[7:0];
        if (access_strb[1]) value[15:8] = access_wdata[15:8];
        if (access_strb[2]) value[19:16] = access_wdata[19:16];
        program_word[program_index] <= (value & ELEM_MASK) - ELEM_W'(value[2:0] == 3'd7);
      end
      if (do_write && is_irq_enable && access_strb[0]) irq_enable <= access_wdata[0];
    end
  end

  // HOLD_LIMIT reads back as written, and a value below the floor acts as the floor
  assign hold_limit = (hold_limit_value < HOLD_LIMIT_MIN) ? HOLD_LIMIT_MIN : hold_limit_value;

  // The clear of a write-one-to-clear loses to a completion in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_done  <= 1'b0;
      done_flag <= 1'b0;
      done_irq  <= 1'b0;
    end else begin
      if (finished) irq_done <= 1'b1;
      else if (do_write && is_irq_status && access_strb[0] && access_wdata[0]) irq_done <= 1'b0;
      if (finished) done_flag <= 1'b1;
      else if (start) done_flag <= 1'b0;
      done_irq <= irq_done && irq_enable;
    end
  end

  // --------------------------------------------------------------------------
  // Repair record writes
  // --------------------------------------------------------------------------

  logic rec_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid  <= 1'b0;
      rec_mem    <= '0;
      rec_elem   <= '0;
      rec_enable <= 1'b0;
      rec_addr   <= '0;
    end else if (do_write && is_repair_write) begin
      rec_valid  <= 1'b1;
      rec_mem    <= access_wdata[MEM_W-1:0];
      rec_elem   <= access_wdata[9:8];
      rec_enable <= access_wdata[10];
      rec_addr   <= access_wdata[16+:ADDR_W];
    end else if (rec_ready) begin
      rec_valid <= 1'b0;
    end
  end

  assign rec_wait = rec_valid && !rec_ready;

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------

  logic    [31:0] direct_rdata;
  logic    [31:0] repair_word;
  repair_t        repair_sel;

  assign repair_sel = repair[mem_index];

  always_comb begin
    repair_word        = '0;
    repair_word[8:0]   = repair_sel.row_addr[0];
    repair_word[9]     = repair_sel.row_en[0];
    repair_word[18:10] = repair_sel.row_addr[1];
    repair_word[19]    = repair_sel.row_en[1];
    repair_word[22:20] = repair_sel.col_addr[0];
    repair_word[23]    = repair_sel.col_en[0];
    repair_word[26:24] = repair_sel.col_addr[1];
    repair_word[27]    = repair_sel.col_en[1];
  end

  always_comb begin
    direct_rdata = '0;
    if (!access_write) begin
      if (is_ctrl) direct_rdata = {20'd0, backgrounds, 1'b0, repeats, 1'b0, transparent, 2'd0};
      else if (is_status) begin
        direct_rdata[0]        = busy;
        direct_rdata[1]        = done_flag;
        direct_rdata[2]        = any_bad;
        direct_rdata[3]        = run_transparent;
        direct_rdata[4]        = run_aborted;
        direct_rdata[8+:MEM_W] = current_mem;
        direct_rdata[19:16]    = phase;
      end else if (is_irq_status) direct_rdata[0] = irq_done;
      else if (is_irq_enable) direct_rdata[0] = irq_enable;
      else if (is_select) direct_rdata = 32'(mem_select);
      else if (is_fails) direct_rdata = fail_total;
      else if (is_intermittents) direct_rdata = intermittent_total;
      else if (is_summary) direct_rdata = summary;
      else if (is_hold_limit) direct_rdata = 32'(hold_limit_value);
      else if (is_sig_predict) direct_rdata = sig_predict;
      else if (is_sig_test) direct_rdata = sig_test;
      else if (is_tsummary) direct_rdata = tsummary;
      else if (is_program) direct_rdata = 32'(program_word[program_index]);
      else if (is_result) direct_rdata = 32'(mem_result[mem_index]);
      else if (is_repair) direct_rdata = repair_word;
    end
  end

  // A repair write answers once the chain has taken its record
  logic        answer_pending;
  logic        answer_err;
  logic [31:0] answer_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_pending <= 1'b0;
      answer_err     <= 1'b0;
      answer_rdata   <= '0;
    end else if (access_valid) begin
      answer_pending <= 1'b1;
      answer_err     <= decode_err || misaligned || refused;
      answer_rdata   <= direct_rdata;
    end else if (answer_pending && !rec_wait) begin
      answer_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_rsp <= '0;
    end else if (answer_pending && !rec_wait) begin
      cfg_rsp.ready <= 1'b1;
      cfg_rsp.err   <= answer_err;
      cfg_rsp.rdata <= answer_rdata;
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
  a_record_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && !rec_ready |=> rec_valid && $stable(
      {rec_mem, rec_elem, rec_enable, rec_addr}
  ));
  a_no_start_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);
  a_start_abort_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(start && abort));
  a_abort_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) abort |=> !abort);
  a_abort_needs_busy :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> $past(busy));
  a_transparent_start_clear :
  assert property (@(posedge clk) disable iff (!rst_n) start && transparent |-> $past(
      !fuse_loading && !chain_busy
  ));
  a_mode_stable_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) busy |=> $stable(transparent));
  a_hold_limit_floor :
  assert property (@(posedge clk) disable iff (!rst_n) hold_limit >= HOLD_LIMIT_MIN);
`endif

endmodule
