// ============================================================================
// sw_pair_queue.sv : show-ahead queue with two heads on RAM banks
// ============================================================================

module sw_pair_queue #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned BANKS = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  T                   push_data,
    output logic [COUNT_W-1:0] count,
    output T     [        1:0] head,
    output logic [        1:0] head_valid,
    input  logic [        1:0] pop
);

  localparam int unsigned POS_W = $clog2(DEPTH) + 1;
  localparam int unsigned BANK_DEPTH = DEPTH / BANKS;
  localparam int unsigned ADDR_W = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;

  // Two entries in flight and two leaving per cycle need six places, so the
  // two-bank buffer holds eight. One bank needs three and holds four.
  localparam int unsigned CAP = 4 * BANKS;
  localparam int unsigned CAP_W = $clog2(CAP);
  localparam int unsigned FILL_W = CAP_W + 1;

  if ((DEPTH & (DEPTH - 1)) != 0 || !(BANKS == 1 || BANKS == 2)) begin : g_bad_shape
    $error("sw_pair_queue: DEPTH must be a power of two and BANKS one or two");
  end

  // --------------------------------------------------------------------------
  // Positions and counts
  // --------------------------------------------------------------------------

  logic [ POS_W-1:0] wr_pos;
  logic [ POS_W-1:0] fetch_pos;
  logic [ POS_W-1:0] ram_ready;
  logic              ram_fresh;
  logic [       1:0] fetch_n;
  logic [       1:0] fetch_now;
  logic [FILL_W-1:0] fill;
  logic [ CAP_W-1:0] buf_head;
  logic [ CAP_W-1:0] buf_tail;
  logic              bypass;
  logic              ram_write;
  logic [FILL_W-1:0] room;
  logic [       1:0] arrive;

  // A write reaches the macros one cycle late when it meets a read of its
  // bank, so an entry is fetched no earlier than the second cycle after its
  // write.
  assign bypass    = push && (ram_ready == '0) && !ram_fresh && (fetch_n == '0) &&
                     (fill < FILL_W'(CAP));
  assign ram_write = push && !bypass;
  assign room = FILL_W'(CAP) - fill - FILL_W'(fetch_n);
  assign arrive = fetch_n;

  always_comb begin
    fetch_now = '0;
    if (ram_ready != '0 && room != '0) fetch_now = 2'd1;
    if (BANKS == 2 && ram_ready > POS_W'(1) && room > FILL_W'(1)) fetch_now = 2'd2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_pos    <= '0;
      fetch_pos <= '0;
      ram_ready <= '0;
      ram_fresh <= 1'b0;
      fetch_n   <= '0;
      count     <= '0;
    end else begin
      wr_pos    <= wr_pos + POS_W'(push);
      fetch_pos <= fetch_pos + POS_W'(fetch_now) + POS_W'(bypass);
      ram_ready <= ram_ready + POS_W'(ram_fresh) - POS_W'(fetch_now);
      ram_fresh <= ram_write;
      fetch_n   <= fetch_now;
      count     <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // --------------------------------------------------------------------------
  // RAM banks
  // --------------------------------------------------------------------------

  T [BANKS-1:0] rd_data;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic              wr_en;
    logic              rd_en;
    logic [ADDR_W-1:0] wr_addr;
    logic [ADDR_W-1:0] rd_addr;

    // The second fetch of a cycle reads the bank after the first one's
    if (BANKS == 2) begin : g_two
      assign wr_en   = ram_write && (wr_pos[0] == 1'(b));
      assign rd_en   = (fetch_now == 2'd2) || (fetch_now == 2'd1 && fetch_pos[0] == 1'(b));
      assign wr_addr = ADDR_W'(wr_pos[POS_W-2:1]);
      assign rd_addr = ADDR_W'(fetch_pos[POS_W-2:1]) + ADDR_W'(fetch_pos[0] && (b == 0));
    end else begin : g_one
      assign wr_en   = ram_write;
      assign rd_en   = (fetch_now != '0);
      assign wr_addr = ADDR_W'(wr_pos[POS_W-2:0]);
      assign rd_addr = ADDR_W'(fetch_pos[POS_W-2:0]);
    end

    sw_ram_1r1w #(
        .WIDTH($bits(T)),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(push_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data[b])
    );
  end

  // --------------------------------------------------------------------------
  // Head buffer
  // --------------------------------------------------------------------------

  T [CAP-1:0] entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_head <= '0;
      buf_tail <= '0;
      fill     <= '0;
    end else begin
      buf_head <= buf_head + CAP_W'(pop);
      buf_tail <= buf_tail + CAP_W'(arrive) + CAP_W'(bypass);
      fill     <= fill + FILL_W'(arrive) + FILL_W'(bypass) - FILL_W'(pop);
    end
  end

  // Entries enter the buffer in position order and the buffer size is even,
  // so each place holds entries of one bank and loads from that bank or from
  // the bypass alone.
  for (genvar i = 0; i < CAP; i++) begin : g_entry
    localparam int unsigned BANK = (BANKS == 2) ? i % 2 : 0;

    logic from_ram;
    logic from_push;

    assign from_ram  = ((arrive != '0) && (buf_tail == CAP_W'(i))) ||
                       ((arrive == 2'd2) && (buf_tail + 1'b1 == CAP_W'(i)));
    assign from_push = bypass && (buf_tail == CAP_W'(i));

    always_ff @(posedge clk) begin
      if (from_ram) entry[i] <= rd_data[BANK];
      else if (from_push) entry[i] <= push_data;
    end
  end

  assign head[0]       = entry[buf_head];
  assign head[1]       = entry[buf_head+1'b1];
  assign head_valid[0] = (fill != '0);
  assign head_valid[1] = (fill > FILL_W'(1));

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count < COUNT_W'(DEPTH));
  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pop == 2'd0) || (pop == 2'd1 && head_valid[0]) || (pop == 2'd2 && head_valid[1]));
  a_pop_width :
  assert property (@(posedge clk) disable iff (!rst_n) pop <= 2'(BANKS));
  a_bypass_alone :
  assert property (@(posedge clk) disable iff (!rst_n) bypass |-> arrive == '0);
  a_fill_range :
  assert property (@(posedge clk) disable iff (!rst_n) fill + FILL_W'(fetch_n) <= FILL_W'(CAP));
  a_count_total :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(count) == 32'(ram_ready) + 32'(ram_fresh) + 32'(fetch_n) + 32'(fill));

  // Each fetch lands at a place of its first bank's parity
  if (BANKS == 2) begin : g_parity_check
    logic fetch_bank;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) fetch_bank <= 1'b0;
      else fetch_bank <= fetch_pos[0];
    end

    a_place_parity :
    assert property (@(posedge clk) disable iff (!rst_n) arrive != '0 |-> buf_tail[0] == fetch_bank);
  end
`endif

endmodule
