// ============================================================================
// fuse_if.sv : fuse controller unit testbench signals
// ============================================================================

interface fuse_if #(
    parameter int unsigned GROUPS  = 8,
    parameter int unsigned LOCAL_W = 5,
    parameter int unsigned ADDR_W  = 9
) (
    input logic clk
);

  logic                                           rst_n;
  sw_pkg::sw_cfg_req_t                            cfg_req;
  sw_pkg::sw_cfg_rsp_t                            cfg_rsp;
  logic                [ GROUPS-1:0]              rec_valid;
  logic                [ GROUPS-1:0]              rec_ready;
  logic                [LOCAL_W-1:0]              rec_mem;
  logic                [        1:0]              rec_elem;
  logic                [ ADDR_W-1:0]              rec_addr;
  logic                                           collect_start;
  logic                [ GROUPS-1:0]              collect_busy;
  logic                [ GROUPS-1:0]              col_valid;
  logic                [ GROUPS-1:0]              col_ready;
  logic                [ GROUPS-1:0][LOCAL_W-1:0] col_mem;
  logic                [ GROUPS-1:0][        1:0] col_elem;
  logic                [ GROUPS-1:0][ ADDR_W-1:0] col_addr;
  logic                                           transparent_busy;
  logic                                           load_done;
  logic                                           load_fail;
  logic                                           irq;
  logic                                           cut;
  logic                [       31:0]              status_now;
  logic                [       31:0]              program_info_now;
  longint unsigned                                cycle;

endinterface
