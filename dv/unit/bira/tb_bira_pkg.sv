// ============================================================================
// tb_bira_pkg.sv : BIRA unit testbench classes and repair search
// ============================================================================

package tb_bira_pkg;

  import sw_pkg::*;

  localparam int ROW_W = SW_MEM_ROW_W;
  localparam int COL_W = SW_MEM_COL_W;
  localparam int SPARES = SW_SPARES;
  localparam int MAX_ROWS = 1 << ROW_W;
  localparam int MAX_GROUPS = 1 << COL_W;
  localparam int REPAIR_W = $bits(sw_repair_t);

  // Result codes and end-of-test bound
  localparam logic [1:0] RESULT_NONE = 2'd0;
  localparam logic [1:0] RESULT_CLEAN = 2'd1;
  localparam logic [1:0] RESULT_REPAIRED = 2'd2;
  localparam logic [1:0] RESULT_UNREPAIRABLE = 2'd3;
  localparam int DONE_LIMIT = 24;

  // Run sizes
  localparam int WATCHDOG = 400;
  localparam int REGRESSION_MAPS = 400;
  localparam int CAMPAIGN_MAPS = 2400;
  localparam longint unsigned CAMPAIGN_SEED = 64'd7919;
  localparam int RATE_TARGET = 99;
  localparam int REPORT_LIMIT = 10;
  localparam int LATE_MAPS = 40;

  typedef enum int {
    MAP_CLEAN,
    MAP_SPARSE,
    MAP_CLUSTER,
    MAP_FULL_ROW,
    MAP_FULL_COL,
    MAP_EXACT,
    MAP_PLUS_ONE,
    MAP_SPARE_FAIL,
    MAP_APPLIED,
    MAP_SHADOW,
    MAP_STORE_FULL,
    MAP_STORE_OVER,
    MAP_DIAGONAL,
    MAP_DENSE,
    MAP_NO_SPARES
  } map_kind_e;

  localparam int MAP_KINDS = 15;

  // Kinds with enough stored fails to keep the allocation busy
  localparam map_kind_e LATE_KINDS[6] = '{
      MAP_CLUSTER, MAP_EXACT, MAP_PLUS_ONE, MAP_STORE_FULL, MAP_DIAGONAL, MAP_DENSE
  };

  // Draw weights, in the order of map_kind_e
  localparam int KIND_WEIGHT[MAP_KINDS] = '{3, 10, 8, 6, 5, 12, 12, 8, 8, 6, 5, 4, 5, 4, 4};

  typedef enum int {
    FAULT_MAIN,
    FAULT_SPARE_ROW,
    FAULT_SPARE_COL,
    FAULT_CROSS
  } fault_kind_e;

  // MAIN: first = row, second = group. SPARE_ROW: first = spare, second =
  // group. SPARE_COL: first = spare, second = row. CROSS: first = spare row,
  // second = spare column.
  typedef struct {
    fault_kind_e kind;
    int          first;
    int          second;
  } fault_t;

  typedef struct {
    int row;
    int col;
  } cell_t;

  typedef enum int {
    REF_CLEAN,
    REF_REPAIRABLE,
    REF_UNREPAIRABLE
  } verdict_e;

  function automatic sw_repair_t merge_repair(sw_repair_t base, sw_repair_t extra);
    sw_repair_t merged;
    merged = base;
    for (int i = 0; i < SPARES; i++) begin
      if (extra.row_en[i]) begin
        merged.row_en[i]   = 1'b1;
        merged.row_addr[i] = extra.row_addr[i];
      end
      if (extra.col_en[i]) begin
        merged.col_en[i]   = 1'b1;
        merged.col_addr[i] = extra.col_addr[i];
      end
    end
    return merged;
  endfunction

  function automatic string repair_text(sw_repair_t repair);
    string text;
    text = "";
    for (int i = 0; i < SPARES; i++) begin
      if (repair.row_en[i]) text = {text, $sformatf(" row%0d=%0d", i, repair.row_addr[i])};
    end
    for (int i = 0; i < SPARES; i++) begin
      if (repair.col_en[i]) text = {text, $sformatf(" col%0d=%0d", i, repair.col_addr[i])};
    end
    return (text == "") ? " none" : text;
  endfunction

  // ==========================================================================
  // Random numbers
  // ==========================================================================

  // Own generator, so that one seed draws the same maps in every simulator.
  class prng;
    bit [63:0] state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'd1;
      repeat (4) void'(next());
    endfunction

    function bit [31:0] next();
      bit [63:0] product;
      state   = state ^ (state >> 12);
      state   = state ^ (state << 25);
      state   = state ^ (state >> 27);
      product = state * 64'h2545_F491_4F6C_DD1D;
      return product[63:32];
    endfunction

    function int below(int limit);
      if (limit <= 1) return 0;
      return int'(next() % 32'(limit));
    endfunction

    function int range(int low, int high);
      return low + below(high - low + 1);
    endfunction

    function bit chance(int percent);
      return below(100) < percent;
    endfunction
  endclass

  // ==========================================================================
  // Memory with faults
  // ==========================================================================

  // Cell model: an address reads the highest enabled spare row that holds its
  // row, else the main row, crossed with the highest enabled spare column
  // group that holds its group, else the main group. The spare test reads
  // every cell of a spare, its crossings with the other kind included.
  class fault_map;
    map_kind_e               kind;
    int                      rows;
    int                      cols;
    fault_t                  faults           [$];
    bit                      present[longint];
    sw_repair_t              applied;
    bit         [SPARES-1:0] row_avail;
    bit         [SPARES-1:0] col_avail;

    function void add(fault_kind_e fault_kind, int first, int second);
      longint key;
      fault_t fault;
      key = (longint'(fault_kind) << 40) | (longint'(first) << 20) | longint'(second);
      if (present.exists(key)) return;
      present[key] = 1'b1;
      fault.kind   = fault_kind;
      fault.first  = first;
      fault.second = second;
      faults.push_back(fault);
    endfunction

    function void add_main(int row, int col);
      if (row >= 0 && row < rows && col >= 0 && col < cols) add(FAULT_MAIN, row, col);
    endfunction

    function void add_full_row(int row);
      for (int col = 0; col < cols; col++) add_main(row, col);
    endfunction

    function void add_full_col(int col);
      for (int row = 0; row < rows; row++) add_main(row, col);
    endfunction

    function void settle();
      for (int i = 0; i < SPARES; i++) begin
        row_avail[i] = !applied.row_en[i];
        col_avail[i] = !applied.col_en[i];
      end
      foreach (faults[n]) begin
        case (faults[n].kind)
          FAULT_SPARE_ROW: row_avail[faults[n].first] = 1'b0;
          FAULT_SPARE_COL: col_avail[faults[n].first] = 1'b0;
          FAULT_CROSS: begin
            row_avail[faults[n].first]  = 1'b0;
            col_avail[faults[n].second] = 1'b0;
          end
          default: ;
        endcase
      end
    endfunction

    function int row_holder(sw_repair_t repair, int row);
      int holder;
      holder = -1;
      for (int i = 0; i < SPARES; i++) begin
        if (repair.row_en[i] && int'(repair.row_addr[i]) == row) holder = i;
      end
      return holder;
    endfunction

    function int col_holder(sw_repair_t repair, int col);
      int holder;
      holder = -1;
      for (int i = 0; i < SPARES; i++) begin
        if (repair.col_en[i] && int'(repair.col_addr[i]) == col) holder = i;
      end
      return holder;
    endfunction

    // Addresses that read a faulty cell under a repair
    function void observe(sw_repair_t repair, ref cell_t cells[$]);
      bit    seen[int];
      int    row;
      int    col;
      int    first;
      int    second;
      cell_t found;
      cells.delete();
      foreach (faults[n]) begin
        row    = -1;
        col    = -1;
        first  = faults[n].first;
        second = faults[n].second;
        case (faults[n].kind)
          FAULT_MAIN: begin
            if (row_holder(repair, first) < 0 && col_holder(repair, second) < 0) begin
              row = first;
              col = second;
            end
          end
          FAULT_SPARE_ROW: begin
            if (repair.row_en[first] && row_holder(
                    repair, int'(repair.row_addr[first])
                ) == first && col_holder(
                    repair, second
                ) < 0) begin
              row = int'(repair.row_addr[first]);
              col = second;
            end
          end
          FAULT_SPARE_COL: begin
            if (repair.col_en[first] && col_holder(
                    repair, int'(repair.col_addr[first])
                ) == first && row_holder(
                    repair, second
                ) < 0) begin
              row = second;
              col = int'(repair.col_addr[first]);
            end
          end
          default: begin
            if (repair.row_en[first] && row_holder(
                    repair, int'(repair.row_addr[first])
                ) == first && repair.col_en[second] && col_holder(
                    repair, int'(repair.col_addr[second])
                ) == second) begin
              row = int'(repair.row_addr[first]);
              col = int'(repair.col_addr[second]);
            end
          end
        endcase
        if (row >= 0 && row < rows && col >= 0 && col < cols && !seen.exists(
                row * MAX_GROUPS + col
            )) begin
          seen[row*MAX_GROUPS+col] = 1'b1;
          found.row = row;
          found.col = col;
          cells.push_back(found);
        end
      end
    endfunction

    function string describe();
      string text;
      text = $sformatf(
          "%s rows %0d cols %0d avail row %b col %b applied%s faults",
          kind.name(),
          rows,
          cols,
          row_avail,
          col_avail,
          repair_text(
              applied
          )
      );
      foreach (faults[n]) begin
        if (n == 24) begin
          text = {text, $sformatf(" ... (%0d in all)", faults.size())};
          break;
        end
        text = {
          text, $sformatf(" %s(%0d,%0d)", faults[n].kind.name(), faults[n].first, faults[n].second)
        };
      end
      return text;
    endfunction
  endclass

  // ==========================================================================
  // Exhaustive repair search
  // ==========================================================================

  // Every assignment of the available spare column groups is tried, and for
  // each, every assignment of the available spare rows to the rows that still
  // fail. A new spare row replaces one address and uncovers no cell, so a
  // column choice that leaves more failing rows than spare rows is dropped,
  // and rows that do not fail need no spare. Coverage is always decided by
  // the cell model.
  class repair_search;
    longint assignments;

    function verdict_e decide(fault_map map, output sw_repair_t witness);
      cell_t      cells     [     $];
      int         row_spares[     $];
      int         col_spares[     $];
      int         col_choice[SPARES];
      int         place;
      sw_repair_t with_cols;

      witness = '0;
      map.observe(map.applied, cells);
      if (cells.size() == 0) return REF_CLEAN;

      for (int i = 0; i < SPARES; i++) begin
        if (map.row_avail[i]) row_spares.push_back(i);
        if (map.col_avail[i]) col_spares.push_back(i);
        col_choice[i] = -1;
      end

      forever begin
        with_cols = map.applied;
        foreach (col_spares[n]) begin
          if (col_choice[n] >= 0) begin
            with_cols.col_en[col_spares[n]]   = 1'b1;
            with_cols.col_addr[col_spares[n]] = COL_W'(col_choice[n]);
          end
        end
        if (try_rows(map, with_cols, row_spares, witness)) return REF_REPAIRABLE;

        place = 0;
        while (place < col_spares.size()) begin
          col_choice[place]++;
          if (col_choice[place] < map.cols) break;
          col_choice[place] = -1;
          place++;
        end
        if (place == col_spares.size()) break;
      end
      return REF_UNREPAIRABLE;
    endfunction

    function bit try_rows(fault_map map, sw_repair_t base, int row_spares[$],
                          output sw_repair_t witness);
      cell_t      cells     [     $];
      int         fail_rows [     $];
      bit         seen      [int];
      int         row_choice[SPARES];
      int         place;
      sw_repair_t repair;

      witness = '0;
      map.observe(base, cells);
      foreach (cells[n]) begin
        if (!seen.exists(cells[n].row)) begin
          seen[cells[n].row] = 1'b1;
          fail_rows.push_back(cells[n].row);
        end
      end
      if (fail_rows.size() > row_spares.size()) return 1'b0;

      for (int i = 0; i < SPARES; i++) row_choice[i] = -1;
      forever begin
        repair = base;
        foreach (row_spares[n]) begin
          if (row_choice[n] >= 0) begin
            repair.row_en[row_spares[n]]   = 1'b1;
            repair.row_addr[row_spares[n]] = ROW_W'(fail_rows[row_choice[n]]);
          end
        end
        assignments++;
        map.observe(repair, cells);
        if (cells.size() == 0) begin
          witness = repair;
          return 1'b1;
        end

        place = 0;
        while (place < row_spares.size()) begin
          row_choice[place]++;
          if (row_choice[place] < fail_rows.size()) break;
          row_choice[place] = -1;
          place++;
        end
        if (place == row_spares.size()) break;
      end
      return 1'b0;
    endfunction
  endclass

  // ==========================================================================
  // Fault map generator
  // ==========================================================================

  class map_maker;
    prng draw;

    function new(prng draw);
      this.draw = draw;
    endfunction

    function map_kind_e pick_kind();
      int total;
      int point;
      total = 0;
      for (int k = 0; k < MAP_KINDS; k++) total += KIND_WEIGHT[k];
      point = draw.below(total);
      for (int k = 0; k < MAP_KINDS; k++) begin
        if (point < KIND_WEIGHT[k]) return map_kind_e'(k);
        point -= KIND_WEIGHT[k];
      end
      return MAP_SPARSE;
    endfunction

    function void pick_geometry(fault_map map, int min_rows, int min_cols);
      int geometry;
      do begin
        if (draw.chance(75)) begin
          geometry = draw.below(SW_GEOM_CLASSES);
          map.rows = int'(sw_build_pkg::SW_CFG.geom_rows[geometry]);
          map.cols = int'(sw_build_pkg::SW_CFG.geom_cols[geometry]);
        end else begin
          map.rows = draw.chance(30) ? draw.range(1, 8) : draw.range(1, MAX_ROWS);
          map.cols = draw.range(1, MAX_GROUPS);
        end
      end while (map.rows < min_rows || map.cols < min_cols);
    endfunction

    // Distinct values below limit, at most limit of them
    function void distinct(int limit, int count, ref int values[$]);
      bit taken [int];
      int value;
      values.delete();
      if (count > limit) count = limit;
      while (values.size() < count) begin
        value = draw.below(limit);
        if (!taken.exists(value)) begin
          taken[value] = 1'b1;
          values.push_back(value);
        end
      end
    endfunction

    function void scatter(fault_map map, int count);
      repeat (count) map.add_main(draw.below(map.rows), draw.below(map.cols));
    endfunction

    // Faults on the chosen lines only, so the spares suffice
    function void lines(fault_map map, int row_lines, int col_lines);
      int picked_rows[$];
      int picked_cols[$];
      distinct(map.rows, row_lines, picked_rows);
      distinct(map.cols, col_lines, picked_cols);
      foreach (picked_rows[n]) begin
        repeat (draw.range(1, map.cols)) map.add_main(picked_rows[n], draw.below(map.cols));
      end
      foreach (picked_cols[n]) begin
        repeat (draw.range(1, 6)) map.add_main(draw.below(map.rows), picked_cols[n]);
      end
    endfunction

    function void enable_spare_row(fault_map map, int spare, int row, bit faulty);
      map.applied.row_en[spare]   = 1'b1;
      map.applied.row_addr[spare] = ROW_W'(row);
      if (faulty) begin
        repeat (draw.range(1, 3)) map.add(FAULT_SPARE_ROW, spare, draw.below(map.cols));
      end
    endfunction

    function void enable_spare_col(fault_map map, int spare, int col, bit faulty);
      map.applied.col_en[spare]   = 1'b1;
      map.applied.col_addr[spare] = COL_W'(col);
      if (faulty) begin
        repeat (draw.range(1, 3)) map.add(FAULT_SPARE_COL, spare, draw.below(map.rows));
      end
    endfunction

    function void fail_spares(fault_map map, int count);
      repeat (count) begin
        case (draw.below(
            3
        ))
          0: map.add(FAULT_SPARE_ROW, draw.below(SPARES), draw.below(map.cols));
          1: map.add(FAULT_SPARE_COL, draw.below(SPARES), draw.below(map.rows));
          default: map.add(FAULT_CROSS, draw.below(SPARES), draw.below(SPARES));
        endcase
      end
    endfunction

    function fault_map make(map_kind_e kind);
      fault_map map;
      int       picked     [$];
      int       picked_cols[$];
      int       spare;
      int       count;

      map         = new();
      map.kind    = kind;
      map.applied = '0;

      case (kind)
        MAP_CLEAN: begin
          pick_geometry(map, 1, 1);
          if (draw.chance(50)) fail_spares(map, draw.range(1, 3));
        end

        MAP_SPARSE: begin
          pick_geometry(map, 1, 1);
          scatter(map, draw.range(1, 8));
        end

        MAP_CLUSTER: begin
          int top;
          int left;
          int height;
          int width;
          pick_geometry(map, 1, 1);
          height = draw.range(1, 4);
          width  = draw.range(1, 3);
          top    = draw.below(map.rows);
          left   = draw.below(map.cols);
          map.add_main(top, left);
          for (int row = top; row < top + height; row++) begin
            for (int col = left; col < left + width; col++) begin
              if (draw.chance(50)) map.add_main(row, col);
            end
          end
          if (draw.chance(30)) scatter(map, 1);
        end

        MAP_FULL_ROW: begin
          pick_geometry(map, 1, 1);
          distinct(map.rows, draw.range(1, 3), picked);
          foreach (picked[n]) map.add_full_row(picked[n]);
          scatter(map, draw.range(0, 2));
        end

        MAP_FULL_COL: begin
          pick_geometry(map, 1, 1);
          distinct(map.cols, draw.range(1, 3), picked);
          foreach (picked[n]) map.add_full_col(picked[n]);
          scatter(map, draw.range(0, 2));
        end

        MAP_EXACT: begin
          pick_geometry(map, 1, 1);
          lines(map, SPARES, SPARES);
        end

        MAP_PLUS_ONE: begin
          pick_geometry(map, 1, 1);
          lines(map, SPARES, SPARES);
          case (draw.below(
              3
          ))
            0: repeat (draw.range(2, 8)) map.add_main(draw.below(map.rows), draw.below(map.cols));
            1: begin
              count = draw.range(1, map.cols);
              spare = draw.below(map.rows);
              repeat (count) map.add_main(spare, draw.below(map.cols));
            end
            default: begin
              spare = draw.below(map.cols);
              repeat (draw.range(2, 6)) map.add_main(draw.below(map.rows), spare);
            end
          endcase
        end

        MAP_SPARE_FAIL: begin
          pick_geometry(map, 1, 1);
          if (draw.chance(50)) lines(map, draw.range(0, SPARES), draw.range(0, SPARES));
          else scatter(map, draw.range(1, 6));
          fail_spares(map, draw.range(1, 2));
        end

        MAP_APPLIED: begin
          pick_geometry(map, 1, 1);
          for (int i = 0; i < SPARES; i++) begin
            if (draw.chance(40)) enable_spare_row(map, i, draw.below(map.rows), draw.chance(50));
            if (draw.chance(40)) enable_spare_col(map, i, draw.below(map.cols), draw.chance(50));
          end
          if (map.applied.row_en == '1 && draw.chance(50)) begin
            map.applied.row_addr[1] = map.applied.row_addr[0];
          end
          if (map.applied.row_en != '0) begin
            spare = draw.below(SPARES);
            if (map.applied.row_en[spare]) map.add_full_row(int'(map.applied.row_addr[spare]));
          end
          if (draw.chance(50)) lines(map, 1, 1);
          else scatter(map, draw.range(1, 5));
          if (draw.chance(20)) map.add(FAULT_CROSS, draw.below(SPARES), draw.below(SPARES));
        end

        MAP_SHADOW: begin
          pick_geometry(map, 1, 1);
          spare = draw.chance(70) ? 1 : 0;
          if (draw.chance(50)) begin
            enable_spare_row(map, spare, draw.below(map.rows), 1'b1);
            if (draw.chance(50)) map.add_full_row(int'(map.applied.row_addr[spare]));
          end else begin
            enable_spare_col(map, spare, draw.below(map.cols), 1'b1);
            if (draw.chance(50)) map.add_full_col(int'(map.applied.col_addr[spare]));
          end
          scatter(map, draw.range(0, 3));
        end

        MAP_STORE_FULL, MAP_STORE_OVER: begin
          pick_geometry(map, 8, 6);
          distinct(map.rows, 7, picked);
          distinct(map.cols, map.cols, picked_cols);
          for (int n = 0; n < 2; n++) begin
            for (int g = 3; g < 6; g++) map.add_main(picked[n], picked_cols[g]);
          end
          map.add_main(picked[2], picked_cols[0]);
          map.add_main(picked[3], picked_cols[0]);
          map.add_main(picked[4], picked_cols[1]);
          map.add_main(picked[5], picked_cols[1]);
          if (kind == MAP_STORE_OVER) map.add_main(picked[6], picked_cols[2]);
        end

        MAP_DIAGONAL: begin
          pick_geometry(map, 3, 3);
          count = draw.range(3, (map.cols < 6) ? map.cols : 6);
          distinct(map.rows, count, picked);
          distinct(map.cols, count, picked_cols);
          foreach (picked[n]) map.add_main(picked[n], picked_cols[n]);
        end

        MAP_DENSE: begin
          pick_geometry(map, 1, 1);
          scatter(map, draw.range(10, 40));
        end

        default: begin
          pick_geometry(map, 1, 1);
          for (int i = 0; i < SPARES; i++) begin
            if (draw.chance(50)) map.add(FAULT_SPARE_ROW, i, draw.below(map.cols));
            else enable_spare_row(map, i, draw.below(map.rows), 1'b0);
            if (draw.chance(30)) map.add(FAULT_SPARE_COL, i, draw.below(map.rows));
          end
          if (draw.chance(50)) lines(map, 0, draw.range(1, SPARES));
          else scatter(map, draw.range(1, 4));
        end
      endcase

      map.settle();
      return map;
    endfunction
  endclass

  // ==========================================================================
  // Environment
  // ==========================================================================

  class bira_env;
    virtual bira_if  vif;
    prng             draw;
    map_maker        maker;
    repair_search    search;

    bit              campaign;
    longint unsigned seed;
    int              passed;
    int              failed;
    int              reported;
    bit              late_only;
    bit              late_missed;
    int              late_latency;

    // rate
    int              repairable;
    int              repaired;
    int              missed;
    int              unsafe;
    int              kind_maps      [MAP_KINDS];
    int              kind_repairable[MAP_KINDS];
    int              kind_repaired  [MAP_KINDS];
    int              result_count   [        4];
    int              worst_latency;

    // outputs of the last memory
    logic            [1:0] last_result;
    sw_repair_t            last_rec;

    function new(virtual bira_if vif);
      this.vif = vif;
    endfunction

    function void record(bit ok, string label, string errors[$], fault_map map);
      if (ok) begin
        passed++;
        return;
      end
      failed++;
      if (reported < REPORT_LIMIT) begin
        reported++;
        $display("FAIL %s", label);
        foreach (errors[n]) $display("  %s", errors[n]);
        if (map != null) $display("  map %s", map.describe());
      end
    endfunction

    // ------------------------------------------------------------------------
    // Pins
    // ------------------------------------------------------------------------

    task automatic cycle();
      @(negedge vif.clk);
    endtask

    task automatic reset();
      vif.rst_n = 1'b0;
      repeat (3) cycle();
      vif.rst_n = 1'b1;
      cycle();
    endtask

    task automatic send_start(fault_map map);
      vif.start     = 1'b1;
      vif.rows      = (ROW_W + 1)'(map.rows);
      vif.cols      = (COL_W + 1)'(map.cols);
      vif.row_avail = map.row_avail;
      vif.col_avail = map.col_avail;
      vif.applied   = map.applied;
      cycle();
      vif.start = 1'b0;

      // The unit keeps what it saw with start.
      if (draw.chance(30)) begin
        vif.rows      = (ROW_W + 1)'(draw.next());
        vif.cols      = (COL_W + 1)'(draw.next());
        vif.row_avail = SPARES'(draw.next());
        vif.col_avail = SPARES'(draw.next());
        vif.applied   = sw_repair_t'(REPAIR_W'(draw.next()));
      end
    endtask

    // Fails as the March test reports them: several passes in address order,
    // or shuffled with repeats
    function void build_stream(cell_t cells[$], ref cell_t stream[$]);
      cell_t ordered[$];
      stream.delete();
      ordered = cells;
      if (draw.chance(50)) begin
        if (draw.chance(50)) ordered.sort(c) with (c.row * MAX_GROUPS + c.col);
        else ordered.sort(c) with (c.col * MAX_ROWS + c.row);
        repeat (draw.range(
            1, 3
        )) begin
          foreach (ordered[n]) stream.push_back(ordered[n]);
        end
      end else begin
        foreach (ordered[n]) begin
          repeat (draw.chance(25) ? draw.range(2, 3) : 1) stream.push_back(ordered[n]);
        end
        for (int n = stream.size() - 1; n > 0; n--) begin
          cell_t swap;
          int    other;
          other         = draw.below(n + 1);
          swap          = stream[n];
          stream[n]     = stream[other];
          stream[other] = swap;
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // One memory
    // ------------------------------------------------------------------------

    // late_fail and late_end give the earliest cycle after the end of the
    // test at which a fail or a second end is presented during allocation.
    // With in_order the fails arrive once, in the order of the map's faults.
    task automatic run_map(fault_map map, string label, bit abort_after_end = 1'b0,
                           bit stray = 1'b0, int late_fail = 0, int late_end = 0,
                           bit in_order = 1'b0);
      cell_t            cells         [$];
      cell_t            stream        [$];
      string            errors        [$];
      sw_repair_t       witness;
      sw_repair_t       rec;
      logic       [1:0] result;
      verdict_e         verdict;
      bit               done_seen;
      bit               end_with_last;
      int               latency;
      int               gap;
      bit               late_sent;

      last_result = 'x;
      last_rec    = 'x;
      map.observe(map.applied, cells);
      verdict = search.decide(map, witness);
      if (in_order) stream = cells;
      else build_stream(cells, stream);

      // One fail outside the geometry
      if (stray) begin
        cell_t outside;
        outside.row = draw.below(map.rows);
        outside.col = map.cols + draw.below(MAX_GROUPS - map.cols);
        if (map.cols == MAX_GROUPS) begin
          outside.row = map.rows + draw.below(MAX_ROWS - map.rows);
          outside.col = draw.below(map.cols);
        end
        stream.insert(draw.below(stream.size() + 1), outside);
      end
      end_with_last = stream.size() != 0 && draw.chance(25);

      send_start(map);
      repeat (draw.range(0, 2)) cycle();

      // Main test
      foreach (stream[n]) begin
        gap = draw.chance(70) ? 0 : (draw.chance(70) ? 1 : draw.range(2, 5));
        repeat (gap) cycle();
        vif.fail_valid = 1'b1;
        vif.fail_row   = ROW_W'(stream[n].row);
        vif.fail_col   = COL_W'(stream[n].col);
        if (n == stream.size() - 1 && end_with_last) vif.test_done = 1'b1;
        cycle();
        if (vif.busy !== 1'b0 && !vif.test_done) errors.push_back("busy during the main test");
        if (vif.done !== 1'b0) errors.push_back("done during the main test");
        vif.fail_valid = 1'b0;
        vif.fail_row   = ROW_W'(draw.next());
        vif.fail_col   = COL_W'(draw.next());
      end
      if (!end_with_last) begin
        repeat (draw.range(0, 3)) cycle();
        vif.test_done = 1'b1;
        cycle();
      end
      vif.test_done = 1'b0;

      if (abort_after_end) begin
        if (vif.busy !== 1'b1) errors.push_back("busy low after the end of the test");
        cycle();
        if (vif.done !== 1'b0) errors.push_back("done before the abort");
        record(errors.size() == 0, {label, " before abort"}, errors, map);
        return;
      end

      // Allocation
      latency   = 1;
      done_seen = 1'b0;
      late_sent = 1'b0;
      while (latency <= WATCHDOG) begin
        if (vif.done === 1'b1) begin
          done_seen = 1'b1;
          break;
        end
        if (vif.busy !== 1'b1)
          errors.push_back($sformatf("busy low %0d cycles after end", latency));

        // Fail or end of test while busy
        if (!late_sent && late_fail > 0 && latency >= late_fail && vif.busy === 1'b1) begin
          cell_t late;
          late = (cells.size() != 0) ? cells[draw.below(cells.size())] : '{row: 0, col: 0};
          vif.fail_valid = 1'b1;
          vif.fail_row   = ROW_W'(late.row);
          vif.fail_col   = COL_W'(late.col);
          late_sent      = 1'b1;
          late_latency   = latency;
        end
        if (!late_sent && late_end > 0 && latency >= late_end && vif.busy === 1'b1) begin
          vif.test_done = 1'b1;
          late_sent     = 1'b1;
          late_latency  = latency;
        end
        cycle();
        vif.fail_valid = 1'b0;
        vif.test_done  = 1'b0;
        latency++;
      end
      late_missed = (late_fail > 0 || late_end > 0) && !late_sent;
      if (late_missed) return;
      if (!done_seen) begin
        errors.push_back($sformatf("watchdog: no done within %0d cycles", WATCHDOG));
        record(1'b0, label, errors, map);
        return;
      end
      if (latency > DONE_LIMIT)
        errors.push_back($sformatf("done %0d cycles after end, limit %0d", latency, DONE_LIMIT));
      if (latency > worst_latency) worst_latency = latency;
      if (vif.busy !== 1'b0) errors.push_back("busy with done");

      result      = vif.result;
      rec         = vif.rec;
      last_result = result;
      last_rec    = rec;
      cycle();
      if (vif.done !== 1'b0) errors.push_back("done longer than one cycle");
      repeat (draw.range(
          0, 2
      )) begin
        if (vif.result !== result || vif.rec !== rec) errors.push_back("result not held");
        cycle();
      end

      if (stray || late_fail > 0) begin
        if (result !== RESULT_UNREPAIRABLE || rec !== '0)
          errors.push_back($sformatf("result %0d%s after a %s", result, repair_text(rec),
                                     stray ? "fail outside the geometry" :
                                     $sformatf("fail %0d cycles into allocation", late_latency)));
      end else begin
        judge(map, cells, verdict, result, rec, errors);
      end

      // Second end of test on the same store
      if (draw.chance(5)) begin
        vif.test_done = 1'b1;
        cycle();
        vif.test_done = 1'b0;
        latency = 1;
        while (vif.done !== 1'b1 && latency <= WATCHDOG) begin
          cycle();
          latency++;
        end
        if (vif.done !== 1'b1 || vif.result !== result || vif.rec !== rec)
          errors.push_back("second end of test gave another result");
        cycle();
      end

      record(errors.size() == 0, label, errors, map);
    endtask

    function void judge(fault_map map, cell_t cells[$], verdict_e verdict, logic [1:0] result,
                        sw_repair_t rec, ref string errors[$]);
      cell_t left[$];
      bit    fail_row[int];
      bit    fail_col[int];
      int    kind;

      kind = int'(map.kind);
      kind_maps[kind]++;
      if (verdict == REF_REPAIRABLE) begin
        repairable++;
        kind_repairable[kind]++;
      end
      if (!$isunknown(result)) result_count[result]++;

      if ($isunknown(result) || $isunknown(rec)) begin
        errors.push_back("unknown result or records");
        return;
      end
      if (result != RESULT_REPAIRED && rec != '0)
        errors.push_back($sformatf("records%s with result %0d", repair_text(rec), result));

      foreach (cells[n]) begin
        fail_row[cells[n].row] = 1'b1;
        fail_col[cells[n].col] = 1'b1;
      end

      case (result)
        RESULT_CLEAN: begin
          if (cells.size() != 0)
            errors.push_back($sformatf("clean with %0d failing addresses", cells.size()));
        end

        RESULT_REPAIRED: begin
          if (cells.size() == 0) errors.push_back("repaired a memory without fails");
          for (int i = 0; i < SPARES; i++) begin
            if (rec.row_en[i] && !map.row_avail[i])
              errors.push_back($sformatf("spare row %0d is not available", i));
            if (rec.col_en[i] && !map.col_avail[i])
              errors.push_back($sformatf("spare column %0d is not available", i));
            if (rec.row_en[i] && !fail_row.exists(int'(rec.row_addr[i])))
              errors.push_back($sformatf("spare row %0d at %0d, no fail there", i, rec.row_addr[i]
                               ));
            if (rec.col_en[i] && !fail_col.exists(int'(rec.col_addr[i])))
              errors.push_back($sformatf(
                               "spare column %0d at %0d, no fail there", i, rec.col_addr[i]));
            if (!rec.row_en[i] && rec.row_addr[i] != '0)
              errors.push_back($sformatf("address on disabled spare row %0d", i));
            if (!rec.col_en[i] && rec.col_addr[i] != '0)
              errors.push_back($sformatf("address on disabled spare column %0d", i));
          end

          // Lowest address to the lowest spare index
          for (int i = 0; i < SPARES; i++) begin
            for (int j = i + 1; j < SPARES; j++) begin
              if (rec.row_en[i] && rec.row_en[j] && rec.row_addr[i] >= rec.row_addr[j])
                errors.push_back($sformatf("spare rows %0d and %0d at %0d and %0d", i, j,
                                           rec.row_addr[i], rec.row_addr[j]));
              if (rec.col_en[i] && rec.col_en[j] && rec.col_addr[i] >= rec.col_addr[j])
                errors.push_back($sformatf("spare columns %0d and %0d at %0d and %0d", i, j,
                                           rec.col_addr[i], rec.col_addr[j]));
            end
          end
          map.observe(merge_repair(map.applied, rec), left);
          if (left.size() != 0) begin
            unsafe++;
            errors.push_back($sformatf(
                             "UNSAFE: repaired with%s, %0d cells still fail, first (%0d,%0d)",
                             repair_text(
                                 rec
                             ),
                             left.size(),
                             left[0].row,
                             left[0].col
                             ));
          end else if (verdict == REF_REPAIRABLE) begin
            repaired++;
            kind_repaired[kind]++;
          end
          if (left.size() == 0 && verdict != REF_REPAIRABLE)
            errors.push_back("repair works but the reference search found none");
        end

        RESULT_UNREPAIRABLE: begin
          if (verdict == REF_REPAIRABLE) begin
            missed++;
            errors.push_back("unrepairable, but the reference search repairs it");
          end
          if (verdict == REF_CLEAN) errors.push_back("unrepairable, but the memory has no fails");
        end

        default: errors.push_back($sformatf("result code %0d", result));
      endcase
    endfunction

    // ------------------------------------------------------------------------
    // Directed cases
    // ------------------------------------------------------------------------

    task automatic directed();
      fault_map map;
      string    errors [$];
      int       strays;

      // End of test straight after reset
      reset();
      vif.test_done = 1'b1;
      cycle();
      vif.test_done = 1'b0;
      repeat (DONE_LIMIT) begin
        if (vif.done === 1'b1) break;
        cycle();
      end
      if (vif.done !== 1'b1 || vif.result !== RESULT_CLEAN || vif.rec !== '0)
        errors.push_back("no clean result for an empty store after reset");
      record(errors.size() == 0, "directed reset_then_end", errors, null);
      cycle();

      // A new memory during allocation
      map = maker.make(MAP_EXACT);
      run_map(map, "directed abort", 1'b1);
      map = maker.make(MAP_PLUS_ONE);
      run_map(map, "directed after_abort");

      // Every kind once
      for (int k = 0; k < MAP_KINDS; k++) begin
        map = maker.make(map_kind_e'(k));
        run_map(map, $sformatf("directed %s", map.kind.name()));
      end

      // Fails outside the geometry
      strays = 0;
      while (strays < 4) begin
        map = maker.make(MAP_SPARSE);
        if (map.rows < MAX_ROWS || map.cols < MAX_GROUPS) begin
          run_map(map, "directed stray_fail", 1'b0, 1'b1);
          strays++;
        end
      end

      // Geometry corners
      map = maker.make(MAP_FULL_COL);
      map.rows = 1;
      map.cols = 1;
      map.faults.delete();
      map.present.delete();
      map.add_main(0, 0);
      map.settle();
      run_map(map, "directed single_cell_memory");
    endtask

    // Ends of test while allocation runs. The repair-rate campaign leaves
    // them out, so its maps and its figure stay as they were.
    task automatic busy_ends();
      late_case("directed end_first_busy_cycle", MAP_EXACT, 0, 1);
      late_case("directed end_mid_allocation", MAP_STORE_FULL, 0, 5);
      late_case("directed end_late_allocation", MAP_DENSE, 0, 12);
    endtask

    // Row 179 stuck at 1 fails in the r0 pass of up(w0, r0); up(w1, r1) and
    // row 58 stuck at 0 in the r1 pass, so the store holds 179 first. The
    // spare rows must still take them in address order.
    task automatic spare_row_order();
      fault_map   map;
      string      errors  [$];
      sw_repair_t expected;

      map         = new();
      map.kind    = MAP_FULL_ROW;
      map.rows    = 256;
      map.cols    = 4;
      map.applied = '0;
      map.add_full_row(179);
      map.add_full_row(58);
      map.settle();
      run_map(map, "directed spare_row_order", 1'b0, 1'b0, 0, 0, 1'b1);

      expected             = '0;
      expected.row_en      = '1;
      expected.row_addr[0] = ROW_W'(58);
      expected.row_addr[1] = ROW_W'(179);
      if (last_result !== RESULT_REPAIRED || last_rec !== expected)
        errors.push_back($sformatf("result %0d%s, expected %0d%s", last_result,
                                   repair_text(last_rec), RESULT_REPAIRED,
                                   repair_text(expected)));
      record(errors.size() == 0, "directed spare_row_order records", errors, map);
    endtask

    // Fails while allocation runs, in its first cycle, in the cycle that
    // decides the result and later. They run in a bench of their own, so the
    // main bench keeps its maps and its count of checks.
    task automatic late_fails();
      fault_map map;
      string    errors[$];

      reset();
      late_case("late fail_first_busy_cycle", MAP_EXACT, 1, 0);
      late_case("late fail_mid_allocation", MAP_STORE_FULL, 4, 0);
      late_case("late fail_late_allocation", MAP_DENSE, 12, 0);
      late_case("late fail_clean_memory", MAP_CLEAN, 1, 0);
      late_case("late fail_spares_plus_one", MAP_PLUS_ONE, 2, 0);
      late_case("late fail_cluster", MAP_CLUSTER, 6, 0);

      // One stored fail fits the first subset, checked in the second busy cycle
      map = maker.make(MAP_SPARSE);
      map.rows = 256;
      map.cols = 4;
      map.faults.delete();
      map.present.delete();
      map.add_main(196, 1);
      map.settle();
      run_map(map, "late fail_decision_cycle", 1'b0, 1'b0, 2, 0);
      if (late_missed) begin
        errors.push_back("allocation ended before the late fail");
        record(1'b0, "late fail_decision_cycle", errors, map);
      end

      // Random kinds and cycles
      for (int n = 0; n < LATE_MAPS; n++) begin
        map_kind_e kind;
        kind = LATE_KINDS[draw.below($size(LATE_KINDS))];
        late_case($sformatf("late fail random %0d", n), kind, draw.range(1, 8), 0);
      end
    endtask

    // Draws maps of one kind until allocation is still busy at the
    // requested cycle, because a short allocation leaves no room for it.
    task automatic late_case(string label, map_kind_e kind, int late_fail, int late_end);
      fault_map map;
      string    errors [$];
      for (int attempt = 0; attempt < 50; attempt++) begin
        map = maker.make(kind);
        run_map(map, label, 1'b0, 1'b0, late_fail, late_end);
        if (!late_missed) return;
        repeat (2) cycle();
      end
      errors.push_back("no map kept the allocation busy long enough");
      record(1'b0, label, errors, null);
    endtask

    // ------------------------------------------------------------------------
    // Run
    // ------------------------------------------------------------------------

    task run();
      int       maps;
      fault_map map;
      string    errors  [$];
      real      percent;

      campaign = $test$plusargs("CAMPAIGN");
      if (campaign) seed = CAMPAIGN_SEED;
      else if (!$value$plusargs("seed=%d", seed)) seed = longint'($urandom());
      if (!$value$plusargs("maps=%d", maps)) maps = campaign ? CAMPAIGN_MAPS : REGRESSION_MAPS;
      $display("BIRA testbench: seed %0d, %0d random maps%s", seed, maps,
               campaign ? ", repair-rate campaign" : "");

      draw   = new(seed);
      maker  = new(draw);
      search = new();

      if (late_only) begin
        late_fails();
        maps = 0;
      end else begin
        directed();
      end
      for (int n = 0; n < maps; n++) begin
        map = maker.make(maker.pick_kind());
        run_map(map, $sformatf("map %0d %s", n, map.kind.name()));
      end
      if (!late_only && !campaign) begin
        busy_ends();
        spare_row_order();
      end
      repeat (4) cycle();

      // Summary
      $display("maps by kind (maps, repairable by the search, repaired):");
      for (int k = 0; k < MAP_KINDS; k++) begin
        map_kind_e kind;
        string     name;
        kind = map_kind_e'(k);
        name = kind.name();
        while (name.len() < 16) name = {name, " "};
        $display("  %s %5d %5d %5d", name, kind_maps[k], kind_repairable[k], kind_repaired[k]);
      end
      $display("results: clean %0d, repaired %0d, unrepairable %0d; worst latency %0d cycles",
               result_count[RESULT_CLEAN], result_count[RESULT_REPAIRED],
               result_count[RESULT_UNREPAIRABLE], worst_latency);
      $display("reference search: %0d assignments checked", search.assignments);

      if (late_only) begin
        $display("late-fail cases: %0d passed, %0d failed", passed, failed);
      end else if (repairable == 0) begin
        errors.push_back("no repairable map was drawn, the rate cannot be measured");
        record(1'b0, "repair rate", errors, null);
      end else begin
        percent = 100.0 * real'(repaired) / real'(repairable);
        $display("BIRA_REPAIR_RATE: %0d/%0d = %0.2f%%", repaired, repairable, percent);
        if (repaired * 100 < RATE_TARGET * repairable)
          errors.push_back($sformatf("repair rate below %0d%%", RATE_TARGET));
        if (unsafe != 0) errors.push_back($sformatf("%0d unsafe repairs", unsafe));
        record(errors.size() == 0, "repair rate", errors, null);
      end
      $display("%0d passed, %0d failed", passed, failed);
    endtask
  endclass

endpackage
