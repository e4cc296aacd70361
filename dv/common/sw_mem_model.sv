// ============================================================================
// sw_mem_model.sv : SRAM model with spares and fault injection
// ============================================================================

package sw_mem_fault_pkg;

  // --------------------------------------------------------------------------
  // Cells and faults
  // --------------------------------------------------------------------------

  typedef enum int {
    SPACE_MAIN      = 0,
    SPACE_SPARE_ROW = 1,
    SPACE_SPARE_COL = 2,
    SPACE_CROSS     = 3
  } space_e;

  typedef enum int {
    FAULT_STUCK        = 0,
    FAULT_TRANSITION   = 1,
    FAULT_COUPLING     = 2,
    FAULT_INTERMITTENT = 3
  } fault_kind_e;

  // Spare row words are addressed by column group, spare column words by row,
  // and a crossing by index 2 x spare row + spare column.
  typedef struct {
    space_e space;
    int     index;
    int     row;
    int     col;
    int     bit_index;
  } cell_t;

  // value: the stuck value, the value a transition cannot reach, or the value
  // a coupling forces. rise: the aggressor transition (1 for 0 to 1). pattern:
  // bit k set flips read k of the victim word, counted modulo 32.
  typedef struct {
    fault_kind_e kind;
    cell_t       victim;
    bit          value;
    cell_t       aggressor;
    bit          rise;
    bit [31:0]   pattern;
  } fault_t;

  function automatic int word_key(space_e space, int index, int row, int col);
    return (int'(space) << 24) | (index << 20) | (row << 4) | col;
  endfunction

  function automatic int cell_key(cell_t location);
    return word_key(location.space, location.index, location.row, location.col);
  endfunction

  // --------------------------------------------------------------------------
  // State of one memory
  // --------------------------------------------------------------------------

  class mem_state;
    int                 rows;
    int                 cols;
    int unsigned        seed;
    logic        [15:0] store[int];
    int unsigned        read_count[int];
    fault_t             faults          [$];
    longint             accesses;
    int                 idle_requests;

    // Power-up contents are a hash of the seed and the word, so they do not
    // disturb the random streams of the testbench.
    function logic [15:0] power_up(int unsigned seed, int key);
      int unsigned h;
      h = (int'(key) * 32'h9E37_79B1) ^ (seed * 32'h85EB_CA6B);
      h = h ^ (h >> 15);
      h = h * 32'h2C1B_3C6D;
      return 16'(h >> 13);
    endfunction

    // Words take their power-up value when first touched, so building the
    // models of a large build costs nothing at time zero.
    function new(int rows, int cols, int unsigned seed);
      this.rows = rows;
      this.cols = cols;
      this.seed = seed;
    endfunction

    function logic [15:0] word(int key);
      return store.exists(key) ? store[key] : power_up(seed, key);
    endfunction

    function mem_state copy();
      mem_state other;
      other = new(0, 0, 1);
      other.rows = rows;
      other.cols = cols;
      other.seed = seed;
      other.store = store;
      other.read_count = read_count;
      other.faults = faults;
      other.accesses = accesses;
      other.idle_requests = idle_requests;
      return other;
    endfunction

    function void clear_faults();
      faults.delete();
      read_count.delete();
    endfunction

    // Logical address to word, the higher-numbered spare winning
    function int resolve(int spare_sel, int row, int col, bit [1:0] row_en, int row_addr[2],
                         bit [1:0] col_en, int col_addr[2]);
      int sr;
      int sc;
      if (spare_sel == 1) begin
        if ((row & 2) != 0) return word_key(SPACE_CROSS, 2 * (row & 1) + (col & 1), 0, 0);
        return word_key(SPACE_SPARE_ROW, row & 1, 0, col);
      end
      if (spare_sel == 2) begin
        if ((col & 2) != 0) return word_key(SPACE_CROSS, 2 * (row & 1) + (col & 1), 0, 0);
        return word_key(SPACE_SPARE_COL, col & 1, row, 0);
      end
      sr = -1;
      sc = -1;
      for (int s = 0; s < 2; s++) begin
        if (row_en[s] && row_addr[s] == row) sr = s;
        if (col_en[s] && col_addr[s] == col) sc = s;
      end
      if (sr >= 0 && sc >= 0) return word_key(SPACE_CROSS, 2 * sr + sc, 0, 0);
      if (sr >= 0) return word_key(SPACE_SPARE_ROW, sr, 0, col);
      if (sc >= 0) return word_key(SPACE_SPARE_COL, sc, row, 0);
      return word_key(SPACE_MAIN, 0, row, col);
    endfunction

    function logic [15:0] read(int key);
      logic [15:0] value;
      int unsigned count;
      count = read_count.exists(key) ? read_count[key] : 0;
      value = word(key);
      foreach (faults[f]) begin
        if (cell_key(faults[f].victim) != key) continue;
        case (faults[f].kind)
          FAULT_STUCK: value[faults[f].victim.bit_index] = faults[f].value;
          FAULT_INTERMITTENT: begin
            if (faults[f].pattern[count%32]) begin
              value[faults[f].victim.bit_index] = !value[faults[f].victim.bit_index];
            end
          end
          default: ;
        endcase
      end
      read_count[key] = count + 1;
      return value;
    endfunction

    function void write(int key, logic [15:0] data);
      logic [15:0] old_value;
      logic [15:0] new_value;
      old_value = word(key);
      new_value = data;
      foreach (faults[f]) begin
        if (faults[f].kind == FAULT_TRANSITION && cell_key(faults[f].victim) == key) begin
          int b;
          b = faults[f].victim.bit_index;
          if (old_value[b] != new_value[b] && new_value[b] == faults[f].value) begin
            new_value[b] = old_value[b];
          end
        end
      end
      store[key] = new_value;
      foreach (faults[f]) begin
        if (faults[f].kind == FAULT_COUPLING && cell_key(faults[f].aggressor) == key) begin
          int b;
          b = faults[f].aggressor.bit_index;
          if (old_value[b] != new_value[b] && new_value[b] == faults[f].rise) begin
            int victim;
            logic [15:0] victim_word;
            victim = cell_key(faults[f].victim);
            victim_word = word(victim);
            victim_word[faults[f].victim.bit_index] = faults[f].value;
            store[victim] = victim_word;
          end
        end
      end
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Memories by index
  // --------------------------------------------------------------------------

  class mem_db;
    static mem_state memories[int];

    static function mem_state get(int id, int rows, int cols);
      if (!memories.exists(id)) memories[id] = new(rows, cols, 32'h5eed_0000 + id);
      return memories[id];
    endfunction
  endclass

endpackage

// ============================================================================
// Memory model
// ============================================================================

module sw_mem_model #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    parameter int unsigned MEM_ID = 0,
    parameter type mem_req_t = sw_pkg::sw_mem_req_t,
    parameter type mem_rsp_t = sw_pkg::sw_mem_rsp_t,
    parameter type repair_t = sw_pkg::sw_repair_t
) (
    input  logic     clk,
    input  mem_req_t req,
    output mem_rsp_t rsp,
    input  repair_t  repair
);

  import sw_mem_fault_pkg::*;

  localparam int unsigned ROWS = int'(CFG.geom_rows[MEM_ID%4]);
  localparam int unsigned COLS = int'(CFG.geom_cols[MEM_ID%4]);

  mem_state state;

  initial begin
    state = mem_db::get(MEM_ID, ROWS, COLS);
    rsp   = '0;
  end

  always @(posedge clk) begin
    if (req.en === 1'b1) begin
      int key;
      int row_addr[2];
      int col_addr[2];
      for (int s = 0; s < 2; s++) begin
        row_addr[s] = int'(repair.row_addr[s]);
        col_addr[s] = int'(repair.col_addr[s]);
      end
      case (req.spare_sel)
        sw_pkg::SW_SPARE_NONE: begin
          if (int'(req.row) >= ROWS || int'(req.col) >= COLS)
            $error("memory %0d: address row %0d column group %0d outside %0d x %0d", MEM_ID,
                   req.row, req.col, ROWS, COLS);
        end
        sw_pkg::SW_SPARE_ROW: begin
          if (!req.row[1] && int'(req.col) >= COLS)
            $error("memory %0d: spare row word at column group %0d outside %0d", MEM_ID, req.col,
                   COLS);
        end
        sw_pkg::SW_SPARE_COL: begin
          if (!req.col[1] && int'(req.row) >= ROWS)
            $error("memory %0d: spare column word at row %0d outside %0d", MEM_ID, req.row, ROWS);
        end
        default: $error("memory %0d: spare_sel %0d is not defined", MEM_ID, req.spare_sel);
      endcase
      key = state.resolve(
        int'(req.spare_sel),
        int'(req.row),
        int'(req.col),
        repair.row_en,
        row_addr,
        repair.col_en,
        col_addr
      );
      state.accesses++;
      if (req.we) state.write(key, req.wdata);
      else rsp.rdata <= state.read(key);
    end else if (req !== '0) begin
      // Counted, not flagged, so that only the memory tests judge it
      state.idle_requests++;
    end
  end

endmodule
