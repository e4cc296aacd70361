// ============================================================================
// tb_src.sv : in-system source unit testbench top
// ============================================================================

module tb_src;

  import sw_pkg::*;
  import tb_src_pkg::*;

  localparam sw_cfg_t CFG = sw_build_pkg::SW_CFG;
  localparam int unsigned W = CFG.bus_width;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  src_if #(.W(W)) vif (.clk(clk));

  logic pins_idle;
  logic pins_framed;
  logic pins_held;

  // Without the framer the test drives pins_idle, and the framer holds pin
  // state whenever it is not idle
  assign pins_idle   = vif.use_framer ? vif.framer_idle : vif.pins_idle;
  assign pins_framed = vif.use_framer ? vif.framer_framed : vif.pins_framed;
  assign pins_held   = vif.use_framer ? vif.framer_pin_state : !vif.pins_idle;

  // --------------------------------------------------------------------------
  // Design and memory
  // --------------------------------------------------------------------------

  sw_axi_src #(
      .CFG      (CFG),
      .bank_t   (sw_build_pkg::bank_t),
      .axi_req_t(sw_axi_req_t),
      .axi_rsp_t(sw_axi_rsp_t),
      .cfg_req_t(sw_cfg_req_t),
      .cfg_rsp_t(sw_cfg_rsp_t)
  ) u_src (
      .clk             (clk),
      .rst_n           (vif.rst_n),
      .axi_req         (vif.axi_req),
      .axi_rsp         (vif.axi_rsp),
      .bank            (vif.bank),
      .hold            (vif.hold),
      .pins_idle       (pins_idle),
      .pin_beat        (vif.pin_beat),
      .pins_framed     (pins_framed),
      .pins_framed_late(vif.use_framer ? vif.framer_framed_late : 2'd0),
      .pins_held       (pins_held),
      .pins_cut        (vif.pins_cut),
      .pins_off        (vif.pins_off),
      .active          (vif.active),
      .out_valid       (vif.out_valid),
      .out_data        (vif.out_data),
      .cfg_req         (vif.cfg_req),
      .cfg_rsp         (vif.cfg_rsp),
      .irq             (vif.irq)
  );

  sw_axi_mem_model #(
      .axi_req_t(sw_axi_req_t),
      .axi_rsp_t(sw_axi_rsp_t)
  ) u_mem (
      .clk    (clk),
      .rst_n  (vif.rst_n),
      .axi_req(vif.axi_req),
      .axi_rsp(vif.axi_rsp)
  );

  // --------------------------------------------------------------------------
  // Input select and framer
  // --------------------------------------------------------------------------

  sw_build_pkg::fstream_t fstream;
  logic       [      1:0] framer_in_use;
  logic                   framer_accept_valid;
  logic                   framer_accept_bank;
  logic                   framer_locked;
  logic                   framer_prov;
  logic                   framer_hunt_expired;
  sw_events_t             framer_events;

  assign vif.pin_beat        = vif.pin_valid;
  assign vif.framer_in_valid = vif.active ? vif.out_valid : (vif.pin_valid && !vif.pins_off);
  assign vif.framer_in_data  = vif.active ? vif.out_data : vif.pin_data;

  sw_framer #(
      .CFG(CFG)
  ) u_framer (
      .clk         (clk),
      .rst_n       (vif.rst_n),
      .in_valid    (vif.framer_in_valid),
      .in_data     (vif.framer_in_data),
      .pins_cut    (vif.pins_cut),
      .bank        (vif.bank),
      .seq_window  (8'd16),
      .hunt_limit  (24'd4096),
      .out         (fstream),
      .accept_valid(framer_accept_valid),
      .accept_bank (framer_accept_bank),
      .in_use      (framer_in_use),
      .locked      (framer_locked),
      .prov        (framer_prov),
      .hunt_expired(framer_hunt_expired),
      .idle        (vif.framer_idle),
      .framed      (vif.framer_framed),
      .framed_late (vif.framer_framed_late),
      .pin_state   (vif.framer_pin_state),
      .events      (framer_events)
  );

  // Fill and run state for the abort case
  assign vif.framer_filling = u_framer.fill_busy_q || u_framer.cut_wait_q;
  assign vif.src_busy       = u_src.busy;

  // A CUT record without a frame is no verdict
  assign vif.cut_record    = fstream.desc_valid && fstream.desc.cut;
  assign vif.verdict_valid = fstream.vrd_valid && !vif.cut_record;
  assign vif.verdict_ok    = fstream.vrd_crc_ok;
  assign vif.verdict_cut   = fstream.vrd_cut;

  always @(posedge clk) vif.cycle <= vif.cycle + 1;

  // --------------------------------------------------------------------------
  // Port rules seen from outside
  // --------------------------------------------------------------------------

  a_beat_needs_active :
  assert property (@(posedge clk) disable iff (!vif.rst_n) vif.out_valid |-> vif.active);
  a_hold_stops_beats :
  assert property (@(posedge clk) disable iff (!vif.rst_n) vif.hold |=> !vif.out_valid);
  a_takeover_when_pins_idle :
  assert property (@(posedge clk) disable iff (!vif.rst_n) $rose(
      vif.active
  ) |-> $past(
      vif.pins_idle
  ));
  a_cut_waits :
  assert property (@(posedge clk) disable iff (!vif.rst_n)
      vif.pins_cut |-> !vif.active && !pins_idle && !(vif.pin_beat && pins_framed) && !vif.pins_off);
  a_no_pin_beat_in_fill :
  assert property (@(posedge clk) disable iff (!vif.rst_n)
      vif.use_framer && u_framer.fill_busy_q |-> vif.pins_off || vif.active);
  a_off_not_with_cut :
  assert property (@(posedge clk) disable iff (!vif.rst_n) $rose(vif.pins_off) |-> $past(vif.pins_cut));
  a_quiet_in_reset :
  assert property (@(posedge clk)
      !vif.rst_n |-> !vif.out_valid && !vif.active && !vif.axi_req.rready && !vif.irq &&
      !vif.pins_off && !vif.pins_cut);

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------

  initial begin
    src_env env;
    sw_axi_mem_pkg::axi_mem_store store;
    vif.cycle     = 0;
    vif.rst_n     = 1'b1;
    vif.cfg_req   = '0;
    vif.hold      = 1'b0;
    vif.pins_idle = 1'b1;
    vif.pins_framed = 1'b1;
    vif.use_framer = 1'b0;
    vif.pin_valid = 1'b0;
    vif.pin_data  = '0;
    vif.bank      = '0;
    // A falling edge, so that the asynchronous reset takes random state
    #1 vif.rst_n = 1'b0;
    store       = new(MEM_BASE_WORD, MEM_WORDS);
    u_mem.store = store;
    env         = new(vif, store);
    env.run();
    $display("%0d passed, %0d failed", env.passed, env.failed);
    if (env.failed != 0) $fatal(1, "in-system source unit testbench failed");
    $finish;
  end

  // Cycle watchdog
  initial begin
    wait (vif.cycle == WATCHDOG);
    $display("watchdog: no end within %0d cycles", WATCHDOG);
    $display("0 passed, 1 failed");
    $fatal(1, "in-system source unit testbench hung");
  end

endmodule
