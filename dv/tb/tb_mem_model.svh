// ============================================================================
// tb_mem_model.svh : reference model of memory test and repair
// ============================================================================

// ----------------------------------------------------------------------------
// Result codes and spare bits
// ----------------------------------------------------------------------------

localparam int MEM_NOT_TESTED   = 0;
localparam int MEM_CLEAN        = 1;
localparam int MEM_REPAIRED     = 2;
localparam int MEM_UNREPAIRABLE = 3;
localparam int MEM_VERIFY_FAIL  = 4;

localparam int MEM_ELEMENTS     = 16;
localparam int MEM_MAX_OPS      = 6;

typedef struct {
  int spare_sel;
  int row;
  int col;
} tb_mem_addr_t;

typedef struct {
  int row;
  int col;
  bit solid;
} tb_mem_fail_t;

function automatic bit [15:0] mem_background(int index, bit r0, bit c0);
  case (index)
    0:       return 16'h0000;
    1:       return (r0 == c0) ? 16'h5555 : 16'hAAAA;
    2:       return r0 ? 16'hFFFF : 16'h0000;
    default: return 16'h5555;
  endcase
endfunction

function automatic string mem_result_name(int code);
  case (code)
    MEM_NOT_TESTED:   return "NOT_TESTED";
    MEM_CLEAN:        return "CLEAN";
    MEM_REPAIRED:     return "REPAIRED";
    MEM_UNREPAIRABLE: return "UNREPAIRABLE";
    MEM_VERIFY_FAIL:  return "VERIFY_FAIL";
    default:          return "BAD_CODE";
  endcase
endfunction

// ----------------------------------------------------------------------------
// March program
// ----------------------------------------------------------------------------

class tb_march;
  bit [31:0] words   [MEM_ELEMENTS];
  int        elements;
  int        count   [MEM_ELEMENTS];
  bit        down    [MEM_ELEMENTS];
  bit        fast_col[MEM_ELEMENTS];
  bit        write   [MEM_ELEMENTS][MEM_MAX_OPS];
  bit        inverse [MEM_ELEMENTS][MEM_MAX_OPS];

  function void load(bit [31:0] program_words[MEM_ELEMENTS]);
    words = program_words;
    elements = 0;
    for (int e = 0; e < MEM_ELEMENTS; e++) begin
      int ops = int'(words[e][2:0]);
      if (ops == 0) break;
      if (ops == 7) ops = 6;
      count[e] = ops;
      down[e] = words[e][4];
      fast_col[e] = words[e][5];
      for (int k = 0; k < MEM_MAX_OPS; k++) begin
        write[e][k] = words[e][8+2*k];
        inverse[e][k] = words[e][9+2*k];
      end
      elements++;
    end
  endfunction

  // Value that PROGRAM reads back
  function bit [31:0] stored(int element);
    bit [31:0] value = words[element];
    if (value[2:0] == 3'd7) value[2:0] = 3'd6;
    return value;
  endfunction

  function int ops();
    int total = 0;
    for (int e = 0; e < elements; e++) total += count[e];
    return total;
  endfunction

  function string describe();
    string text = "";
    for (int e = 0; e < elements; e++) begin
      text = {text, down[e] ? "dn" : "up", fast_col[e] ? "c(" : "r("};
      for (int k = 0; k < count[e]; k++)
        text = {text, write[e][k] ? "w" : "r", inverse[e][k] ? "1" : "0", (k + 1 < count[e]) ? "," : ")"};
      if (e + 1 < elements) text = {text, " "};
    end
    return text;
  endfunction
endclass

// ----------------------------------------------------------------------------
// One memory through one run
// ----------------------------------------------------------------------------

// Replays the operation stream of the run on a copy of the testbench memory,
// so it predicts the spare test, the confirmed fails, repairability and the
// verify pass from the injected faults alone.
class tb_mem_model;
  int                         memory;
  int                         rows;
  int                         cols;
  tb_march                    march;
  int                         repeats;
  bit                  [ 3:0] backgrounds;
  sw_mem_fault_pkg::mem_state state;

  sw_repair_t                 applied;
  bit                         row_en       [2];
  int                         row_addr     [2];
  bit                         col_en       [2];
  int                         col_addr     [2];

  bit                  [ 3:0] spare_failed;
  bit                         row_avail    [2];
  bit                         col_avail    [2];
  tb_mem_fail_t               fails        [$];
  int                         solid;
  int                         intermittent;
  longint                     accesses;
  longint                     confirm_cycles;
  bit                         verify_failed;

  function new(int memory, int rows, int cols, tb_march march, int repeats,
               bit [3:0] backgrounds, sw_mem_fault_pkg::mem_state snapshot, sw_repair_t applied);
    this.memory = memory;
    this.rows = rows;
    this.cols = cols;
    this.march = march;
    this.repeats = repeats;
    this.backgrounds = backgrounds;
    this.state = snapshot;
    this.applied = applied;
    use_repair(applied);
  endfunction

  function void use_repair(sw_repair_t repair);
    for (int s = 0; s < 2; s++) begin
      row_en[s] = repair.row_en[s];
      row_addr[s] = int'(repair.row_addr[s]);
      col_en[s] = repair.col_en[s];
      col_addr[s] = int'(repair.col_addr[s]);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Regions
  // --------------------------------------------------------------------------

  // Region 0 is the main array, 1 and 2 the spare rows, 3 and 4 the spare
  // column groups, in ascending order
  function void region_addresses(int region, bit fast_col, ref tb_mem_addr_t list[$]);
    list.delete();
    if (region == 0) begin
      if (fast_col) begin
        for (int r = 0; r < rows; r++) for (int c = 0; c < cols; c++) list.push_back('{0, r, c});
      end else begin
        for (int c = 0; c < cols; c++) for (int r = 0; r < rows; r++) list.push_back('{0, r, c});
      end
    end else if (region <= 2) begin
      int s = region - 1;
      for (int c = 0; c < cols; c++) list.push_back('{1, s, c});
      for (int x = 0; x < 2; x++) list.push_back('{1, 2 + s, x});
    end else begin
      int c = region - 3;
      for (int r = 0; r < rows; r++) list.push_back('{2, r, c});
      for (int x = 0; x < 2; x++) list.push_back('{2, x, 2 + c});
    end
  endfunction

  function bit [15:0] data_of(int background, tb_mem_addr_t address, bit invert);
    bit [15:0] value = mem_background(background, address.row[0], address.col[0]);
    return invert ? ~value : value;
  endfunction

  // One memory access, returns 1 on a miscompare
  function bit access(tb_mem_addr_t address, bit write, bit [15:0] data);
    int key;
    key = state.resolve(address.spare_sel, address.row, address.col, {row_en[1], row_en[0]},
                        row_addr, {col_en[1], col_en[0]}, col_addr);
    accesses++;
    if (write) begin
      state.write(key, data);
      return 0;
    end
    return state.read(key) !== data;
  endfunction

  // --------------------------------------------------------------------------
  // Operation stream of one region over every background
  // --------------------------------------------------------------------------

  typedef struct {
    tb_mem_addr_t address;
    int           element;
    int           background;
    int           op;
  } op_t;

  function void stream(int region, ref op_t ops[$]);
    tb_mem_addr_t list[$];
    ops.delete();
    for (int b = 0; b < 4; b++) begin
      if (!backgrounds[b]) continue;
      for (int e = 0; e < march.elements; e++) begin
        region_addresses(region, march.fast_col[e], list);
        for (int i = 0; i < list.size(); i++) begin
          int index = march.down[e] ? list.size() - 1 - i : i;
          for (int k = 0; k < march.count[e]; k++) ops.push_back('{list[index], e, b, k});
        end
      end
    end
  endfunction

  function bit issue(op_t item);
    bit invert = march.inverse[item.element][item.op];
    bit write = march.write[item.element][item.op];
    return access(item.address, write, data_of(item.background, item.address, invert));
  endfunction

  // --------------------------------------------------------------------------
  // Steps of the run
  // --------------------------------------------------------------------------

  function void spare_test();
    op_t ops[$];
    spare_failed = '0;
    for (int region = 1; region <= 4; region++) begin
      stream(region, ops);
      foreach (ops[i]) if (issue(ops[i])) spare_failed[region-1] = 1'b1;
    end
    for (int s = 0; s < 2; s++) begin
      row_avail[s] = !applied.row_en[s] && !spare_failed[s];
      col_avail[s] = !applied.col_en[s] && !spare_failed[2+s];
    end
  endfunction

  // A failing read leaves the next two operations issued. Their compares are
  // dropped and both are issued again after the confirmation.
  function void main_test();
    op_t ops[$];
    fails.delete();
    solid = 0;
    intermittent = 0;
    confirm_cycles = 0;
    use_repair(applied);
    stream(0, ops);
    for (int i = 0; i < ops.size(); i++) begin
      if (!issue(ops[i])) continue;
      for (int j = 1; j <= 2; j++) if (i + j < ops.size()) void'(issue(ops[i+j]));
      confirm(ops[i]);
    end
  endfunction

  function void confirm(op_t failing);
    int element = failing.element;
    bit solid_fail = 1;
    for (int r = 0; r < repeats; r++) begin
      bit missed = 0;
      void'(access(failing.address, 1,
                   data_of(failing.background, failing.address, march.inverse[element][0])));
      for (int k = 0; k < march.count[element]; k++) begin
        if (access(failing.address, march.write[element][k],
                   data_of(failing.background, failing.address, march.inverse[element][k])))
          missed = 1;
      end
      if (!missed) solid_fail = 0;
    end
    void'(access(failing.address, 1, data_of(failing.background, failing.address,
                                            march.inverse[element][failing.op])));
    fails.push_back('{failing.address.row, failing.address.col, solid_fail});
    if (solid_fail) solid++;
    else intermittent++;
    confirm_cycles += repeats * (march.count[element] + 1) + 7;
  endfunction

  function bit verify(sw_repair_t repair);
    op_t ops[$];
    bit failed = 0;
    use_repair(repair);
    stream(0, ops);
    foreach (ops[i]) if (issue(ops[i])) failed = 1;
    use_repair(applied);
    return failed;
  endfunction

  // --------------------------------------------------------------------------
  // Coverage of the failing addresses
  // --------------------------------------------------------------------------

  function int word_of(int row, int col, bit r_en[2], int r_addr[2], bit c_en[2], int c_addr[2]);
    return state.resolve(0, row, col, {r_en[1], r_en[0]}, r_addr, {c_en[1], c_en[0]}, c_addr);
  endfunction

  // A failing address is covered when the repair moves it to another word.
  // Every word that an available spare brings in passed the spare test.
  function bit covers(bit r_en[2], int r_addr[2], bit c_en[2], int c_addr[2]);
    bit a_row_en[2];
    int a_row_addr[2];
    bit a_col_en[2];
    int a_col_addr[2];
    for (int s = 0; s < 2; s++) begin
      a_row_en[s] = applied.row_en[s];
      a_row_addr[s] = int'(applied.row_addr[s]);
      a_col_en[s] = applied.col_en[s];
      a_col_addr[s] = int'(applied.col_addr[s]);
    end
    foreach (fails[f]) begin
      if (word_of(fails[f].row, fails[f].col, r_en, r_addr, c_en, c_addr) ==
          word_of(fails[f].row, fails[f].col, a_row_en, a_row_addr, a_col_en, a_col_addr))
        return 0;
    end
    return 1;
  endfunction

  // Every placement of the available column spares on the column groups,
  // then every placement of the available row spares on the rows whose fails
  // the columns leave. A placement never uncovers an address that another
  // one covers, so the rows left over must each take a row spare.
  function bit search();
    bit a_row_en[2];
    int a_row_addr[2];
    bit a_col_en[2];
    int a_col_addr[2];
    if (fails.size() == 0) return 1;
    for (int s = 0; s < 2; s++) begin
      a_row_en[s] = applied.row_en[s];
      a_row_addr[s] = int'(applied.row_addr[s]);
      a_col_en[s] = applied.col_en[s];
      a_col_addr[s] = int'(applied.col_addr[s]);
    end
    for (int c0 = -1; c0 < (col_avail[0] ? cols : 0); c0++) begin
      for (int c1 = -1; c1 < (col_avail[1] ? cols : 0); c1++) begin
        bit c_en[2] = a_col_en;
        int c_addr[2] = a_col_addr;
        int open_rows[$];
        bit seen[int];
        int spare_rows = int'(row_avail[0]) + int'(row_avail[1]);
        if (c0 >= 0) begin
          c_en[0] = 1;
          c_addr[0] = c0;
        end
        if (c1 >= 0) begin
          c_en[1] = 1;
          c_addr[1] = c1;
        end
        foreach (fails[f]) begin
          if (seen.exists(fails[f].row)) continue;
          if (word_of(fails[f].row, fails[f].col, a_row_en, a_row_addr, c_en, c_addr) ==
              word_of(fails[f].row, fails[f].col, a_row_en, a_row_addr, a_col_en, a_col_addr)) begin
            seen[fails[f].row] = 1;
            open_rows.push_back(fails[f].row);
          end
        end
        if (open_rows.size() > spare_rows) continue;
        for (int i0 = -1; i0 < (row_avail[0] ? open_rows.size() : 0); i0++) begin
          for (int i1 = -1; i1 < (row_avail[1] ? open_rows.size() : 0); i1++) begin
            bit r_en[2] = a_row_en;
            int r_addr[2] = a_row_addr;
            if (i0 >= 0) begin
              r_en[0] = 1;
              r_addr[0] = open_rows[i0];
            end
            if (i1 >= 0) begin
              r_en[1] = 1;
              r_addr[1] = open_rows[i1];
            end
            if (covers(r_en, r_addr, c_en, c_addr)) return 1;
          end
        end
      end
    end
    return 0;
  endfunction

  // --------------------------------------------------------------------------
  // Checks of the repair that the design chose
  // --------------------------------------------------------------------------

  // Returns an empty string when the repair follows the record rules
  function string check_repair(sw_repair_t repair);
    bit fail_row[int];
    bit fail_col[int];
    bit r_en[2];
    int r_addr[2];
    bit c_en[2];
    int c_addr[2];
    int added = 0;
    foreach (fails[f]) begin
      fail_row[fails[f].row] = 1;
      fail_col[fails[f].col] = 1;
    end
    for (int s = 0; s < 2; s++) begin
      r_en[s] = repair.row_en[s];
      r_addr[s] = int'(repair.row_addr[s]);
      c_en[s] = repair.col_en[s];
      c_addr[s] = int'(repair.col_addr[s]);
      if (repair.row_en[s] != applied.row_en[s] || repair.row_addr[s] != applied.row_addr[s]) begin
        if (!row_avail[s] || !repair.row_en[s])
          return $sformatf("spare row %0d changed but was not available", s);
        if (!fail_row.exists(r_addr[s]))
          return $sformatf("spare row %0d takes row %0d, which did not fail", s, r_addr[s]);
        added++;
      end
      if (repair.col_en[s] != applied.col_en[s] || repair.col_addr[s] != applied.col_addr[s]) begin
        if (!col_avail[s] || !repair.col_en[s])
          return $sformatf("spare column group %0d changed but was not available", s);
        if (!fail_col.exists(c_addr[s]))
          return $sformatf("spare column group %0d takes group %0d, which did not fail", s,
                           c_addr[s]);
        added++;
      end
    end
    if (added == 0) return "no spare enabled";
    if (!covers(r_en, r_addr, c_en, c_addr)) return "a failing address is left uncovered";
    return "";
  endfunction

  // New rows take the available spare rows from the lowest index up, in
  // ascending address order, and new column groups likewise
  function string order_error(sw_repair_t repair);
    int  row_new[$];
    int  col_new[$];
    int  row_free[$];
    int  col_free[$];
    for (int s = 0; s < 2; s++) begin
      if (row_avail[s]) row_free.push_back(s);
      if (col_avail[s]) col_free.push_back(s);
      if (repair.row_en[s] != applied.row_en[s] || repair.row_addr[s] != applied.row_addr[s])
        row_new.push_back(s);
      if (repair.col_en[s] != applied.col_en[s] || repair.col_addr[s] != applied.col_addr[s])
        col_new.push_back(s);
    end
    foreach (row_new[i]) begin
      if (row_new[i] != row_free[i])
        return $sformatf("spare row %0d taken while spare row %0d was free", row_new[i],
                         row_free[i]);
      if (i > 0 && repair.row_addr[row_new[i]] <= repair.row_addr[row_new[i-1]])
        return $sformatf("spare row %0d holds row %0d, below row %0d of spare row %0d",
                         row_new[i], repair.row_addr[row_new[i]],
                         repair.row_addr[row_new[i-1]], row_new[i-1]);
    end
    foreach (col_new[i]) begin
      if (col_new[i] != col_free[i])
        return $sformatf("spare column group %0d taken while spare column group %0d was free",
                         col_new[i], col_free[i]);
      if (i > 0 && repair.col_addr[col_new[i]] <= repair.col_addr[col_new[i-1]])
        return $sformatf(
            "spare column group %0d holds group %0d, below group %0d of spare column group %0d",
            col_new[i], repair.col_addr[col_new[i]], repair.col_addr[col_new[i-1]],
            col_new[i-1]);
    end
    return "";
  endfunction

  // Spare 1 of a kind holds an address that failed and only spare 0 of that
  // kind is available, so spare 0 must not take that address
  function bit hidden();
    foreach (fails[f]) begin
      if (applied.row_en[1] && row_avail[0] && !row_avail[1] && fails[f].row == applied.row_addr[1])
        return 1;
      if (applied.col_en[1] && col_avail[0] && !col_avail[1] && fails[f].col == applied.col_addr[1])
        return 1;
    end
    return 0;
  endfunction

  function bit [31:0] result_word(int code);
    return {8'h00, 8'(intermittent > 255 ? 255 : intermittent), 8'(solid > 255 ? 255 : solid),
            spare_failed, 1'b0, 3'(code)};
  endfunction

  function string describe_fails();
    string text = "";
    foreach (fails[f]) begin
      if (f == 12) begin
        text = {text, " ..."};
        break;
      end
      text = {text, $sformatf(" (%0d,%0d)%s", fails[f].row, fails[f].col, fails[f].solid ? "" : "i")};
    end
    return text;
  endfunction
endclass
