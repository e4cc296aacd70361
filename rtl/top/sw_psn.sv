// ============================================================================
// sw_psn.sv : Soapwort-PSN top level
// ============================================================================

module sw_psn #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    parameter type core_req_t = sw_build_pkg::core_req_t,
    parameter type core_rsp_t = sw_build_pkg::core_rsp_t,
    parameter type fuse_req_t = sw_build_pkg::fuse_req_t,
    parameter type fuse_rsp_t = sw_build_pkg::fuse_rsp_t,
    parameter type mem_req_t = sw_pkg::sw_mem_req_t,
    parameter type mem_rsp_t = sw_pkg::sw_mem_rsp_t,
    parameter type repair_t = sw_pkg::sw_repair_t,
    parameter type apb_req_t = sw_pkg::sw_apb_req_t,
    parameter type apb_rsp_t = sw_pkg::sw_apb_rsp_t,
    parameter type axi_req_t = sw_pkg::sw_axi_req_t,
    parameter type axi_rsp_t = sw_pkg::sw_axi_rsp_t,
    parameter type cfg_req_t = sw_pkg::sw_cfg_req_t,
    parameter type cfg_rsp_t = sw_pkg::sw_cfg_rsp_t,
    parameter type bank_t = sw_build_pkg::bank_t,
    parameter type nmap_t = sw_build_pkg::nmap_t,
    parameter type fstream_t = sw_build_pkg::fstream_t,
    parameter type ebeat_t = sw_build_pkg::ebeat_t,
    parameter type cmd_t = sw_build_pkg::cmd_t,
    parameter type nstat_t = sw_build_pkg::nstat_t,
    parameter type unload_t = sw_build_pkg::unload_t,
    parameter type reply_t = sw_build_pkg::reply_t,
    parameter type eunload_t = sw_build_pkg::eunload_t,
    parameter type ecredit_t = sw_build_pkg::ecredit_t
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          tck,
    input  logic                          trst_n,
    input  logic                          tms,
    input  logic                          tdi,
    output logic                          tdo,
    output logic                          tdo_en,
    input  logic                          pkt_in_valid,
    input  logic      [CFG.bus_width-1:0] pkt_in_data,
    output logic                          pkt_out_valid,
    output logic      [CFG.bus_width-1:0] pkt_out_data,
    input  apb_req_t                      apb_req,
    output apb_rsp_t                      apb_rsp,
    output core_req_t [CFG.num_nodes-1:0] core_req,
    input  core_rsp_t [CFG.num_nodes-1:0] core_rsp,
    output mem_req_t  [ CFG.num_mems-1:0] mem_req,
    input  mem_rsp_t  [ CFG.num_mems-1:0] mem_rsp,
    output repair_t   [ CFG.num_mems-1:0] repair,
    output fuse_req_t                     fuse_req,
    input  fuse_rsp_t                     fuse_rsp,
    output axi_req_t                      axi_req,
    input  axi_rsp_t                      axi_rsp,
    output logic                          irq,
    output logic                          repair_done,
    output logic                          repair_fail
);

  import sw_pkg::*;

  localparam int unsigned W = CFG.bus_width;
  localparam int unsigned NODES = CFG.num_nodes;
  localparam int unsigned LEVELS = CFG.tree_levels;
  localparam int unsigned REPLY_W = $bits(reply_t);
  localparam int unsigned NSTAT_W = $bits(nstat_t);
  localparam int unsigned CFGRSP_W = $bits(cfg_rsp_t);
  localparam int unsigned GROUPS = CFG.num_groups;
  localparam int unsigned MEMS = CFG.mems_per_group;
  localparam int unsigned MEM_W = $clog2(MEMS);
  localparam int unsigned ROW_W = SW_MEM_ROW_W;
  localparam int unsigned WRITERS = 3;

  // --------------------------------------------------------------------------
  // Reset release
  // --------------------------------------------------------------------------

  logic clk_rst_n;
  logic tck_rst_n;

  sw_rst_sync u_clk_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(clk_rst_n)
  );

  sw_rst_sync u_tck_rst_sync (
      .clk      (tck),
      .rst_n_in (trst_n),
      .rst_n_out(tck_rst_n)
  );

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------

  cfg_req_t                           cfg_req;
  cfg_rsp_t                           cfg_rsp;
  cfg_rsp_t                           sched_cfg_rsp;
  cfg_rsp_t                           node_cfg_rsp;
  cfg_rsp_t                           src_cfg_rsp;
  cfg_req_t                           tap_cfg_req;
  cfg_rsp_t                           tap_cfg_rsp;
  cfg_req_t   [ NODES-1:0]            node_cfg_req;
  cfg_rsp_t   [ NODES-1:0]            node_cfg_rsp_leaf;

  bank_t      [       1:0]            bank;
  nmap_t      [       1:0][NODES-1:0] nmap;
  logic       [       7:0]            seq_window;
  logic       [      23:0]            hunt_limit;

  sw_events_t                         framer_events;
  sw_events_t                         seq_events;
  sw_events_t                         egress_events;
  sw_events_t                         sched_events;
  sw_events_t                         events;

  logic                               locked;
  logic                               prov;
  logic                               hunt_expired;
  logic                               pattern_open;
  logic                               capture_active;
  logic       [      31:0]            last_record;
  logic                               regs_irq;
  logic                               src_irq;
  cfg_rsp_t   [GROUPS-1:0]            bist_cfg_rsp;
  cfg_rsp_t                           fuse_cfg_rsp;
  cfg_rsp_t                           mem_cfg_rsp;
  logic       [GROUPS-1:0]            bist_irq;
  logic                               fuse_irq;

  // --------------------------------------------------------------------------
  // Scan path streams
  // --------------------------------------------------------------------------

  logic                               src_active;
  logic                               framer_idle;
  logic                               pins_cut;
  logic                               pins_off;
  logic                               framer_framed;
  logic       [       1:0]            framer_framed_late;
  logic                               framer_pin_state;
  logic                               src_valid;
  logic       [     W-1:0]            src_data;
  logic                               framer_in_valid;
  logic       [     W-1:0]            framer_in_data;
  fstream_t                           fstream;
  ebeat_t                             ebeat;
  cmd_t                               cmd_root;
  cmd_t       [ NODES-1:0]            cmd_leaf;
  reply_t     [ NODES-1:0]            reply_leaf;
  reply_t                             reply_root;
  nstat_t     [ NODES-1:0]            nstat_leaf;
  nstat_t                             nstat_root;

  eunload_t                           eunload;
  ecredit_t                           ecredit;
  logic                               rec_valid;
  sw_record_t                         rec;

  logic                               accept_valid;
  logic                               accept_bank;
  logic       [       1:0]            framer_in_use;
  logic       [       1:0]            seq_in_use;
  logic       [       1:0]            egress_in_use;
  logic       [       1:0]            in_use;

  logic       [ NODES-1:0]            len_written;
  logic                               lencheck_start;
  logic                               lencheck_bank;
  logic       [ NODES-1:0]            lencheck_ok;

  assign in_use = framer_in_use | seq_in_use | egress_in_use;
  assign events = framer_events | seq_events | egress_events | sched_events;

  // --------------------------------------------------------------------------
  // Registers and configuration bus
  // --------------------------------------------------------------------------

  sw_regs #(
      .CFG      (CFG),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .cfg_req_t(cfg_req_t),
      .cfg_rsp_t(cfg_rsp_t)
  ) u_regs (
      .clk           (clk),
      .rst_n         (clk_rst_n),
      .apb_req       (apb_req),
      .apb_rsp       (apb_rsp),
      .tap_req       (tap_cfg_req),
      .tap_rsp       (tap_cfg_rsp),
      .cfg_req       (cfg_req),
      .cfg_rsp       (cfg_rsp),
      .events        (events),
      .locked        (locked),
      .prov          (prov),
      .hunt_expired  (hunt_expired),
      .pattern_open  (pattern_open),
      .capture_active(capture_active),
      .last_record   (last_record),
      .seq_window    (seq_window),
      .hunt_limit    (hunt_limit),
      .irq           (regs_irq)
  );

  // Only the addressed unit answers, the others drive zero
  always_comb begin
    mem_cfg_rsp = fuse_cfg_rsp;
    for (int g = 0; g < GROUPS; g++) mem_cfg_rsp = mem_cfg_rsp | bist_cfg_rsp[g];
  end

  assign cfg_rsp = sched_cfg_rsp | node_cfg_rsp | src_cfg_rsp | mem_cfg_rsp;
  assign irq     = regs_irq | src_irq | fuse_irq | (|bist_irq);

  sw_tap_cfg #(
      .CFG      (CFG),
      .cfg_req_t(cfg_req_t),
      .cfg_rsp_t(cfg_rsp_t)
  ) u_tap_cfg (
      .tck    (tck),
      .trst_n (tck_rst_n),
      .tms    (tms),
      .tdi    (tdi),
      .tdo    (tdo),
      .tdo_en (tdo_en),
      .clk    (clk),
      .rst_n  (clk_rst_n),
      .cfg_req(tap_cfg_req),
      .cfg_rsp(tap_cfg_rsp)
  );

  sw_slot_sched #(
      .CFG      (CFG),
      .bank_t   (bank_t),
      .nmap_t   (nmap_t),
      .cfg_req_t(cfg_req_t),
      .cfg_rsp_t(cfg_rsp_t)
  ) u_slot_sched (
      .clk           (clk),
      .rst_n         (clk_rst_n),
      .cfg_req       (cfg_req),
      .cfg_rsp       (sched_cfg_rsp),
      .bank          (bank),
      .nmap          (nmap),
      .in_use        (in_use),
      .accept_valid  (accept_valid),
      .accept_bank   (accept_bank),
      .len_written   (|len_written),
      .lencheck_start(lencheck_start),
      .lencheck_bank (lencheck_bank),
      .lencheck_ok   (lencheck_ok),
      .events        (sched_events)
  );

  // --------------------------------------------------------------------------
  // In-system source
  // --------------------------------------------------------------------------

  sw_axi_src #(
      .CFG      (CFG),
      .bank_t   (bank_t),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .cfg_req_t(cfg_req_t),
      .cfg_rsp_t(cfg_rsp_t)
  ) u_axi_src (
      .clk             (clk),
      .rst_n           (clk_rst_n),
      .axi_req         (axi_req),
      .axi_rsp         (axi_rsp),
      .bank            (bank),
      .hold            (capture_active),
      .pins_idle       (framer_idle),
      .pin_beat        (pkt_in_valid),
      .pins_framed     (framer_framed),
      .pins_framed_late(framer_framed_late),
      .pins_held       (framer_pin_state),
      .pins_cut        (pins_cut),
      .pins_off        (pins_off),
      .active          (src_active),
      .out_valid       (src_valid),
      .out_data        (src_data),
      .cfg_req         (cfg_req),
      .cfg_rsp         (src_cfg_rsp),
      .irq             (src_irq)
  );

  // Framer input select. Pins that were given up are not seen.
  assign framer_in_valid = src_active ? src_valid : (pkt_in_valid && !pins_off);
  assign framer_in_data  = src_active ? src_data : pkt_in_data;

  // --------------------------------------------------------------------------
  // Framer, sequencer and egress
  // --------------------------------------------------------------------------

  sw_framer #(
      .CFG      (CFG),
      .bank_t   (bank_t),
      .fstream_t(fstream_t)
  ) u_framer (
      .clk         (clk),
      .rst_n       (clk_rst_n),
      .in_valid    (framer_in_valid),
      .in_data     (framer_in_data),
      .pins_cut    (pins_cut),
      .bank        (bank),
      .seq_window  (seq_window),
      .hunt_limit  (hunt_limit),
      .out         (fstream),
      .accept_valid(accept_valid),
      .accept_bank (accept_bank),
      .in_use      (framer_in_use),
      .locked      (locked),
      .prov        (prov),
      .hunt_expired(hunt_expired),
      .idle        (framer_idle),
      .framed      (framer_framed),
      .framed_late (framer_framed_late),
      .pin_state   (framer_pin_state),
      .events      (framer_events)
  );

  sw_shift_seq #(
      .CFG      (CFG),
      .bank_t   (bank_t),
      .fstream_t(fstream_t),
      .cmd_t    (cmd_t),
      .unload_t (unload_t),
      .nstat_t  (nstat_t),
      .ebeat_t  (ebeat_t),
      .eunload_t(eunload_t),
      .ecredit_t(ecredit_t)
  ) u_shift_seq (
      .clk           (clk),
      .rst_n         (clk_rst_n),
      .in            (fstream),
      .bank          (bank),
      .cmd           (cmd_root),
      .stat          (nstat_root),
      .ebeat         (ebeat),
      .eunload       (eunload),
      .ecredit       (ecredit),
      .egress_in_use (egress_in_use),
      .rec_valid     (rec_valid),
      .rec           (rec),
      .in_use        (seq_in_use),
      .pattern_open  (pattern_open),
      .capture_active(capture_active),
      .events        (seq_events)
  );

  sw_egress #(
      .CFG      (CFG),
      .ebeat_t  (ebeat_t),
      .eunload_t(eunload_t),
      .ecredit_t(ecredit_t),
      .reply_t  (reply_t)
  ) u_egress (
      .clk        (clk),
      .rst_n      (clk_rst_n),
      .in         (ebeat),
      .unload     (eunload),
      .reply      (reply_root),
      .credit     (ecredit),
      .rec_valid  (rec_valid),
      .rec        (rec),
      .out_valid  (pkt_out_valid),
      .out_data   (pkt_out_data),
      .in_use     (egress_in_use),
      .last_record(last_record),
      .events     (egress_events)
  );

  // --------------------------------------------------------------------------
  // Distribution and merge trees
  // --------------------------------------------------------------------------

  sw_tree_fanout #(
      .T     (cmd_t),
      .LEVELS(LEVELS),
      .LEAVES(NODES)
  ) u_cmd_tree (
      .clk  (clk),
      .rst_n(clk_rst_n),
      .root (cmd_root),
      .leaf (cmd_leaf)
  );

  sw_tree_fanout #(
      .T     (cfg_req_t),
      .LEVELS(LEVELS),
      .LEAVES(NODES)
  ) u_cfg_tree (
      .clk  (clk),
      .rst_n(clk_rst_n),
      .root (cfg_req),
      .leaf (node_cfg_req)
  );

  sw_tree_merge #(
      .WIDTH (REPLY_W),
      .LEVELS(LEVELS),
      .LEAVES(NODES)
  ) u_reply_tree (
      .clk  (clk),
      .rst_n(clk_rst_n),
      .leaf (reply_leaf),
      .root (reply_root)
  );

  sw_tree_merge #(
      .WIDTH (NSTAT_W),
      .LEVELS(LEVELS),
      .LEAVES(NODES)
  ) u_nstat_tree (
      .clk  (clk),
      .rst_n(clk_rst_n),
      .leaf (nstat_leaf),
      .root (nstat_root)
  );

  sw_tree_merge #(
      .WIDTH (CFGRSP_W),
      .LEVELS(LEVELS),
      .LEAVES(NODES)
  ) u_cfg_rsp_tree (
      .clk  (clk),
      .rst_n(clk_rst_n),
      .leaf (node_cfg_rsp_leaf),
      .root (node_cfg_rsp)
  );

  // --------------------------------------------------------------------------
  // Scan nodes
  // --------------------------------------------------------------------------

  for (genvar n = 0; n < NODES; n++) begin : g_node
    sw_node #(
        .CFG       (CFG),
        .INDEX     (n),
        .cmd_t     (cmd_t),
        .nstat_t   (nstat_t),
        .unload_t  (unload_t),
        .reply_t   (reply_t),
        .bank_t    (bank_t),
        .nmap_t    (nmap_t),
        .core_req_t(core_req_t),
        .core_rsp_t(core_rsp_t),
        .cfg_req_t (cfg_req_t),
        .cfg_rsp_t (cfg_rsp_t)
    ) u_node (
        .clk           (clk),
        .rst_n         (clk_rst_n),
        .cmd           (cmd_leaf[n]),
        .bank          (bank),
        .nmap          ({nmap[1][n], nmap[0][n]}),
        .core_req      (core_req[n]),
        .core_rsp      (core_rsp[n]),
        .stat          (nstat_leaf[n]),
        .reply         (reply_leaf[n]),
        .cfg_req       (node_cfg_req[n]),
        .cfg_rsp       (node_cfg_rsp_leaf[n]),
        .any_in_use    (|in_use),
        .len_written   (len_written[n]),
        .lencheck_start(lencheck_start),
        .lencheck_bank (lencheck_bank),
        .lencheck_ok   (lencheck_ok[n])
    );
  end

  // --------------------------------------------------------------------------
  // Fuse controller
  // --------------------------------------------------------------------------

  logic [GROUPS-1:0]            fuse_rec_valid;
  logic [GROUPS-1:0]            fuse_rec_ready;
  logic [ MEM_W-1:0]            fuse_rec_mem;
  logic [       1:0]            fuse_rec_elem;
  logic [ ROW_W-1:0]            fuse_rec_addr;
  logic                         collect_start;
  logic [GROUPS-1:0]            collect_busy;
  logic [GROUPS-1:0]            col_valid;
  logic [GROUPS-1:0]            col_ready;
  logic [GROUPS-1:0][MEM_W-1:0] col_mem;
  logic [GROUPS-1:0][      1:0] col_elem;
  logic [GROUPS-1:0][ROW_W-1:0] col_addr;
  logic [GROUPS-1:0]            group_transparent;
  logic                         fuse_loading;

  // A load runs from reset until load_done rises
  assign fuse_loading = !repair_done;

  sw_fuse_ctrl #(
      .CFG       (CFG),
      .fuse_req_t(fuse_req_t),
      .fuse_rsp_t(fuse_rsp_t),
      .cfg_req_t (cfg_req_t),
      .cfg_rsp_t (cfg_rsp_t)
  ) u_fuse_ctrl (
      .clk             (clk),
      .rst_n           (clk_rst_n),
      .fuse_req        (fuse_req),
      .fuse_rsp        (fuse_rsp),
      .rec_valid       (fuse_rec_valid),
      .rec_ready       (fuse_rec_ready),
      .rec_mem         (fuse_rec_mem),
      .rec_elem        (fuse_rec_elem),
      .rec_addr        (fuse_rec_addr),
      .collect_start   (collect_start),
      .collect_busy    (collect_busy),
      .col_valid       (col_valid),
      .col_ready       (col_ready),
      .col_mem         (col_mem),
      .col_elem        (col_elem),
      .col_addr        (col_addr),
      .cfg_req         (cfg_req),
      .cfg_rsp         (fuse_cfg_rsp),
      .transparent_busy(|group_transparent),
      .load_done       (repair_done),
      .load_fail       (repair_fail),
      .irq             (fuse_irq)
  );

  // --------------------------------------------------------------------------
  // BIST groups and repair chains
  // --------------------------------------------------------------------------

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    repair_t [   MEMS-1:0]            chain_repair;
    logic                             chain_busy;
    logic    [        1:0]            group_valid;
    logic    [        1:0]            group_ready;
    logic    [        1:0][MEM_W-1:0] group_mem;
    logic    [        1:0][      1:0] group_elem;
    logic    [        1:0]            group_enable;
    logic    [        1:0][ROW_W-1:0] group_addr;
    logic    [WRITERS-1:0]            wr_valid;
    logic    [WRITERS-1:0]            wr_ready;
    logic    [WRITERS-1:0][MEM_W-1:0] wr_mem;
    logic    [WRITERS-1:0][      1:0] wr_elem;
    logic    [WRITERS-1:0]            wr_enable;
    logic    [WRITERS-1:0][ROW_W-1:0] wr_addr;

    sw_bist_group #(
        .CFG      (CFG),
        .GROUP    (g),
        .mem_req_t(mem_req_t),
        .mem_rsp_t(mem_rsp_t),
        .repair_t (repair_t),
        .cfg_req_t(cfg_req_t),
        .cfg_rsp_t(cfg_rsp_t)
    ) u_bist_group (
        .clk             (clk),
        .rst_n           (clk_rst_n),
        .mem_req         (mem_req[g*MEMS+:MEMS]),
        .mem_rsp         (mem_rsp[g*MEMS+:MEMS]),
        .repair          (chain_repair),
        .chain_busy      (chain_busy),
        .fuse_loading    (fuse_loading),
        .transparent_busy(group_transparent[g]),
        .rec_valid       (group_valid),
        .rec_ready       (group_ready),
        .rec_mem         (group_mem),
        .rec_elem        (group_elem),
        .rec_enable      (group_enable),
        .rec_addr        (group_addr),
        .cfg_req         (cfg_req),
        .cfg_rsp         (bist_cfg_rsp[g]),
        .done_irq        (bist_irq[g])
    );

    // Writers by priority: fuse controller, analysis, registers
    assign wr_valid          = {group_valid[1], group_valid[0], fuse_rec_valid[g]};
    assign wr_mem            = {group_mem[1], group_mem[0], fuse_rec_mem};
    assign wr_elem           = {group_elem[1], group_elem[0], fuse_rec_elem};
    assign wr_enable         = {group_enable[1], group_enable[0], 1'b1};
    assign wr_addr           = {group_addr[1], group_addr[0], fuse_rec_addr};
    assign group_ready       = wr_ready[2:1];
    assign fuse_rec_ready[g] = wr_ready[0];

    sw_repair_chain #(
        .CFG     (CFG),
        .repair_t(repair_t),
        .WRITERS (WRITERS)
    ) u_repair_chain (
        .clk          (clk),
        .rst_n        (clk_rst_n),
        .wr_valid     (wr_valid),
        .wr_ready     (wr_ready),
        .wr_mem       (wr_mem),
        .wr_elem      (wr_elem),
        .wr_enable    (wr_enable),
        .wr_addr      (wr_addr),
        .busy         (chain_busy),
        .collect_start(collect_start),
        .collect_busy (collect_busy[g]),
        .col_valid    (col_valid[g]),
        .col_ready    (col_ready[g]),
        .col_mem      (col_mem[g]),
        .col_elem     (col_elem[g]),
        .col_addr     (col_addr[g]),
        .repair       (chain_repair)
    );

    assign repair[g*MEMS+:MEMS] = chain_repair;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_out_known :
  assert property (@(posedge clk) disable iff (!clk_rst_n) !$isunknown(pkt_out_valid));
  a_no_pin_beat_off :
  assert property (@(posedge clk) disable iff (!clk_rst_n)
      (pins_off || src_active) && framer_in_valid |-> src_active && src_valid);
  a_core_quiet_in_reset :
  assert property (@(posedge clk) !clk_rst_n |-> core_req == '0);
  logic [GROUPS-1:0] bist_ready;

  for (genvar g = 0; g < GROUPS; g++) begin : g_bist_ready
    assign bist_ready[g] = bist_cfg_rsp[g].ready;
  end

  a_one_bus_answer :
  assert property (@(posedge clk) disable iff (!clk_rst_n) $onehot0(
      {sched_cfg_rsp.ready, node_cfg_rsp.ready, src_cfg_rsp.ready, fuse_cfg_rsp.ready, bist_ready}
  ));
  a_mem_quiet_in_reset :
  assert property (@(posedge clk) !clk_rst_n |-> !(|mem_req));
  a_load_apart_from_transparent :
  assert property (@(posedge clk) disable iff (!clk_rst_n) !(fuse_loading && (|group_transparent)));
  a_repair_done_not_in_reset :
  assert property (@(posedge clk) !clk_rst_n |-> !repair_done);
`endif

endmodule
