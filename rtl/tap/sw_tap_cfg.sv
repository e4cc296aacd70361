// ============================================================================
// sw_tap_cfg.sv : TAP and configuration network
// ============================================================================

module sw_tap_cfg #(
    parameter sw_pkg::sw_cfg_t CFG       = sw_build_pkg::SW_CFG,
    parameter type             cfg_req_t = sw_pkg::sw_cfg_req_t,
    parameter type             cfg_rsp_t = sw_pkg::sw_cfg_rsp_t
) (
    input  logic     tck,
    input  logic     trst_n,
    input  logic     tms,
    input  logic     tdi,
    output logic     tdo,
    output logic     tdo_en,
    input  logic     clk,
    input  logic     rst_n,
    output cfg_req_t cfg_req,
    input  cfg_rsp_t cfg_rsp
);

  import sw_pkg::*;

  // --------------------------------------------------------------------------
  // Instructions and network
  // --------------------------------------------------------------------------

  localparam int unsigned IR_W = 4;
  localparam int unsigned IDCODE_W = 32;
  localparam int unsigned DATA_W = 32;
  localparam int unsigned CRC_W = 8;
  localparam int unsigned MAILBOXES = 1 + CFG.num_nodes + CFG.num_groups;

  localparam logic [IR_W-1:0] IR_IDCODE = 4'b0001;
  localparam logic [IR_W-1:0] IR_CONFIG = 4'b1000;

  logic                                test_logic_reset;
  logic                                capture_dr;
  logic                                shift_dr;
  logic                                update_dr;
  logic                                capture_ir;
  logic                                shift_ir;
  logic                                update_ir;

  logic [     IR_W-1:0]                ir_shift;
  logic [     IR_W-1:0]                instruction;
  logic [ IDCODE_W-1:0]                idcode_shift;
  logic                                bypass_bit;
  logic                                select_idcode;
  logic                                select_config;
  logic                                dr_out;

  logic [  MAILBOXES:0]                chain;
  logic [MAILBOXES-1:0]                mb_busy;
  logic [MAILBOXES-1:0]                mb_write;
  logic [MAILBOXES-1:0][SW_ADDR_W-1:0] mb_addr;
  logic [MAILBOXES-1:0][   DATA_W-1:0] mb_data;
  logic [MAILBOXES-1:0]                grant;
  logic [MAILBOXES-1:0]                current;

  logic                                tap_alive;
  logic                                req;
  logic                                rst_pending;
  logic                                rst_clear;
  logic [          2:0]                quiet;
  logic                                xfer_write;
  logic [SW_ADDR_W-1:0]                xfer_addr;
  logic [   DATA_W-1:0]                xfer_data;
  logic                                grant_write;
  logic [SW_ADDR_W-1:0]                grant_addr;
  logic [   DATA_W-1:0]                grant_data;
  logic                                start;
  logic                                finish;
  logic                                result_load;
  logic                                result_lost;

  logic                                clk_ack;
  logic                                clk_idle;
  logic                                clk_alive;
  logic                                clk_ready;
  logic                                clk_ack_sync;
  logic                                clk_idle_sync;
  logic                                clk_alive_sync;
  logic                                clk_ready_sync;
  logic                                rst_pending_sync;
  logic                                result_err;
  logic [    CRC_W-1:0]                result_crc;
  logic [   DATA_W-1:0]                result_data;

  // --------------------------------------------------------------------------
  // Controller
  // --------------------------------------------------------------------------

  sw_tap_ctrl u_ctrl (
      .tck             (tck),
      .trst_n          (trst_n),
      .tms             (tms),
      .test_logic_reset(test_logic_reset),
      .capture_dr      (capture_dr),
      .shift_dr        (shift_dr),
      .update_dr       (update_dr),
      .capture_ir      (capture_ir),
      .shift_ir        (shift_ir),
      .update_ir       (update_ir)
  );

  // --------------------------------------------------------------------------
  // Instruction register
  // --------------------------------------------------------------------------

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      ir_shift    <= '0;
      instruction <= IR_IDCODE;
    end else if (test_logic_reset) begin
      ir_shift    <= '0;
      instruction <= IR_IDCODE;
    end else begin
      if (capture_ir) ir_shift <= {|mb_busy, !clk_alive_sync, 2'b01};
      else if (shift_ir) ir_shift <= {tdi, ir_shift[IR_W-1:1]};
      if (update_ir) instruction <= ir_shift;
    end
  end

  assign select_idcode = (instruction == IR_IDCODE);
  assign select_config = (instruction == IR_CONFIG);

  // --------------------------------------------------------------------------
  // IDCODE and BYPASS
  // --------------------------------------------------------------------------

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      idcode_shift <= '0;
      bypass_bit   <= 1'b0;
    end else begin
      if (select_idcode && capture_dr) idcode_shift <= CFG.idcode;
      else if (select_idcode && shift_dr) idcode_shift <= {tdi, idcode_shift[IDCODE_W-1:1]};
      if (capture_dr) bypass_bit <= 1'b0;
      else if (shift_dr) bypass_bit <= tdi;
    end
  end

  // --------------------------------------------------------------------------
  // SIB network
  // --------------------------------------------------------------------------

  // Mailbox 0 is the global block and sits next to TDO, then the nodes and
  // the BIST groups in ascending order towards TDI.
  assign chain[MAILBOXES] = tdi;

  for (genvar i = 0; i < MAILBOXES; i++) begin : g_mailbox
    localparam int unsigned OFFSET_W = (i == 0) ? SW_ADDR_W : SW_NODE_SPAN_W;
    localparam logic [SW_ADDR_W-1:0] BASE =
        (i == 0) ? '0 :
        (i <= CFG.num_nodes) ?
            SW_BASE_NODE + SW_ADDR_W'((i - 1) << SW_NODE_SPAN_W) :
            SW_BASE_BIST + SW_ADDR_W'((i - 1 - CFG.num_nodes) << SW_NODE_SPAN_W);

    sw_tap_mailbox #(
        .OFFSET_W(OFFSET_W),
        .BASE    (BASE)
    ) u_mailbox (
        .tck         (tck),
        .trst_n      (trst_n),
        .clear       (test_logic_reset),
        .capture     (select_config && capture_dr),
        .shift       (select_config && shift_dr),
        .update      (select_config && update_dr),
        .si          (chain[i+1]),
        .so          (chain[i]),
        .clk_in_reset(!clk_alive_sync),
        .busy        (mb_busy[i]),
        .req_write   (mb_write[i]),
        .req_addr    (mb_addr[i]),
        .req_data    (mb_data[i]),
        .result_load (result_load && current[i]),
        .result_lost (result_lost),
        .result_err  (result_err),
        .result_crc  (result_crc),
        .result_data (result_data)
    );
  end

  // --------------------------------------------------------------------------
  // TDO
  // --------------------------------------------------------------------------

  always_comb begin
    if (select_config) dr_out = chain[0];
    else if (select_idcode) dr_out = idcode_shift[0];
    else dr_out = bypass_bit;
  end

  always_ff @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tdo    <= 1'b0;
      tdo_en <= 1'b0;
    end else begin
      tdo    <= shift_ir ? ir_shift[0] : dr_out;
      tdo_en <= shift_ir || shift_dr;
    end
  end

  // --------------------------------------------------------------------------
  // Request selection
  // --------------------------------------------------------------------------

  assign grant = mb_busy & (~mb_busy + 1'b1);

  always_comb begin
    grant_write = 1'b0;
    grant_addr  = '0;
    grant_data  = '0;
    for (int unsigned i = 0; i < MAILBOXES; i++) begin
      grant_write |= grant[i] & mb_write[i];
      grant_addr |= {SW_ADDR_W{grant[i]}} & mb_addr[i];
      grant_data |= {DATA_W{grant[i]}} & mb_data[i];
    end
  end

  // --------------------------------------------------------------------------
  // Handshake, tck side
  // --------------------------------------------------------------------------

  // A new request waits for the clk side to report idle, not only for ack
  // low. After a TAP reset the clk side may still be finishing a request
  // that the TAP no longer knows about, and the idle synchronizer resets to
  // the safe value.
  assign start = !req && !test_logic_reset && (|mb_busy) && !rst_pending_sync && (&quiet) &&
      clk_ready_sync && clk_alive_sync && clk_idle_sync && !clk_ack_sync;
  assign finish = req && !test_logic_reset && (clk_ack_sync || rst_pending_sync);
  assign result_load = finish;
  assign result_lost = !clk_ack_sync;

  // rst_n flag
  // Every rst_n assertion sets the flag, so that the TAP learns of a pulse
  // too short for the clk side's status to show it. The TAP ends its
  // request as lost, then clears the flag, and the clk side raises ready
  // only after it has seen the flag clear. Requests wait four edges after
  // each clear and after Test-Logic-Reset, until the synchronizers hold
  // samples taken after it.
  assign rst_clear = rst_pending_sync && !req;

  always_ff @(posedge tck or negedge rst_n) begin
    if (!rst_n) rst_pending <= 1'b1;
    else if (rst_clear) rst_pending <= 1'b0;
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) quiet <= '0;
    else quiet <= (rst_clear || test_logic_reset) ? '0 : {quiet[1:0], 1'b1};
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      req       <= 1'b0;
      current   <= '0;
      tap_alive <= 1'b0;
    end else begin
      tap_alive <= !test_logic_reset;
      if (start) begin
        req     <= 1'b1;
        current <= grant;
      end else if (req && (test_logic_reset || finish)) begin
        req     <= 1'b0;
        current <= '0;
      end
    end
  end

  // No reset on the crossing data. A trst_n assertion could otherwise change
  // it while the clk side is still sampling a request it has just seen.
  always_ff @(posedge tck) begin
    if (start) begin
      xfer_write <= grant_write;
      xfer_addr  <= grant_addr;
      xfer_data  <= grant_data;
    end
  end

  sw_sync #(
      .WIDTH (5),
      .STAGES(2)
  ) u_sync_clk (
      .clk  (tck),
      .rst_n(trst_n),
      .d    ({clk_ready, rst_pending, clk_alive, clk_idle, clk_ack}),
      .q    ({clk_ready_sync, rst_pending_sync, clk_alive_sync, clk_idle_sync, clk_ack_sync})
  );

  // --------------------------------------------------------------------------
  // Handshake, clk side
  // --------------------------------------------------------------------------

  sw_tap_xfer #(
      .cfg_req_t(cfg_req_t),
      .cfg_rsp_t(cfg_rsp_t)
  ) u_xfer (
      .clk         (clk),
      .rst_n       (rst_n),
      .tap_req     (req),
      .tap_alive   (tap_alive),
      .tap_rst_done(!rst_pending),
      .tap_write   (xfer_write),
      .tap_addr    (xfer_addr),
      .tap_data    (xfer_data),
      .ack         (clk_ack),
      .idle        (clk_idle),
      .alive       (clk_alive),
      .ready       (clk_ready),
      .result_err  (result_err),
      .result_crc  (result_crc),
      .result_data (result_data),
      .cfg_req     (cfg_req),
      .cfg_rsp     (cfg_rsp)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Some simulators test disable iff only at clock edges, so a reset pulse
  // between two edges would fail the two-cycle properties. The flag clears
  // with the reset and masks the first two edges after it.
  logic [1:0] settled;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) settled <= '0;
    else settled <= {settled[0], 1'b1};
  end

  a_req_rise :
  assert property (@(posedge tck) disable iff (!trst_n || !settled[1]) $rose(
      req
  ) |-> $past(
      !clk_ack_sync && clk_idle_sync && clk_alive_sync && clk_ready_sync && !rst_pending_sync
  ));
  a_req_fall :
  assert property (@(posedge tck) disable iff (!trst_n || !settled[1]) $fell(
      req
  ) |-> $past(
      clk_ack_sync || rst_pending_sync || test_logic_reset
  ));
  // rst_n flag
  a_lost_on_reset :
  assert property (@(posedge tck) disable iff (!trst_n || !settled[1])
      req && rst_pending_sync && !clk_ack_sync && !test_logic_reset |-> result_load && result_lost);
  a_clear_without_request :
  assert property (@(posedge tck) disable iff (!trst_n || !settled[1]) rst_clear |-> !req);
  a_quiet_after_clear :
  assert property (@(posedge tck) disable iff (!trst_n || !settled[1])
      rst_clear || test_logic_reset |=> !start [* 3]);
  a_req_data_stable :
  assert property (@(posedge tck) disable iff (!trst_n || !settled[1]) req |=> !req || $stable(
      {xfer_write, xfer_addr, xfer_data}
  ));
  a_current_onehot :
  assert property (@(posedge tck) disable iff (!trst_n || !settled[1]) req |-> $onehot(current));
  a_current_busy :
  assert property (@(posedge tck) disable iff (!trst_n || !settled[1])
      req && !test_logic_reset |-> |(current & mb_busy));
  a_tdo_en_shift :
  assert property (@(posedge tck) disable iff (!trst_n || !settled[1]) tdo_en == (shift_ir || shift_dr));
  // Every other code selects the bypass register
  localparam logic [IR_W-1:0] IR_BYPASS = 4'b1111;

  a_bypass_code :
  assert property (@(posedge tck) disable iff (!trst_n || !settled[1])
      update_ir && ir_shift == IR_BYPASS && !test_logic_reset |=> !select_idcode && !select_config);
  a_tlr_idcode :
  assert property (@(posedge tck) disable iff (!trst_n || !settled[1])
      test_logic_reset |=> instruction == IR_IDCODE && mb_busy == '0);
`endif

endmodule
