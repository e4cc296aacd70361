// ============================================================================
// tb_bist_pkg.sv : BIST group reference model, stimulus and checks
// ============================================================================

package tb_bist_pkg;

  import sw_pkg::*;
  import sw_mem_fault_pkg::*;

  localparam sw_cfg_t CFG = sw_build_pkg::SW_CFG;
  localparam int MEMS = CFG.mems_per_group;
  localparam int ELEMENTS = 16;
  localparam longint unsigned WATCHDOG = 64'd4_000_000;

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------

  localparam logic [19:0] BASE = SW_BASE_BIST;
  localparam logic [19:0] R_CTRL = BASE + 20'h000;
  localparam logic [19:0] R_STATUS = BASE + 20'h004;
  localparam logic [19:0] R_IRQ_STATUS = BASE + 20'h008;
  localparam logic [19:0] R_IRQ_ENABLE = BASE + 20'h00C;
  localparam logic [19:0] R_MEM_SELECT = BASE + 20'h010;
  localparam logic [19:0] R_REPAIR_WRITE = BASE + 20'h014;
  localparam logic [19:0] R_FAILS = BASE + 20'h018;
  localparam logic [19:0] R_INTERMITTENTS = BASE + 20'h01C;
  localparam logic [19:0] R_SUMMARY = BASE + 20'h020;
  localparam logic [19:0] R_HOLD_LIMIT = BASE + 20'h024;
  localparam logic [19:0] R_SIG_PREDICT = BASE + 20'h028;
  localparam logic [19:0] R_SIG_TEST = BASE + 20'h02C;
  localparam logic [19:0] R_TSUMMARY = BASE + 20'h030;
  localparam logic [19:0] R_PROGRAM = BASE + 20'h040;
  localparam logic [19:0] R_RESULT = BASE + 20'h100;
  localparam logic [19:0] R_REPAIR = BASE + 20'h200;

  localparam int MODE_SPARE = 0;
  localparam int MODE_MAIN = 1;
  localparam int MODE_VERIFY = 2;

  localparam int CODE_NONE = 0;
  localparam int CODE_CLEAN = 1;
  localparam int CODE_REPAIRED = 2;
  localparam int CODE_UNREPAIRABLE = 3;
  localparam int CODE_VERIFY_FAIL = 4;
  localparam int CODE_PASS = 5;
  localparam int CODE_FAIL = 6;
  localparam int CODE_HOLD_TIMEOUT = 7;
  localparam int CODE_HOLD_LOST = 8;
  localparam int CODE_ABORTED = 9;

  localparam int OWNER_PROMPT = 0;
  localparam int OWNER_SILENT = 1;
  localparam int OWNER_STUCK = 2;
  localparam int OWNER_DROP = 3;

  localparam int PHASE_PREDICT = 13;
  localparam int PHASE_TEST = 14;

  // March C- as the specification writes it
  localparam logic [19:0] MARCH_C_MINUS[6] = '{
      20'h0_0101,
      20'h0_0C02,
      20'h0_0602,
      20'h0_0C12,
      20'h0_0612,
      20'h0_0001
  };

  function automatic int geom_rows(int mem);
    return int'(CFG.geom_rows[mem%4]);
  endfunction

  function automatic int geom_cols(int mem);
    return int'(CFG.geom_cols[mem%4]);
  endfunction

  // Background word of a request, from bit 0 of its row and column
  function automatic logic [15:0] background(int bg, int row, int col);
    case (bg)
      0: return 16'h0000;
      1: return (((row ^ col) & 1) != 0) ? 16'hAAAA : 16'h5555;
      2: return ((row & 1) != 0) ? 16'hFFFF : 16'h0000;
      default: return 16'h5555;
    endcase
  endfunction

  typedef struct {
    int row;
    int col;
    bit intermittent;
  } fail_event_t;

  typedef struct {
    int          region;
    int          spare_sel;
    int          req_row;
    int          req_col;
    bit          we;
    logic [15:0] data;
    int          elem;
    int          op;
    int          row;
    int          col;
    int          bg;
  } op_t;

  // --------------------------------------------------------------------------
  // Reference model of one memory's run
  // --------------------------------------------------------------------------

  class ref_model;
    int                 rows;
    int                 cols;
    logic        [19:0] program_word[ELEMENTS];
    bit          [ 3:0] backgrounds;
    int                 repeats;

    bit          [ 3:0] spare_fail;
    fail_event_t        events      [       $];
    bit                 any_fail;

    function int op_count(int e);
      return int'(program_word[e][2:0]);
    endfunction

    function bit op_write(int e, int k);
      return program_word[e][8+2*k];
    endfunction

    function bit op_inverse(int e, int k);
      return program_word[e][9+2*k];
    endfunction

    function int elements();
      int n;
      n = 0;
      while (n < ELEMENTS && op_count(n) != 0) n++;
      return n;
    endfunction

    // Request fields of a region address
    function void map(int region, int r, int c, output int spare_sel, output int req_row,
                      output int req_col);
      if (region == 0) begin
        spare_sel = 0;
        req_row   = r;
        req_col   = c;
      end else if (region <= 2) begin
        spare_sel = 1;
        if (c < cols) begin
          req_row = region - 1;
          req_col = c;
        end else begin
          req_row = 2 | (region - 1);
          req_col = c - cols;
        end
      end else begin
        spare_sel = 2;
        if (r < rows) begin
          req_row = r;
          req_col = region - 3;
        end else begin
          req_row = r - rows;
          req_col = 2 | (region - 3);
        end
      end
    endfunction

    function void build(int mode, ref op_t ops[$]);
      int first_region;
      int last_region;
      int count;
      ops.delete();
      first_region = (mode == MODE_SPARE) ? 1 : 0;
      last_region  = (mode == MODE_SPARE) ? 4 : 0;
      count        = elements();
      for (int region = first_region; region <= last_region; region++) begin
        int nr;
        int nc;
        nr = (region == 0) ? rows : (region <= 2) ? 1 : rows + 2;
        nc = (region == 0) ? cols : (region <= 2) ? cols + 2 : 1;
        for (int bg = 0; bg < 4; bg++) begin
          if (!backgrounds[bg]) continue;
          for (int e = 0; e < count; e++) begin
            bit down;
            bit fast_col;
            int outer_n;
            int inner_n;
            down     = program_word[e][4];
            fast_col = program_word[e][5];
            outer_n  = fast_col ? nr : nc;
            inner_n  = fast_col ? nc : nr;
            for (int oi = 0; oi < outer_n; oi++) begin
              for (int ii = 0; ii < inner_n; ii++) begin
                int  o;
                int  i;
                int  r;
                int  c;
                op_t item;
                o = down ? outer_n - 1 - oi : oi;
                i = down ? inner_n - 1 - ii : ii;
                r = fast_col ? o : i;
                c = fast_col ? i : o;
                map(region, r, c, item.spare_sel, item.req_row, item.req_col);
                item.region = region;
                item.row    = r;
                item.col    = c;
                item.elem   = e;
                item.bg     = bg;
                for (int k = 0; k < op_count(e); k++) begin
                  item.op   = k;
                  item.we   = op_write(e, k);
                  item.data = background(bg, item.req_row, item.req_col) ^ {16{op_inverse(e, k)}};
                  ops.push_back(item);
                end
              end
            end
          end
        end
      end
    endfunction

    function int key_of(mem_state st, int spare_sel, int req_row, int req_col, sw_repair_t repair);
      int row_addr[2];
      int col_addr[2];
      for (int s = 0; s < 2; s++) begin
        row_addr[s] = int'(repair.row_addr[s]);
        col_addr[s] = int'(repair.col_addr[s]);
      end
      return st.resolve(
          spare_sel, req_row, req_col, repair.row_en, row_addr, repair.col_en, col_addr
      );
    endfunction

    // Executes one operation, returning 1 on a miscompare
    function bit execute(mem_state st, int spare_sel, int req_row, int req_col, bit we,
                         logic [15:0] data, sw_repair_t repair);
      int key;
      key = key_of(st, spare_sel, req_row, req_col, repair);
      if (we) begin
        st.write(key, data);
        return 0;
      end
      return st.read(key) !== data;
    endfunction

    function void run(mem_state st, int mode, sw_repair_t repair);
      op_t ops[$];
      build(mode, ops);
      spare_fail = '0;
      any_fail   = 0;
      events.delete();
      for (int i = 0; i < ops.size(); i++) begin
        op_t x;
        bit  miss;
        x    = ops[i];
        miss = execute(st, x.spare_sel, x.req_row, x.req_col, x.we, x.data, repair);
        if (!miss) continue;
        if (mode == MODE_SPARE) spare_fail[x.region-1] = 1;
        else if (mode == MODE_VERIFY) any_fail = 1;
        else begin
          bit          failed_all;
          logic [15:0] base;
          // Two operations behind the failing read reach the memory
          for (int j = 1; j <= 2; j++) begin
            if (i + j < ops.size()) begin
              void'(execute(
                  st,
                  ops[i+j].spare_sel,
                  ops[i+j].req_row,
                  ops[i+j].req_col,
                  ops[i+j].we,
                  ops[i+j].data,
                  repair
              ));
            end
          end
          base       = background(x.bg, x.req_row, x.req_col);
          failed_all = 1;
          for (int rep = 0; rep < repeats; rep++) begin
            bit failed;
            failed = 0;
            void'(execute(st, 0, x.row, x.col, 1, base ^ {16{op_inverse(x.elem, 0)}}, repair));
            for (int k = 0; k < op_count(x.elem); k++) begin
              if (execute(
                      st,
                      0,
                      x.row,
                      x.col,
                      op_write(
                          x.elem, k
                      ),
                      base ^ {16{op_inverse(
                          x.elem, k
                      )}},
                      repair
                  )) begin
                failed = 1;
              end
            end
            if (!failed) failed_all = 0;
          end
          void'(execute(st, 0, x.row, x.col, 1, x.data, repair));
          events.push_back('{x.row, x.col, !failed_all});
        end
      end
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Repair search
  // --------------------------------------------------------------------------

  // An address is repaired when the word it reads belongs to a spare that the
  // new repair enables and the old one did not.
  function automatic bit covers(sw_repair_t old_repair, sw_repair_t new_repair,
                                fail_event_t fails[$]);
    foreach (fails[f]) begin
      int sr;
      int sc;
      bit fixed;
      sr = -1;
      sc = -1;
      for (int s = 0; s < 2; s++) begin
        if (new_repair.row_en[s] && int'(new_repair.row_addr[s]) == fails[f].row) sr = s;
        if (new_repair.col_en[s] && int'(new_repair.col_addr[s]) == fails[f].col) sc = s;
      end
      fixed = (sr >= 0 && !old_repair.row_en[sr]) || (sc >= 0 && !old_repair.col_en[sc]);
      if (!fixed) return 0;
    end
    return 1;
  endfunction

  function automatic bit search(sw_repair_t applied, bit [1:0] row_avail, bit [1:0] col_avail,
                                fail_event_t fails[$]);
    int col_choices[$];
    int rows_seen  [int];
    if (fails.size() == 0) return 1;
    col_choices.push_back(-1);
    foreach (fails[f]) begin
      bit known;
      known = 0;
      foreach (col_choices[k]) if (col_choices[k] == fails[f].col) known = 1;
      if (!known) col_choices.push_back(fails[f].col);
    end
    foreach (col_choices[a]) begin
      foreach (col_choices[b]) begin
        sw_repair_t  trial;
        fail_event_t left     [$];
        int          left_rows[$];
        if (col_choices[a] >= 0 && !col_avail[0]) continue;
        if (col_choices[b] >= 0 && !col_avail[1]) continue;
        trial = applied;
        if (col_choices[a] >= 0) begin
          trial.col_en[0]   = 1;
          trial.col_addr[0] = SW_MEM_COL_W'(col_choices[a]);
        end
        if (col_choices[b] >= 0) begin
          trial.col_en[1]   = 1;
          trial.col_addr[1] = SW_MEM_COL_W'(col_choices[b]);
        end
        foreach (fails[f]) begin
          fail_event_t one[$];
          one.push_back(fails[f]);
          if (!covers(applied, trial, one)) begin
            bit known;
            left.push_back(fails[f]);
            known = 0;
            foreach (left_rows[k]) if (left_rows[k] == fails[f].row) known = 1;
            if (!known) left_rows.push_back(fails[f].row);
          end
        end
        if (left.size() == 0) return 1;
        if (left_rows.size() > 2) continue;
        left_rows.push_back(-1);
        foreach (left_rows[x]) begin
          foreach (left_rows[y]) begin
            sw_repair_t full;
            if (left_rows[x] >= 0 && !row_avail[0]) continue;
            if (left_rows[y] >= 0 && !row_avail[1]) continue;
            full = trial;
            if (left_rows[x] >= 0) begin
              full.row_en[0]   = 1;
              full.row_addr[0] = SW_MEM_ROW_W'(left_rows[x]);
            end
            if (left_rows[y] >= 0) begin
              full.row_en[1]   = 1;
              full.row_addr[1] = SW_MEM_ROW_W'(left_rows[y]);
            end
            if (covers(applied, full, fails)) return 1;
          end
        end
      end
    end
    return 0;
  endfunction

  // --------------------------------------------------------------------------
  // Transparent run of one memory
  // --------------------------------------------------------------------------

  // Every fault-free read of either phase folds to K(a) = c(a) ^ D0(a), so
  // both signatures are the MISR over K in the order of the reads.
  class transparent_model;
    int          rows;
    int          cols;
    logic [19:0] program_word[ELEMENTS];
    bit   [ 3:0] backgrounds;

    int          predict_reads;
    int          test_cycles;
    int          test_writes;
    int          gaps;
    bit          restore;
    logic [31:0] signature;

    function logic [31:0] misr_step(logic [31:0] value, logic [15:0] data);
      return {value[30:0], 1'b0} ^ (value[31] ? 32'h0040_0007 : 32'h0) ^ {16'h0, data};
    endfunction

    // Address k of an element in its order
    function void address(int e, bit restore_elem, int k, output int row, output int col);
      bit down;
      bit fast_col;
      down     = !restore_elem && program_word[e][4];
      fast_col = !restore_elem && program_word[e][5];
      if (down) k = rows * cols - 1 - k;
      if (fast_col) begin
        row = k / cols;
        col = k % cols;
      end else begin
        row = k % rows;
        col = k / rows;
      end
    endfunction

    // contents(row, col) gives c(a) through the memory's current repair
    function void run(logic [15:0] contents[int]);
      int   first_bg;
      bit   d0_inv;
      bit   write_only;
      int   state_bg;
      bit   state_inv;
      int   count0;
      int   elements;
      int   bgs[$];
      predict_reads = 0;
      test_cycles   = 0;
      test_writes   = 0;
      gaps          = 0;
      signature     = '0;
      elements      = 0;
      while (elements < ELEMENTS && program_word[elements][2:0] != 0) elements++;
      for (int b = 0; b < 4; b++) if (backgrounds[b]) bgs.push_back(b);
      first_bg   = bgs[0];
      count0     = int'(program_word[0][2:0]);
      write_only = 1;
      for (int k = 0; k < count0; k++) if (!program_word[0][8+2*k]) write_only = 0;
      d0_inv    = write_only ? program_word[0][9+2*(count0-1)] : program_word[0][9];
      state_bg  = first_bg;
      state_inv = d0_inv;
      foreach (bgs[i]) begin
        for (int e = 0; e < elements; e++) begin
          int  ops;
          bit  added;
          bit  slot_write[7];
          bit  slot_inv  [7];
          int  slots;
          int  reads;
          bit  any_write;
          bit  last_inv;
          if (i == 0 && e == 0 && write_only) continue;
          ops   = int'(program_word[e][2:0]);
          added = program_word[e][8];
          slots = ops + int'(added);
          for (int k = 0; k < slots; k++) begin
            int op;
            op = added ? k - 1 : k;
            slot_write[k] = (op >= 0) && program_word[e][8+2*op];
            slot_inv[k]   = (op >= 0) && program_word[e][9+2*op];
          end
          reads     = 0;
          any_write = 0;
          for (int k = 0; k < slots; k++) begin
            if (!slot_write[k]) reads++;
            else begin
              any_write = 1;
              last_inv  = slot_inv[k];
              test_writes += rows * cols;
            end
          end
          predict_reads += rows * cols * reads;
          test_cycles += rows * cols * (slots + ((slots > 1 && slot_write[1]) ? 1 : 0));
          if (slots > 1 && slot_write[1]) gaps += rows * cols;
          for (int k = 0; k < rows * cols; k++) begin
            int row;
            int col;
            address(e, 0, k, row, col);
            for (int r = 0; r < reads; r++) begin
              signature = misr_step(
                  signature,
                  contents[row*16+col] ^ background(first_bg, row, col) ^ {16{d0_inv}}
              );
            end
          end
          if (any_write) begin
            state_bg  = bgs[i];
            state_inv = last_inv;
          end
        end
      end
      restore = (state_bg != first_bg) || (state_inv != d0_inv);
      if (restore) begin
        predict_reads += rows * cols;
        test_cycles += 3 * rows * cols;
        test_writes += rows * cols;
        gaps += rows * cols;
        for (int k = 0; k < rows * cols; k++) begin
          int row;
          int col;
          address(0, 1, k, row, col);
          signature = misr_step(
              signature, contents[row*16+col] ^ background(first_bg, row, col) ^ {16{d0_inv}}
          );
        end
      end
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------

  class bist_env;
    virtual bist_if #(.MEMS(MEMS))            vif;
    int                                       passed;
    int                                       failed;
    logic                          [    19:0] program_word      [ELEMENTS];
    bit                            [     3:0] backgrounds;
    int                                       repeats;
    bit                            [MEMS-1:0] select;
    mem_state                                 snapshot[int];
    sw_repair_t                               applied[int];
    int                                       runs;
    int                                       seen_codes[int];
    int                                       intermittent_seen;

    function new(virtual bist_if #(.MEMS(MEMS)) vif);
      this.vif = vif;
      for (int code = 0; code <= CODE_VERIFY_FAIL; code++) seen_codes[code] = 0;
    endfunction

    function void check(bit ok, string what);
      if (ok) passed++;
      else begin
        // Reported without $error so that the run goes on to its summary
        failed++;
        $display("ERROR [%0t] %s", $time, what);
      end
    endfunction

    task automatic clock(int n = 1);
      repeat (n) @(posedge vif.clk);
    endtask

    task automatic reset();
      vif.rst_n      = 1'b0;
      vif.cfg_req    = '0;
      vif.fuse_valid = 1'b0;
      clock(3);
      #1 vif.rst_n = 1'b1;
      clock(1);
    endtask

    // ------------------------------------------------------------------------
    // Register access
    // ------------------------------------------------------------------------

    task automatic access (bit write, logic [19:0] addr, logic [31:0] wdata, logic [3:0] strb,
                           output logic [31:0] rdata, output bit err);
      int wait_cycles;
      @(negedge vif.clk);
      vif.cfg_req.valid = 1'b1;
      vif.cfg_req.write = write;
      vif.cfg_req.addr  = addr;
      vif.cfg_req.wdata = wdata;
      vif.cfg_req.strb  = strb;
      wait_cycles       = 0;
      do begin
        @(negedge vif.clk);
        wait_cycles++;
      end while (!vif.cfg_rsp.ready && wait_cycles < 200);
      rdata = vif.cfg_rsp.rdata;
      err   = vif.cfg_rsp.err;
      check(wait_cycles < 200, $sformatf("no answer from register 0x%05h", addr));
      // The answer comes in the third cycle after the request, later only for
      // a repair record that waits for the chain
      if (write && addr == R_REPAIR_WRITE && !err) begin
        check(wait_cycles >= 3, $sformatf("REPAIR_WRITE answered after %0d cycles", wait_cycles));
      end else begin
        check(wait_cycles == 3, $sformatf(
              "register 0x%05h answered after %0d cycles", addr, wait_cycles));
      end
      vif.cfg_req = '0;
      @(negedge vif.clk);
    endtask

    task automatic write(logic [19:0] addr, logic [31:0] data, bit expect_err = 0);
      logic [31:0] rdata;
      bit          err;
      access (1, addr, data, 4'hF, rdata, err);
      check(err == expect_err, $sformatf(
            "write 0x%05h: err %0d, expected %0d", addr, err, expect_err));
    endtask

    task automatic read(logic [19:0] addr, output logic [31:0] data, input bit expect_err = 0);
      bit err;
      access (0, addr, '0, 4'h0, data, err);
      check(err == expect_err, $sformatf("read 0x%05h: err %0d, expected %0d", addr, err, expect_err
            ));
    endtask

    // ------------------------------------------------------------------------
    // Fuse writer and collect
    // ------------------------------------------------------------------------

    task automatic fuse_record(int mem, int elem, bit enable, int addr);
      int wait_cycles;
      @(negedge vif.clk);
      vif.fuse_valid  = 1'b1;
      vif.fuse_mem    = $bits(vif.fuse_mem)'(mem);
      vif.fuse_elem   = 2'(elem);
      vif.fuse_enable = enable;
      vif.fuse_addr   = SW_MEM_ROW_W'(addr);
      wait_cycles     = 0;
      do begin
        @(posedge vif.clk);
        wait_cycles++;
      end while (!vif.fuse_ready && wait_cycles < 100);
      check(vif.fuse_ready, "fuse writer never granted");
      @(negedge vif.clk);
      vif.fuse_valid = 1'b0;
    endtask

    task automatic settle_chain();
      clock(MEMS + 4);
    endtask

    task automatic check_collect();
      int expected    [$];
      int got         [$];
      int wait_cycles;
      expected.delete();
      for (int m = 0; m < MEMS; m++) begin
        sw_repair_t r;
        r = vif.programmed[m];
        for (int s = 0; s < 2; s++) begin
          if (r.row_en[s]) expected.push_back((m << 16) | (s << 12) | int'(r.row_addr[s]));
        end
        for (int s = 0; s < 2; s++) begin
          if (r.col_en[s]) expected.push_back((m << 16) | ((2 + s) << 12) | int'(r.col_addr[s]));
        end
      end
      @(negedge vif.clk);
      vif.collect_start = 1'b1;
      @(negedge vif.clk);
      vif.collect_start = 1'b0;
      wait_cycles = 0;
      while ((vif.collect_busy || vif.col_valid) && wait_cycles < 2000) begin
        vif.col_ready = ($urandom_range(0, 2) != 0);
        @(posedge vif.clk);
        if (vif.col_valid && vif.col_ready) begin
          got.push_back(
              (int'(vif.col_mem) << 16) | (int'(vif.col_elem) << 12) | int'(vif.col_addr));
        end
        @(negedge vif.clk);
        wait_cycles++;
      end
      vif.col_ready = 1'b0;
      check(got == expected, $sformatf(
            "collect gave %0d records, expected %0d", got.size(), expected.size()));
    endtask

    // ------------------------------------------------------------------------
    // Stimulus
    // ------------------------------------------------------------------------

    function void default_program();
      foreach (program_word[e]) program_word[e] = '0;
      foreach (MARCH_C_MINUS[e]) program_word[e] = MARCH_C_MINUS[e];
    endfunction

    // A random March test that reads only what it has written
    function void random_program();
      int count;
      bit value;
      foreach (program_word[e]) program_word[e] = '0;
      count = $urandom_range(2, 6);
      value = 1'($urandom_range(0, 1));
      for (int e = 0; e < count; e++) begin
        int ops;
        logic [19:0] word;
        ops = $urandom_range(1, 6);
        word = '0;
        word[2:0] = 3'(ops);
        word[4] = 1'($urandom_range(0, 1));
        word[5] = 1'($urandom_range(0, 1));
        for (int k = 0; k < ops; k++) begin
          bit write_op;
          write_op = (e == 0 && k == 0) || ($urandom_range(0, 2) == 0);
          if (write_op) begin
            value       = 1'($urandom_range(0, 1));
            word[8+2*k] = 1'b1;
            word[9+2*k] = value;
          end else begin
            word[9+2*k] = value;
          end
        end
        program_word[e] = word;
      end
    endfunction

    function cell_t main_cell(int mem);
      cell_t c;
      c.space     = SPACE_MAIN;
      c.index     = 0;
      c.row       = $urandom_range(0, geom_rows(mem) - 1);
      c.col       = $urandom_range(0, geom_cols(mem) - 1);
      c.bit_index = $urandom_range(0, 15);
      return c;
    endfunction

    function fault_t random_fault(int mem, cell_t victim);
      fault_t f;
      f.victim    = victim;
      f.value     = 1'($urandom_range(0, 1));
      f.rise      = 1'($urandom_range(0, 1));
      f.pattern   = '0;
      f.aggressor = main_cell(mem);
      case ($urandom_range(
          0, 5
      ))
        0, 1: f.kind = FAULT_STUCK;
        2: f.kind = FAULT_TRANSITION;
        3: f.kind = FAULT_COUPLING;
        default: begin
          f.kind    = FAULT_INTERMITTENT;
          f.pattern = $urandom & $urandom;
          if (f.pattern == 0) f.pattern = 32'h1;
        end
      endcase
      return f;
    endfunction

    // Fault maps by kind, the corner cases among them
    function void inject(int mem, int kind);
      mem_state st;
      int rows;
      int cols;
      st   = mem_db::get(mem, geom_rows(mem), geom_cols(mem));
      rows = geom_rows(mem);
      cols = geom_cols(mem);
      st.clear_faults();
      case (kind)
        0: ;
        1: begin
          repeat ($urandom_range(1, 4)) st.faults.push_back(random_fault(mem, main_cell(mem)));
        end
        2: begin
          cell_t c;
          c = main_cell(mem);
          for (int k = 0; k < cols; k++) begin
            c.col = k;
            st.faults.push_back(random_fault(mem, c));
            st.faults[$].kind = FAULT_STUCK;
          end
        end
        3: begin
          cell_t c;
          c = main_cell(mem);
          for (int r = 0; r < rows; r += $urandom_range(1, 40)) begin
            c.row = r;
            st.faults.push_back(random_fault(mem, c));
            st.faults[$].kind = FAULT_STUCK;
          end
        end
        4, 5: begin
          // The spares exactly, or the spares plus one row
          int lines;
          lines = (kind == 4) ? 2 : 3;
          for (int k = 0; k < lines; k++) begin
            cell_t c;
            c = main_cell(mem);
            c.row = (k * 37 + $urandom_range(0, 30)) % rows;
            for (int j = 0; j < 3; j++) begin
              c.col = (j + k) % cols;
              st.faults.push_back(random_fault(mem, c));
              st.faults[$].kind = FAULT_STUCK;
            end
          end
          if (cols > 2) begin
            for (int k = 0; k < 2; k++) begin
              cell_t c;
              c = main_cell(mem);
              c.col = (cols - 1 - k);
              for (int r = 0; r < 3; r++) begin
                c.row = (r * 91 + k * 7 + 100) % rows;
                st.faults.push_back(random_fault(mem, c));
                st.faults[$].kind = FAULT_STUCK;
              end
            end
          end
        end
        6: begin
          // A failing spare row or column group
          cell_t c;
          c.space     = ($urandom_range(0, 1) != 0) ? SPACE_SPARE_ROW : SPACE_SPARE_COL;
          c.index     = $urandom_range(0, 1);
          c.row       = (c.space == SPACE_SPARE_COL) ? $urandom_range(0, rows - 1) : 0;
          c.col       = (c.space == SPACE_SPARE_ROW) ? $urandom_range(0, cols - 1) : 0;
          c.bit_index = $urandom_range(0, 15);
          st.faults.push_back(random_fault(mem, c));
          st.faults[$].kind = FAULT_STUCK;
          // A main row or column group that needs a spare of the same kind
          for (int k = 0; k < 4; k++) begin
            cell_t m;
            m = main_cell(mem);
            if (c.space == SPACE_SPARE_ROW) begin
              m.row = (mem * 13 + 3) % rows;
              m.col = k % cols;
            end else begin
              m.col = mem % cols;
              m.row = (k * 97 + 11) % rows;
            end
            st.faults.push_back(random_fault(mem, m));
            st.faults[$].kind = FAULT_STUCK;
          end
        end
        7: begin
          // A faulty crossing of a spare row and a spare column group
          cell_t c;
          c.space     = SPACE_CROSS;
          c.index     = $urandom_range(0, 3);
          c.row       = 0;
          c.col       = 0;
          c.bit_index = $urandom_range(0, 15);
          st.faults.push_back(random_fault(mem, c));
          st.faults[$].kind = FAULT_STUCK;
          st.faults.push_back(random_fault(mem, main_cell(mem)));
        end
        9: begin
          // Two failing rows, and spare rows that fail only after the spare
          // test has read them a few times, so the verify pass can fail
          for (int k = 0; k < 2; k++) begin
            cell_t c;
            c     = main_cell(mem);
            c.row = (k * 61 + 5) % rows;
            for (int j = 0; j < cols; j++) begin
              c.col = j;
              st.faults.push_back(random_fault(mem, c));
              st.faults[$].kind = FAULT_STUCK;
            end
          end
          for (int k = 0; k < 2; k++) begin
            fault_t f;
            f              = random_fault(mem, main_cell(mem));
            f.kind         = FAULT_INTERMITTENT;
            f.pattern      = 32'hFFFF_FF00;
            f.victim.space = SPACE_SPARE_ROW;
            f.victim.index = k;
            f.victim.row   = 0;
            f.victim.col   = $urandom_range(0, cols - 1);
            st.faults.push_back(f);
          end
        end
        default: begin
          repeat ($urandom_range(
              1, 3
          )) begin
            fault_t f;
            f = random_fault(mem, main_cell(mem));
            f.kind    = FAULT_INTERMITTENT;
            f.pattern = $urandom | 32'h1;
            st.faults.push_back(f);
          end
        end
      endcase
    endfunction

    // Faults in the cells of spares that are enabled now
    function void inject_enabled_spare(int mem);
      mem_state   st;
      sw_repair_t r;
      st = mem_db::get(mem, geom_rows(mem), geom_cols(mem));
      r  = vif.programmed[mem];
      for (int s = 0; s < 2; s++) begin
        if (r.row_en[s]) begin
          fault_t f;
          f              = random_fault(mem, main_cell(mem));
          f.kind         = FAULT_STUCK;
          f.victim.space = SPACE_SPARE_ROW;
          f.victim.index = s;
          f.victim.row   = 0;
          f.victim.col   = $urandom_range(0, geom_cols(mem) - 1);
          st.faults.push_back(f);
          return;
        end
        if (r.col_en[s]) begin
          fault_t f;
          f              = random_fault(mem, main_cell(mem));
          f.kind         = FAULT_STUCK;
          f.victim.space = SPACE_SPARE_COL;
          f.victim.index = s;
          f.victim.row   = $urandom_range(0, geom_rows(mem) - 1);
          f.victim.col   = 0;
          st.faults.push_back(f);
          return;
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // One run
    // ------------------------------------------------------------------------

    task automatic load_setup();
      write(R_MEM_SELECT, 32'(select));
      for (int e = 0; e < ELEMENTS; e++) write(R_PROGRAM + 20'(4 * e), 32'(program_word[e]));
      write(R_IRQ_ENABLE, 32'h1);
    endtask

    task automatic start_run();
      for (int m = 0; m < MEMS; m++) begin
        snapshot[m] = mem_db::get(m, geom_rows(m), geom_cols(m)).copy();
        applied[m]  = vif.programmed[m];
      end
      write(R_IRQ_STATUS, 32'h1);
      write(R_CTRL, 32'h1 | (32'(repeats) << 4) | (32'(backgrounds) << 8));
    endtask

    task automatic wait_done(output bit ok);
      longint unsigned start_cycle;
      start_cycle = vif.cycle;
      while (!vif.done_irq && vif.cycle - start_cycle < WATCHDOG) clock(1);
      ok = vif.done_irq;
      check(ok, $sformatf("watchdog: no completion within %0d cycles", WATCHDOG));
    endtask

    task automatic check_run();
      int total_solid;
      int total_intermittent;
      int counts[5];
      logic [31:0] value;
      total_solid        = 0;
      total_intermittent = 0;
      foreach (counts[k]) counts[k] = 0;
      for (int m = 0; m < MEMS; m++) begin
        ref_model          model;
        mem_state          st;
        logic       [31:0] result;
        logic       [31:0] readback;
        sw_repair_t        now;
        int                code;
        int                expected_code;
        int                solid;
        int                intermittent;
        bit         [ 1:0] row_avail;
        bit         [ 1:0] col_avail;
        read(R_RESULT + 20'(4 * m), result);
        read(R_REPAIR + 20'(4 * m), readback);
        now = vif.programmed[m];
        check(readback_ok(readback, now), $sformatf(
              "memory %0d: REPAIR readback 0x%08h", m, readback));
        code = int'(result[3:0]);
        if (!select[m]) begin
          check(result == 0, $sformatf("memory %0d not selected but result 0x%08h", m, result));
          check(now == applied[m], $sformatf("memory %0d not selected but repair changed", m));
          continue;
        end

        model              = new();
        model.rows         = geom_rows(m);
        model.cols         = geom_cols(m);
        model.program_word = program_word;
        model.backgrounds  = backgrounds;
        model.repeats      = repeats;
        st                 = snapshot[m];

        model.run(st, MODE_SPARE, applied[m]);
        check(result[7:4] == model.spare_fail, $sformatf(
              "memory %0d: spare fails %b, expected %b", m, result[7:4], model.spare_fail));
        row_avail = ~{applied[m].row_en[1], applied[m].row_en[0]} & ~model.spare_fail[1:0];
        col_avail = ~{applied[m].col_en[1], applied[m].col_en[0]} & ~model.spare_fail[3:2];

        model.run(st, MODE_MAIN, applied[m]);
        solid        = 0;
        intermittent = 0;
        foreach (model.events[k]) begin
          if (model.events[k].intermittent) intermittent++;
          else solid++;
        end
        total_solid += solid;
        total_intermittent += intermittent;
        if (intermittent != 0) intermittent_seen++;
        check(int'(result[15:8]) == ((solid > 255) ? 255 : solid), $sformatf(
              "memory %0d: %0d solid fails, expected %0d", m, result[15:8], solid));
        check(int'(result[23:16]) == ((intermittent > 255) ? 255 : intermittent), $sformatf(
              "memory %0d: %0d intermittent fails, expected %0d", m, result[23:16], intermittent));

        if (model.events.size() == 0) expected_code = CODE_CLEAN;
        else if (!search(applied[m], row_avail, col_avail, model.events)) begin
          expected_code = CODE_UNREPAIRABLE;
        end else begin
          bit safe;
          safe = covers(applied[m], now, model.events);
          for (int s = 0; s < 2; s++) begin
            if (applied[m].row_en[s]) begin
              safe &= now.row_en[s] && now.row_addr[s] == applied[m].row_addr[s];
            end else if (now.row_en[s]) safe &= row_avail[s];
            if (applied[m].col_en[s]) begin
              safe &= now.col_en[s] && now.col_addr[s] == applied[m].col_addr[s];
            end else if (now.col_en[s]) safe &= col_avail[s];
          end
          check(safe, $sformatf("memory %0d: repair 0x%0h does not cover the fails", m, now));
          model.run(st, MODE_VERIFY, now);
          expected_code = model.any_fail ? CODE_VERIFY_FAIL : CODE_REPAIRED;
        end
        if (expected_code != CODE_REPAIRED && expected_code != CODE_VERIFY_FAIL) begin
          check(now == applied[m], $sformatf("memory %0d: repair changed without a repair", m));
        end
        check(code == expected_code, $sformatf(
              "memory %0d: result %0d, expected %0d (%0d fails)",
              m,
              code,
              expected_code,
              model.events.size()
              ));
        check(same_contents(st, mem_db::get(m, 0, 0)), $sformatf(
              "memory %0d: contents differ from the reference after the run", m));
        seen_codes[code]++;
        counts[expected_code]++;
      end
      read(R_FAILS, value);
      check(int'(value) == total_solid, $sformatf("FAILS %0d, expected %0d", value, total_solid));
      read(R_INTERMITTENTS, value);
      check(int'(value) == total_intermittent, $sformatf(
            "INTERMITTENTS %0d, expected %0d", value, total_intermittent));
      read(R_SUMMARY, value);
      check(value == {8'(counts[4]), 8'(counts[3]), 8'(counts[2]), 8'(counts[1])}, $sformatf(
            "SUMMARY 0x%08h", value));
      read(R_TSUMMARY, value);
      check(value == 0, $sformatf("TSUMMARY 0x%08h after a destructive run", value));
      read(R_SIG_PREDICT, value);
      check(value == 0, $sformatf("SIG_PREDICT 0x%08h after a destructive run", value));
      read(R_SIG_TEST, value);
      check(value == 0, $sformatf("SIG_TEST 0x%08h after a destructive run", value));
      read(R_STATUS, value);
      check(value[1:0] == 2'b10, $sformatf("STATUS 0x%08h after the run", value));
      check(value[4:3] == 2'b00, $sformatf("STATUS 0x%08h: mode or abort set by a destructive run",
                                           value));
      check(value[2] == ((counts[3] + counts[4]) != 0), "STATUS unrepairable flag");
      runs++;
    endtask

    function bit same_contents(mem_state a, mem_state b);
      if (a.store.size() != b.store.size()) return 0;
      foreach (a.store[k]) begin
        if (!b.store.exists(k) || a.store[k] !== b.store[k]) return 0;
      end
      return 1;
    endfunction

    function bit readback_ok(logic [31:0] word, sw_repair_t r);
      return word[8:0] == r.row_addr[0] && word[9] == r.row_en[0] &&
          word[18:10] == r.row_addr[1] && word[19] == r.row_en[1] &&
          word[22:20] == r.col_addr[0] && word[23] == r.col_en[0] &&
          word[26:24] == r.col_addr[1] && word[27] == r.col_en[1] && word[31:28] == 0;
    endfunction

    task automatic scenario(bit power_on, int kinds[], int count);
      bit ok;
      select = '0;
      for (int k = 0; k < count; k++) begin
        int m;
        m = $urandom_range(0, MEMS - 1);
        select[m] = 1'b1;
      end
      for (int m = 0; m < MEMS; m++) begin
        if (select[m]) inject(m, kinds[$urandom_range(0, kinds.size()-1)]);
      end
      if (power_on) begin
        default_program();
        backgrounds = 4'b0001;
        repeats     = 3;
        select      = '1;
        write(R_MEM_SELECT, 32'(select));
        write(R_IRQ_ENABLE, 32'h1);
      end else begin
        random_program();
        backgrounds = 4'($urandom_range(1, 15));
        if ($countones(backgrounds) > 2) backgrounds = 4'b0010;
        repeats = $urandom_range(0, 7);
        load_setup();
      end
      start_run();
      wait_done(ok);
      if (ok) check_run();
    endtask

    // ------------------------------------------------------------------------
    // Directed checks
    // ------------------------------------------------------------------------

    task automatic register_checks();
      logic [31:0] value;
      logic [19:0] transparent_reads[] = '{R_SIG_PREDICT, R_SIG_TEST, R_TSUMMARY};
      read(R_CTRL, value);
      check(value == 32'h0000_0130, $sformatf("CTRL reset 0x%08h", value));
      for (int e = 0; e < 6; e++) begin
        read(R_PROGRAM + 20'(4 * e), value);
        check(value == 32'(MARCH_C_MINUS[e]), $sformatf("PROGRAM[%0d] reset 0x%08h", e, value));
      end
      read(R_PROGRAM + 20'(4 * 6), value);
      check(value == 0, "PROGRAM[6] reset");
      read(R_MEM_SELECT, value);
      check(value == 32'((64'd1 << MEMS) - 1), $sformatf("MEM_SELECT reset 0x%08h", value));
      read(R_STATUS, value);
      check(value == 0, $sformatf("STATUS reset 0x%08h", value));
      write(R_STATUS, 32'h1, 1);
      write(R_RESULT, 32'h1, 1);
      write(R_REPAIR, 32'h1, 1);
      foreach (transparent_reads[k]) begin
        read(transparent_reads[k], value);
        check(value == 0, $sformatf("register 0x%05h reset 0x%08h", transparent_reads[k], value));
        write(transparent_reads[k], 32'h1, 1);
      end
      read(BASE + 20'h034, value, 1);
      write(BASE + 20'h034, 32'h1, 1);
      read(R_RESULT + 20'(4 * MEMS), value, 1);
      read(BASE + 20'h002, value, 1);
      read(R_REPAIR_WRITE, value);
      check(value == 0, "REPAIR_WRITE reads zero");
      write(R_PROGRAM + 20'h3C, 32'hFFFF_FFFF);
      read(R_PROGRAM + 20'h3C, value);
      check(value == 32'h000F_FF36, $sformatf("PROGRAM[15] keeps its fields 0x%08h", value));
      write(R_PROGRAM + 20'h3C, 32'h0);
      write(R_PROGRAM, 32'h0);
      write(R_CTRL, 32'h1, 1);
      read(R_STATUS, value);
      check(value[0] == 1'b0, "start refused with an empty program");
      write(R_PROGRAM, 32'(MARCH_C_MINUS[0]));
      hold_limit_checks();
      ctrl_mode_checks();
      // Another group's window stays silent
      begin
        bit quiet;
        @(negedge vif.clk);
        vif.cfg_req.valid = 1'b1;
        vif.cfg_req.addr  = BASE + 20'h1000;
        quiet             = 1;
        repeat (6) begin
          @(posedge vif.clk);
          if (vif.cfg_rsp.ready) quiet = 0;
        end
        @(negedge vif.clk);
        vif.cfg_req = '0;
        check(quiet, "answer outside the group's window");
      end
    endtask

    // HOLD_LIMIT reads back as written and acts as at least 8
    task automatic hold_limit_checks();
      logic [31:0] value;
      logic [15:0] written[] = '{16'd0, 16'd7, 16'd8, 16'd9, 16'd1, 16'hFFFF};
      read(R_HOLD_LIMIT, value);
      check(value == 32'd1024, $sformatf("HOLD_LIMIT reset 0x%08h", value));
      check(vif.hold_limit == 16'd1024, $sformatf("hold limit %0d after reset", vif.hold_limit));
      foreach (written[k]) begin
        write(R_HOLD_LIMIT, 32'hABCD_0000 | 32'(written[k]));
        read(R_HOLD_LIMIT, value);
        check(value == 32'(written[k]), $sformatf(
              "HOLD_LIMIT 0x%08h after a write of %0d", value, written[k]));
        check(vif.hold_limit == ((written[k] < 8) ? 16'd8 : written[k]), $sformatf(
              "hold limit %0d after a write of %0d", vif.hold_limit, written[k]));
      end
      access_strobed(R_HOLD_LIMIT, 32'h0000_1234, 4'b0001);
      read(R_HOLD_LIMIT, value);
      check(value == 32'h0000_FF34, $sformatf("HOLD_LIMIT 0x%08h after a low byte write", value));
      write(R_HOLD_LIMIT, 32'd1024);
    endtask

    // CTRL.TRANSPARENT, ABORT while idle and START with ABORT
    task automatic ctrl_mode_checks();
      logic [31:0] value;
      int          aborts;
      int          starts;
      aborts = vif.abort_count;
      starts = vif.start_count;
      write(R_CTRL, 32'h0000_0134);
      read(R_CTRL, value);
      check(value == 32'h0000_0134, $sformatf("CTRL 0x%08h, TRANSPARENT not kept", value));
      check(vif.transparent, "transparent mode output low with CTRL.TRANSPARENT set");
      write(R_CTRL, 32'h0000_0222);
      read(R_CTRL, value);
      check(value == 32'h0000_0220, $sformatf("CTRL 0x%08h after ABORT while idle", value));
      check(!vif.transparent, "transparent mode output high with CTRL.TRANSPARENT clear");
      write(R_CTRL, 32'h0000_0133, 1);
      write(R_CTRL, 32'h0000_0137, 1);
      read(R_CTRL, value);
      check(value == 32'h0000_0220, $sformatf("CTRL 0x%08h after START with ABORT", value));
      read(R_STATUS, value);
      check(value[0] == 1'b0, "START with ABORT started a run");
      check(vif.abort_count == aborts, "abort pulse while idle");
      check(vif.start_count == starts, "start pulse from a refused START");
      write(R_CTRL, 32'h0000_0130);
    endtask

    task automatic access_strobed(logic [19:0] addr, logic [31:0] data, logic [3:0] strb);
      logic [31:0] rdata;
      bit          err;
      access (1, addr, data, strb, rdata, err);
      check(!err, $sformatf("strobed write 0x%05h refused", addr));
    endtask

    task automatic busy_checks();
      logic [31:0] value;
      bit          ok;
      int          aborts;
      aborts      = vif.abort_count;
      select = 1;
      inject(0, 1);
      default_program();
      backgrounds = 4'b0001;
      repeats     = 2;
      load_setup();
      start_run();
      clock(20);
      read(R_STATUS, value);
      check(value[0], "STATUS.BUSY during a run");
      write(R_PROGRAM, 32'h0, 1);
      write(R_MEM_SELECT, 32'h0, 1);
      write(R_REPAIR_WRITE, 32'h0000_0400, 1);
      write(R_CTRL, 32'h1, 1);
      write(R_HOLD_LIMIT, 32'h20, 1);
      read(R_HOLD_LIMIT, value);
      check(value == 32'd1024, $sformatf("HOLD_LIMIT 0x%08h after a refused write", value));
      write(R_CTRL, 32'h0000_0124, 1);
      write(R_CTRL, 32'h0000_0003, 1);
      read(R_CTRL, value);
      check(value == 32'h0000_0120, $sformatf("CTRL 0x%08h after refused writes", value));
      check(vif.abort_count == aborts, "abort pulse from a refused write");
      wait_done(ok);
      if (ok) check_run();
      write(R_IRQ_STATUS, 32'h1);
      clock(2);
      check(!vif.done_irq, "interrupt clears on write one");
    endtask

    // Register and fuse writers together, the fuse writer first
    task automatic preload_repairs();
      fork
        begin
          for (int k = 0; k < 6; k++) begin
            int m;
            int e;
            m = $urandom_range(0, MEMS - 1);
            e = $urandom_range(0, 3);
            fuse_record(m, e, 1, $urandom_range(0, (e >= 2) ? geom_cols(m) - 1 : geom_rows(m) - 1));
          end
        end
        begin
          for (int k = 0; k < 6; k++) begin
            int m;
            int e;
            m = $urandom_range(0, MEMS - 1);
            e = $urandom_range(0, 3);
            write(R_REPAIR_WRITE, 32'(m) | (32'(e) << 8) | (32'h1 << 10) | (32'($urandom_range(
                  0, (e >= 2) ? geom_cols(m) - 1 : geom_rows(m) - 1)) << 16));
          end
        end
      join
      settle_chain();
    endtask

    task automatic clear_repairs();
      for (int m = 0; m < MEMS; m++) begin
        for (int e = 0; e < 4; e++) write(R_REPAIR_WRITE, 32'(m) | (32'(e) << 8));
      end
      settle_chain();
    endtask

    task automatic reset_mid_run();
      logic [31:0] value;
      select = '1;
      for (int m = 0; m < MEMS; m++) inject(m, $urandom_range(1, 3));
      random_program();
      backgrounds = 4'b0001;
      repeats     = 1;
      load_setup();
      start_run();
      clock($urandom_range(50, 3000));
      fork
        reset();
        begin
          // A fuse record waiting through reset is taken only after release
          clock(1);
          fuse_record(1, 3, 1, 1);
        end
      join
      for (int m = 0; m < MEMS; m++) begin
        check(vif.repair[m] == '0, $sformatf("memory %0d: repair port set after reset", m));
      end
      read(R_STATUS, value);
      check(value == 0, $sformatf("STATUS after reset 0x%08h", value));
      read(R_PROGRAM + 20'h4, value);
      check(value == 32'(MARCH_C_MINUS[1]), "program back to March C- after reset");
    endtask

    // ------------------------------------------------------------------------
    // Transparent mode
    // ------------------------------------------------------------------------

    // Main-array words as the memory's current repair maps them
    function void logical_contents(int m, output logic [15:0] contents[int]);
      mem_state st;
      int       row_addr[2];
      int       col_addr[2];
      st = mem_db::get(m, geom_rows(m), geom_cols(m));
      for (int s = 0; s < 2; s++) begin
        row_addr[s] = int'(vif.repair[m].row_addr[s]);
        col_addr[s] = int'(vif.repair[m].col_addr[s]);
      end
      contents.delete();
      for (int row = 0; row < geom_rows(m); row++) begin
        for (int col = 0; col < geom_cols(m); col++) begin
          contents[row*16+col] = st.word(st.resolve(
              0, row, col, vif.repair[m].row_en, row_addr, vif.repair[m].col_en, col_addr
          ));
        end
      end
    endfunction

    function void clear_counters();
      for (int m = 0; m < MEMS; m++) begin
        vif.intact_count[m]  = 0;
        vif.hold_count[m]    = 0;
        vif.request_count[m] = 0;
        vif.write_count[m]   = 0;
        vif.hole_count[m]    = 0;
      end
    endfunction

    task automatic start_transparent(bit expect_err = 0);
      clear_counters();
      write(R_IRQ_STATUS, 32'h1);
      write(R_CTRL, 32'h5 | (32'(repeats) << 4) | (32'(backgrounds) << 8), expect_err);
    endtask

    task automatic write_abort();
      write(R_CTRL, 32'h2);
    endtask

    // expected[m]: the code of memory m, or -1 where the contents may change
    task automatic transparent_run(int expected[int], int abort_at = -1, string what = "");
      logic             [15:0] start_words     [int][int];
      transparent_model        model           [int];
      bit                      ok;
      logic             [31:0] value;
      int                      last;
      int                      counts          [5];
      bit                      any_bad;
      for (int m = 0; m < MEMS; m++) begin
        logic [15:0] contents[int];
        if (!select[m]) continue;
        logical_contents(m, contents);
        start_words[m] = contents;
        model[m] = new();
        model[m].rows = geom_rows(m);
        model[m].cols = geom_cols(m);
        model[m].program_word = program_word;
        model[m].backgrounds = backgrounds;
        model[m].run(contents);
        last = m;
      end
      start_transparent();
      if (abort_at >= 0) begin
        clock(abort_at);
        write_abort();
      end
      wait_done(ok);
      if (!ok) return;
      foreach (counts[i]) counts[i] = 0;
      any_bad = 0;
      for (int m = 0; m < MEMS; m++) begin
        int code;
        read(R_RESULT + 20'(4 * m), value);
        code = select[m] && expected.exists(m) ? expected[m] : CODE_NONE;
        if (code < 0) begin
          check(value == CODE_FAIL || value == CODE_HOLD_LOST, $sformatf(
                "%s memory %0d: RESULT 0x%08h, expected FAIL", what, m, value));
          code = int'(value);
        end else begin
          check(value == 32'(code), $sformatf(
                "%s memory %0d: RESULT 0x%08h, expected %0d", what, m, value, code));
        end
        if (code >= CODE_PASS) counts[code-CODE_PASS]++;
        if (code == CODE_FAIL || code == CODE_HOLD_LOST) any_bad = 1;
        check(vif.intact_count[m] == ((code == CODE_PASS || ((code == CODE_ABORTED ||
            code == CODE_HOLD_TIMEOUT) && vif.hold_count[m] != 0)) ? 1 : 0), $sformatf(
              "%s memory %0d: intact seen %0d times, code %0d", what, m, vif.intact_count[m], code));
        check(vif.hold_count[m] <= 1, $sformatf(
              "%s memory %0d: hold rose %0d times", what, m, vif.hold_count[m]));
        if (!select[m] || code == CODE_NONE || code == CODE_HOLD_TIMEOUT) begin
          check(vif.request_count[m] == 0, $sformatf(
                "%s memory %0d: %0d requests", what, m, vif.request_count[m]));
        end
        if (select[m] && (code == CODE_PASS || code == CODE_ABORTED ||
                          code == CODE_HOLD_TIMEOUT || code == CODE_NONE)) begin
          logic [15:0] end_words[int];
          logical_contents(m, end_words);
          check(end_words == start_words[m], $sformatf("%s memory %0d: contents changed", what, m));
        end
        if (select[m] && code == CODE_PASS) begin
          longint span;
          span = vif.last_request[m] - vif.first_request[m] + 1;
          check(span == longint'(model[m].predict_reads + model[m].test_cycles), $sformatf(
                "%s memory %0d: %0d cycles from first to last request, expected %0d + %0d",
                what, m, span, model[m].predict_reads, model[m].test_cycles));
          check(vif.write_count[m] == model[m].test_writes, $sformatf(
                "%s memory %0d: %0d writes, expected %0d", what, m, vif.write_count[m],
                model[m].test_writes));
          check(vif.hole_count[m] == model[m].gaps, $sformatf(
                "%s memory %0d: %0d idle cycles, expected %0d", what, m, vif.hole_count[m],
                model[m].gaps));
        end
      end
      if (select != 0 && expected.exists(last) && expected[last] == CODE_PASS) begin
        read(R_SIG_PREDICT, value);
        check(value == model[last].signature, $sformatf(
              "%s SIG_PREDICT 0x%08h, expected 0x%08h", what, value, model[last].signature));
        read(R_SIG_TEST, value);
        check(value == model[last].signature, $sformatf(
              "%s SIG_TEST 0x%08h, expected 0x%08h", what, value, model[last].signature));
      end
      if (select != 0 && expected.exists(last) && expected[last] == CODE_HOLD_TIMEOUT) begin
        logic [31:0] other;
        read(R_SIG_PREDICT, value);
        read(R_SIG_TEST, other);
        check(value == 0 && other == 0, $sformatf(
              "%s signatures 0x%08h 0x%08h after a timeout", what, value, other));
      end
      read(R_TSUMMARY, value);
      check(value == {2'b00, 6'(counts[4]), 6'(counts[3]), 6'(counts[2]), 6'(counts[1]),
                      6'(counts[0])}, $sformatf("%s TSUMMARY 0x%08h", what, value));
      read(R_STATUS, value);
      check(value[1:0] == 2'b10 && value[3] && (value[2] == any_bad) &&
            (value[4] == (abort_at >= 0)), $sformatf("%s STATUS 0x%08h", what, value));
      read(R_SUMMARY, value);
      check(value == 0, $sformatf("%s SUMMARY 0x%08h", what, value));
      runs++;
    endtask

    function void pick_memories(int count);
      select = '0;
      for (int k = 0; k < count; k++) select[$urandom_range(0, MEMS-1)] = 1'b1;
      for (int m = 0; m < MEMS; m++) begin
        vif.owner_mode[m] = OWNER_PROMPT;
        if (select[m]) mem_db::get(m, geom_rows(m), geom_cols(m)).clear_faults();
      end
    endfunction

    function int highest_selected();
      for (int m = MEMS - 1; m >= 0; m--) if (select[m]) return m;
      return -1;
    endfunction

    function int lowest_selected();
      for (int m = 0; m < MEMS; m++) if (select[m]) return m;
      return -1;
    endfunction

    task automatic transparent_checks();
      int expected[int];
      int first;

      // Fault-free runs keep every word
      for (int k = 0; k < 4; k++) begin
        pick_memories($urandom_range(1, 3));
        if (k == 0) default_program();
        else random_program();
        backgrounds = (k == 3) ? 4'b1111 : 4'($urandom_range(1, 15));
        vif.owner_delay = $urandom_range(0, 6);
        load_setup();
        expected.delete();
        for (int m = 0; m < MEMS; m++) if (select[m]) expected[m] = CODE_PASS;
        transparent_run(expected, -1, $sformatf("transparent run %0d:", k));
      end

      // Reads that expect another background or the inverse of the last write
      pick_memories(2);
      foreach (program_word[e]) program_word[e] = '0;
      program_word[0] = 20'h0_0C02;
      program_word[1] = 20'h0_0612;
      program_word[2] = 20'h0_0001;
      backgrounds = 4'b0011;
      load_setup();
      expected.delete();
      for (int m = 0; m < MEMS; m++) if (select[m]) expected[m] = CODE_PASS;
      transparent_run(expected, -1, "program starting with a read:");
      program_word[0] = 20'h0_0101;
      program_word[1] = 20'h0_0602;
      program_word[2] = 20'h0_0001;
      backgrounds = 4'b0001;
      load_setup();
      transparent_run(expected, -1, "read of the inverse:");

      // A read-only element keeps the inverted boundary state, so the restore runs
      program_word[0] = 20'h0_0101;
      program_word[1] = 20'h0_0C02;
      program_word[2] = 20'h0_0201;
      backgrounds = 4'b0001;
      load_setup();
      transparent_run(expected, -1, "read-only element after an inverting write:");

      // A write-only element in the middle and all four backgrounds
      pick_memories(1);
      default_program();
      program_word[3] = 20'h0_0D13;
      backgrounds = 4'b1111;
      load_setup();
      expected.delete();
      expected[lowest_selected()] = CODE_PASS;
      transparent_run(expected, -1, "write-only element:");

      // A stuck-at cell fails only its own memory
      pick_memories(3);
      default_program();
      backgrounds = 4'b0001;
      load_setup();
      expected.delete();
      for (int m = 0; m < MEMS; m++) if (select[m]) expected[m] = CODE_PASS;
      first = lowest_selected();
      begin
        fault_t f;
        f = random_fault(first, main_cell(first));
        f.kind = FAULT_STUCK;
        mem_db::get(first, geom_rows(first), geom_cols(first)).faults.push_back(f);
      end
      expected[first] = -1;
      transparent_run(expected, -1, "stuck-at:");

      // Owners that never answer, never let go, or drop hold_ack early
      write(R_HOLD_LIMIT, 32'd40);
      pick_memories(3);
      load_setup();
      first = lowest_selected();
      expected.delete();
      for (int m = 0; m < MEMS; m++) if (select[m]) expected[m] = CODE_PASS;
      vif.owner_mode[highest_selected()] = OWNER_SILENT;
      expected[highest_selected()] = CODE_HOLD_TIMEOUT;
      transparent_run(expected, -1, "silent owner:");
      vif.owner_mode[highest_selected()] = OWNER_PROMPT;
      expected[highest_selected()] = CODE_PASS;
      vif.owner_mode[first] = OWNER_STUCK;
      expected[first] = CODE_HOLD_TIMEOUT;
      transparent_run(expected, -1, "owner holding hold_ack:");
      vif.owner_mode[first] = OWNER_DROP;
      vif.owner_drop_after = $urandom_range(1, 2000);
      expected[first] = CODE_HOLD_LOST;
      transparent_run(expected, -1, "owner dropping hold_ack:");
      for (int m = 0; m < MEMS; m++) vif.owner_mode[m] = OWNER_PROMPT;
      write(R_HOLD_LIMIT, 32'd1024);

      // Abort in the prediction phase and in the test phase
      pick_memories(1);
      first = lowest_selected();
      select[MEMS-1] = 1'b1;
      if (first == MEMS - 1) select[0] = 1'b1;
      first = lowest_selected();
      load_setup();
      vif.owner_delay = 2;
      expected.delete();
      expected[first] = CODE_ABORTED;
      transparent_run(expected, first + 40, "abort in prediction:");
      vif.owner_mode[first] = OWNER_SILENT;
      transparent_run(expected, first + 60, "abort in the wait for hold_ack high:");
      vif.owner_mode[first] = OWNER_STUCK;
      transparent_run(expected, first + 60, "abort in the wait for hold_ack low:");
      check(vif.hold_count[first] == 0, "hold rose with hold_ack stuck high");
      vif.owner_mode[first] = OWNER_PROMPT;
      begin
        int area;
        area = geom_rows(first) * geom_cols(first);
        transparent_run(expected, first + 5 * area + 30 + $urandom_range(0, 12 * area),
                        "abort in the test phase:");
      end
    endtask

    // An abort of a destructive run ends the memory under test at once
    task automatic destructive_abort();
      bit          ok;
      logic [31:0] value;
      int          aborted_mem;
      int          summary[4];
      pick_memories(3);
      default_program();
      backgrounds = 4'b0001;
      repeats     = 1;
      load_setup();
      clear_counters();
      start_run();
      clock($urandom_range(100, 3000));
      write_abort();
      wait_done(ok);
      if (!ok) return;
      aborted_mem = -1;
      foreach (summary[i]) summary[i] = 0;
      for (int m = 0; m < MEMS; m++) begin
        read(R_RESULT + 20'(4 * m), value);
        if (!select[m] || aborted_mem >= 0) begin
          check(value == 0, $sformatf("destructive abort: memory %0d RESULT 0x%08h", m, value));
        end else if (value[3:0] == 4'(CODE_ABORTED)) begin
          aborted_mem = m;
        end else begin
          check(value[3:0] >= 4'(CODE_CLEAN) && value[3:0] <= 4'(CODE_VERIFY_FAIL), $sformatf(
                "destructive abort: memory %0d RESULT 0x%08h before the abort", m, value));
          summary[value[3:0]-1]++;
        end
        check(vif.hold_count[m] == 0 && vif.intact_count[m] == 0, $sformatf(
              "destructive abort: memory %0d saw hold", m));
      end
      check(aborted_mem >= 0, "destructive abort: no memory ended ABORTED");
      read(R_STATUS, value);
      check(value[4:0] == 5'b10010 || value[4:0] == 5'b10110, $sformatf(
            "destructive abort: STATUS 0x%08h", value));
      read(R_TSUMMARY, value);
      check(value == 32'h0100_0000, $sformatf("destructive abort: TSUMMARY 0x%08h", value));
      read(R_SUMMARY, value);
      check(value == {8'(summary[3]), 8'(summary[2]), 8'(summary[1]), 8'(summary[0])},
            $sformatf("destructive abort: SUMMARY 0x%08h", value));
      runs++;
    endtask

    // ------------------------------------------------------------------------
    // Register refusals around a transparent run
    // ------------------------------------------------------------------------

    // A transparent START is refused while a fuse load runs or while the chain
    // carries a record, and every write but ABORT is refused while the run
    // goes on. A destructive START is not affected by the fuse load.
    task automatic transparent_refusals();
      logic [31:0] value;
      int          expected [int];
      int          starts;
      int          aborts;
      bit          ok;
      pick_memories(1);
      default_program();
      backgrounds = 4'b0001;
      load_setup();
      starts = vif.start_count;

      vif.fuse_loading = 1'b1;
      start_transparent(1);
      read(R_STATUS, value);
      check(!value[0] && vif.start_count == starts, "transparent START taken during a fuse load");
      vif.fuse_loading = 1'b0;

      // The fuse writer keeps the chain busy while the START is decoded
      fork
        repeat (8) fuse_record(MEMS - 1, 1, 0, 0);
        begin
          clock(3);
          start_transparent(1);
        end
      join
      settle_chain();
      read(R_STATUS, value);
      check(!value[0] && vif.start_count == starts,
            "transparent START taken while the chain is busy");

      // Refused writes while the run goes on, which still passes
      expected.delete();
      for (int m = 0; m < MEMS; m++) if (select[m]) expected[m] = CODE_PASS;
      aborts = vif.abort_count;
      fork
        transparent_run(expected, -1, "refused writes during the run:");
        begin
          // The START write of the run ends on the bus first
          wait (vif.transparent_busy);
          clock(4);
          vif.fuse_loading = 1'b1;
          write(R_PROGRAM, 32'h0, 1);
          write(R_MEM_SELECT, 32'h0, 1);
          write(R_HOLD_LIMIT, 32'h10, 1);
          write(R_REPAIR_WRITE, 32'h0000_0400, 1);
          write(R_CTRL, 32'h5, 1);
          write(R_CTRL, 32'h1, 1);
          write(R_CTRL, 32'h4, 1);
          write(R_CTRL, 32'h3, 1);
          write(R_CTRL, 32'h7, 1);
          read(R_CTRL, value);
          check(value[2] && value[1:0] == 0, $sformatf("CTRL 0x%08h during the run", value));
          read(R_HOLD_LIMIT, value);
          check(value == 32'd1024, $sformatf("HOLD_LIMIT 0x%08h during the run", value));
          check(vif.transparent_busy, "run ended during the refused writes");
          vif.fuse_loading = 1'b0;
        end
      join
      check(vif.abort_count == aborts, "abort pulse from a refused write");
      check(vif.start_count == starts + 1, "start pulses of the accepted START");

      // A destructive START during a fuse load runs, and one ABORT ends it
      vif.fuse_loading = 1'b1;
      start_run();
      vif.fuse_loading = 1'b0;
      read(R_STATUS, value);
      check(value[0] && !value[3], $sformatf("destructive START during a fuse load: STATUS 0x%08h",
                                             value));
      write_abort();
      wait_done(ok);
      check(vif.abort_count == aborts + 1, "one ABORT gave no single abort pulse");
      read(R_STATUS, value);
      check(value[4], $sformatf("STATUS 0x%08h after the abort", value));
    endtask

    // ------------------------------------------------------------------------
    // Sequence
    // ------------------------------------------------------------------------

    task automatic run();
      int all_kinds[] = '{0, 1, 1, 2, 3, 4, 5, 6, 7, 8, 9};
      int corners[] = '{4, 5, 6, 7, 9};
      int scenarios;
      if (!$value$plusargs("SCENARIOS=%d", scenarios)) scenarios = 8;
      reset();
      register_checks();

      // Power-on self-test with the reset program
      scenario(1, all_kinds, MEMS);
      check_collect();

      busy_checks();

      // Random programs over random fault maps, repairs kept between runs
      for (int k = 0; k < scenarios; k++) begin
        scenario(0, all_kinds, $urandom_range(1, 4));
      end

      // A spare already enabled that now fails
      begin
        bit ok;
        select = '1;
        for (int m = 0; m < MEMS; m++) begin
          mem_db::get(m, geom_rows(m), geom_cols(m)).clear_faults();
          inject_enabled_spare(m);
        end
        default_program();
        backgrounds = 4'b0001;
        repeats     = 2;
        load_setup();
        start_run();
        wait_done(ok);
        if (ok) check_run();
      end
      check_collect();

      // Corner maps with preloaded spares
      clear_repairs();
      preload_repairs();
      check_collect();
      for (int k = 0; k < 3; k++) scenario(0, corners, $urandom_range(2, 4));

      reset_mid_run();
      check_collect();
      scenario(0, all_kinds, 3);

      transparent_checks();
      destructive_abort();
      clear_repairs();
      scenario(0, all_kinds, 2);
      transparent_refusals();

      $display(
          "runs %0d, codes clean %0d repaired %0d unrepairable %0d verify-fail %0d, memories with intermittent fails %0d",
          runs, seen_codes[1], seen_codes[2], seen_codes[3], seen_codes[4], intermittent_seen);
    endtask
  endclass

endpackage
