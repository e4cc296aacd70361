// ============================================================================
// sw_slot_sched.sv : slot map banks and their validation
// ============================================================================

module sw_slot_sched #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    parameter type bank_t = sw_build_pkg::bank_t,
    parameter type nmap_t = sw_build_pkg::nmap_t,
    parameter type xmask_wr_t = sw_build_pkg::xmask_wr_t,
    parameter type cfg_req_t = sw_pkg::sw_cfg_req_t,
    parameter type cfg_rsp_t = sw_pkg::sw_cfg_rsp_t,
    localparam int unsigned NODES = CFG.num_nodes
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  cfg_req_t                                  cfg_req,
    output cfg_rsp_t                                  cfg_rsp,
    output bank_t              [      1:0]            bank,
    output nmap_t              [      1:0][NODES-1:0] nmap,
    output xmask_wr_t                                 xmask_wr,
    input  logic               [      1:0]            in_use,
    input  logic                                      accept_valid,
    input  logic                                      accept_bank,
    input  logic                                      len_written,
    output logic                                      lencheck_start,
    output logic                                      lencheck_bank,
    input  logic               [NODES-1:0]            lencheck_ok,
    output sw_pkg::sw_events_t                        events
);

  import sw_pkg::*;

  localparam int unsigned NODE_W = (NODES > 1) ? $clog2(NODES) : 1;
  localparam int unsigned PHASE_W = $clog2(CFG.packet_max);
  localparam int unsigned PLEN_W = PHASE_W + 1;
  localparam int unsigned CCOUNT_W = $clog2(CFG.max_chains) + 1;
  localparam int unsigned CH_MAX = CFG.max_channels;
  localparam int unsigned FIELD_W = 13;
  localparam int unsigned NCOUNT_W = 7;
  localparam int unsigned SLOT_W = FIELD_W + 2;
  localparam int unsigned SIZE_W = NCOUNT_W + 2;
  localparam int unsigned LEN_WAIT = CFG.max_chains + 4;
  localparam int unsigned WAIT_W = $clog2(LEN_WAIT + 1);

  // Register offsets inside the window
  localparam logic [11:0] OFF_P = 12'h000;
  localparam logic [11:0] OFF_L = 12'h004;
  localparam logic [11:0] OFF_LIMIT = 12'h008;
  localparam logic [11:0] OFF_NODE_MAP = 12'h100;
  localparam logic [11:0] OFF_XMASK = 12'h200;
  localparam logic [11:0] OFF_BANK_CTRL = 12'h800;
  localparam logic [11:0] OFF_BANK_STATUS = 12'h804;
  localparam logic [7:0] WINDOW = 8'h01;

  typedef enum logic [3:0] {
    ERR_NONE     = 4'd0,
    ERR_PLEN     = 4'd1,
    ERR_PATLEN   = 4'd2,
    ERR_COUNT    = 4'd3,
    ERR_SLOT     = 4'd4,
    ERR_OVERLAP  = 4'd5,
    ERR_CHAIN    = 4'd6,
    ERR_CHANNELS = 4'd7,
    ERR_OUTPUTS  = 4'd8
  } err_e;

  typedef enum logic [1:0] {
    V_IDLE,
    V_LEN,
    V_NODES
  } vstate_e;

  typedef struct packed {
    logic                enable;
    logic                compare;
    logic                compress;
    logic [3:0]          channels;
    logic [1:0]          qlog;
    logic [NCOUNT_W-1:0] count;
    logic [FIELD_W-1:0]  offset;
  } map_reg_t;

  // --------------------------------------------------------------------------
  // Bank registers
  // --------------------------------------------------------------------------

  logic     [       1:0][    FIELD_W-1:0] reg_p;
  logic     [       1:0][SW_PATLEN_W-1:0] reg_l;
  logic     [       1:0][ SW_COUNT_W-1:0] reg_limit;
  map_reg_t [       1:0][      NODES-1:0] reg_map;
  logic     [       1:0]                  valid;
  logic     [       1:0]                  busy;
  logic     [       1:0]                  stale;
  err_e     [       1:0]                  err;
  logic     [       1:0][     NODE_W-1:0] err_node;

  // --------------------------------------------------------------------------
  // Address decode
  // --------------------------------------------------------------------------

  logic                                   hit;
  logic                                   take;
  logic     [      11:0]                  offset;
  logic                                   in_bank;
  logic                                   req_bank;
  logic     [       9:0]                  local_off;
  logic                                   is_p;
  logic                                   is_l;
  logic                                   is_limit;
  logic                                   is_map;
  logic                                   is_xmask;
  logic                                   is_ctrl;
  logic                                   is_status;
  logic     [       7:0]                  map_index;
  logic     [NODE_W-1:0]                  map_node;
  map_reg_t                               map_old;
  logic     [       5:0]                  xmask_index;
  logic     [NODE_W-1:0]                  xmask_node;
  logic                                   xmask_half;
  logic                                   node_read;
  logic                                   mapped;
  logic     [      31:0]                  mask;
  logic     [      31:0]                  rdata;
  logic     [      31:0]                  wval;
  logic     [      31:0]                  old;
  logic                                   bank_locked;
  logic     [       1:0]                  commit_req;
  logic                                   commit_refused;
  logic                                   write_ok;
  logic                                   error;

  assign hit         = cfg_req.valid && (cfg_req.addr[19:12] == WINDOW);
  assign take        = hit && !cfg_rsp.ready && !node_read;
  assign offset      = cfg_req.addr[11:0];
  assign in_bank     = (offset[11] == 1'b0);
  assign req_bank    = offset[10];
  assign local_off   = offset[9:0];
  assign map_index   = 8'(local_off[9:2] - OFF_NODE_MAP[9:2]);
  assign map_node    = NODE_W'(map_index);
  assign xmask_index = local_off[8:3];
  assign xmask_node  = NODE_W'(xmask_index);
  assign xmask_half  = local_off[2];

  always_comb begin
    is_p = in_bank && (local_off == OFF_P[9:0]);
    is_l = in_bank && (local_off == OFF_L[9:0]);
    is_limit = in_bank && (local_off == OFF_LIMIT[9:0]);
    is_map    = in_bank && (local_off[9:8] == OFF_NODE_MAP[9:8]) && (local_off[1:0] == 2'b00) &&
        (map_index < 8'(NODES));
    is_xmask = in_bank && (local_off[9] == OFF_XMASK[9]) && (local_off[1:0] == 2'b00) &&
        (xmask_index < 6'(NODES));
    is_ctrl = (offset == OFF_BANK_CTRL);
    is_status = (offset == OFF_BANK_STATUS);
    mapped = (offset[1:0] == 2'b00) &&
        (is_p || is_l || is_limit || is_map || is_xmask || is_ctrl || is_status);
  end

  // The X-masks are held in the nodes, so the addressed node answers a read
  // of XMASK_LO or XMASK_HI and the scheduler stays silent. Writes are still
  // decided and answered here.
  assign node_read = hit && !cfg_req.write && is_xmask;

  always_comb begin
    for (int i = 0; i < 4; i++) mask[8*i+:8] = {8{cfg_req.strb[i]}};
  end

  // The node index of an unmapped offset can pass the last node, so the map
  // entry is selected by decode to keep the read inside the array.
  always_comb begin
    map_old = '0;
    for (int n = 0; n < NODES; n++) begin
      if (map_node == NODE_W'(n)) map_old = reg_map[req_bank][n];
    end
  end

  always_comb begin
    old = '0;
    if (is_p) old = 32'(reg_p[req_bank]);
    if (is_l) old = 32'(reg_l[req_bank]);
    if (is_limit) old = 32'(reg_limit[req_bank]);
    if (is_map) begin
      old[FIELD_W-1:0] = map_old.offset;
      old[22:16]       = map_old.count;
      old[23]          = map_old.compress;
      old[27:24]       = map_old.channels;
      old[29:28]       = map_old.qlog;
      old[30]          = map_old.compare;
      old[31]          = map_old.enable;
    end
  end

  always_comb begin
    rdata = old;
    if (is_status) begin
      rdata        = '0;
      rdata[1:0]   = valid;
      rdata[3:2]   = busy;
      rdata[5:4]   = in_use;
      rdata[11:8]  = err[0];
      rdata[15:12] = err[1];
      rdata[21:16] = 6'(err_node[0]);
      rdata[29:24] = 6'(err_node[1]);
    end
  end

  assign wval = (old & ~mask) | (cfg_req.wdata & mask);

  always_comb begin
    bank_locked = in_use[req_bank] || busy[req_bank] || (accept_valid && (accept_bank == req_bank));
    commit_req = cfg_req.wdata[1:0];
    commit_refused = 1'b0;
    for (int b = 0; b < 2; b++) begin
      if (commit_req[b] && (in_use[b] || busy[b] || (accept_valid && (accept_bank == 1'(b)))))
        commit_refused = 1'b1;
    end
    error    = 1'b0;
    write_ok = 1'b0;
    if (!mapped) begin
      error = 1'b1;
    end else if (cfg_req.write) begin
      if (is_status) error = 1'b1;
      else if (is_ctrl) error = commit_refused;
      else error = bank_locked;
      write_ok = !error;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_rsp <= '0;
    end else begin
      cfg_rsp <= '0;
      if (take) begin
        cfg_rsp.ready <= 1'b1;
        cfg_rsp.err   <= error;
        cfg_rsp.rdata <= (cfg_req.write || error) ? '0 : rdata;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Register writes
  // --------------------------------------------------------------------------

  logic bank_write;
  logic commit_write;

  assign bank_write   = take && cfg_req.write && write_ok && in_bank;
  assign commit_write = take && cfg_req.write && write_ok && is_ctrl;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_p     <= '0;
      reg_l     <= '0;
      reg_limit <= '0;
      reg_map   <= '0;
    end else if (bank_write) begin
      if (is_p) reg_p[req_bank] <= wval[FIELD_W-1:0];
      if (is_l) reg_l[req_bank] <= wval[SW_PATLEN_W-1:0];
      if (is_limit) reg_limit[req_bank] <= wval[SW_COUNT_W-1:0];
      if (is_map) begin
        reg_map[req_bank][map_node].offset   <= wval[FIELD_W-1:0];
        reg_map[req_bank][map_node].count    <= wval[22:16];
        reg_map[req_bank][map_node].compress <= wval[23];
        reg_map[req_bank][map_node].channels <= wval[27:24];
        reg_map[req_bank][map_node].qlog     <= wval[29:28];
        reg_map[req_bank][map_node].compare  <= wval[30];
        reg_map[req_bank][map_node].enable   <= wval[31];
      end
    end
  end

  // --------------------------------------------------------------------------
  // X-mask write bus
  // --------------------------------------------------------------------------

  // An accepted X-mask write goes to every node from this register, in the
  // cycle of the answer, and the node of the index applies the strobes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xmask_wr <= '0;
    end else begin
      xmask_wr.valid <= bank_write && is_xmask;
      if (bank_write && is_xmask) begin
        xmask_wr.node <= xmask_node;
        xmask_wr.bank <= req_bank;
        xmask_wr.half <= xmask_half;
        xmask_wr.strb <= cfg_req.strb;
        xmask_wr.data <= cfg_req.wdata;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Validation
  // --------------------------------------------------------------------------

  vstate_e                             vstate;
  logic                                vbank;
  logic    [  WAIT_W-1:0]              wait_count;
  logic    [  NODE_W-1:0]              vnode;
  logic    [   NODES-1:0]              len_ok;
  logic    [   NODES-1:0]              others_hit;
  logic    [   NODES-1:0]              slot_used;
  logic    [   NODES-1:0][ SLOT_W-1:0] slot_end;
  logic    [   NODES-1:0][FIELD_W-1:0] slot_start;
  logic    [   NODES-1:0][ SIZE_W-1:0] slot_size;
  logic    [   NODES-1:0]              slot_channels_bad;
  logic    [   NODES-1:0]              slot_outputs_bad;
  logic    [  SLOT_W-1:0]              own_end;
  logic                                own_enable;
  logic    [NCOUNT_W-1:0]              own_count;
  logic    [ FIELD_W-1:0]              own_offset;
  logic                                own_channels_bad;
  logic                                own_outputs_bad;
  logic                                own_len_ok;
  logic                                bank_rules_ok;
  err_e                                bank_code;
  err_e                                node_code;
  logic                                pass_done;
  logic                                finish;
  err_e                                finish_code;

  assign bank_rules_ok = (bank_code == ERR_NONE);

  always_comb begin
    if ((reg_p[vbank] < FIELD_W'(CFG.bus_width)) || (reg_p[vbank] > FIELD_W'(CFG.packet_max)))
      bank_code = ERR_PLEN;
    else if (reg_l[vbank] == '0) bank_code = ERR_PATLEN;
    else bank_code = ERR_NONE;
  end

  map_reg_t [NODES-1:0] vmap;

  assign vmap = reg_map[vbank];

  // Slot width S of the entry's mode
  function automatic logic [SIZE_W-1:0] slot_width(logic compress, logic compare,
                                                   logic [3:0] channels, logic [1:0] qlog,
                                                   logic [NCOUNT_W-1:0] count);
    logic [4:0] outputs;
    outputs = 5'd1 << qlog;
    unique case ({
      compress, compare
    })
      2'b00:   slot_width = SIZE_W'(count);
      2'b01:   slot_width = SIZE_W'(count) + SIZE_W'({count, 1'b0});
      2'b10:   slot_width = (5'(channels) > outputs) ? SIZE_W'(channels) : SIZE_W'(outputs);
      default: slot_width = SIZE_W'(channels) + SIZE_W'({outputs, 1'b0});
    endcase
  endfunction

  // Slots and compression rules of every node are registered to keep the
  // adders off the checks of one node per cycle, and the slot end takes a
  // second stage to keep the mode mux apart from its adder. They are current
  // when read, because a bank is never written while it is validated and the
  // node pass starts LEN_WAIT cycles after vbank is set. A compressed slot is
  // never empty, even with a chain count of zero.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_used         <= '0;
      slot_start        <= '0;
      slot_size         <= '0;
      slot_end          <= '0;
      slot_channels_bad <= '0;
      slot_outputs_bad  <= '0;
    end else begin
      for (int n = 0; n < NODES; n++) begin
        slot_used[n] <= vmap[n].enable && (vmap[n].compress || (vmap[n].count != '0));
        slot_start[n] <= vmap[n].offset;
        slot_size[n] <= slot_width(
            vmap[n].compress, vmap[n].compare, vmap[n].channels, vmap[n].qlog, vmap[n].count
        );
        slot_end[n] <= SLOT_W'(slot_start[n]) + SLOT_W'(slot_size[n]);
        slot_channels_bad[n] <= vmap[n].compress &&
            ((vmap[n].channels == '0) || (32'(vmap[n].channels) > CH_MAX));
        slot_outputs_bad[n] <= vmap[n].compress &&
            (((32'd1 << vmap[n].qlog) > CH_MAX) || ((NCOUNT_W'(1) << vmap[n].qlog) > vmap[n].count));
      end
    end
  end

  // The checked node's map and slot are picked a cycle ahead, for vnode + 1
  // or for node 0 before the pass, so the node mux is not in series with the
  // overlap compares. Picked by decode, because vnode is wider than the node
  // range.
  logic [NODE_W-1:0] pick_node;

  assign pick_node = (vstate == V_NODES) ? vnode + 1'b1 : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_enable       <= 1'b0;
      own_count        <= '0;
      own_offset       <= '0;
      own_end          <= '0;
      own_channels_bad <= 1'b0;
      own_outputs_bad  <= 1'b0;
    end else begin
      own_enable       <= 1'b0;
      own_count        <= '0;
      own_offset       <= '0;
      own_end          <= '0;
      own_channels_bad <= 1'b0;
      own_outputs_bad  <= 1'b0;
      for (int n = 0; n < NODES; n++) begin
        if (pick_node == NODE_W'(n)) begin
          own_enable       <= reg_map[vbank][n].enable;
          own_count        <= reg_map[vbank][n].count;
          own_offset       <= slot_start[n];
          own_end          <= slot_end[n];
          own_channels_bad <= slot_channels_bad[n];
          own_outputs_bad  <= slot_outputs_bad[n];
        end
      end
    end
  end

  always_comb begin
    own_len_ok = 1'b0;
    for (int n = 0; n < NODES; n++) begin
      if (vnode == NODE_W'(n)) own_len_ok = len_ok[n];
    end

    for (int n = 0; n < NODES; n++) begin
      others_hit[n] = slot_used[n] && (NODE_W'(n) != vnode) &&
          (SLOT_W'(own_offset) < slot_end[n]) &&
          (SLOT_W'(slot_start[n]) < own_end);
    end
  end

  always_comb begin
    node_code = ERR_NONE;
    if (own_enable) begin
      if ((own_count == '0) || (own_count > NCOUNT_W'(CFG.max_chains))) node_code = ERR_COUNT;
      else if (own_channels_bad) node_code = ERR_CHANNELS;
      else if (own_outputs_bad) node_code = ERR_OUTPUTS;
      else if (own_end > SLOT_W'(reg_p[vbank])) node_code = ERR_SLOT;
      else if (|others_hit) node_code = ERR_OVERLAP;
      else if (!own_len_ok) node_code = ERR_CHAIN;
    end
  end

  assign pass_done = (vnode == NODE_W'(NODES - 1));

  always_comb begin
    finish      = 1'b0;
    finish_code = ERR_NONE;
    if ((vstate == V_LEN) && (wait_count == '0) && !bank_rules_ok) begin
      finish      = 1'b1;
      finish_code = bank_code;
    end
    if ((vstate == V_NODES) && ((node_code != ERR_NONE) || pass_done)) begin
      finish      = 1'b1;
      finish_code = node_code;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vstate         <= V_IDLE;
      vbank          <= 1'b0;
      wait_count     <= '0;
      vnode          <= '0;
      len_ok         <= '0;
      valid          <= '0;
      busy           <= '0;
      stale          <= '0;
      err            <= {ERR_NONE, ERR_NONE};
      err_node       <= '0;
      lencheck_start <= 1'b0;
      lencheck_bank  <= 1'b0;
      events         <= '0;
    end else begin
      lencheck_start <= 1'b0;
      events         <= '0;

      if (bank_write) valid[req_bank] <= 1'b0;
      if (commit_write) begin
        for (int b = 0; b < 2; b++) begin
          if (commit_req[b]) begin
            busy[b]  <= 1'b1;
            valid[b] <= 1'b0;
            stale[b] <= 1'b0;
            err[b]   <= ERR_NONE;
          end
        end
      end

      unique case (vstate)
        V_IDLE: begin
          if (busy[0] || busy[1]) begin
            vbank          <= !busy[0];
            vstate         <= V_LEN;
            wait_count     <= '0;
            lencheck_start <= 1'b1;
            lencheck_bank  <= !busy[0];
          end
        end
        V_LEN: begin
          if (!finish) begin
            if (wait_count == WAIT_W'(LEN_WAIT)) begin
              len_ok <= lencheck_ok;
              vnode  <= '0;
              vstate <= V_NODES;
            end else begin
              wait_count <= wait_count + 1'b1;
            end
          end
        end
        V_NODES: begin
          if (!finish) vnode <= vnode + 1'b1;
        end
        default: vstate <= V_IDLE;
      endcase

      if (finish) begin
        vstate           <= V_IDLE;
        busy[vbank]      <= 1'b0;
        err[vbank]       <= finish_code;
        err_node[vbank]  <= (vstate == V_NODES) ? vnode : '0;
        valid[vbank]     <= (finish_code == ERR_NONE) && !stale[vbank] && !len_written;
        events.bank_done <= 1'b1;
      end

      // A chain length written during validation leaves the bank invalid
      if (len_written) begin
        valid <= '0;
        for (int b = 0; b < 2; b++) if (busy[b]) stale[b] <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Bank outputs
  // --------------------------------------------------------------------------

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank[b]        = '0;
      bank[b].valid  = valid[b];
      bank[b].plen   = PLEN_W'(reg_p[b]);
      bank[b].patlen = reg_l[b];
      bank[b].limit  = reg_limit[b];
      for (int n = 0; n < NODES; n++) begin
        nmap[b][n]          = '0;
        nmap[b][n].enable   = reg_map[b][n].enable;
        nmap[b][n].compare  = reg_map[b][n].compare;
        nmap[b][n].compress = reg_map[b][n].compress;
        nmap[b][n].channels = reg_map[b][n].channels;
        nmap[b][n].qlog     = reg_map[b][n].qlog;
        nmap[b][n].count    = CCOUNT_W'(reg_map[b][n].count);
        nmap[b][n].offset   = PHASE_W'(reg_map[b][n].offset);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_one_cycle_ready :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_rsp.ready |=> !cfg_rsp.ready);
  a_quiet_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_rsp.ready |-> cfg_rsp == '0);
  a_no_write_in_use :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_write |-> !in_use[req_bank] && !(accept_valid && accept_bank == req_bank));
  a_valid_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !(valid[0] && busy[0]) &&
                                                        !(valid[1] && busy[1]));
  a_no_write_in_validation :
  assert property (@(posedge clk) disable iff (!rst_n) bank_write |-> !busy[req_bank]);
  a_xmask_write_clears_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    xmask_wr.valid |-> !valid[xmask_wr.bank] && !busy[xmask_wr.bank]);
  a_validation_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    vstate == V_NODES |-> vnode < NODE_W'(NODES));

  // Rules 4, 7 and 8 in every valid bank, from the registers themselves
  logic [1:0] valid_compress_broken;
  logic [1:0] valid_slot_outside;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      valid_compress_broken[b] = 1'b0;
      valid_slot_outside[b]    = 1'b0;
      for (int n = 0; n < NODES; n++) begin
        if (reg_map[b][n].enable && reg_map[b][n].compress &&
            ((reg_map[b][n].channels == '0) || (32'(reg_map[b][n].channels) > CH_MAX) ||
             ((32'd1 << reg_map[b][n].qlog) > CH_MAX) ||
             ((32'd1 << reg_map[b][n].qlog) > 32'(reg_map[b][n].count))))
          valid_compress_broken[b] = 1'b1;
        if (reg_map[b][n].enable && (SLOT_W'(reg_map[b][n].offset) + SLOT_W'(slot_width(
                reg_map[b][n].compress,
                reg_map[b][n].compare,
                reg_map[b][n].channels,
                reg_map[b][n].qlog,
                reg_map[b][n].count
            )) > SLOT_W'(reg_p[b])))
          valid_slot_outside[b] = 1'b1;
      end
    end
  end

  a_valid_compress_rules :
  assert property (@(posedge clk) disable iff (!rst_n) !(valid[0] && valid_compress_broken[0]) &&
                                                        !(valid[1] && valid_compress_broken[1]));
  a_valid_slots_inside :
  assert property (@(posedge clk) disable iff (!rst_n) !(valid[0] && valid_slot_outside[0]) &&
                                                        !(valid[1] && valid_slot_outside[1]));
  a_err_code_defined :
  assert property (@(posedge clk) disable iff (!rst_n) err[0] <= ERR_OUTPUTS &&
                                                        err[1] <= ERR_OUTPUTS);
  a_lencheck_result_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    vstate == V_LEN && wait_count == WAIT_W'(LEN_WAIT) |-> !$isunknown(
      lencheck_ok
  ));
`endif

endmodule
