// ============================================================================
// src_if.sv : in-system source testbench signals
// ============================================================================

interface src_if #(
    parameter int unsigned W = 32
) (
    input logic clk
);

  import sw_pkg::*;

  logic                        rst_n;
  sw_cfg_req_t                 cfg_req;
  sw_cfg_rsp_t                 cfg_rsp;
  sw_build_pkg::bank_t [  1:0] bank;
  logic                        hold;
  logic                        pins_idle;
  logic                        pins_framed;
  logic                        pin_beat;
  logic                        pins_cut;
  logic                        pins_off;
  logic                        active;
  logic                        out_valid;
  logic                [W-1:0] out_data;
  logic                        irq;
  sw_axi_req_t                 axi_req;
  sw_axi_rsp_t                 axi_rsp;
  longint unsigned             cycle;

  // Pins and framer for the handover tests
  logic                        use_framer;
  logic                        pin_valid;
  logic                [W-1:0] pin_data;
  logic                        framer_in_valid;
  logic                [W-1:0] framer_in_data;
  logic                        framer_idle;
  logic                        framer_framed;
  logic                [  1:0] framer_framed_late;
  logic                        framer_pin_state;
  logic                        framer_filling;
  logic                        src_busy;
  logic                        verdict_valid;
  logic                        verdict_ok;
  logic                        verdict_cut;
  logic                        cut_record;

endinterface
