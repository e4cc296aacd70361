// ============================================================================
// tb_node_if.sv : scan node unit testbench signals
// ============================================================================

interface tb_node_if (
    input logic clk
);

  logic                          rst_n;
  int                            cycle;
  sw_build_pkg::cmd_t            cmd;
  sw_build_pkg::bank_t     [1:0] bank;
  sw_build_pkg::nmap_t     [1:0] nmap;
  sw_build_pkg::xmask_wr_t       xmask_wr;
  sw_build_pkg::core_req_t       core_req;
  sw_build_pkg::core_rsp_t       core_rsp;
  sw_build_pkg::nstat_t          stat;
  sw_build_pkg::reply_t          reply;
  sw_pkg::sw_cfg_req_t           cfg_req;
  sw_pkg::sw_cfg_rsp_t           cfg_rsp;
  logic                          any_in_use;
  logic                          len_written;
  logic                          lencheck_start;
  logic                          lencheck_bank;
  logic                          lencheck_ok;

endinterface
