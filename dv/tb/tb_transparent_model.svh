// ============================================================================
// tb_transparent_model.svh : reference model of the transparent March run
// ============================================================================

// ----------------------------------------------------------------------------
// Result codes and signatures
// ----------------------------------------------------------------------------

localparam int MEM_PASS         = 5;
localparam int MEM_FAIL         = 6;
localparam int MEM_HOLD_TIMEOUT = 7;
localparam int MEM_HOLD_LOST    = 8;
localparam int MEM_ABORTED      = 9;

localparam bit [31:0] MISR_POLY = 32'h0040_0007;

function automatic bit [31:0] misr_step(bit [31:0] signature, bit [15:0] data);
  return {signature[30:0], 1'b0} ^ (signature[31] ? MISR_POLY : 32'h0) ^ {16'h0, data};
endfunction

function automatic string transparent_result_name(int code);
  case (code)
    MEM_PASS:         return "PASS";
    MEM_FAIL:         return "FAIL";
    MEM_HOLD_TIMEOUT: return "HOLD_TIMEOUT";
    MEM_HOLD_LOST:    return "HOLD_LOST";
    MEM_ABORTED:      return "ABORTED";
    default:          return mem_result_name(code);
  endcase
endfunction

// ----------------------------------------------------------------------------
// Transformed program
// ----------------------------------------------------------------------------

// One issued element. The restore element has element -1.
typedef struct {
  int background;
  int element;
  bit added_read;
  bit down;
  bit fast_col;
  int count;
  bit write[MEM_MAX_OPS];
  bit inverse[MEM_MAX_OPS];
} tb_tp_element_t;

// State at an element boundary, relative to a background
typedef struct {
  int background;
  bit invert;
} tb_tp_state_t;

// One request at the test port
typedef struct {
  int          phase;
  longint      offset;
  int          element;
  bit          we;
  int          row;
  int          col;
  logic [15:0] wdata;
} tb_tp_request_t;

// ----------------------------------------------------------------------------
// One memory through one transparent run
// ----------------------------------------------------------------------------

class tb_transparent_model;
  int                                rows;
  int                                cols;
  tb_march                           march;
  bit                         [ 3:0] backgrounds;
  sw_mem_fault_pkg::mem_state        state;
  bit                         [ 1:0] row_en;
  int                                row_addr       [2];
  bit                         [ 1:0] col_en;
  int                                col_addr       [2];

  tb_tp_element_t                    elements       [$];
  tb_tp_element_t                    restore_item;
  tb_tp_state_t                      start_state;
  tb_tp_state_t                      end_state;
  bit                                restore;
  int                                reads_per_address;

  // Outcome of the last run of the model
  tb_tp_request_t                    requests       [$];
  bit                         [31:0] sig_predict;
  bit                         [31:0] sig_test;
  longint                            predict_cycles;
  longint                            test_cycles;
  int                                predict_count;
  int                                issued;
  int                                last_element;

  function new(int rows, int cols, tb_march march, bit [3:0] backgrounds,
               sw_mem_fault_pkg::mem_state snapshot, sw_repair_t repair);
    this.rows = rows;
    this.cols = cols;
    this.march = march;
    this.backgrounds = (backgrounds == 0) ? 4'b0001 : backgrounds;
    this.state = snapshot;
    for (int s = 0; s < 2; s++) begin
      row_en[s] = repair.row_en[s];
      row_addr[s] = int'(repair.row_addr[s]);
      col_en[s] = repair.col_en[s];
      col_addr[s] = int'(repair.col_addr[s]);
    end
    transform();
  endfunction

  // --------------------------------------------------------------------------
  // Transformation
  // --------------------------------------------------------------------------

  function bit write_only(int element);
    for (int k = 0; k < march.count[element]; k++) if (!march.write[element][k]) return 0;
    return 1;
  endfunction

  function int last_write(int element);
    int found = -1;
    for (int k = 0; k < march.count[element]; k++) if (march.write[element][k]) found = k;
    return found;
  endfunction

  function int first_background();
    for (int b = 0; b < 4; b++) if (backgrounds[b]) return b;
    return 0;
  endfunction

  function void transform();
    tb_tp_state_t now;
    int first = first_background();
    elements.delete();

    // D0 in the first background
    start_state.background = first;
    if (write_only(0)) start_state.invert = march.inverse[0][last_write(0)];
    else start_state.invert = march.inverse[0][0];

    now = start_state;
    for (int b = 0; b < 4; b++) begin
      if (!backgrounds[b]) continue;
      for (int e = 0; e < march.elements; e++) begin
        tb_tp_element_t item;
        int written;
        if (b == first && e == 0 && write_only(0)) continue;
        item.background = b;
        item.element = e;
        item.added_read = march.write[e][0];
        item.down = march.down[e];
        item.fast_col = march.fast_col[e];
        item.count = march.count[e];
        for (int k = 0; k < MEM_MAX_OPS; k++) begin
          item.write[k] = march.write[e][k];
          item.inverse[k] = march.inverse[e][k];
        end
        elements.push_back(item);
        written = last_write(e);
        if (written >= 0) now = '{b, march.inverse[e][written]};
      end
    end
    end_state = now;

    // Restore where the boundary state is not D0
    restore = now != start_state;
    restore_item.background = -1;
    restore_item.element = -1;
    restore_item.added_read = 0;
    restore_item.down = 0;
    restore_item.fast_col = 0;
    restore_item.count = 2;
    restore_item.write = '{default: 0};
    restore_item.inverse = '{default: 0};
    restore_item.write[1] = 1;

    reads_per_address = restore ? reads_of(restore_item) : 0;
    foreach (elements[i]) reads_per_address += reads_of(elements[i]);
  endfunction

  function int reads_of(tb_tp_element_t item);
    int total = item.added_read;
    for (int k = 0; k < item.count; k++) if (!item.write[k]) total++;
    return total;
  endfunction

  // Cycles per address of one element: its operations, the added read and
  // the gap ahead of a write that directly follows the first read
  function int cycles_of(tb_tp_element_t item);
    int ops = item.count + item.added_read;
    bit second_writes = item.added_read ? item.write[0] : (item.count > 1 && item.write[1]);
    return ops + (second_writes ? 1 : 0);
  endfunction

  function string describe();
    string text = "";
    foreach (elements[i])
      text = {text, $sformatf(" b%0d.e%0d%s", elements[i].background, elements[i].element,
                              elements[i].added_read ? "+r" : "")};
    return $sformatf("D0 b%0d/%0d,%s%s", start_state.background, start_state.invert, text,
                     restore ? " restore" : "");
  endfunction

  // --------------------------------------------------------------------------
  // Cycle counts from the specification's formula
  // --------------------------------------------------------------------------

  function longint predict_length();
    return longint'(rows) * cols * reads_per_address;
  endfunction

  function longint test_length();
    longint per_address = restore ? cycles_of(restore_item) : 0;
    foreach (elements[i]) per_address += cycles_of(elements[i]);
    return longint'(rows) * cols * per_address;
  endfunction

  // Requests of both phases of a full run
  function longint request_count();
    longint per_address = restore ? 3 : 0;
    foreach (elements[i]) per_address += reads_of(elements[i]) + elements[i].count + elements[i].added_read;
    return longint'(rows) * cols * per_address;
  endfunction

  // --------------------------------------------------------------------------
  // Data
  // --------------------------------------------------------------------------

  function bit [15:0] datum(int background, bit invert, int row, int col);
    bit [15:0] value = mem_background(background, row[0], col[0]);
    return invert ? ~value : value;
  endfunction

  function bit [15:0] state_datum(tb_tp_state_t at, int row, int col);
    return datum(at.background, at.invert, row, col);
  endfunction

  function void addresses(tb_tp_element_t item, ref tb_mem_addr_t list[$]);
    tb_mem_addr_t ascending[$];
    list.delete();
    if (item.fast_col) begin
      for (int r = 0; r < rows; r++) for (int c = 0; c < cols; c++) ascending.push_back('{0, r, c});
    end else begin
      for (int c = 0; c < cols; c++) for (int r = 0; r < rows; r++) ascending.push_back('{0, r, c});
    end
    if (item.down) for (int i = ascending.size() - 1; i >= 0; i--) list.push_back(ascending[i]);
    else list = ascending;
  endfunction

  function int key_of(int row, int col);
    return state.resolve(0, row, col, row_en, row_addr, col_en, col_addr);
  endfunction

  // --------------------------------------------------------------------------
  // Run
  // --------------------------------------------------------------------------

  // Issued elements of the test phase, the restore last where it is needed
  function void test_order(int stop_after, ref tb_tp_element_t order[$]);
    tb_tp_state_t now = start_state;
    order.delete();
    foreach (elements[i]) begin
      if (stop_after >= 0 && i > stop_after) break;
      order.push_back(elements[i]);
      if (last_write(elements[i].element) >= 0)
        now = '{elements[i].background, elements[i].inverse[last_write(elements[i].element)]};
    end
    if (now != start_state) order.push_back(restore_item);
  endfunction

  // Runs the transformed program on the model's copy. limit stops after that
  // many requests in all. stop_after, when not negative, is the last test
  // element run before the restore, as an abort in the test phase leaves it.
  function void run(int limit = -1, int stop_after = -1);
    tb_mem_addr_t   list [$];
    tb_tp_element_t order[$];
    tb_tp_state_t   now = start_state;
    longint         offset;

    requests.delete();
    sig_predict = 0;
    sig_test = 0;
    issued = 0;
    last_element = -1;
    predict_cycles = 0;
    test_cycles = 0;

    // Prediction: every read of the full program, writes and gaps left out
    test_order(-1, order);
    offset = 0;
    foreach (order[i]) begin
      int reads = reads_of(order[i]);
      addresses(order[i], list);
      foreach (list[a]) begin
        for (int n = 0; n < reads; n++) begin
          if (limit >= 0 && issued >= limit) return;
          sig_predict = misr_step(sig_predict, state.read(key_of(list[a].row, list[a].col)) ^
                                  state_datum(start_state, list[a].row, list[a].col));
          requests.push_back('{0, offset, i, 0, list[a].row, list[a].col, 16'h0});
          offset++;
          issued++;
        end
      end
    end
    predict_count = issued;
    predict_cycles = offset;

    // Test elements, then the restore
    test_order(stop_after, order);
    offset = 0;
    foreach (order[i]) begin
      bit restoring = order[i].element < 0;
      int total = order[i].count + order[i].added_read;
      addresses(order[i], list);
      foreach (list[a]) begin
        int          row = list[a].row;
        int          col = list[a].col;
        int          key = key_of(row, col);
        bit   [15:0] prior = state_datum(now, row, col);
        bit   [15:0] current = prior;
        bit   [15:0] first_read = 0;
        for (int p = 0; p < total; p++) begin
          int k = order[i].added_read ? p - 1 : p;
          bit is_write = (k >= 0) && order[i].write[k];
          if (limit >= 0 && issued >= limit) return;
          if (p == 1 && is_write) offset++;
          if (is_write) begin
            bit [15:0] target;
            bit [15:0] value;
            if (restoring) target = state_datum(start_state, row, col);
            else target = datum(order[i].background, order[i].inverse[k], row, col);
            value = first_read ^ prior ^ target;
            state.write(key, value);
            current = target;
            requests.push_back('{1, offset, i, 1, row, col, value});
          end else begin
            bit [15:0] data = state.read(key);
            if (p == 0) first_read = data;
            sig_test = misr_step(sig_test, data ^ current);
            requests.push_back('{1, offset, i, 0, row, col, 16'h0});
          end
          offset++;
          issued++;
        end
      end
      last_element = i;
      if (restoring) now = start_state;
      else if (last_write(order[i].element) >= 0)
        now = '{order[i].background, order[i].inverse[last_write(order[i].element)]};
      test_cycles = offset;
    end
  endfunction

  function int result();
    return (sig_predict == sig_test) ? MEM_PASS : MEM_FAIL;
  endfunction
endclass
