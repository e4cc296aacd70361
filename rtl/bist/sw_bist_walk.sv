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
    input  logic                                 load_fail,
    input  position_t                            fail_pos,
    output logic      [    OP_W-1:0]             fail_elem_count,
    output logic      [        11:0]             fail_elem_ops,
    input  logic                                 advance,
    output position_t                            pos,
    input  logic                                 restore_needed,
    input  logic                                 wind_up,
    output logic                                 start_empty,
    output logic                                 predict_end,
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

  // Seven slots at most, and an eighth so that every value of op reads one
  localparam int unsigned SLOTS = 8;

  position_t start_pos;
  position_t restart_pos;
  position_t next_pos;

  // --------------------------------------------------------------------------
  // Backgrounds and first position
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
  function automatic position_t entry_of(logic [MODE_W-1:0] of_mode, logic [ROW_W:0] nrows,
                                         logic [COL_W:0] ncols, logic [3:0] bgs, logic skip,
                                         logic has_second, logic down_first, logic down_second);
    position_t            result;
    logic                 spare;
    logic                 down;
    logic      [BG_W-1:0] first;
    logic      [  BG_W:0] second;
    spare = (of_mode == MODE_SPARE);
    first = lowest_bg(bgs);
    second = following_of(bgs, first);
    result = '0;
    result.region = spare ? REGION_ROW0 : REGION_MAIN;
    result.bg = first;
    down = down_first;
    if ((of_mode == MODE_TRANSPARENT) && skip) begin
      if (has_second) begin
        result.elem = ELEM_INDEX_W'(1);
        down = down_second;
      end else if (second[BG_W]) begin
        result.bg = second[BG_W-1:0];
      end
    end
    if (down) begin
      result.row = spare ? '0 : RIDX_W'(nrows) - 1'b1;
      result.col = spare ? CIDX_W'(ncols) + 1'b1 : CIDX_W'(ncols) - 1'b1;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_rows     <= '0;
      run_cols     <= '0;
      run_bgs      <= '0;
      row_last     <= '0;
      col_last     <= '0;
      final_region <= REGION_MAIN;
      d0_bg        <= '0;
      d0_inv       <= 1'b0;
    end else if (start) begin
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

  assign start_pos = entry_of(
      mode, rows, cols, backgrounds, first_write_only, second_elem, first_down, second_down
  );
  // The test phase starts where the prediction phase started
  logic [BG_W-1:0] restart_second_bg;
  logic            restart_down;

  assign restart_second_bg = lowest_bg(run_bgs & ~(4'b0001 << d0_bg));

  always_comb begin
    restart_pos    = '0;
    restart_pos.bg = d0_bg;
    restart_down   = first_down;
    if (first_write_only) begin
      if (second_elem) begin
        restart_pos.elem = ELEM_INDEX_W'(1);
        restart_down     = second_down;
      end else begin
        restart_pos.bg = restart_second_bg;
      end
    end
    if (restart_down) begin
      restart_pos.row = row_last[0];
      restart_pos.col = col_last[0];
    end
  end

  // One write-only element over one background issues nothing
  logic [BG_W:0] start_second_bg;

  assign start_second_bg = following_of(backgrounds, start_d0_bg);
  assign start_empty = (mode == MODE_TRANSPARENT) && first_write_only && !second_elem &&
      !start_second_bg[BG_W];

  // --------------------------------------------------------------------------
  // Element decode
  // --------------------------------------------------------------------------

  // The current element is loaded into a register when the position enters
  // it, which keeps the program multiplexer out of the advance path. In the
  // transparent mode an element that starts with a write gets the added read
  // as slot 0, and count includes it.
  typedef struct packed {
    logic [OP_W-1:0] count;
    logic [11:0]     ops;
    logic            added;
    logic            down;
    logic            fast_col;
  } element_t;

  function automatic element_t element_of(logic [OP_W-1:0] count, logic [11:0] ops, logic down,
                                          logic fast_col, logic with_read);
    element_t result;
    result.count    = count + OP_W'(with_read);
    result.ops      = ops;
    result.added    = with_read;
    result.down     = down;
    result.fast_col = fast_col;
    return result;
  endfunction

  // The restore element is (r, w) with the write of D0
  function automatic element_t restore_element(logic inv);
    element_t result;
    result       = '0;
    result.count = OP_W'(2);
    result.ops   = {10'd0, inv, 1'b1};
    result.added = 1'b1;
    return result;
  endfunction

  element_t                    cur;
  element_t                    next_cur;
  element_t                    following_elem;
  element_t                    first_elem;
  element_t                    start_elem;
  element_t                    restart_elem;
  element_t                    fail_elem;
  element_t                    second_elem_decoded;
  logic                        starting_transparent;
  logic     [ELEM_INDEX_W-1:0] following_index;
  logic                        last_elem;

  assign following_index = pos.elem + 1'b1;
  assign last_elem = (pos.elem == ELEM_INDEX_W'(ELEMENTS - 1)) ||
      (program_word[following_index][OP_W-1:0] == '0);

  assign following_elem = element_of(
      program_word[following_index][OP_W-1:0],
      program_word[following_index][ELEM_W-1:8],
      program_word[following_index][4],
      program_word[following_index][5],
      transparent && program_word[following_index][8]
  );
  assign starting_transparent = start ? (mode == MODE_TRANSPARENT) : transparent;
  assign first_elem = element_of(
      first_count, first_ops, first_down, program_word[0][5], starting_transparent && first_ops[0]
  );

  // The sequencer keeps the failing element for its confirm sequence
  assign fail_elem_count = program_word[fail_pos.elem][OP_W-1:0];
  assign fail_elem_ops = program_word[fail_pos.elem][ELEM_W-1:8];
  assign fail_elem = element_of(
      fail_elem_count,
      fail_elem_ops,
      program_word[fail_pos.elem][4],
      program_word[fail_pos.elem][5],
      1'b0
  );

  // A run starts at element 0, or at element 1 where element 0 is left out.
  // The mode of the start cycle is the one written with START.
  assign second_elem_decoded = element_of(
      program_word[1][OP_W-1:0],
      program_word[1][ELEM_W-1:8],
      second_down,
      program_word[1][5],
      starting_transparent && program_word[1][8]
  );
  assign start_elem = start_pos.elem[0] ? second_elem_decoded : first_elem;
  assign restart_elem = restart_pos.elem[0] ? second_elem_decoded : first_elem;

  // --------------------------------------------------------------------------
  // Slots of the current element
  // --------------------------------------------------------------------------

  logic [ OP_W-1:0]      following_slot;
  logic                  following_read;
  logic [SLOTS-1:0][1:0] slot;
  logic [SLOTS-1:0]      slot_read;

  always_comb begin
    elem_write = 1'b0;
    elem_inv   = 1'b0;
    for (int k = 0; k < SLOTS; k++) begin
      if (cur.added) slot[k] = (k == 0) ? 2'b00 : op_code(cur.ops, OP_W'(k - 1));
      else slot[k] = op_code(cur.ops, OP_W'(k));
      if (OP_W'(k) >= cur.count) slot[k] = 2'b00;
      slot_read[k] = (OP_W'(k) < cur.count) && !slot[k][0];
      if (slot[k][0]) begin
        elem_write = 1'b1;
        elem_inv   = slot[k][1];
      end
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
    for (int k = 0; k < SLOTS; k++) begin
      if (slot[k][0] && (OP_W'(k) < pos.op)) begin
        op_written     = 1'b1;
        op_written_inv = slot[k][1];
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
  logic [    BG_W:0] following_bg;
  logic [RIDX_W-1:0] pos_row_last;
  logic [CIDX_W-1:0] pos_col_last;
  logic [RIDX_W-1:0] region_row_last;
  logic [CIDX_W-1:0] region_col_last;

  assign following_bg = following_of(run_bgs, pos.bg);

  assign pos_row_last = row_last[pos.region];
  assign pos_col_last = col_last[pos.region];

  assign last_op = (transparent && predict) ? !following_read : (pos.op == cur.count - 1'b1);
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
    if (!cur.fast_col) begin
      inner_wrap = cur.down ? (pos.row == '0) : (pos.row == pos_row_last);
      outer_wrap = cur.down ? (pos.col == '0) : (pos.col == pos_col_last);
      if (!inner_wrap) step_row = cur.down ? pos.row - 1'b1 : pos.row + 1'b1;
      else begin
        step_row = cur.down ? pos_row_last : '0;
        step_col = cur.down ? pos.col - 1'b1 : pos.col + 1'b1;
      end
    end else begin
      inner_wrap = cur.down ? (pos.col == '0) : (pos.col == pos_col_last);
      outer_wrap = cur.down ? (pos.row == '0) : (pos.row == pos_row_last);
      if (!inner_wrap) step_col = cur.down ? pos.col - 1'b1 : pos.col + 1'b1;
      else begin
        step_col = cur.down ? pos_col_last : '0;
        step_row = cur.down ? pos.row - 1'b1 : pos.row + 1'b1;
      end
    end
    addr_wrap = inner_wrap && outer_wrap;

    next_pos = pos;
    next_cur = cur;
    next_end = 1'b0;
    predict_end = 1'b0;
    region_row_last = row_last[pos.region+1'b1];
    region_col_last = col_last[pos.region+1'b1];
    if (!last_op) begin
      next_pos.op = (transparent && predict) ? following_slot : pos.op + 1'b1;
    end else if (!addr_wrap) begin
      next_pos.op  = '0;
      next_pos.row = step_row;
      next_pos.col = step_col;
    end else if (transparent && (pos.restore || wind_up || (last_elem && !following_bg[BG_W]))) begin
      // After the last element, or the element an abort lets finish
      // The test phase starts over where the prediction phase ends
      if (!pos.restore && restore_needed) begin
        next_pos         = '0;
        next_pos.restore = 1'b1;
        next_pos.bg      = d0_bg;
        next_cur         = restore_element(d0_inv);
      end else if (predict) begin
        next_pos    = restart_pos;
        next_cur    = restart_elem;
        predict_end = 1'b1;
      end else begin
        next_end = 1'b1;
      end
    end else if (!last_elem) begin
      next_pos.op   = '0;
      next_pos.elem = following_index;
      next_pos.row  = following_elem.down ? pos_row_last : '0;
      next_pos.col  = following_elem.down ? pos_col_last : '0;
      next_cur      = following_elem;
    end else if (following_bg[BG_W]) begin
      next_pos.op   = '0;
      next_pos.elem = '0;
      next_pos.bg   = following_bg[BG_W-1:0];
      next_pos.row  = first_down ? pos_row_last : '0;
      next_pos.col  = first_down ? pos_col_last : '0;
      next_cur      = first_elem;
    end else if (pos.region != final_region) begin
      next_pos.op     = '0;
      next_pos.elem   = '0;
      next_pos.bg     = d0_bg;
      next_pos.region = pos.region + 1'b1;
      next_pos.row    = first_down ? region_row_last : '0;
      next_pos.col    = first_down ? region_col_last : '0;
      next_cur        = first_elem;
    end else begin
      next_end = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Position register
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos <= '0;
      cur <= '0;
    end else if (start) begin
      pos <= start_pos;
      cur <= start_elem;
    end else if (load_fail) begin
      pos <= fail_pos;
      cur <= fail_elem;
    end else if (advance) begin
      pos <= next_pos;
      cur <= next_cur;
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
