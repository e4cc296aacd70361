// ============================================================================
// sw_ram_fifo.sv : show-ahead FIFO on the RAM wrapper
// ============================================================================

module sw_ram_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    output logic               full,
    input  logic               pop,
    output logic [  WIDTH-1:0] pop_data,
    output logic               empty,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // Three registered entries ahead of the RAM keep one pop per cycle while
  // the read decision depends on registered state only. A push into an
  // empty RAM with room ahead goes straight to the registers, so an entry
  // can be popped in the cycle after its push.
  localparam int unsigned AHEAD = 3;
  localparam int unsigned AHEAD_W = $clog2(AHEAD + 1);

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------

  logic [ ADDR_W-1:0] wr_addr;
  logic [ ADDR_W-1:0] rd_addr;
  logic [COUNT_W-1:0] stored;
  logic               ram_read;
  logic               ram_write;
  logic               bypass;
  logic               fetching;
  logic [  WIDTH-1:0] ram_data;

  sw_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_write),
      .wr_addr(wr_addr),
      .wr_data(push_data),
      .rd_en  (ram_read),
      .rd_addr(rd_addr),
      .rd_data(ram_data)
  );

  // --------------------------------------------------------------------------
  // Prefetch
  // --------------------------------------------------------------------------

  logic [  WIDTH-1:0] ahead       [AHEAD];
  logic [AHEAD_W-1:0] ahead_count;
  logic [  AHEAD_W:0] ahead_total;

  assign ahead_total = {1'b0, ahead_count} + (AHEAD_W + 1)'(fetching);
  assign ram_read = (stored != '0) && (ahead_total < (AHEAD_W + 1)'(AHEAD));
  assign bypass      = push && (stored == '0) && !fetching &&
      ((AHEAD_W + 1)'(ahead_count) < (AHEAD_W + 1)'(AHEAD) + (AHEAD_W + 1)'(pop));
  assign ram_write = push && !bypass;
  assign pop_data = ahead[0];
  assign empty = (ahead_count == '0);
  assign count = stored + COUNT_W'(ahead_total);
  assign full = (count >= COUNT_W'(DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_addr  <= '0;
      rd_addr  <= '0;
      stored   <= '0;
      fetching <= 1'b0;
    end else begin
      if (ram_write) wr_addr <= (wr_addr == ADDR_W'(DEPTH - 1)) ? '0 : wr_addr + 1'b1;
      if (ram_read) rd_addr <= (rd_addr == ADDR_W'(DEPTH - 1)) ? '0 : rd_addr + 1'b1;
      stored   <= stored + COUNT_W'(ram_write) - COUNT_W'(ram_read);
      fetching <= ram_read;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_count <= '0;
      for (int i = 0; i < AHEAD; i++) ahead[i] <= '0;
    end else begin
      for (int i = 0; i < AHEAD; i++) begin
        if (fetching && (i == int'(ahead_count) - int'(pop))) ahead[i] <= ram_data;
        else if (bypass && (i == int'(ahead_count) - int'(pop))) ahead[i] <= push_data;
        else if (pop && i < AHEAD - 1) ahead[i] <= ahead[i+1];
      end
      ahead_count <= ahead_count - AHEAD_W'(pop) + AHEAD_W'(fetching) + AHEAD_W'(bypass);
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) ram_write |-> stored < COUNT_W'(DEPTH));
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty);
  a_prefetch_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ahead_total <= (AHEAD_W + 1)'(AHEAD));
`endif

endmodule
