// ============================================================================
// tb_bist.sv : BIST group unit testbench top
// ============================================================================

module tb_bist;

  import sw_pkg::*;
  import tb_bist_pkg::*;

  localparam sw_cfg_t CFG = sw_build_pkg::SW_CFG;
  localparam int unsigned MEMS = CFG.mems_per_group;
  localparam int unsigned MEM_W = $clog2(MEMS);

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  bist_if #(.MEMS(MEMS)) vif (.clk(clk));

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------

  sw_mem_req_t [MEMS-1:0]                   mem_req;
  sw_mem_rsp_t [MEMS-1:0]                   mem_rsp;
  sw_mem_rsp_t [MEMS-1:0]                   model_rsp;
  logic        [MEMS-1:0]                   hold_ack;
  sw_repair_t  [MEMS-1:0]                   repair;
  logic                                     chain_busy;
  logic        [     1:0]                   group_valid;
  logic        [     1:0]                   group_ready;
  logic        [     1:0][       MEM_W-1:0] group_mem;
  logic        [     1:0][             1:0] group_elem;
  logic        [     1:0]                   group_enable;
  logic        [     1:0][SW_MEM_ROW_W-1:0] group_addr;
  logic        [     2:0]                   wr_valid;
  logic        [     2:0]                   wr_ready;
  logic        [     2:0][       MEM_W-1:0] wr_mem;
  logic        [     2:0][             1:0] wr_elem;
  logic        [     2:0]                   wr_enable;
  logic        [     2:0][SW_MEM_ROW_W-1:0] wr_addr;

  sw_bist_group #(
      .CFG      (CFG),
      .GROUP    (0),
      .mem_req_t(sw_mem_req_t),
      .mem_rsp_t(sw_mem_rsp_t),
      .repair_t (sw_repair_t),
      .cfg_req_t(sw_cfg_req_t),
      .cfg_rsp_t(sw_cfg_rsp_t)
  ) u_group (
      .clk       (clk),
      .rst_n     (vif.rst_n),
      .mem_req   (mem_req),
      .mem_rsp   (mem_rsp),
      .repair    (repair),
      .chain_busy(chain_busy),
      .fuse_loading(vif.fuse_loading),
      .transparent_busy(vif.transparent_busy),
      .rec_valid (group_valid),
      .rec_ready (group_ready),
      .rec_mem   (group_mem),
      .rec_elem  (group_elem),
      .rec_enable(group_enable),
      .rec_addr  (group_addr),
      .cfg_req   (vif.cfg_req),
      .cfg_rsp   (vif.cfg_rsp),
      .done_irq  (vif.done_irq)
  );

  // Writers in priority order: fuse controller, analysis, registers
  assign wr_valid = {group_valid[1], group_valid[0], vif.fuse_valid};
  assign wr_mem = {group_mem[1], group_mem[0], vif.fuse_mem};
  assign wr_elem = {group_elem[1], group_elem[0], vif.fuse_elem};
  assign wr_enable = {group_enable[1], group_enable[0], vif.fuse_enable};
  assign wr_addr = {group_addr[1], group_addr[0], vif.fuse_addr};
  assign group_ready = wr_ready[2:1];
  assign vif.fuse_ready = wr_ready[0];

  sw_repair_chain #(
      .CFG     (CFG),
      .repair_t(sw_repair_t),
      .WRITERS (3)
  ) u_chain (
      .clk          (clk),
      .rst_n        (vif.rst_n),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_mem       (wr_mem),
      .wr_elem      (wr_elem),
      .wr_enable    (wr_enable),
      .wr_addr      (wr_addr),
      .busy         (chain_busy),
      .collect_start(vif.collect_start),
      .collect_busy (vif.collect_busy),
      .col_valid    (vif.col_valid),
      .col_ready    (vif.col_ready),
      .col_mem      (vif.col_mem),
      .col_elem     (vif.col_elem),
      .col_addr     (vif.col_addr),
      .repair       (repair)
  );

  assign vif.repair = repair;

  // Register outputs that the group takes in, for the register checks
  assign vif.transparent = u_group.u_regs.transparent;
  assign vif.hold_limit  = u_group.u_regs.hold_limit;

  always @(posedge clk or negedge vif.rst_n) begin
    if (!vif.rst_n) begin
      vif.abort_count <= 0;
      vif.start_count <= 0;
    end else begin
      if (u_group.u_regs.abort) vif.abort_count <= vif.abort_count + 1;
      if (u_group.u_regs.start) vif.start_count <= vif.start_count + 1;
    end
  end

  for (genvar m = 0; m < MEMS; m++) begin : g_mem
    sw_mem_model #(
        .CFG      (CFG),
        .MEM_ID   (m),
        .mem_req_t(sw_mem_req_t),
        .mem_rsp_t(sw_mem_rsp_t),
        .repair_t (sw_repair_t)
    ) u_mem (
        .clk   (clk),
        .req   (mem_req[m]),
        .rsp   (model_rsp[m]),
        .repair(repair[m])
    );
    assign mem_rsp[m] = '{hold_ack: hold_ack[m], rdata: model_rsp[m].rdata};
  end

  // --------------------------------------------------------------------------
  // Functional owners
  // --------------------------------------------------------------------------

  // An owner answers hold after owner_delay cycles. It can also never raise
  // hold_ack, never drop it, or drop it owner_drop_after cycles after its rise.
  for (genvar m = 0; m < MEMS; m++) begin : g_owner
    int     wait_count;
    logic   hold_seen;
    longint raised_at;

    always @(posedge clk) begin
      hold_seen <= mem_req[m].hold;
      if (!vif.rst_n) begin
        hold_ack[m] <= (vif.owner_mode[m] == OWNER_STUCK);
        wait_count  <= 0;
      end else begin
        case (vif.owner_mode[m])
          OWNER_SILENT: hold_ack[m] <= 1'b0;
          OWNER_STUCK:  hold_ack[m] <= 1'b1;
          default: begin
            if (mem_req[m].hold != hold_ack[m]) begin
              if (wait_count >= vif.owner_delay) begin
                hold_ack[m] <= mem_req[m].hold;
                wait_count  <= 0;
                raised_at   <= vif.cycle;
              end else begin
                wait_count <= wait_count + 1;
              end
            end else if ((vif.owner_mode[m] == OWNER_DROP) && hold_ack[m] &&
                         (vif.cycle - raised_at >= 64'(vif.owner_drop_after))) begin
              hold_ack[m] <= 1'b0;
            end
          end
        endcase
      end
    end

    // Requests, writes and single idle cycles inside a hold
    always @(posedge clk) begin
      if (vif.rst_n) begin
        if (mem_req[m].intact) vif.intact_count[m]++;
        if (mem_req[m].hold && !hold_seen) vif.hold_count[m]++;
        if (mem_req[m].en) begin
          if (vif.request_count[m] == 0) vif.first_request[m] = longint'(vif.cycle);
          if (mem_req[m].hold && (vif.request_count[m] != 0) &&
              (longint'(vif.cycle) - vif.last_request[m] > 1)) begin
            vif.hole_count[m] += int'(longint'(vif.cycle) - vif.last_request[m] - 1);
          end
          vif.last_request[m] = longint'(vif.cycle);
          vif.request_count[m]++;
          if (mem_req[m].we) vif.write_count[m]++;
        end
      end
    end

    a_no_access_without_hold_ack :
    assert property (@(posedge clk) disable iff (!vif.rst_n)
        mem_req[m].hold && mem_req[m].en |-> $past(hold_ack[m]));
  end

  // --------------------------------------------------------------------------
  // Programmed spares
  // --------------------------------------------------------------------------

  // A record taken in cycle t reaches the repair port of memory m in cycle
  // t + m + 2.
  typedef struct {
    longint unsigned due;
    int              mem;
    int              elem;
    bit              enable;
    int              addr;
  } pending_t;

  pending_t pending[$];

  always @(posedge clk or negedge vif.rst_n) begin
    if (!vif.rst_n) begin
      vif.programmed <= '0;
      pending.delete();
      vif.cycle <= vif.cycle + 1;
    end else begin
      sw_repair_t [MEMS-1:0] next;
      pending_t              keep [$];
      next = vif.programmed;
      keep.delete();
      for (int w = 0; w < 3; w++) begin
        if (wr_valid[w] && wr_ready[w]) begin
          pending.push_back('{vif.cycle + 2 + 64'(wr_mem[w]), int'(wr_mem[w]), int'(wr_elem[w]),
                            wr_enable[w], int'(wr_addr[w])});
        end
      end
      foreach (pending[i]) begin
        if (pending[i].due == vif.cycle + 1) begin
          int m;
          m = pending[i].mem;
          case (pending[i].elem)
            0: begin
              next[m].row_en[0]   = pending[i].enable;
              next[m].row_addr[0] = pending[i].enable ? SW_MEM_ROW_W'(pending[i].addr) : '0;
            end
            1: begin
              next[m].row_en[1]   = pending[i].enable;
              next[m].row_addr[1] = pending[i].enable ? SW_MEM_ROW_W'(pending[i].addr) : '0;
            end
            2: begin
              next[m].col_en[0]   = pending[i].enable;
              next[m].col_addr[0] = pending[i].enable ? SW_MEM_COL_W'(pending[i].addr) : '0;
            end
            default: begin
              next[m].col_en[1]   = pending[i].enable;
              next[m].col_addr[1] = pending[i].enable ? SW_MEM_COL_W'(pending[i].addr) : '0;
            end
          endcase
        end else begin
          keep.push_back(pending[i]);
        end
      end
      pending = keep;
      vif.programmed <= next;
      vif.cycle <= vif.cycle + 1;
    end
  end

  // --------------------------------------------------------------------------
  // Invariant on every repair port
  // --------------------------------------------------------------------------

  for (genvar m = 0; m < MEMS; m++) begin : g_invariant
    for (genvar s = 0; s < SW_SPARES; s++) begin : g_spare
      a_row_spare_programmed :
      assert property (@(posedge clk) disable iff (!vif.rst_n)
          repair[m].row_en[s] |-> vif.programmed[m].row_en[s] &&
          (repair[m].row_addr[s] == vif.programmed[m].row_addr[s]));
      a_col_spare_programmed :
      assert property (@(posedge clk) disable iff (!vif.rst_n)
          repair[m].col_en[s] |-> vif.programmed[m].col_en[s] &&
          (repair[m].col_addr[s] == vif.programmed[m].col_addr[s]));
    end
    a_port_matches_records :
    assert property (@(posedge clk) disable iff (!vif.rst_n) repair[m] == vif.programmed[m]);
    a_port_clear_in_reset :
    assert property (@(posedge clk) !vif.rst_n |-> repair[m] == '0);
  end

  a_no_record_in_reset :
  assert property (@(posedge clk) !vif.rst_n |-> wr_ready == '0);

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------

  initial begin
    bist_env env;
    vif.cycle         = 0;
    // Reset falls after time zero so the asynchronous reset sees an edge
    vif.rst_n         = 1'b1;
    vif.cfg_req       = '0;
    vif.fuse_valid    = 1'b0;
    vif.fuse_mem      = '0;
    vif.fuse_elem     = '0;
    vif.fuse_enable   = 1'b0;
    vif.fuse_addr     = '0;
    vif.collect_start = 1'b0;
    vif.col_ready     = 1'b0;
    vif.fuse_loading  = 1'b0;
    vif.owner_delay   = 0;
    vif.owner_drop_after = 0;
    for (int m = 0; m < MEMS; m++) begin
      vif.owner_mode[m]    = OWNER_PROMPT;
      vif.intact_count[m]  = 0;
      vif.hold_count[m]    = 0;
      vif.request_count[m] = 0;
      vif.write_count[m]   = 0;
      vif.hole_count[m]    = 0;
    end
    env               = new(vif);
    #1 vif.rst_n = 1'b0;
    env.run();
    $display("%0d passed, %0d failed", env.passed, env.failed);
    if (env.failed != 0) $fatal(1, "BIST group unit testbench failed");
    $finish;
  end

endmodule
