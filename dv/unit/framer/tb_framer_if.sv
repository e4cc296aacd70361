// ============================================================================
// tb_framer_if.sv : framer unit testbench signals
// ============================================================================

interface framer_if (
    input logic clk
);

  logic                                         rst_n;
  logic                                         in_valid;
  logic                                         pins_cut;
  logic                   [sw_build_pkg::W-1:0] in_data;
  sw_build_pkg::bank_t    [                1:0] bank;
  logic                   [                7:0] seq_window;
  logic                   [               23:0] hunt_limit;
  sw_build_pkg::fstream_t                       out;
  logic                                         accept_valid;
  logic                                         accept_bank;
  logic                   [                1:0] in_use;
  logic                                         locked;
  logic                                         prov;
  logic                                         hunt_expired;
  logic                                         idle;
  logic                                         framed;
  logic                   [                1:0] framed_late;
  logic                                         pin_state;
  sw_pkg::sw_events_t                           events;

endinterface
