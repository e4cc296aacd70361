// ============================================================================
// sw_bist_pkg.sv : March position, modes and backgrounds
// ============================================================================

package sw_bist_pkg;

  localparam int unsigned ELEMENTS = 16;
  localparam int unsigned ELEM_W = 20;
  localparam int unsigned ELEM_INDEX_W = $clog2(ELEMENTS);
  localparam int unsigned MODE_W = 2;
  localparam int unsigned OP_W = 3;
  localparam int unsigned BG_W = 2;
  localparam int unsigned REGION_W = 3;
  localparam int unsigned REGIONS = 8;
  localparam int unsigned RIDX_W = sw_pkg::SW_MEM_ROW_W + 1;
  localparam int unsigned CIDX_W = sw_pkg::SW_MEM_COL_W + 1;
  localparam int unsigned DATA_W = sw_pkg::SW_MEM_DATA_W;

  // --------------------------------------------------------------------------
  // Modes and regions
  // --------------------------------------------------------------------------

  localparam logic [MODE_W-1:0] MODE_SPARE = 2'd0;
  localparam logic [MODE_W-1:0] MODE_MAIN = 2'd1;
  localparam logic [MODE_W-1:0] MODE_VERIFY = 2'd2;
  localparam logic [MODE_W-1:0] MODE_TRANSPARENT = 2'd3;

  localparam logic [REGION_W-1:0] REGION_MAIN = 3'd0;
  localparam logic [REGION_W-1:0] REGION_ROW0 = 3'd1;
  localparam logic [REGION_W-1:0] REGION_COL0 = 3'd3;
  localparam logic [REGION_W-1:0] REGION_LAST = 3'd4;

  // --------------------------------------------------------------------------
  // Result codes
  // --------------------------------------------------------------------------

  localparam int unsigned CODE_W = 4;

  localparam logic [CODE_W-1:0] CODE_CLEAN = 4'd1;
  localparam logic [CODE_W-1:0] CODE_REPAIRED = 4'd2;
  localparam logic [CODE_W-1:0] CODE_UNREPAIRABLE = 4'd3;
  localparam logic [CODE_W-1:0] CODE_VERIFY_FAIL = 4'd4;
  localparam logic [CODE_W-1:0] CODE_PASS = 4'd5;
  localparam logic [CODE_W-1:0] CODE_FAIL = 4'd6;
  localparam logic [CODE_W-1:0] CODE_HOLD_TIMEOUT = 4'd7;
  localparam logic [CODE_W-1:0] CODE_HOLD_LOST = 4'd8;
  localparam logic [CODE_W-1:0] CODE_ABORTED = 4'd9;

  // --------------------------------------------------------------------------
  // Position in the run
  // --------------------------------------------------------------------------

  // In the transparent mode op counts the issued slots of the element, with
  // the added read as slot 0, and restore marks the closing restore element.
  typedef struct packed {
    logic                    restore;
    logic [REGION_W-1:0]     region;
    logic [BG_W-1:0]         bg;
    logic [ELEM_INDEX_W-1:0] elem;
    logic [RIDX_W-1:0]       row;
    logic [CIDX_W-1:0]       col;
    logic [OP_W-1:0]         op;
  } position_t;

  // --------------------------------------------------------------------------
  // Microcode and backgrounds
  // --------------------------------------------------------------------------

  // Operation k as {inverse, write}, zero past the sixth
  function automatic logic [1:0] op_code(logic [11:0] ops, logic [OP_W-1:0] index);
    logic [15:0] padded;
    padded = {4'd0, ops};
    return padded[2*index+:2];
  endfunction

  // Background from bit 0 of the request's row and column fields
  function automatic logic [DATA_W-1:0] background(logic [BG_W-1:0] bg, logic row0, logic col0);
    case (bg)
      2'd0: return '0;
      2'd1: return {(DATA_W / 2) {2'b01}} ^ {DATA_W{row0 ^ col0}};
      2'd2: return {DATA_W{row0}};
      default: return {(DATA_W / 2) {2'b01}};
    endcase
  endfunction

  // MISR step, x^32 + x^22 + x^2 + x + 1, 16 bits in per step
  localparam logic [31:0] MISR_POLY = 32'h0040_0007;

  function automatic logic [31:0] misr_step(logic [31:0] value, logic [DATA_W-1:0] data);
    return {value[30:0], 1'b0} ^ (value[31] ? MISR_POLY : 32'h0) ^ {16'h0, data};
  endfunction

endpackage
