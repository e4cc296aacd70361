// ============================================================================
// bist_if.sv : BIST group testbench signals
// ============================================================================

interface bist_if #(
    parameter int unsigned MEMS = 16
) (
    input logic clk
);

  import sw_pkg::*;

  localparam int unsigned MEM_W = $clog2(MEMS);

  logic                               rst_n;
  sw_cfg_req_t                        cfg_req;
  sw_cfg_rsp_t                        cfg_rsp;
  logic                               done_irq;
  logic                               fuse_valid;
  logic                               fuse_ready;
  logic            [       MEM_W-1:0] fuse_mem;
  logic            [             1:0] fuse_elem;
  logic                               fuse_enable;
  logic            [SW_MEM_ROW_W-1:0] fuse_addr;
  logic                               collect_start;
  logic                               collect_busy;
  logic                               col_valid;
  logic                               col_ready;
  logic            [       MEM_W-1:0] col_mem;
  logic            [             1:0] col_elem;
  logic            [SW_MEM_ROW_W-1:0] col_addr;
  sw_repair_t      [        MEMS-1:0] repair;
  sw_repair_t      [        MEMS-1:0] programmed;
  logic                               fuse_loading;
  logic                               transparent_busy;
  logic                               transparent;
  logic            [            15:0] hold_limit;
  int                                 abort_count;
  int                                 start_count;
  longint unsigned                    cycle;

  // Functional owner of each memory and what the testbench saw of its hold
  int                                 owner_mode        [MEMS];
  int                                 owner_delay;
  int                                 owner_drop_after;
  int                                 intact_count      [MEMS];
  int                                 hold_count        [MEMS];
  longint                             first_request     [MEMS];
  longint                             last_request      [MEMS];
  int                                 request_count     [MEMS];
  int                                 write_count       [MEMS];
  int                                 hole_count        [MEMS];

endinterface
