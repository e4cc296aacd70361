// ============================================================================
// sw_axi_rd.sv : AXI4 read burst engine of the in-system source
// ============================================================================

module sw_axi_rd #(
    parameter type axi_req_t = sw_pkg::sw_axi_req_t,
    parameter type axi_rsp_t = sw_pkg::sw_axi_rsp_t,
    parameter int unsigned OUTSTANDING = 4,
    parameter int unsigned WORDS_W = 11,
    parameter logic [sw_pkg::SW_AXI_ID_W-1:0] ID = '0,
    localparam int unsigned DATA_W = sw_pkg::SW_AXI_DATA_W,
    localparam int unsigned WADDR_W = sw_pkg::SW_AXI_ADDR_W - 2
) (
    input  logic                   clk,
    input  logic                   rst_n,
    output axi_req_t               axi_req,
    input  axi_rsp_t               axi_rsp,
    input  logic                   seg_start,
    input  logic     [WADDR_W-1:0] seg_addr,
    input  logic     [WORDS_W-1:0] seg_words,
    input  logic                   stop,
    output logic                   idle,
    output logic                   beat_valid,
    output logic     [ DATA_W-1:0] beat_data,
    output logic                   beat_err
);

  localparam int unsigned LEN_W = 4;
  localparam int unsigned MAX_BURST = 16;
  localparam int unsigned PAGE_WORDS = 1024;
  localparam int unsigned PAGE_W = $clog2(PAGE_WORDS);
  localparam int unsigned PAGE_NUM_W = WADDR_W - PAGE_W;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_WORD = 3'd2;

  // --------------------------------------------------------------------------
  // Segment split into bursts
  // --------------------------------------------------------------------------

  logic [   WADDR_W-1:0] next_addr;
  logic [PAGE_NUM_W-1:0] addr_page;
  logic [    PAGE_W-1:0] addr_offset;
  logic                  page_wrap;
  logic [      PAGE_W:0] offset_sum;
  logic [   WORDS_W-1:0] words_left;
  logic [      PAGE_W:0] to_page_end;
  logic [       LEN_W:0] burst_words;
  logic                  track_full;
  logic                  track_empty;
  logic                  issue;
  logic                  ar_valid;
  logic [   WADDR_W-1:0] ar_addr;
  logic [     LEN_W-1:0] ar_len;

  // A burst that ends on a page boundary sets page_wrap, and the page number
  // is incremented only when the next burst is issued. This keeps the page
  // carry chain out of the burst length path.
  assign next_addr   = {addr_page + PAGE_NUM_W'(page_wrap), addr_offset};
  assign to_page_end = (PAGE_W + 1)'(PAGE_WORDS) - {1'b0, addr_offset};
  assign offset_sum  = {1'b0, addr_offset} + (PAGE_W + 1)'(burst_words);

  always_comb begin
    burst_words = (LEN_W + 1)'(MAX_BURST);
    if (words_left < WORDS_W'(MAX_BURST)) burst_words = (LEN_W + 1)'(words_left);
    if (to_page_end < (PAGE_W + 1)'(burst_words)) burst_words = (LEN_W + 1)'(to_page_end);
  end

  // A burst is issued only with a tracking entry free, so at most
  // OUTSTANDING bursts are in flight.
  assign issue = (words_left != '0) && !stop && !track_full && (!ar_valid || axi_rsp.arready);

  // The segment is taken into a register first, which keeps the caller's
  // address and length arithmetic off the burst address path.
  logic               load;
  logic [WADDR_W-1:0] load_addr;
  logic [WORDS_W-1:0] load_words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load       <= 1'b0;
      load_addr  <= '0;
      load_words <= '0;
    end else begin
      load <= seg_start;
      if (seg_start) begin
        load_addr  <= seg_addr;
        load_words <= seg_words;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_page   <= '0;
      addr_offset <= '0;
      page_wrap   <= 1'b0;
      words_left  <= '0;
    end else if (stop) begin
      words_left <= '0;
    end else if (load) begin
      addr_page   <= load_addr[WADDR_W-1:PAGE_W];
      addr_offset <= load_addr[PAGE_W-1:0];
      page_wrap   <= 1'b0;
      words_left  <= load_words;
    end else if (issue) begin
      addr_page   <= next_addr[WADDR_W-1:PAGE_W];
      addr_offset <= offset_sum[PAGE_W-1:0];
      page_wrap   <= offset_sum[PAGE_W];
      words_left  <= words_left - WORDS_W'(burst_words);
    end
  end

  // --------------------------------------------------------------------------
  // Read address channel
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid <= 1'b0;
      ar_addr  <= '0;
      ar_len   <= '0;
    end else if (issue) begin
      ar_valid <= 1'b1;
      ar_addr  <= next_addr;
      ar_len   <= LEN_W'(burst_words - 1'b1);
    end else if (axi_rsp.arready) begin
      ar_valid <= 1'b0;
    end
  end

  always_comb begin
    axi_req         = '0;
    axi_req.arvalid = ar_valid;
    axi_req.arid    = ID;
    axi_req.araddr  = {ar_addr, 2'b00};
    axi_req.arlen   = 8'(ar_len);
    axi_req.arsize  = SIZE_WORD;
    axi_req.arburst = BURST_INCR;
    axi_req.rready  = !track_empty;
  end

  // --------------------------------------------------------------------------
  // Burst tracking
  // --------------------------------------------------------------------------

  logic                             r_take;
  logic                             r_last;
  logic [$clog2(OUTSTANDING+1)-1:0] track_count;
  logic [                LEN_W-1:0] head_len;
  logic [                LEN_W-1:0] beat_index;

  assign r_take = axi_rsp.rvalid && !track_empty;
  assign r_last = r_take && axi_rsp.rlast;

  sw_fifo #(
      .T    (logic [LEN_W-1:0]),
      .DEPTH(OUTSTANDING)
  ) u_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (issue),
      .push_data(LEN_W'(burst_words - 1'b1)),
      .full     (track_full),
      .pop      (r_last),
      .pop_data (head_len),
      .empty    (track_empty),
      .count    (track_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index <= '0;
    end else if (r_last) begin
      beat_index <= '0;
    end else if (r_take) begin
      beat_index <= beat_index + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
      beat_err   <= 1'b0;
    end else begin
      beat_valid <= r_take;
      beat_err   <= r_take && axi_rsp.rresp[1];
    end
  end

  always_ff @(posedge clk) begin
    if (r_take) beat_data <= axi_rsp.rdata;
  end

  assign idle = !load && (words_left == '0) && track_empty && !beat_valid;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !axi_req.arvalid && !axi_req.rready);
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_req.arvalid && !axi_rsp.arready |=> axi_req.arvalid &&
      $stable(
      {axi_req.arid, axi_req.araddr, axi_req.arlen, axi_req.arsize, axi_req.arburst}
  ));
  a_ar_incr_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_req.arvalid |-> axi_req.arburst == BURST_INCR && axi_req.arsize == SIZE_WORD);
  a_ar_max_16 :
  assert property (@(posedge clk) disable iff (!rst_n) axi_req.arvalid |-> axi_req.arlen < 8'd16);
  a_ar_no_4k_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_req.arvalid |-> {1'b0, axi_req.araddr[11:2]} + 11'(axi_req.arlen) < 11'(PAGE_WORDS));
  a_r_requested :
  assert property (@(posedge clk) disable iff (!rst_n) axi_rsp.rvalid |-> !track_empty);
  a_r_id :
  assert property (@(posedge clk) disable iff (!rst_n) axi_rsp.rvalid |-> axi_rsp.rid == ID);
  a_rlast_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_take |-> axi_rsp.rlast == (beat_index == head_len));
  a_segment_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) seg_start |-> !load && words_left == '0);
  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) track_count <= $bits(
      track_count
  )'(OUTSTANDING));
  a_burst_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> burst_words != '0);
  a_wrap_at_page_start :
  assert property (@(posedge clk) disable iff (!rst_n) page_wrap |-> addr_offset == '0);
`endif

endmodule
