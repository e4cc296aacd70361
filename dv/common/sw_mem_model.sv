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
  // Functional owner
  // --------------------------------------------------------------------------

  typedef enum int {
    OWNER_FOLLOW     = 0,
    OWNER_STALL      = 1,
    OWNER_DROP_EARLY = 2,
    OWNER_KEEP_HIGH  = 3
  } owner_mode_e;

  typedef enum int {
    OWNED     = 0,
    GRANTING  = 1,
    GRANTED   = 2,
    DROPPED   = 3,
    RELEASING = 4
  } owner_phase_e;

  // Edge numbers count rising clock edges from time zero, the same in every
  // memory. A request is logged at the edge that samples it.
  typedef struct {
    longint      edge_number;
    bit          we;
    int          spare_sel;
    int          row;
    int          col;
    logic [15:0] wdata;
    int          key;
  } test_access_t;

  // One turn of the hold handshake, from hold rising to hold falling. An
  // edge of -1 was not seen.
  class mem_turn;
    longint       hold_rise = -1;
    longint       ack_rise  = -1;
    longint       ack_drop  = -1;
    longint       hold_fall = -1;
    longint       ack_fall  = -1;
    longint       ack_low   = -1;
    bit           intact;
    bit           lost;
    mem_state     granted;
    mem_state     released;
    test_access_t accesses[$];
  endclass

  class mem_owner;
    owner_mode_e        mode        = OWNER_FOLLOW;
    owner_phase_e       phase       = OWNED;
    bit                 traffic;
    int                 access_pct  = 40;
    int                 ack_min     = 1;
    int                 ack_max     = 1;
    int                 release_min = 1;
    int                 release_max = 1;
    int                 drop_after  = 10;
    bit                 ack;
    int                 countdown;
    longint             edge_count;
    bit          [63:0] rng_state   = 64'h2545_F491_4F6C_DD1D;

    // Contents as the owner knows them, over the main array through the
    // repair port. A turn that ends without intact clears them.
    logic        [15:0] shadow      [int];
    bit                 known;
    bit                 sweep;
    int                 sweep_next;
    logic        [15:0] swept       [int];

    mem_turn            turns       [$];
    mem_turn            current;
    int                 memory;
    bit                 active;
    static string       problems    [$];
    longint             reads;
    longint             writes;
    longint             read_misses;
    longint             last_test_edge = -1;
    longint             ack_low_edge   = -1;

    function void reseed(bit [63:0] seed);
      rng_state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (rng_state == 0) rng_state = 1;
    endfunction

    function bit [31:0] next();
      rng_state ^= rng_state << 13;
      rng_state ^= rng_state >> 7;
      rng_state ^= rng_state << 17;
      return rng_state[31:0] ^ rng_state[63:32];
    endfunction

    function int range(int low, int high);
      if (high <= low) return low;
      return low + int'(next() % (high - low + 1));
    endfunction

    function void behave(owner_mode_e mode, int ack_min, int ack_max, int release_min,
                         int release_max, int drop_after = 10);
      this.mode = mode;
      this.ack_min = ack_min;
      this.ack_max = ack_max;
      this.release_min = release_min;
      this.release_max = release_max;
      this.drop_after = drop_after;
    endfunction

    // The owner knows every word at its addresses through the repair port,
    // taken without a read so that no fault and no read count is disturbed
    function void learn(mem_state state, bit [1:0] row_en, int row_addr[2], bit [1:0] col_en,
                        int col_addr[2]);
      shadow.delete();
      for (int r = 0; r < state.rows; r++)
        for (int c = 0; c < state.cols; c++)
          shadow[word_key(SPACE_MAIN, 0, r, c)] =
              state.word(state.resolve(0, r, c, row_en, row_addr, col_en, col_addr));
      known = 1;
    endfunction

    function void forget();
      shadow.delete();
      known = 0;
    endfunction

    // hold_ack high ahead of the next turn, as after a release that has not
    // ended, for the given cycles where the owner follows the handshake
    function void raise(int cycles = 0);
      ack = 1;
      phase = RELEASING;
      countdown = cycles;
      active = 1;
    endfunction

    function void start_sweep();
      swept.delete();
      sweep_next = 0;
      sweep = 1;
    endfunction

    // ------------------------------------------------------------------------
    // One clock edge
    // ------------------------------------------------------------------------

    typedef struct {
      longint      issued;
      int          key;
      logic [15:0] expected;
      bit          checked;
    } read_t;

    read_t read_queue[$];
    bit    hold_was;
    bit    ack_was;

    function void problem(string text);
      problems.push_back($sformatf("memory %0d at edge %0d: %s", memory, edge_count, text));
    endfunction

    // Checks the test port as sampled at this edge, moves the handshake and
    // returns the functional request of the next cycle. fn_rdata holds the
    // data of the functional read sampled at the previous edge.
    function void step(mem_state state, bit hold, bit intact, bit test_en, logic [15:0] fn_rdata,
                       bit [1:0] row_en, int row_addr[2], bit [1:0] col_en, int col_addr[2],
                       output bit fn_en, output bit fn_we, output int fn_row, output int fn_col,
                       output logic [15:0] fn_wdata, output bit ack_next);
      bit fall = hold_was && !hold;
      fn_en = 0;
      fn_we = 0;
      fn_row = 0;
      fn_col = 0;
      fn_wdata = 0;
      ack_next = ack;

      // Rules of the test port
      if (test_en && hold && !ack_was) problem("test request after a cycle with hold_ack low");
      if (hold && !hold_was && ack_was) problem("hold rose after a cycle with hold_ack high");
      if (intact && !fall) problem("intact high outside the first cycle with hold low");

      // Functional reads come back two edges after their issue
      while (read_queue.size() > 0 && read_queue[0].issued <= edge_count - 2) begin
        read_t item = read_queue.pop_front();
        if (item.checked && fn_rdata !== item.expected) begin
          read_misses++;
          if (state.faults.size() == 0)
            problem($sformatf("functional read of word %h gave %h, the owner wrote %h", item.key,
                              fn_rdata, item.expected));
        end
        if (!item.checked) shadow[item.key] = fn_rdata;
        if (sweep) swept[item.key] = fn_rdata;
      end

      // Turns
      if (hold && !hold_was) begin
        current = new();
        current.hold_rise = edge_count;
        current.ack_low = ack_low_edge;
        turns.push_back(current);
      end
      if (fall && current != null) begin
        current.hold_fall = edge_count;
        current.intact = intact;
        current.released = state.copy();
        if (intact && known && state.faults.size() == 0) begin
          foreach (shadow[key]) begin
            int word = state.resolve(0, (key >> 4) & 16'hFFFF, key & 15, row_en, row_addr, col_en,
                                     col_addr);
            if (state.word(word) !== shadow[key]) begin
              problem($sformatf("intact high but word %h holds %h, the owner had %h", key,
                                state.word(word), shadow[key]));
              break;
            end
          end
        end
        if (!intact) begin
          shadow.delete();
          known = 0;
        end
      end

      // Handshake
      if (phase == OWNED && hold) begin
        phase = GRANTING;
        countdown = range(ack_min, ack_max);
      end
      case (phase)
        GRANTING: begin
          if (!hold) phase = OWNED;
          else if (mode == OWNER_STALL) ;
          else if (countdown > 0) countdown--;
          else begin
            ack_next = 1;
            phase = GRANTED;
            current.ack_rise = edge_count;
            current.granted = state.copy();
          end
        end
        GRANTED: begin
          if (!hold) begin
            phase = RELEASING;
            countdown = range(release_min, release_max);
          end else if (mode == OWNER_DROP_EARLY && edge_count - current.ack_rise >= drop_after) begin
            ack_next = 0;
            phase = DROPPED;
            current.ack_drop = edge_count;
            current.lost = 1;
          end
        end
        DROPPED: if (!hold) phase = OWNED;
        default: ;
      endcase
      if (phase == RELEASING && mode != OWNER_KEEP_HIGH) begin
        if (countdown > 0) countdown--;
        else begin
          ack_next = 0;
          phase = OWNED;
          ack_low_edge = edge_count;
          if (current != null) current.ack_fall = edge_count;
        end
      end

      // Functional access while the owner holds the memory
      if (phase == OWNED || (phase == GRANTING && ack_next == 0)) begin
        if (sweep) begin
          if (sweep_next < state.rows * state.cols) begin
            fn_en = 1;
            fn_row = sweep_next / state.cols;
            fn_col = sweep_next % state.cols;
            sweep_next++;
          end else if (read_queue.size() == 0) sweep = 0;
        end else if (traffic && range(0, 99) < access_pct) begin
          fn_en = 1;
          fn_we = next() & 1;
          fn_row = range(0, state.rows - 1);
          fn_col = range(0, state.cols - 1);
          fn_wdata = 16'(next());
        end
      end
      if (fn_en) begin
        int key = word_key(SPACE_MAIN, 0, fn_row, fn_col);
        if (fn_we) begin
          shadow[key] = fn_wdata;
          writes++;
        end else begin
          read_queue.push_back('{edge_count, key, shadow.exists(key) ? shadow[key] : 16'h0,
                                 shadow.exists(key)});
          reads++;
        end
      end

      hold_was = hold;
      ack_was = ack;
      ack = ack_next;
      active = hold || ack || ack_was || phase != OWNED || read_queue.size() != 0;
    endfunction

    function mem_turn last_turn();
      return (turns.size() == 0) ? null : turns[$];
    endfunction

    function void clear_turns();
      turns.delete();
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Memories by index
  // --------------------------------------------------------------------------

  class mem_db;
    static mem_state memories[int];
    static mem_owner owners  [int];

    static function mem_state get(int id, int rows, int cols);
      if (!memories.exists(id)) memories[id] = new(rows, cols, 32'h5eed_0000 + id);
      return memories[id];
    endfunction

    static function mem_owner owner(int id);
      if (!owners.exists(id)) begin
        owners[id] = new();
        owners[id].memory = id;
        owners[id].reseed(64'h0BAD_5EED_0000_0000 + id);
      end
      return owners[id];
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

  mem_state              state;
  mem_owner              owner;
  logic           [15:0] rdata;
  logic                  hold_ack;
  bit                    met;

  // Functional port of the owner
  logic                  fn_en;
  logic                  fn_we;
  int                    fn_row;
  int                    fn_col;
  logic           [15:0] fn_wdata;
  logic           [15:0] fn_rdata;

  initial begin
    state    = mem_db::get(MEM_ID, ROWS, COLS);
    owner    = mem_db::owner(MEM_ID);
    rdata    = '0;
    hold_ack = 1'b0;
    fn_en    = 1'b0;
    fn_we    = 1'b0;
    fn_row   = 0;
    fn_col   = 0;
    fn_wdata = '0;
    fn_rdata = '0;
  end

  always_comb begin
    rsp          = '0;
    rsp.rdata    = rdata;
    rsp.hold_ack = hold_ack;
  end

  always @(posedge clk) begin
    int       row_addr[2];
    int       col_addr[2];
    bit [1:0] row_en;
    bit [1:0] col_en;
    bit       next_en;
    bit       next_we;
    int       next_row;
    int       next_col;
    logic [15:0] next_wdata;
    bit       next_ack;
    bit       wake;

    owner.edge_count++;
    wake = owner.active || owner.traffic || owner.sweep || fn_en || req.hold === 1'b1 ||
        req.intact === 1'b1;
    if (wake || req.en === 1'b1) for (int s = 0; s < 2; s++) begin
      row_addr[s] = int'(repair.row_addr[s]);
      col_addr[s] = int'(repair.col_addr[s]);
      row_en[s]   = repair.row_en[s] === 1'b1;
      col_en[s]   = repair.col_en[s] === 1'b1;
    end

    // Test port
    if (req.en === 1'b1) begin
      int key;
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
        int'(req.spare_sel), int'(req.row), int'(req.col), row_en, row_addr, col_en, col_addr
      );
      state.accesses++;
      owner.last_test_edge = owner.edge_count;
      if (req.hold === 1'b1 && owner.current != null)
        owner.current.accesses.push_back('{owner.edge_count, req.we === 1'b1, int'(req.spare_sel),
                                           int'(req.row), int'(req.col), req.wdata, key});
      if (req.we) state.write(key, req.wdata);
      else rdata <= state.read(key);
    end else if ({req.we, req.spare_sel, req.row, req.col, req.wdata} !== '0) begin
      // Counted, not flagged, so that only the memory tests judge it. hold and
      // intact may be high with en low.
      state.idle_requests++;
    end

    // Functional port
    if (fn_en) begin
      int key;
      key = state.resolve(0, fn_row, fn_col, row_en, row_addr, col_en, col_addr);
      if (fn_we) state.write(key, fn_wdata);
      else fn_rdata <= state.read(key);
    end

    // Owner, skipped while it has nothing to do, because every memory of
    // the large build steps at every edge
    if (wake) begin
      owner.step(state, req.hold === 1'b1, req.intact === 1'b1, req.en === 1'b1, fn_rdata, row_en,
                 row_addr, col_en, col_addr, next_en, next_we, next_row, next_col, next_wdata,
                 next_ack);
      fn_en    <= next_en;
      fn_we    <= next_we;
      fn_row   <= next_row;
      fn_col   <= next_col;
      fn_wdata <= next_wdata;
      hold_ack <= next_ack;
    end
  end

  // A functional access and a test access never meet
  a_functional_meets_test :
  assert property (@(posedge clk) !(req.en === 1'b1 && fn_en))
  else begin
    if (!met) $error("memory %0d: a functional access meets a test access", MEM_ID);
    met = 1'b1;
    owner.problem("a functional access meets a test access");
  end

endmodule
