// ============================================================================
// sw_axi_src.sv : in-system source, checked frames from memory
// ============================================================================

module sw_axi_src #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    parameter type bank_t = sw_build_pkg::bank_t,
    parameter type axi_req_t = sw_pkg::sw_axi_req_t,
    parameter type axi_rsp_t = sw_pkg::sw_axi_rsp_t,
    parameter type cfg_req_t = sw_pkg::sw_cfg_req_t,
    parameter type cfg_rsp_t = sw_pkg::sw_cfg_rsp_t,
    localparam int unsigned W = CFG.bus_width
) (
    input  logic             clk,
    input  logic             rst_n,
    output axi_req_t         axi_req,
    input  axi_rsp_t         axi_rsp,
    input  bank_t    [  1:0] bank,
    input  logic             hold,
    input  logic             pins_idle,
    input  logic             pin_beat,
    input  logic             pins_framed,
    input  logic     [  1:0] pins_framed_late,
    input  logic             pins_held,
    output logic             pins_cut,
    output logic             pins_off,
    output logic             active,
    output logic             out_valid,
    output logic     [W-1:0] out_data,
    input  cfg_req_t         cfg_req,
    output cfg_rsp_t         cfg_rsp,
    output logic             irq
);

  import sw_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  localparam int unsigned WORD_W = SW_AXI_DATA_W;
  localparam int unsigned WADDR_W = SW_AXI_ADDR_W - 2;
  localparam int unsigned BANK_WORDS = 1024;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_WORDS);
  localparam int unsigned SEG_W = BANK_ADDR_W + 1;
  localparam int unsigned OUTSTANDING = 4;
  localparam int unsigned PLEN_W = $clog2(CFG.packet_max) + 1;
  localparam int unsigned PRODUCT_W = SW_COUNT_W + PLEN_W;
  localparam int unsigned FBEATS_W = PRODUCT_W + 1;
  localparam int unsigned FWORDS_W = FBEATS_W;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned RETRY_W = 4;
  localparam int unsigned CODE_W = 3;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  logic               start;
  logic               abort;
  logic [WADDR_W-1:0] base_addr;
  logic [COUNT_W-1:0] frame_count;
  logic [RETRY_W-1:0] retry_limit;
  logic               busy;
  logic               run_done;
  logic               run_error;
  logic               run_aborted;
  logic [ CODE_W-1:0] error_code;
  logic [WADDR_W-1:0] error_addr;
  logic [COUNT_W-1:0] frames_sent;
  logic               refetch;
  logic               check_fail;
  logic               resp_fail;
  logic [       15:0] pin_timeout;

  sw_src_regs #(
      .cfg_req_t(cfg_req_t),
      .cfg_rsp_t(cfg_rsp_t)
  ) u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_req    (cfg_req),
      .cfg_rsp    (cfg_rsp),
      .start      (start),
      .abort      (abort),
      .base_addr  (base_addr),
      .frame_count(frame_count),
      .retry_limit(retry_limit),
      .pin_timeout(pin_timeout),
      .busy       (busy),
      .active     (active),
      .run_done   (run_done),
      .run_error  (run_error),
      .run_aborted(run_aborted),
      .error_code (error_code),
      .error_addr (error_addr),
      .frames_sent(frames_sent),
      .refetch    (refetch),
      .check_fail (check_fail),
      .resp_fail  (resp_fail),
      .pins_cut   (pins_cut),
      .irq        (irq)
  );

  // --------------------------------------------------------------------------
  // Read engine
  // --------------------------------------------------------------------------

  logic               seg_start;
  logic [WADDR_W-1:0] seg_addr;
  logic [  SEG_W-1:0] seg_words;
  logic               rd_stop;
  logic               rd_idle;
  logic               beat_valid;
  logic [ WORD_W-1:0] beat_data;
  logic               beat_err;

  sw_axi_rd #(
      .axi_req_t  (axi_req_t),
      .axi_rsp_t  (axi_rsp_t),
      .OUTSTANDING(OUTSTANDING),
      .WORDS_W    (SEG_W)
  ) u_rd (
      .clk       (clk),
      .rst_n     (rst_n),
      .axi_req   (axi_req),
      .axi_rsp   (axi_rsp),
      .seg_start (seg_start),
      .seg_addr  (seg_addr),
      .seg_words (seg_words),
      .stop      (rd_stop),
      .idle      (rd_idle),
      .beat_valid(beat_valid),
      .beat_data (beat_data),
      .beat_err  (beat_err)
  );

  // --------------------------------------------------------------------------
  // Fetch and frame check
  // --------------------------------------------------------------------------

  logic                   aborting;
  logic                   run_end;
  logic                   fill_write;
  logic                   fill_bank;
  logic [BANK_ADDR_W-1:0] fill_addr;
  logic                   frame_good;
  logic [   FBEATS_W-1:0] frame_beats;
  logic [   FWORDS_W-1:0] frame_words;
  logic [            1:0] bank_full;
  logic                   drain_quiet;

  sw_src_fetch #(
      .CFG   (CFG),
      .bank_t(bank_t)
  ) u_fetch (
      .clk        (clk),
      .rst_n      (rst_n),
      .bank       (bank),
      .start      (start),
      .abort      (abort),
      .base_addr  (base_addr),
      .frame_count(frame_count),
      .retry_limit(retry_limit),
      .seg_start  (seg_start),
      .seg_addr   (seg_addr),
      .seg_words  (seg_words),
      .rd_stop    (rd_stop),
      .rd_idle    (rd_idle),
      .beat_valid (beat_valid),
      .beat_data  (beat_data),
      .beat_err   (beat_err),
      .fill_write (fill_write),
      .fill_bank  (fill_bank),
      .fill_addr  (fill_addr),
      .frame_good (frame_good),
      .frame_beats(frame_beats),
      .frame_words(frame_words),
      .bank_full  (bank_full),
      .drain_quiet(drain_quiet),
      .frames_sent(frames_sent),
      .busy       (busy),
      .aborting   (aborting),
      .run_end    (run_end),
      .run_done   (run_done),
      .run_error  (run_error),
      .run_aborted(run_aborted),
      .error_code (error_code),
      .error_addr (error_addr),
      .refetch    (refetch),
      .check_fail (check_fail),
      .resp_fail  (resp_fail)
  );

  // --------------------------------------------------------------------------
  // Frame banks and output
  // --------------------------------------------------------------------------

  sw_src_out #(
      .CFG(CFG)
  ) u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .abort      (abort),
      .busy       (busy),
      .aborting   (aborting),
      .run_end    (run_end),
      .fill_write (fill_write),
      .fill_bank  (fill_bank),
      .fill_addr  (fill_addr),
      .fill_data  (beat_data),
      .frame_good (frame_good),
      .frame_beats(frame_beats),
      .frame_words(frame_words),
      .bank_full  (bank_full),
      .drain_quiet(drain_quiet),
      .frames_sent(frames_sent),
      .hold       (hold),
      .pins_idle  (pins_idle),
      .active     (active),
      .out_valid  (out_valid),
      .out_data   (out_data)
  );

  // --------------------------------------------------------------------------
  // Pin wait bound
  // --------------------------------------------------------------------------

  // Before the run takes the input, bank 0 fills first and nothing drains,
  // so a full bank is the checked frame that waits to be sent.
  sw_src_pins u_pins (
      .clk             (clk),
      .rst_n           (rst_n),
      .busy            (busy),
      .active          (active),
      .frame_ready     (|bank_full),
      .pins_held       (pins_held),
      .pin_beat        (pin_beat),
      .pins_framed     (pins_framed),
      .pins_framed_late(pins_framed_late),
      .run_end         (run_end),
      .pin_timeout     (pin_timeout),
      .pins_cut        (pins_cut),
      .pins_off        (pins_off)
  );

endmodule
