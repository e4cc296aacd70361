// ============================================================================
// sw_bira.sv : built-in redundancy analysis for one BIST group
// ============================================================================

module sw_bira #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    parameter type repair_t = sw_pkg::sw_repair_t,
    localparam int unsigned ROW_W = sw_pkg::SW_MEM_ROW_W,
    localparam int unsigned COL_W = sw_pkg::SW_MEM_COL_W,
    localparam int unsigned SPARES = sw_pkg::SW_SPARES,
    localparam int unsigned RESULT_W = 2
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   start,
    input  logic    [     ROW_W:0] rows,
    input  logic    [     COL_W:0] cols,
    input  logic    [  SPARES-1:0] row_avail,
    input  logic    [  SPARES-1:0] col_avail,
    input  repair_t                applied,
    input  logic                   fail_valid,
    input  logic    [   ROW_W-1:0] fail_row,
    input  logic    [   COL_W-1:0] fail_col,
    input  logic                   test_done,
    output logic                   busy,
    output logic                   done,
    output logic    [RESULT_W-1:0] result,
    output repair_t                rec
);

  localparam int unsigned GROUPS = 1 << COL_W;
  localparam int unsigned DEPTH = SPARES * (SPARES + 1);
  localparam int unsigned SPARE_COUNT_W = $clog2(SPARES + 1);
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUPS + 1);
  localparam int unsigned PICK_W = $clog2(DEPTH + 1);

  localparam logic [RESULT_W-1:0] RESULT_NONE = 2'd0;
  localparam logic [RESULT_W-1:0] RESULT_CLEAN = 2'd1;
  localparam logic [RESULT_W-1:0] RESULT_REPAIRED = 2'd2;
  localparam logic [RESULT_W-1:0] RESULT_UNREPAIRABLE = 2'd3;

  // --------------------------------------------------------------------------
  // Allocation order
  // --------------------------------------------------------------------------

  // Every set of at most SPARES stored rows, smallest sets first and, within
  // one size, in ascending order of the set's bit mask.
  function automatic int unsigned choice_count();
    int unsigned total;
    total = 0;
    for (int unsigned mask = 0; mask < (1 << DEPTH); mask++) begin
      if ($unsigned($countones(mask)) <= SPARES) total++;
    end
    return total;
  endfunction

  localparam int unsigned CHOICES = choice_count();
  localparam int unsigned CHOICE_W = $clog2(CHOICES);
  localparam int unsigned TABLE_SIZE = 1 << CHOICE_W;

  // The unused tail selects every entry, which never fits.
  typedef logic [TABLE_SIZE-1:0][DEPTH-1:0] choice_table_t;

  function automatic choice_table_t choice_table();
    choice_table_t table_value;
    int unsigned   index;
    table_value = '1;
    index       = 0;
    for (int unsigned size = 0; size <= SPARES; size++) begin
      for (int unsigned mask = 0; mask < (1 << DEPTH); mask++) begin
        if ($unsigned($countones(mask)) == size) begin
          table_value[index] = DEPTH'(mask);
          index++;
        end
      end
    end
    return table_value;
  endfunction

  localparam choice_table_t CHOICE = choice_table();

  // The shadow rule below and the record order are exact for two spares of
  // each kind, which is what the memory repair port has.
  if (SPARES != 2) begin : g_spares_check
    $error("sw_bira supports two spare rows and two spare column groups");
  end

  for (genvar geometry = 0; geometry < sw_pkg::SW_GEOM_CLASSES; geometry++) begin : g_geometry_check
    if (32'(CFG.geom_rows[geometry]) > (1 << ROW_W) || 32'(CFG.geom_cols[geometry]) > GROUPS) begin : g_wide
      $error("sw_bira: geometry class %0d exceeds the fail address width", geometry);
    end
  end

  typedef enum logic {
    STATE_COLLECT,
    STATE_CHECK
  } state_e;

  // --------------------------------------------------------------------------
  // Memory under test
  // --------------------------------------------------------------------------

  logic    [   ROW_W:0] rows_q;
  logic    [   COL_W:0] cols_q;
  logic    [SPARES-1:0] row_avail_q;
  logic    [SPARES-1:0] col_avail_q;
  repair_t              applied_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_q      <= '0;
      cols_q      <= '0;
      row_avail_q <= '0;
      col_avail_q <= '0;
      applied_q   <= '0;
    end else if (start) begin
      rows_q      <= rows;
      cols_q      <= cols;
      row_avail_q <= row_avail;
      col_avail_q <= col_avail;
      applied_q   <= applied;
    end
  end

  logic [SPARE_COUNT_W-1:0] row_spares;
  logic [SPARE_COUNT_W-1:0] col_spares;

  assign row_spares = SPARE_COUNT_W'($unsigned($countones(row_avail_q)));
  assign col_spares = SPARE_COUNT_W'($unsigned($countones(col_avail_q)));

  // --------------------------------------------------------------------------
  // Fail intake
  // --------------------------------------------------------------------------

  state_e             state;
  logic               end_seen;
  logic               intake_valid;
  logic   [ROW_W-1:0] intake_row;
  logic   [COL_W-1:0] intake_col;
  logic               in_range;
  logic               range_error;
  logic               late_fail;
  logic               order_error;
  logic               store_valid;

  assign busy      = end_seen || state == STATE_CHECK;
  assign late_fail = fail_valid && busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_valid <= 1'b0;
      intake_row   <= '0;
      intake_col   <= '0;
      end_seen     <= 1'b0;
    end else begin
      intake_valid <= fail_valid && !busy && !start;
      intake_row   <= fail_row;
      intake_col   <= fail_col;
      end_seen     <= test_done && !busy && !start;
    end
  end

  assign in_range    = {1'b0, intake_row} < rows_q && {1'b0, intake_col} < cols_q;
  assign store_valid = intake_valid && in_range;

  // A fail outside the geometry or one that arrives during allocation cannot
  // be placed in the map. Either one makes the memory unrepairable rather than
  // let a result stand that never saw the fail.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_error <= 1'b0;
      order_error <= 1'b0;
    end else if (start) begin
      range_error <= 1'b0;
      order_error <= 1'b0;
    end else begin
      if (intake_valid && !in_range) range_error <= 1'b1;
      if (late_fail) order_error <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Fail store
  // --------------------------------------------------------------------------

  logic [ DEPTH-1:0]             entry_valid;
  logic [ DEPTH-1:0][ ROW_W-1:0] entry_row;
  logic [ DEPTH-1:0][GROUPS-1:0] entry_mask;
  logic [GROUPS-1:0]             must_col;
  logic                          overflow;

  sw_bira_store #(
      .ROW_W (ROW_W),
      .COL_W (COL_W),
      .SPARES(SPARES)
  ) u_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (start),
      .row_spares (row_spares),
      .col_spares (col_spares),
      .fail_valid (store_valid),
      .fail_row   (intake_row),
      .fail_col   (intake_col),
      .entry_valid(entry_valid),
      .entry_row  (entry_row),
      .entry_mask (entry_mask),
      .must_col   (must_col),
      .overflow   (overflow)
  );

  // --------------------------------------------------------------------------
  // Shadowed addresses
  // --------------------------------------------------------------------------

  // An enabled spare hides a new spare of lower index at the same address, so
  // such a row or column group cannot take any available spare.
  logic [ DEPTH-1:0] row_blocked;
  logic [GROUPS-1:0] col_blocked;

  always_comb begin
    row_blocked = '0;
    col_blocked = '0;
    for (int unsigned spare = 0; spare < SPARES; spare++) begin
      if (applied_q.row_en[spare] && (row_avail_q >> (spare + 1)) == '0) begin
        for (int unsigned k = 0; k < DEPTH; k++) begin
          if (entry_row[k] == applied_q.row_addr[spare]) row_blocked[k] = 1'b1;
        end
      end
      if (applied_q.col_en[spare] && (col_avail_q >> (spare + 1)) == '0) begin
        col_blocked[applied_q.col_addr[spare]] = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Coverage check
  // --------------------------------------------------------------------------

  logic [     CHOICE_W-1:0] choice;
  logic [        DEPTH-1:0] selected;
  logic [        DEPTH-1:0] selected_following;
  logic [       PICK_W-1:0] selected_count;
  logic [       GROUPS-1:0] covered;
  logic [GROUP_COUNT_W-1:0] covered_count;
  logic                     fits;
  logic                     exhausted;
  logic                     beyond_repair;
  logic                     empty;

  // The subset of each choice is registered beside the choice, which keeps
  // the table lookup out of the coverage check.
  assign selected_following = CHOICE[choice+1'b1];

  always_comb begin
    selected_count = PICK_W'($unsigned($countones(selected)));
    covered        = must_col;
    for (int unsigned k = 0; k < DEPTH; k++) begin
      if (entry_valid[k] && !selected[k]) covered = covered | entry_mask[k];
    end
    covered_count = GROUP_COUNT_W'($unsigned($countones(covered)));
  end

  // A row that fails in more groups than there are column spares fits only
  // when it is selected, so the row half of must-repair needs no flag here.
  assign fits = selected_count <= PICK_W'(row_spares)
             && (selected & ~entry_valid) == '0
             && (selected & row_blocked) == '0
             && covered_count <= GROUP_COUNT_W'(col_spares)
             && (covered & col_blocked) == '0;

  assign exhausted = selected_count > PICK_W'(row_spares) || choice == CHOICE_W'(CHOICES - 1);
  assign empty = entry_valid == '0 && must_col == '0;

  // A late fail counts in the cycle it arrives as well. order_error is set
  // one edge later, too late when the result is decided in that cycle.
  assign beyond_repair = overflow || range_error || order_error || late_fail;

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------

  logic    [       SPARES-1:0][ROW_W-1:0] row_pick;
  logic    [       SPARES-1:0][ROW_W-1:0] row_sorted;
  logic    [       SPARES-1:0][COL_W-1:0] col_pick;
  logic    [       PICK_W-1:0]            pick_rank;
  logic    [GROUP_COUNT_W-1:0]            covered_rank;
  logic    [       PICK_W-1:0]            row_rank;
  logic    [GROUP_COUNT_W-1:0]            col_rank;
  repair_t                                rec_next;

  // Selected rows in store order, covered groups in ascending order
  always_comb begin
    row_pick = '0;
    col_pick = '0;
    pick_rank = '0;
    covered_rank = '0;
    for (int unsigned k = 0; k < DEPTH; k++) begin
      if (selected[k]) begin
        if (pick_rank < PICK_W'(SPARES)) row_pick[pick_rank[SPARE_COUNT_W-1:0]] = entry_row[k];
        pick_rank = pick_rank + 1'b1;
      end
    end
    for (int unsigned group = 0; group < GROUPS; group++) begin
      if (covered[group]) begin
        if (covered_rank < GROUP_COUNT_W'(SPARES)) begin
          col_pick[covered_rank[SPARE_COUNT_W-1:0]] = COL_W'(group);
        end
        covered_rank = covered_rank + 1'b1;
      end
    end
  end

  // The store keeps rows in the order of their first fail, so a selected
  // pair is swapped into address order before it reaches the spares.
  always_comb begin
    row_sorted = row_pick;
    if (pick_rank > PICK_W'(1) && row_pick[0] > row_pick[1]) begin
      row_sorted[0] = row_pick[1];
      row_sorted[1] = row_pick[0];
    end
  end

  // Available spares take them in index order
  always_comb begin
    rec_next = '0;
    row_rank = '0;
    col_rank = '0;
    for (int unsigned spare = 0; spare < SPARES; spare++) begin
      if (row_avail_q[spare]) begin
        if (row_rank < selected_count) begin
          rec_next.row_en[spare]   = 1'b1;
          rec_next.row_addr[spare] = row_sorted[row_rank[SPARE_COUNT_W-1:0]];
        end
        row_rank = row_rank + 1'b1;
      end
      if (col_avail_q[spare]) begin
        if (col_rank < covered_count) begin
          rec_next.col_en[spare]   = 1'b1;
          rec_next.col_addr[spare] = col_pick[col_rank[SPARE_COUNT_W-1:0]];
        end
        col_rank = col_rank + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Allocation control
  // --------------------------------------------------------------------------

  // The records of every checked choice are loaded, so the fit decision does
  // not reach the record register. The records of the last choice checked
  // are the fitting one's, and the output shows them only with REPAIRED.
  repair_t rec_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rec_q <= '0;
    else if (start) rec_q <= '0;
    else if (state == STATE_CHECK) rec_q <= rec_next;
  end

  assign rec = (result == RESULT_REPAIRED) ? rec_q : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state    <= STATE_COLLECT;
      choice   <= '0;
      selected <= CHOICE[0];
      done     <= 1'b0;
      result   <= RESULT_NONE;
    end else if (start) begin
      state    <= STATE_COLLECT;
      choice   <= '0;
      selected <= CHOICE[0];
      done     <= 1'b0;
      result   <= RESULT_NONE;
    end else begin
      done <= 1'b0;
      case (state)
        STATE_COLLECT: begin
          if (end_seen) begin
            state    <= STATE_CHECK;
            choice   <= '0;
            selected <= CHOICE[0];
            result   <= RESULT_NONE;
          end
        end
        STATE_CHECK: begin
          if (beyond_repair) begin
            state  <= STATE_COLLECT;
            done   <= 1'b1;
            result <= RESULT_UNREPAIRABLE;
          end else if (empty) begin
            state  <= STATE_COLLECT;
            done   <= 1'b1;
            result <= RESULT_CLEAN;
          end else if (fits) begin
            state  <= STATE_COLLECT;
            done   <= 1'b1;
            result <= RESULT_REPAIRED;
          end else if (exhausted) begin
            state  <= STATE_COLLECT;
            done   <= 1'b1;
            result <= RESULT_UNREPAIRABLE;
          end else begin
            choice   <= choice + 1'b1;
            selected <= selected_following;
          end
        end
        default: state <= STATE_COLLECT;
      endcase
    end
  end

`ifndef SYNTHESIS
  function automatic logic records_cover_store();
    logic [GROUPS-1:0] replaced;
    logic              row_replaced;
    replaced = '0;
    for (int unsigned spare = 0; spare < SPARES; spare++) begin
      if (rec.col_en[spare]) replaced[rec.col_addr[spare]] = 1'b1;
    end
    if ((must_col & ~replaced) != '0) return 1'b0;
    for (int unsigned k = 0; k < DEPTH; k++) begin
      row_replaced = 1'b0;
      for (int unsigned spare = 0; spare < SPARES; spare++) begin
        if (rec.row_en[spare] && rec.row_addr[spare] == entry_row[k]) row_replaced = 1'b1;
      end
      if (entry_valid[k] && !row_replaced && (entry_mask[k] & ~replaced) != '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic records_have_addresses();
    logic found;
    for (int unsigned spare = 0; spare < SPARES; spare++) begin
      found = 1'b0;
      for (int unsigned k = 0; k < DEPTH; k++) begin
        if (entry_valid[k] && entry_row[k] == rec.row_addr[spare]) found = 1'b1;
      end
      if (rec.row_en[spare] && !found) return 1'b0;
      if (rec.col_en[spare] && {1'b0, rec.col_addr[spare]} >= cols_q) return 1'b0;
      if (rec.col_en[spare] && !(must_col[rec.col_addr[spare]] || column_in_store(
              rec.col_addr[spare]
          )))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic column_in_store(logic [COL_W-1:0] group);
    for (int unsigned k = 0; k < DEPTH; k++) begin
      if (entry_valid[k] && entry_mask[k][group]) return 1'b1;
    end
    return 1'b0;
  endfunction

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  a_done_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy);

  a_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n || start)
      test_done && !busy |-> ##[1:CHOICES+2] done);

  a_selected_follows_choice :
  assert property (@(posedge clk) disable iff (!rst_n) selected == CHOICE[choice]);

  a_late_fail_at_end_unrepairable :
  assert property (@(posedge clk) disable iff (!rst_n || start)
      late_fail && end_seen |-> ##2 done && result == RESULT_UNREPAIRABLE && rec == '0);

  a_late_fail_in_check_unrepairable :
  assert property (@(posedge clk) disable iff (!rst_n || start)
      late_fail && state == STATE_CHECK |=> done && result == RESULT_UNREPAIRABLE && rec == '0);

  a_start_alone :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !fail_valid && !test_done);

  a_avail_not_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> (row_avail & applied.row_en) == '0 && (col_avail & applied.col_en) == '0);

  a_records_only_when_repaired :
  assert property (@(posedge clk) disable iff (!rst_n) result != RESULT_REPAIRED |-> rec == '0);

  a_repaired_has_records :
  assert property (@(posedge clk) disable iff (!rst_n)
      result == RESULT_REPAIRED |-> (rec.row_en != '0 || rec.col_en != '0));

  a_records_on_available_spares :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rec.row_en & ~row_avail_q) == '0 && (rec.col_en & ~col_avail_q) == '0);

  a_records_have_addresses :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> records_have_addresses());

  a_records_ascending :
  assert property (@(posedge clk) disable iff (!rst_n)
      (&rec.row_en -> rec.row_addr[0] < rec.row_addr[1]) &&
      (&rec.col_en -> rec.col_addr[0] < rec.col_addr[1]));

  a_records_cover_store :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && result == RESULT_REPAIRED |-> records_cover_store());

  a_result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !start && !end_seen ##1 !done |-> result == $past(
      result
  ) && rec == $past(
      rec
  ));

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({busy, done, result, rec}));
`endif

endmodule
