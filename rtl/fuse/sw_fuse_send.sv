// ============================================================================
// sw_fuse_send.sv : record broadcast to the repair chains
// ============================================================================

module sw_fuse_send #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    localparam int unsigned GROUPS = CFG.num_groups,
    localparam int unsigned LOCAL_W = $clog2(CFG.mems_per_group),
    localparam int unsigned ADDR_W = sw_pkg::SW_MEM_ROW_W,
    localparam int unsigned MEMS = CFG.num_mems,
    localparam int unsigned MEM_IDX_W = $clog2(MEMS),
    localparam int unsigned HALF = CFG.fuse_bits / 128,
    localparam int unsigned INDEX_W = $clog2(HALF) + 1,
    localparam int unsigned BUF_ADDR_W = $clog2(HALF),
    localparam int unsigned RECORD_W = 20,
    localparam int unsigned COUNT_W = 8
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  clear,
    input  logic                  start,
    input  logic                  mark_only,
    input  logic [   INDEX_W-1:0] limit,
    output logic                  done,
    output logic                  buf_rd_en,
    output logic [BUF_ADDR_W-1:0] buf_rd_addr,
    input  logic [2*RECORD_W-1:0] buf_records,
    output logic [    GROUPS-1:0] rec_valid,
    input  logic [    GROUPS-1:0] rec_ready,
    output logic [   LOCAL_W-1:0] rec_mem,
    output logic [           1:0] rec_elem,
    output logic [    ADDR_W-1:0] rec_addr,
    output logic                  held_set,
    output logic [ MEM_IDX_W+1:0] held_index,
    output logic [   COUNT_W-1:0] records
);

  localparam int unsigned DRAIN = CFG.mems_per_group + 2;
  localparam int unsigned DRAIN_W = $clog2(DRAIN + 1);

  typedef struct packed {
    logic       valid;
    logic [7:0] mem;
    logic [1:0] elem;
    logic [8:0] addr;
  } record_t;

  typedef enum logic [2:0] {
    T_IDLE,
    T_FETCH,
    T_FIRST,
    T_SECOND,
    T_DRAIN
  } state_e;

  state_e                state;
  logic                  marking;
  logic    [INDEX_W-1:0] send_limit;
  logic    [INDEX_W-1:0] send_index;
  logic    [DRAIN_W-1:0] drain_count;
  logic                  buf_fresh;
  logic                  rec_out_valid;
  logic    [        7:0] rec_out_mem;

  // --------------------------------------------------------------------------
  // Record views
  // --------------------------------------------------------------------------

  record_t               send_record;
  logic                  send_ok;
  logic                  rec_accept;
  logic                  step;

  assign send_record = (state == T_FIRST) ? record_t'(buf_records[RECORD_W-1:0]) :
      record_t'(buf_records[2*RECORD_W-1:RECORD_W]);
  assign send_ok = send_record.valid && (32'(send_record.mem) < MEMS);

  for (genvar g = 0; g < GROUPS; g++) begin : g_rec_valid
    assign rec_valid[g] = rec_out_valid && (32'(rec_out_mem >> LOCAL_W) == g);
  end

  assign rec_accept = |(rec_valid & rec_ready);
  assign step = (state == T_FIRST || state == T_SECOND) && buf_fresh &&
      (marking || !rec_out_valid || rec_accept);
  assign held_set = step && send_ok;
  assign held_index = {send_record.mem[MEM_IDX_W-1:0], send_record.elem};

  function automatic logic [COUNT_W-1:0] bump(logic [COUNT_W-1:0] value, logic enable);
    return (enable && value != '1) ? value + 1'b1 : value;
  endfunction

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= T_IDLE;
      marking       <= 1'b0;
      send_limit    <= '0;
      send_index    <= '0;
      drain_count   <= '0;
      buf_fresh     <= 1'b0;
      buf_rd_en     <= 1'b0;
      buf_rd_addr   <= '0;
      rec_out_valid <= 1'b0;
      rec_out_mem   <= '0;
      rec_mem       <= '0;
      rec_elem      <= '0;
      rec_addr      <= '0;
      records       <= '0;
      done          <= 1'b0;
    end else begin
      done      <= 1'b0;
      buf_rd_en <= 1'b0;
      if (buf_rd_en) buf_fresh <= 1'b1;
      if (rec_accept) rec_out_valid <= 1'b0;
      if (clear) records <= '0;

      case (state)
        T_IDLE: begin
          // The mark's limit is only driven with its start pulse, so both
          // users' limits are taken here.
          if (start) begin
            state      <= T_FETCH;
            marking    <= mark_only;
            send_limit <= limit;
            send_index <= '0;
          end
        end

        T_FETCH: begin
          if (send_index == send_limit) begin
            if (marking) begin
              state <= T_IDLE;
              done  <= 1'b1;
            end else begin
              state       <= T_DRAIN;
              drain_count <= '0;
            end
          end else begin
            state       <= T_FIRST;
            buf_rd_en   <= 1'b1;
            buf_rd_addr <= BUF_ADDR_W'(send_index);
            buf_fresh   <= 1'b0;
          end
        end

        T_FIRST, T_SECOND: begin
          if (step) begin
            if (send_ok && !marking) begin
              rec_out_valid <= 1'b1;
              rec_out_mem   <= send_record.mem;
              rec_mem       <= LOCAL_W'(send_record.mem);
              rec_elem      <= send_record.elem;
              rec_addr      <= send_record.addr;
              records       <= bump(records, 1'b1);
            end
            if (state == T_FIRST) begin
              state <= T_SECOND;
            end else begin
              state      <= T_FETCH;
              send_index <= send_index + 1'b1;
            end
          end
        end

        // The last record still has to ripple down its chain.
        T_DRAIN: begin
          if (!rec_out_valid) drain_count <= drain_count + 1'b1;
          if (drain_count == DRAIN_W'(DRAIN)) begin
            state <= T_IDLE;
            done  <= 1'b1;
          end
        end

        default: state <= T_IDLE;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_record_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_out_valid && !rec_accept |=> rec_out_valid &&
      $stable(
      {rec_out_mem, rec_elem, rec_addr}
  ));
  a_record_one_group :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rec_valid));
  a_no_record_when_marking :
  assert property (@(posedge clk) disable iff (!rst_n) marking && state != T_IDLE |-> !rec_out_valid);
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == T_IDLE);
`endif

endmodule
