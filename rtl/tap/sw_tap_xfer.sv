// ============================================================================
// sw_tap_xfer.sv : clk-side sequencer of the mailbox crossing
// ============================================================================

module sw_tap_xfer
  import sw_pkg::*;
#(
    parameter  type         cfg_req_t = sw_cfg_req_t,
    parameter  type         cfg_rsp_t = sw_cfg_rsp_t,
    localparam int unsigned DATA_W    = 32,
    localparam int unsigned CRC_W     = 8
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     tap_req,
    input  logic                     tap_alive,
    input  logic                     tap_rst_done,
    input  logic                     tap_write,
    input  logic     [SW_ADDR_W-1:0] tap_addr,
    input  logic     [   DATA_W-1:0] tap_data,
    output logic                     ack,
    output logic                     idle,
    output logic                     alive,
    output logic                     ready,
    output logic                     result_err,
    output logic     [    CRC_W-1:0] result_crc,
    output logic     [   DATA_W-1:0] result_data,
    output cfg_req_t                 cfg_req,
    input  cfg_rsp_t                 cfg_rsp
);

  localparam logic [CRC_W-1:0] CRC_POLY = 8'h07;
  localparam logic [CRC_W-1:0] CRC_INIT = 8'hFF;

  typedef enum logic [1:0] {
    XFER_IDLE,
    XFER_BUS,
    XFER_CHECK,
    XFER_ACK
  } xfer_state_e;

  xfer_state_e state;
  logic        tap_req_sync;
  logic        tap_alive_sync;
  logic        tap_rst_done_sync;
  logic        ready_rst_in;
  logic        ready_rst_n;

  // Address bits 0 to 19, then data bits 0 to 31
  function automatic logic [CRC_W-1:0] readback_crc(logic [SW_ADDR_W-1:0] addr,
                                                    logic [DATA_W-1:0] data);
    logic [SW_ADDR_W+DATA_W-1:0] stream;
    logic [CRC_W-1:0] crc;
    stream = {data, addr};
    crc    = CRC_INIT;
    for (int unsigned i = 0; i < SW_ADDR_W + DATA_W; i++) begin
      if (crc[CRC_W-1] ^ stream[i]) crc = {crc[CRC_W-2:0], 1'b0} ^ CRC_POLY;
      else crc = {crc[CRC_W-2:0], 1'b0};
    end
    return crc;
  endfunction

  // --------------------------------------------------------------------------
  // Synchronizers from tck
  // --------------------------------------------------------------------------

  sw_sync #(
      .WIDTH (3),
      .STAGES(2)
  ) u_sync_tap (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({tap_rst_done, tap_alive, tap_req}),
      .q    ({tap_rst_done_sync, tap_alive_sync, tap_req_sync})
  );

  // --------------------------------------------------------------------------
  // Ready
  // --------------------------------------------------------------------------

  // Ready falls with rst_n and whenever the TAP drops tap_alive (trst_n or
  // Test-Logic-Reset), so that no request from before either reset can be
  // taken. Its reset is released two edges late, so that it rises only on
  // samples taken after the TAP came back, and only once the TAP has
  // cleared its rst_n flag with its request low.
`ifndef SYNTHESIS
  // As in sw_rst_sync, the input is held high through the active region of
  // time 0. A simulation that starts tap_alive low would otherwise give the
  // synchronizer no falling edge and leave it at its start values.
  logic power_up;

  initial begin
    power_up = 1'b1;
    power_up <= 1'b0;
  end

  assign ready_rst_in = (rst_n & tap_alive) | power_up;
`else
  assign ready_rst_in = rst_n & tap_alive;
`endif

  sw_rst_sync u_ready_rst_sync (
      .clk      (clk),
      .rst_n_in (ready_rst_in),
      .rst_n_out(ready_rst_n)
  );

  always_ff @(posedge clk or negedge ready_rst_n) begin
    if (!ready_rst_n) begin
      ready <= 1'b0;
    end else if (state == XFER_IDLE && !tap_req_sync && tap_alive_sync && tap_rst_done_sync) begin
      ready <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Sequencer
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state   <= XFER_IDLE;
      ack     <= 1'b0;
      idle    <= 1'b0;
      alive   <= 1'b0;
      cfg_req <= '0;
    end else begin
      alive <= 1'b1;
      unique case (state)
        XFER_IDLE: begin
          idle <= 1'b1;
          if (ready && tap_req_sync && tap_alive_sync) begin
            cfg_req.valid <= 1'b1;
            cfg_req.write <= tap_write;
            cfg_req.addr  <= tap_addr;
            cfg_req.wdata <= tap_data;
            cfg_req.strb  <= tap_write ? 4'hF : 4'h0;
            idle          <= 1'b0;
            state         <= XFER_BUS;
          end
        end
        XFER_BUS: begin
          if (cfg_rsp.ready) begin
            cfg_req.valid <= 1'b0;
            state         <= XFER_CHECK;
          end
        end
        XFER_CHECK: begin
          // A TAP reset while the bus was busy drops the result here
          if (tap_req_sync) begin
            ack   <= 1'b1;
            state <= XFER_ACK;
          end else begin
            idle  <= 1'b1;
            state <= XFER_IDLE;
          end
        end
        XFER_ACK: begin
          if (!tap_req_sync) begin
            ack   <= 1'b0;
            idle  <= 1'b1;
            state <= XFER_IDLE;
          end
        end
        default: state <= XFER_IDLE;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------

  // No reset on the result. It only changes before ack rises, so a rst_n
  // assertion while the TAP side samples it cannot tear the sample.
  always_ff @(posedge clk) begin
    if (state == XFER_BUS && cfg_rsp.ready) begin
      result_err  <= cfg_rsp.err;
      result_data <= cfg_req.write ? cfg_req.wdata : cfg_rsp.rdata;
    end
    if (state == XFER_CHECK) begin
      result_crc <= readback_crc(cfg_req.addr, result_data);
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Some simulators test disable iff only at clock edges, so a reset pulse
  // between two edges would fail the two-cycle properties. The flag clears
  // with the reset and masks the first two edges after it.
  logic [1:0] settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= '0;
    else settled <= {settled[0], 1'b1};
  end

  a_ack_rise :
  assert property (@(posedge clk) disable iff (!settled[1]) $rose(ack) |-> $past(tap_req_sync));
  a_ack_fall :
  assert property (@(posedge clk) disable iff (!settled[1]) $fell(ack) |-> !$past(tap_req_sync));
  a_result_stable :
  assert property (@(posedge clk) disable iff (!settled[1]) ack |=> $stable(
      {result_err, result_crc, result_data}
  ));
  a_idle_not_ack :
  assert property (@(posedge clk) disable iff (!settled[1]) !(idle && ack));
  a_bus_held :
  assert property (@(posedge clk) disable iff (!settled[1])
      cfg_req.valid && !cfg_rsp.ready |=> cfg_req.valid && $stable(
      cfg_req
  ));
  a_bus_release :
  assert property (@(posedge clk) disable iff (!settled[1])
      cfg_req.valid && cfg_rsp.ready |=> !cfg_req.valid);
  a_ready_with_valid :
  assert property (@(posedge clk) disable iff (!settled[1]) cfg_rsp.ready |-> cfg_req.valid);

  // Requests only from a TAP that has cleared its rst_n flag since the last
  // reset of either side
  a_take_ready :
  assert property (@(posedge clk) disable iff (!settled[1]) $rose(cfg_req.valid) |-> $past(ready));
  a_ready_rise :
  assert property (@(posedge clk) disable iff (!settled[1]) $rose(
      ready
  ) |-> $past(
      tap_rst_done_sync && !tap_req_sync && tap_alive_sync
  ));
  a_ready_low_without_tap :
  assert property (@(posedge clk) disable iff (!settled[1]) !tap_alive |-> !ready);
`endif

endmodule
