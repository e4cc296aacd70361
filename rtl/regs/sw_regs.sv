// ============================================================================
// sw_regs.sv : APB4 completer, bus arbiter and global registers
// ============================================================================

module sw_regs #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    parameter type apb_req_t = sw_pkg::sw_apb_req_t,
    parameter type apb_rsp_t = sw_pkg::sw_apb_rsp_t,
    parameter type cfg_req_t = sw_pkg::sw_cfg_req_t,
    parameter type cfg_rsp_t = sw_pkg::sw_cfg_rsp_t
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  apb_req_t                  apb_req,
    output apb_rsp_t                  apb_rsp,
    input  cfg_req_t                  tap_req,
    output cfg_rsp_t                  tap_rsp,
    output cfg_req_t                  cfg_req,
    input  cfg_rsp_t                  cfg_rsp,
    input  sw_pkg::sw_events_t        events,
    input  logic                      locked,
    input  logic                      prov,
    input  logic                      hunt_expired,
    input  logic                      pattern_open,
    input  logic                      capture_active,
    input  logic               [31:0] last_record,
    output logic               [ 7:0] seq_window,
    output logic               [23:0] hunt_limit,
    output logic                      irq
);

  import sw_pkg::*;

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------

  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] REG_SEQ_WINDOW = 12'h020;
  localparam logic [11:0] REG_HUNT_LIMIT = 12'h024;
  localparam logic [11:0] REG_LAST_RECORD = 12'h028;
  localparam logic [11:0] REG_COUNTERS = 12'h040;

  localparam logic [31:0] ID_VALUE = 32'h5357_0100;
  localparam logic [7:0] SEQ_WINDOW_INIT = 8'd8;
  localparam logic [23:0] HUNT_LIMIT_INIT = 24'd65536;

  localparam int unsigned IRQ_BITS = 9;
  localparam int unsigned NUM_COUNTERS = 11;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned MISS_ADD_W = 9;
  localparam int unsigned MASK_BYTES = 3;

  localparam logic [7:0] WINDOW_GLOBAL = 8'h00;
  localparam logic [7:0] WINDOW_SCHED = 8'h01;
  localparam logic [7:0] WINDOW_NODE = 8'h10;
  localparam logic [7:0] WINDOW_BIST = 8'h40;
  localparam logic [7:0] WINDOW_FUSE = 8'h60;
  localparam logic [7:0] WINDOW_SRC = 8'h70;

  // Interrupt status bits
  localparam int unsigned IRQ_CRC_ERR = 0;
  localparam int unsigned IRQ_LOCK_LOST = 1;
  localparam int unsigned IRQ_OVERRUN = 2;
  localparam int unsigned IRQ_TIMEOUT = 3;
  localparam int unsigned IRQ_SUPPRESSED = 4;
  localparam int unsigned IRQ_BANK_DONE = 5;
  localparam int unsigned IRQ_REC_OVF = 6;
  localparam int unsigned IRQ_ADOPTED = 7;
  localparam int unsigned IRQ_MISSING = 8;

  // Counter index, in address order
  localparam int unsigned CNT_FRAMES_OK = 0;
  localparam int unsigned CNT_FRAMES_CRC_ERR = 1;
  localparam int unsigned CNT_FRAMES_MISSING = 2;
  localparam int unsigned CNT_LOCK_LOSS = 3;
  localparam int unsigned CNT_CAPTURES = 4;
  localparam int unsigned CNT_SUPPRESSED = 5;
  localparam int unsigned CNT_OVERRUNS = 6;
  localparam int unsigned CNT_TIMEOUTS = 7;
  localparam int unsigned CNT_ADOPTED = 8;
  localparam int unsigned CNT_ABANDONED = 9;
  localparam int unsigned CNT_HDR_REJECT = 10;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_DECODE,
    ST_BUS,
    ST_RESPOND
  } state_e;

  // --------------------------------------------------------------------------
  // Arbitration and request capture
  // --------------------------------------------------------------------------

  state_e                 state;
  logic                   apb_want;
  logic                   tap_want;
  logic                   grant_tap;
  logic                   owner_tap;
  logic                   last_tap;
  logic                   req_write;
  logic   [SW_ADDR_W-1:0] req_addr;
  logic   [         31:0] req_wdata;
  logic   [          3:0] req_strb;

  assign apb_want  = apb_req.psel && apb_req.penable;
  assign tap_want  = tap_req.valid;
  assign grant_tap = tap_want && (!apb_want || !last_tap);

  // --------------------------------------------------------------------------
  // Address decode
  // --------------------------------------------------------------------------

  logic [             7:0] window;
  logic [            11:0] offset;
  logic                    aligned;
  logic                    in_global;
  logic                    in_unit;
  logic                    in_node;
  logic                    in_bist;
  logic                    global_known;
  logic                    global_writable;
  logic                    local_error;
  logic [8*MASK_BYTES-1:0] byte_mask;

  assign window = req_addr[SW_ADDR_W-1:12];
  assign offset = req_addr[11:0];
  assign aligned = (req_addr[1:0] == 2'b00);
  assign in_global = (window == WINDOW_GLOBAL);
  assign in_node = (window >= WINDOW_NODE) && (window < WINDOW_NODE + 8'(CFG.num_nodes));
  assign in_bist = (window >= WINDOW_BIST) && (window < WINDOW_BIST + 8'(CFG.num_groups));
  assign in_unit = (window == WINDOW_SCHED) || (window == WINDOW_SRC) || (window == WINDOW_FUSE) ||
                   in_node || in_bist;

  always_comb begin
    global_known    = 1'b0;
    global_writable = 1'b0;
    case (offset)
      REG_ID, REG_BUILD, REG_STATUS, REG_LAST_RECORD: global_known = 1'b1;
      REG_CTRL, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_SEQ_WINDOW, REG_HUNT_LIMIT: begin
        global_known    = 1'b1;
        global_writable = 1'b1;
      end
      default: begin
        global_known = (offset >= REG_COUNTERS) && (offset < REG_COUNTERS + 12'(4 * NUM_COUNTERS));
      end
    endcase
  end

  assign local_error = !aligned || !(in_global || in_unit) ||
                       (in_global && (!global_known || (req_write && !global_writable)));

  // Byte lanes of the widest global register (HUNT_LIMIT)
  for (genvar i = 0; i < MASK_BYTES; i++) begin : g_byte_mask
    assign byte_mask[8*i+:8] = {8{req_strb[i]}};
  end

  // --------------------------------------------------------------------------
  // Global register writes
  // --------------------------------------------------------------------------

  logic                local_write;
  logic                clear_counters;
  logic [IRQ_BITS-1:0] irq_clear;
  logic [IRQ_BITS-1:0] irq_set;
  logic [IRQ_BITS-1:0] irq_status;
  logic [IRQ_BITS-1:0] irq_enable;
  logic                rec_ovf_sticky;

  assign local_write = (state == ST_DECODE) && !local_error && in_global && req_write;
  assign clear_counters = local_write && (offset == REG_CTRL) && req_strb[0] && req_wdata[0];
  assign irq_clear      = (local_write && offset == REG_IRQ_STATUS) ?
                          (req_wdata[IRQ_BITS-1:0] & byte_mask[IRQ_BITS-1:0]) : '0;

  always_comb begin
    irq_set                 = '0;
    irq_set[IRQ_CRC_ERR]    = events.crc_err;
    irq_set[IRQ_LOCK_LOST]  = events.lock_loss;
    irq_set[IRQ_OVERRUN]    = events.overrun;
    irq_set[IRQ_TIMEOUT]    = events.timeout;
    irq_set[IRQ_SUPPRESSED] = events.suppressed;
    irq_set[IRQ_BANK_DONE]  = events.bank_done;
    irq_set[IRQ_REC_OVF]    = events.rec_ovf;
    irq_set[IRQ_ADOPTED]    = events.adopted;
    irq_set[IRQ_MISSING]    = events.missing;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status     <= '0;
      irq_enable     <= '0;
      seq_window     <= SEQ_WINDOW_INIT;
      hunt_limit     <= HUNT_LIMIT_INIT;
      rec_ovf_sticky <= 1'b0;
      irq            <= 1'b0;
    end else begin
      // A new event in the cycle of a write-one-to-clear keeps its bit
      irq_status <= (irq_status & ~irq_clear) | irq_set;

      if (clear_counters) rec_ovf_sticky <= 1'b0;
      else if (events.rec_ovf) rec_ovf_sticky <= 1'b1;

      if (local_write) begin
        case (offset)
          REG_IRQ_ENABLE:
          irq_enable <= (irq_enable & ~byte_mask[IRQ_BITS-1:0]) |
                        (req_wdata[IRQ_BITS-1:0] & byte_mask[IRQ_BITS-1:0]);
          REG_SEQ_WINDOW:
          seq_window <= (seq_window & ~byte_mask[7:0]) | (req_wdata[7:0] & byte_mask[7:0]);
          REG_HUNT_LIMIT:
          hunt_limit <= (hunt_limit & ~byte_mask[23:0]) | (req_wdata[23:0] & byte_mask[23:0]);
          default: ;
        endcase
      end

      irq <= |(irq_status & irq_enable);
    end
  end

  // --------------------------------------------------------------------------
  // Event counters
  // --------------------------------------------------------------------------

  logic [     COUNT_W-1:0] counter     [NUM_COUNTERS];

  // The missing-frame counter takes an amount, not a pulse, so its bit of
  // count_event stays zero and unread.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_COUNTERS-1:0] count_event;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    count_event                     = '0;
    count_event[CNT_FRAMES_OK]      = events.frame_ok;
    count_event[CNT_FRAMES_CRC_ERR] = events.crc_err;
    count_event[CNT_LOCK_LOSS]      = events.lock_loss;
    count_event[CNT_CAPTURES]       = events.capture;
    count_event[CNT_SUPPRESSED]     = events.suppressed;
    count_event[CNT_OVERRUNS]       = events.overrun;
    count_event[CNT_TIMEOUTS]       = events.timeout;
    count_event[CNT_ADOPTED]        = events.adopted;
    count_event[CNT_ABANDONED]      = events.abandoned;
    count_event[CNT_HDR_REJECT]     = events.hdr_reject;
  end

  // The missing-frame count can grow by up to 511 in one cycle. The new
  // amount is held in its own register and added in the next cycle, so the
  // late event never reaches the carry chain. The count seen by a read is the
  // sum of both registers, which equals the count of every earlier event.
  logic [   COUNT_W-1:0] missing_base;
  logic [MISS_ADD_W-1:0] missing_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      missing_base    <= '0;
      missing_pending <= '0;
    end else if (clear_counters) begin
      missing_base    <= '0;
      missing_pending <= '0;
    end else begin
      missing_base    <= missing_base + COUNT_W'(missing_pending);
      missing_pending <= events.miss_add;
    end
  end

  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_counter
    if (i == CNT_FRAMES_MISSING) begin : g_missing
      assign counter[i] = missing_base + COUNT_W'(missing_pending);
    end else begin : g_event
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) counter[i] <= '0;
        else if (clear_counters) counter[i] <= '0;
        else if (count_event[i]) counter[i] <= counter[i] + COUNT_W'(1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Global register reads
  // --------------------------------------------------------------------------

  logic [31:0] local_rdata;
  logic [31:0] build_value;
  logic [31:0] status_value;

  assign build_value = {
    8'(CFG.num_groups), 8'(CFG.max_chains), 8'(CFG.num_nodes), 8'(CFG.bus_width)
  };
  assign status_value = {
    26'b0, hunt_expired, rec_ovf_sticky, capture_active, pattern_open, prov, locked
  };

  always_comb begin
    case (offset)
      REG_ID:          local_rdata = ID_VALUE;
      REG_BUILD:       local_rdata = build_value;
      REG_STATUS:      local_rdata = status_value;
      REG_IRQ_STATUS:  local_rdata = 32'(irq_status);
      REG_IRQ_ENABLE:  local_rdata = 32'(irq_enable);
      REG_SEQ_WINDOW:  local_rdata = 32'(seq_window);
      REG_HUNT_LIMIT:  local_rdata = 32'(hunt_limit);
      REG_LAST_RECORD: local_rdata = last_record;
      default: begin
        local_rdata = '0;
        for (int i = 0; i < NUM_COUNTERS; i++) begin
          if (offset == REG_COUNTERS + 12'(4 * i)) local_rdata = counter[i];
        end
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Transaction sequence
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state     <= ST_IDLE;
      owner_tap <= 1'b0;
      last_tap  <= 1'b1;
      req_write <= 1'b0;
      req_addr  <= '0;
      req_wdata <= '0;
      req_strb  <= '0;
      cfg_req   <= '0;
      apb_rsp   <= '0;
      tap_rsp   <= '0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (apb_want || tap_want) begin
            owner_tap <= grant_tap;
            last_tap  <= grant_tap;
            state     <= ST_DECODE;
            if (grant_tap) begin
              req_write <= tap_req.write;
              req_addr  <= tap_req.addr;
              req_wdata <= tap_req.wdata;
              req_strb  <= tap_req.strb;
            end else begin
              req_write <= apb_req.pwrite;
              req_addr  <= apb_req.paddr;
              req_wdata <= apb_req.pwdata;
              req_strb  <= apb_req.pstrb;
            end
          end
        end

        ST_DECODE: begin
          if (!local_error && in_unit) begin
            cfg_req.valid <= 1'b1;
            cfg_req.write <= req_write;
            cfg_req.addr  <= req_addr;
            cfg_req.wdata <= req_wdata;
            cfg_req.strb  <= req_strb;
            state         <= ST_BUS;
          end else begin
            state <= ST_RESPOND;
            if (owner_tap) begin
              tap_rsp.ready <= 1'b1;
              tap_rsp.err   <= local_error;
              tap_rsp.rdata <= (local_error || req_write) ? '0 : local_rdata;
            end else begin
              apb_rsp.pready  <= 1'b1;
              apb_rsp.pslverr <= local_error;
              apb_rsp.prdata  <= (local_error || req_write) ? '0 : local_rdata;
            end
          end
        end

        ST_BUS: begin
          if (cfg_rsp.ready) begin
            cfg_req.valid <= 1'b0;
            state         <= ST_RESPOND;
            if (owner_tap) begin
              tap_rsp.ready <= 1'b1;
              tap_rsp.err   <= cfg_rsp.err;
              tap_rsp.rdata <= cfg_rsp.rdata;
            end else begin
              apb_rsp.pready  <= 1'b1;
              apb_rsp.pslverr <= cfg_rsp.err;
              apb_rsp.prdata  <= cfg_rsp.rdata;
            end
          end
        end

        default: begin
          apb_rsp <= '0;
          tap_rsp <= '0;
          state   <= ST_IDLE;
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  localparam int unsigned BUS_WAIT_MAX = 60;

  int unsigned bus_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bus_wait <= 0;
    else if (state == ST_BUS && !cfg_rsp.ready) bus_wait <= bus_wait + 1;
    else bus_wait <= 0;
  end

  a_apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_req.psel && !apb_req.penable |=> apb_req.psel && apb_req.penable);

  a_apb_stable_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_req.psel && apb_req.penable && !apb_rsp.pready |=>
      apb_req.psel && apb_req.penable && $stable(
      apb_req.pwrite
  ) && $stable(
      apb_req.paddr
  ) && $stable(
      apb_req.pwdata
  ) && $stable(
      apb_req.pstrb
  ));

  a_apb_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_rsp.pready |-> apb_req.psel && apb_req.penable);

  a_tap_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_req.valid && !tap_rsp.ready |=> tap_req.valid && $stable(
      tap_req
  ));

  a_tap_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) tap_rsp.ready |=> !tap_rsp.ready);

  a_one_answer_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) !(apb_rsp.pready && tap_rsp.ready));

  a_bus_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_req.valid && !cfg_rsp.ready |=> cfg_req.valid && $stable(
      cfg_req
  ));

  a_bus_drops_after_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_req.valid && cfg_rsp.ready |=> !cfg_req.valid);

  a_bus_answer_solicited :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_rsp.ready |-> cfg_req.valid);

  a_bus_one_transaction :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_req.valid |-> state == ST_BUS && !apb_rsp.pready && !tap_rsp.ready);

  a_bus_answer_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) bus_wait <= BUS_WAIT_MAX);

  logic [COUNT_W-1:0] chk_missing_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_missing_q <= '0;
    else if (clear_counters) chk_missing_q <= '0;
    else chk_missing_q <= chk_missing_q + COUNT_W'(events.miss_add);
  end

  a_missing_count_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      counter[CNT_FRAMES_MISSING] == chk_missing_q);

  logic [7:0] bus_window;

  assign bus_window = cfg_req.addr[SW_ADDR_W-1:12];

  a_bus_window_mapped :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_req.valid |-> cfg_req.addr[1:0] == 2'b00 &&
      (bus_window == WINDOW_SCHED || bus_window == WINDOW_SRC || bus_window == WINDOW_FUSE ||
       (bus_window >= WINDOW_NODE && bus_window < WINDOW_NODE + 8'(CFG.num_nodes)) ||
       (bus_window >= WINDOW_BIST && bus_window < WINDOW_BIST + 8'(CFG.num_groups))));
`endif

endmodule
