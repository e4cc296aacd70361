// ============================================================================
// egress_if.sv : egress unit testbench interface
// ============================================================================

interface egress_if (
    input logic clk
);

  logic                                       rst_n;
  sw_build_pkg::ebeat_t                       in;
  sw_build_pkg::eunload_t                     unload;
  sw_build_pkg::reply_t                       reply;
  sw_build_pkg::ecredit_t                     credit;
  logic                                       rec_valid;
  sw_pkg::sw_record_t                         rec;
  logic                                       out_valid;
  logic                 [sw_build_pkg::W-1:0] out_data;
  logic                 [                1:0] in_use;
  logic                 [               31:0] last_record;
  sw_pkg::sw_events_t                         events;

endinterface
