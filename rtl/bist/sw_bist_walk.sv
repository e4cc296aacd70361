// ============================================================================
// sw_bist_walk.sv : March position advance over regions and slots
// ============================================================================

module sw_bist_walk
  import sw_bist_pkg::*;
#(
    localparam int unsigned ROW_W = sw_pkg::SW_MEM_ROW_W,
    localparam int unsigned COL_W = sw_pkg::SW_MEM_COL_W
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 start,
    input  logic      [  MODE_W-1:0]             mode,
    input  logic      [     ROW_W:0]             rows,
    input  logic      [     COL_W:0]             cols,
    input  logic      [ELEMENTS-1:0][ELEM_W-1:0] program_word,
    input  logic      [         3:0]             backgrounds,
    input  logic                                 transparent,
    input  logic                                 predict,
    input  position_t                            pos,
    input  logic                                 restore_needed,
    input  logic                                 wind_up,
    output position_t                            start_pos,
    output logic                                 start_empty,
    output position_t                            restart_pos,
    output logic                                 restart_empty,
    output position_t                            next_pos,
    output logic                                 next_end,
    output logic      [     ROW_W:0]             run_rows,
    output logic      [     COL_W:0]             run_cols,
    output logic      [    BG_W-1:0]             start_d0_bg,
    output logic                                 start_d0_inv,
    output logic      [    BG_W-1:0]             d0_bg,
    output logic                                 d0_inv,
    output logic                                 op_write,
    output logic                                 op_inverse,
    output logic                                 op_first,
    output logic                                 op_written,
    output logic                                 op_written_inv,
    output logic                                 gap_next,
    output logic                                 elem_end,
    output logic                                 elem_write,
    output logic                                 elem_inv
);

  localparam int unsigned SLOTS = 7;

  typedef struct packed {
    position_t pos;
    logic      empty;
  } entry_t;

  // --------------------------------------------------------------------------
  // Element decode
  // --------------------------------------------------------------------------

  function automatic logic [BG_W-1:0] lowest_bg(logic [3:0] bgs);
    logic [BG_W-1:0] result;
    result = '0;
    for (int b = 3; b >= 0; b--) begin
      if (bgs[b]) result = BG_W'(b);
    end
    return result;
  endfunction

  // Lowest selected background above bg, or none
  function automatic logic [BG_W:0] following_of(logic [3:0] bgs, logic [BG_W-1:0] bg);
    logic [BG_W:0] result;
    result = '0;
    for (int b = 3; b >= 0; b--) begin
      if (bgs[b] && (BG_W'(b) > bg)) result = {1'b1, BG_W'(b)};
    end
    return result;
  endfunction

  // First position of a run. A transparent run leaves out a write-only
  // element 0 in its first background.
  function automatic entry_t entry_of(logic [MODE_W-1:0] of_mode, logic [ROW_W:0] nrows,
                                      logic [COL_W:0] ncols, logic [3:0] bgs, logic skip,
                                      logic has_second, logic down_first, logic down_second);
    entry_t            result;
    logic              spare;
    logic              down;
    logic   [BG_W-1:0] first;
    logic   [  BG_W:0] second;
    spare = (of_mode == MODE_SPARE);
    first = lowest_bg(bgs);
    second = following_of(bgs, first);
    result = '0;
    result.pos.region = spare ? REGION_ROW0 : REGION_MAIN;
    result.pos.bg = first;
    down = down_first;
    if ((of_mode == MODE_TRANSPARENT) && skip) begin
      if (has_second) begin
        result.pos.elem = ELEM_INDEX_W'(1);
        down = down_second;
      end else if (second[BG_W]) begin
        result.pos.bg = second[BG_W-1:0];
      end else begin
        result.empty = 1'b1;
      end
    end
    if (down) begin
      result.pos.row = spare ? '0 : RIDX_W'(nrows) - 1'b1;
      result.pos.col = spare ? CIDX_W'(ncols) + 1'b1 : CIDX_W'(ncols) - 1'b1;
    end
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Element 0
  // --------------------------------------------------------------------------

  // D0 is the datum of the last write of a write-only element 0, else the
  // datum of its first operation
  logic            first_down;
  logic            second_down;
  logic [OP_W-1:0] first_count;
  logic [    11:0] first_ops;
  logic            first_write_only;
  logic            second_elem;

  assign first_count = program_word[0][OP_W-1:0];
  assign first_ops   = program_word[0][ELEM_W-1:8];
  assign second_elem = (program_word[1][OP_W-1:0] != '0);
  assign first_down  = program_word[0][4];
  assign second_down = program_word[1][4];

  always_comb begin
    first_write_only = 1'b1;
    start_d0_inv     = first_ops[1];
    for (int k = 0; k < 6; k++) begin
      if ((OP_W'(k) < first_count) && !first_ops[2*k]) first_write_only = 1'b0;
    end
    for (int k = 0; k < 6; k++) begin
      if (first_write_only && (OP_W'(k) < first_count)) start_d0_inv = first_ops[2*k+1];
    end
  end

  // --------------------------------------------------------------------------
  // Run setup
  // --------------------------------------------------------------------------

  logic [         3:0]             run_bgs;
  logic [ REGIONS-1:0][RIDX_W-1:0] row_last;
  logic [ REGIONS-1:0][CIDX_W-1:0] col_last;
  logic [REGION_W-1:0]             final_region;
  logic [  MODE_W-1:0]             run_mode;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_mode     <= MODE_MAIN;
      run_rows     <= '0;
      run_cols     <= '0;
      run_bgs      <= '0;
      row_last     <= '0;
      col_last     <= '0;
      final_region <= REGION_MAIN;
      d0_bg        <= '0;
      d0_inv       <= 1'b0;
    end else if (start) begin
      run_mode    <= mode;
      run_rows    <= rows;
      run_cols    <= cols;
      run_bgs     <= backgrounds;
      row_last[0] <= RIDX_W'(rows) - 1'b1;
      col_last[0] <= CIDX_W'(cols) - 1'b1;
      for (int s = 1; s <= 2; s++) begin
        row_last[s] <= '0;
        col_last[s] <= CIDX_W'(cols) + 1'b1;
      end
      for (int s = 3; s <= 4; s++) begin
        row_last[s] <= RIDX_W'(rows) + 1'b1;
        col_last[s] <= '0;
      end
      final_region <= (mode == MODE_SPARE) ? REGION_LAST : REGION_MAIN;
      d0_bg        <= start_d0_bg;
      d0_inv       <= start_d0_inv;
    end
  end

  assign start_d0_bg = lowest_bg(backgrounds);

  entry_t start_entry;
  entry_t restart_entry;

  assign start_entry = entry_of(
      mode, rows, cols, backgrounds, first_write_only, second_elem, first_down, second_down
  );
  assign restart_entry = entry_of(
      run_mode, run_rows, run_cols, run_bgs, first_write_only, second_elem, first_down, second_down
  );
  assign start_pos = start_entry.pos;
  assign start_empty = start_entry.empty;
  assign restart_pos = restart_entry.pos;
  assign restart_empty = restart_entry.empty;

  // --------------------------------------------------------------------------
  // Slots of the current element
  // --------------------------------------------------------------------------

  logic [ OP_W-1:0]      cur_count;
  logic [     11:0]      cur_ops;
  logic                  added;
  logic [ OP_W-1:0]      slot_count;
  logic [SLOTS-1:0][1:0] slot;
  logic [SLOTS-1:0]      slot_read;
  logic                  cur_down;
  logic                  cur_fast_col;
  logic [ OP_W-1:0]      following_slot;
  logic                  following_read;

  assign cur_count = program_word[pos.elem][OP_W-1:0];
  assign cur_ops = program_word[pos.elem][ELEM_W-1:8];
  assign added = transparent && !pos.restore && cur_ops[0];
  assign cur_down = !pos.restore && program_word[pos.elem][4];
  assign cur_fast_col = !pos.restore && program_word[pos.elem][5];

  // The restore element is (r, w) with the write of D0
  always_comb begin
    slot_count = pos.restore ? OP_W'(2) : cur_count + OP_W'(added);
    for (int k = 0; k < SLOTS; k++) begin
      if (pos.restore) slot[k] = (k == 0) ? 2'b00 : {d0_inv, 1'b1};
      else if (added) slot[k] = (k == 0) ? 2'b00 : op_code(cur_ops, OP_W'(k - 1));
      else slot[k] = op_code(cur_ops, OP_W'(k));
      slot_read[k] = (OP_W'(k) < slot_count) && !slot[k][0];
    end
  end

  // The prediction phase issues the read slots only
  always_comb begin
    following_slot = pos.op + 1'b1;
    following_read = 1'b0;
    for (int k = SLOTS - 1; k >= 0; k--) begin
      if (slot_read[k] && (OP_W'(k) > pos.op)) begin
        following_slot = OP_W'(k);
        following_read = 1'b1;
      end
    end
  end

  assign op_write   = slot[pos.op][0];
  assign op_inverse = slot[pos.op][1];
  assign op_first   = transparent && (pos.op == '0);

  // Latest write of the element ahead of the current slot
  always_comb begin
    op_written     = 1'b0;
    op_written_inv = 1'b0;
    elem_write     = 1'b0;
    elem_inv       = 1'b0;
    for (int k = 0; k < SLOTS; k++) begin
      if ((OP_W'(k) < slot_count) && slot[k][0]) begin
        elem_write = 1'b1;
        elem_inv   = slot[k][1];
        if (OP_W'(k) < pos.op) begin
          op_written     = 1'b1;
          op_written_inv = slot[k][1];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Position advance
  // --------------------------------------------------------------------------

  logic              last_op;
  logic              inner_wrap;
  logic              outer_wrap;
  logic              addr_wrap;
  logic              last_elem;
  logic [    BG_W:0] following_bg;
  logic [  OP_W-1:0] following_count;
  logic              following_down;
  logic [RIDX_W-1:0] pos_row_last;
  logic [CIDX_W-1:0] pos_col_last;
  logic [RIDX_W-1:0] region_row_last;
  logic [CIDX_W-1:0] region_col_last;

  assign following_count = program_word[pos.elem+1'b1][OP_W-1:0];
  assign following_down = program_word[pos.elem+1'b1][4];

  assign following_bg = following_of(run_bgs, pos.bg);

  assign pos_row_last = row_last[pos.region];
  assign pos_col_last = col_last[pos.region];

  assign last_op = (transparent && predict) ? !following_read : (pos.op == slot_count - 1'b1);
  assign last_elem = (pos.elem == ELEM_INDEX_W'(ELEMENTS - 1)) || (following_count == '0);
  assign gap_next = transparent && !predict && (pos.op == '0) && !last_op && slot[1][0];
  assign elem_end = last_op && addr_wrap;

  // Address step in the element's order and direction
  always_comb begin
    logic [RIDX_W-1:0] step_row;
    logic [CIDX_W-1:0] step_col;
    step_row   = pos.row;
    step_col   = pos.col;
    inner_wrap = 1'b0;
    outer_wrap = 1'b0;
    if (!cur_fast_col) begin
      inner_wrap = cur_down ? (pos.row == '0) : (pos.row == pos_row_last);
      outer_wrap = cur_down ? (pos.col == '0) : (pos.col == pos_col_last);
      if (!inner_wrap) step_row = cur_down ? pos.row - 1'b1 : pos.row + 1'b1;
      else begin
        step_row = cur_down ? pos_row_last : '0;
        step_col = cur_down ? pos.col - 1'b1 : pos.col + 1'b1;
      end
    end else begin
      inner_wrap = cur_down ? (pos.col == '0) : (pos.col == pos_col_last);
      outer_wrap = cur_down ? (pos.row == '0) : (pos.row == pos_row_last);
      if (!inner_wrap) step_col = cur_down ? pos.col - 1'b1 : pos.col + 1'b1;
      else begin
        step_col = cur_down ? pos_col_last : '0;
        step_row = cur_down ? pos.row - 1'b1 : pos.row + 1'b1;
      end
    end
    addr_wrap = inner_wrap && outer_wrap;

    next_pos = pos;
    next_end = 1'b0;
    region_row_last = row_last[pos.region+1'b1];
    region_col_last = col_last[pos.region+1'b1];
    if (!last_op) begin
      next_pos.op = (transparent && predict) ? following_slot : pos.op + 1'b1;
    end else if (!addr_wrap) begin
      next_pos.op  = '0;
      next_pos.row = step_row;
      next_pos.col = step_col;
    end else if (transparent && (pos.restore || wind_up || (last_elem && !following_bg[BG_W])))
    begin
      // After the last element, or the element an abort lets finish
      if (!pos.restore && restore_needed) begin
        next_pos         = '0;
        next_pos.restore = 1'b1;
        next_pos.bg      = d0_bg;
      end else begin
        next_end = 1'b1;
      end
    end else if (!last_elem) begin
      next_pos.op   = '0;
      next_pos.elem = pos.elem + 1'b1;
      next_pos.row  = following_down ? pos_row_last : '0;
      next_pos.col  = following_down ? pos_col_last : '0;
    end else if (following_bg[BG_W]) begin
      next_pos.op   = '0;
      next_pos.elem = '0;
      next_pos.bg   = following_bg[BG_W-1:0];
      next_pos.row  = first_down ? pos_row_last : '0;
      next_pos.col  = first_down ? pos_col_last : '0;
    end else if (pos.region != final_region) begin
      next_pos.op     = '0;
      next_pos.elem   = '0;
      next_pos.bg     = d0_bg;
      next_pos.region = pos.region + 1'b1;
      next_pos.row    = first_down ? region_row_last : '0;
      next_pos.col    = first_down ? region_col_last : '0;
    end else begin
      next_end = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_restore_only_transparent :
  assert property (@(posedge clk) disable iff (!rst_n) pos.restore |-> transparent);
  a_one_end :
  assert property (@(posedge clk) disable iff (!rst_n) next_end |-> last_op && addr_wrap);
`endif

endmodule
