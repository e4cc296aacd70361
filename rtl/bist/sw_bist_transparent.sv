// ============================================================================
// sw_bist_transparent.sv : transparent March write data and signatures
// ============================================================================

module sw_bist_transparent
  import sw_bist_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              run_start,
    input  logic [  BG_W-1:0] start_bg,
    input  logic              start_inv,
    input  logic              test_start,
    input  logic [  BG_W-1:0] d0_bg,
    input  logic              d0_inv,
    input  logic [  BG_W-1:0] elem_bg,
    input  logic              elem_write,
    input  logic              elem_inv,
    input  logic              elem_end,
    output logic              restore_needed,
    input  logic              issue,
    input  logic              issue_write,
    input  logic              issue_predict,
    input  logic              issue_first,
    input  logic              issue_written,
    input  logic              issue_written_inv,
    input  logic              issue_inv,
    input  logic              issue_row0,
    input  logic              issue_col0,
    output logic [DATA_W-1:0] wdata,
    input  logic [DATA_W-1:0] rdata,
    output logic [      31:0] sig_predict,
    output logic [      31:0] sig_test
);

  typedef struct packed {
    logic            read;
    logic            predict;
    logic            first;
    logic [BG_W-1:0] bg;
    logic            inv;
    logic            row0;
    logic            col0;
  } tag_t;

  // --------------------------------------------------------------------------
  // Tracked state
  // --------------------------------------------------------------------------

  // Between elements every address holds the same datum relative to its
  // background, so the boundary state is a background and an inversion bit.
  logic [BG_W-1:0] state_bg;
  logic            state_inv;
  logic [BG_W-1:0] next_bg;
  logic            next_inv;

  assign next_bg = elem_write ? elem_bg : state_bg;
  assign next_inv = elem_write ? elem_inv : state_inv;
  assign restore_needed = (next_bg != d0_bg) || (next_inv != d0_inv);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_bg  <= '0;
      state_inv <= 1'b0;
    end else if (run_start) begin
      state_bg  <= start_bg;
      state_inv <= start_inv;
    end else if (test_start) begin
      state_bg  <= d0_bg;
      state_inv <= d0_inv;
    end else if (elem_end) begin
      state_bg  <= next_bg;
      state_inv <= next_inv;
    end
  end

  // --------------------------------------------------------------------------
  // Read tags
  // --------------------------------------------------------------------------

  // A read is compared with D0 in the prediction phase, else with the latest
  // write of its element at the address, else with the boundary state.
  tag_t issue_tag;
  tag_t tag_q;
  tag_t tag_d;

  always_comb begin
    issue_tag         = '0;
    issue_tag.read    = issue && !issue_write;
    issue_tag.predict = issue_predict;
    issue_tag.first   = issue_first && !issue_predict;
    issue_tag.row0    = issue_row0;
    issue_tag.col0    = issue_col0;
    if (issue_predict) begin
      issue_tag.bg  = d0_bg;
      issue_tag.inv = d0_inv;
    end else if (issue_written) begin
      issue_tag.bg  = elem_bg;
      issue_tag.inv = issue_written_inv;
    end else begin
      issue_tag.bg  = state_bg;
      issue_tag.inv = state_inv;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
      tag_d <= '0;
    end else begin
      tag_q <= issue_tag;
      tag_d <= tag_q;
    end
  end

  // --------------------------------------------------------------------------
  // Write data
  // --------------------------------------------------------------------------

  // The first read of the element at an address gives the word's offset from
  // the tracked state. A write right behind it takes the offset straight
  // from the read data.
  logic [DATA_W-1:0] offset;
  logic [DATA_W-1:0] offset_q;
  logic [DATA_W-1:0] folded;

  assign folded = rdata ^ background(tag_d.bg, tag_d.row0, tag_d.col0) ^ {DATA_W{tag_d.inv}};
  assign offset = (tag_d.read && tag_d.first) ? folded : offset_q;
  assign wdata  = offset ^ background(elem_bg, issue_row0, issue_col0) ^ {DATA_W{issue_inv}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) offset_q <= '0;
    else if (tag_d.read && tag_d.first) offset_q <= folded;
  end

  // --------------------------------------------------------------------------
  // Signatures
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sig_predict <= '0;
      sig_test    <= '0;
    end else begin
      if (run_start) sig_predict <= '0;
      else if (tag_d.read && tag_d.predict) sig_predict <= misr_step(sig_predict, folded);
      if (run_start || test_start) sig_test <= '0;
      else if (tag_d.read && !tag_d.predict) sig_test <= misr_step(sig_test, folded);
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_no_write_in_prediction :
  assert property (@(posedge clk) disable iff (!rst_n) issue && issue_predict |-> !issue_write);
  a_first_is_read :
  assert property (@(posedge clk) disable iff (!rst_n) issue && issue_first |-> !issue_write);
  a_write_after_first_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && issue_write |-> !issue_predict && !tag_q.first);
  a_known_signatures :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({sig_predict, sig_test}));
`endif

endmodule
