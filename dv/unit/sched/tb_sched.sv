// ============================================================================
// tb_sched.sv : slot scheduler unit testbench
// ============================================================================

module tb_sched;

  import sw_pkg::*;

  localparam sw_cfg_t CFG = sw_build_pkg::SW_CFG;
  localparam int NODES = CFG.num_nodes;
  localparam int C_MAX = CFG.max_chains;
  localparam int CH_MAX = CFG.max_channels;
  localparam int W = CFG.bus_width;
  localparam int P_MAX = CFG.packet_max;
  localparam int LEN_WAIT = C_MAX + 4;
  localparam int BUSY_LIMIT = 256;
  localparam int BUS_WATCHDOG = 64;
  localparam int BUSY_WATCHDOG = 4000;
  localparam int RANDOM_BANKS = (NODES > 8) ? 120 : 300;

  // Register map
  localparam logic [19:0] BASE = 20'h0_1000;
  localparam int BANK_STRIDE = 'h400;
  localparam int REG_P = 'h000;
  localparam int REG_L = 'h004;
  localparam int REG_LIMIT = 'h008;
  localparam int REG_MAP = 'h100;
  localparam int REG_XMASK = 'h200;
  localparam int REG_CTRL = 'h800;
  localparam int REG_STATUS = 'h804;

  // Offsets in the window that hold no register, or are misaligned
  localparam int UNMAPPED[9] = '{
      'h00C, 'h002, 'h401, 'h100 + 4 * NODES, 'h808, 'h0F0, 'h200 + 8 * NODES, 'h206, 'h7FC
  };

  localparam logic [31:0] MASK_P = 32'h0000_1FFF;
  localparam logic [31:0] MASK_L = 32'h0000_FFFF;
  localparam logic [31:0] MASK_LIMIT = 32'h0000_0FFF;
  localparam logic [31:0] MASK_MAP = 32'hFFFF_1FFF;
  localparam logic [63:0] MASK_CHAINS = (C_MAX >= 64) ? '1 : (64'd1 << C_MAX) - 1;

  // Error codes
  localparam int ERR_NONE = 0;
  localparam int ERR_PLEN = 1;
  localparam int ERR_PATLEN = 2;
  localparam int ERR_COUNT = 3;
  localparam int ERR_SLOT = 4;
  localparam int ERR_OVERLAP = 5;
  localparam int ERR_CHAIN = 6;
  localparam int ERR_CHANNELS = 7;
  localparam int ERR_OUTPUTS = 8;
  localparam int CODES = 9;

  typedef sw_build_pkg::bank_t bank_t;
  typedef sw_build_pkg::nmap_t nmap_t;
  typedef sw_build_pkg::xmask_wr_t xmask_wr_t;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                             clk;
  logic                             rst_n;
  sw_cfg_req_t                      cfg_req;
  sw_cfg_rsp_t                      cfg_rsp;
  bank_t       [1:0]                bank;
  nmap_t       [1:0][NODES-1:0]     nmap;
  xmask_wr_t                        xmask_wr;
  logic        [1:0]                in_use;
  logic                             accept_valid;
  logic                             accept_bank;
  logic                             len_written;
  logic                             lencheck_start;
  logic                             lencheck_bank;
  logic        [NODES-1:0]          lencheck_ok;
  sw_events_t                       events;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  sw_slot_sched #(
      .CFG      (CFG),
      .bank_t   (bank_t),
      .nmap_t    (nmap_t),
      .xmask_wr_t(xmask_wr_t),
      .cfg_req_t (sw_cfg_req_t),
      .cfg_rsp_t (sw_cfg_rsp_t)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_req       (cfg_req),
      .cfg_rsp       (cfg_rsp),
      .bank          (bank),
      .nmap          (nmap),
      .xmask_wr      (xmask_wr),
      .in_use        (in_use),
      .accept_valid  (accept_valid),
      .accept_bank   (accept_bank),
      .len_written   (len_written),
      .lencheck_start(lencheck_start),
      .lencheck_bank (lencheck_bank),
      .lencheck_ok   (lencheck_ok),
      .events        (events)
  );

  // ==========================================================================
  // Register model
  // ==========================================================================

  logic [31:0] reg_p     [2];
  logic [31:0] reg_l     [2];
  logic [31:0] reg_limit [2];
  logic [31:0] reg_map   [2][NODES];
  logic [63:0] reg_xmask [2][NODES];
  bit          model_valid[2];
  bit          result_known[2];
  int          model_err [2];
  int          model_node[2];

  int          chain_len [NODES][C_MAX];

  // Loop bounds held in variables, so that the loops over nodes and chains
  // are not unrolled when the bench is compiled for coverage
  int          node_count;
  int          chain_count;

  int          cycle_count;
  int          errors;
  string       first_error;
  int          passed;
  int          failed;
  int          worst_busy;
  int          code_count[CODES];

  function automatic void error(string text);
    if (errors < 10) $display("ERROR at cycle %0d: %s", cycle_count, text);
    if (errors == 0) first_error = text;
    errors++;
  endfunction

  always @(posedge clk) cycle_count <= cycle_count + 1;

  function automatic int field(logic [31:0] word, int low, int width);
    return int'((word >> low) & ((32'd1 << width) - 1));
  endfunction

  // Slot width S of the four modes, with m = M and q = 2^Q
  function automatic int slot_width(logic [31:0] map);
    int count;
    int m;
    int q;
    count = field(map, 16, 7);
    m     = field(map, 24, 4);
    q     = 1 << field(map, 28, 2);
    case ({map[23], map[30]})
      2'b00:   return count;
      2'b01:   return 3 * count;
      2'b10:   return (m > q) ? m : q;
      default: return m + 2 * q;
    endcase
  endfunction

  // Longest chain of a node among its first count chains
  function automatic int longest(int node, int count);
    int result;
    result = 0;
    for (int c = 0; c < count && c < chain_count; c++)
      if (chain_len[node][c] > result) result = chain_len[node][c];
    return result;
  endfunction

  // Expected validation result. Bank rules come first, then every rule of
  // one enabled node before the next node.
  function automatic void validate(int b, output int code, output int node);
    int p;
    int l;
    p    = field(reg_p[b], 0, 13);
    l    = field(reg_l[b], 0, 16);
    code = ERR_NONE;
    node = 0;
    if (p < W || p > P_MAX) begin
      code = ERR_PLEN;
      return;
    end
    if (l == 0) begin
      code = ERR_PATLEN;
      return;
    end
    for (int n = 0; n < node_count; n++) begin
      int count;
      int offset;
      int width;
      if (!reg_map[b][n][31]) continue;
      count  = field(reg_map[b][n], 16, 7);
      offset = field(reg_map[b][n], 0, 13);
      width  = slot_width(reg_map[b][n]);
      node   = n;
      if (count < 1 || count > C_MAX) begin
        code = ERR_COUNT;
        return;
      end
      if (reg_map[b][n][23]) begin
        int m;
        int q;
        m = field(reg_map[b][n], 24, 4);
        q = 1 << field(reg_map[b][n], 28, 2);
        if (m < 1 || m > CH_MAX) begin
          code = ERR_CHANNELS;
          return;
        end
        if (q > CH_MAX || q > count) begin
          code = ERR_OUTPUTS;
          return;
        end
      end
      if (offset + width > p) begin
        code = ERR_SLOT;
        return;
      end
      for (int other = 0; other < node_count; other++) begin
        int other_offset;
        int other_width;
        if (other == n || !reg_map[b][other][31]) continue;
        other_offset = field(reg_map[b][other], 0, 13);
        other_width  = slot_width(reg_map[b][other]);
        if (other_width > 0 && offset < other_offset + other_width &&
            other_offset < offset + width) begin
          code = ERR_OVERLAP;
          return;
        end
      end
      if (longest(n, count) > l) begin
        code = ERR_CHAIN;
        return;
      end
    end
    node = 0;
  endfunction

  // ==========================================================================
  // Node side of the chain length check
  // ==========================================================================

  // Each node compares its own chains with the bank's L and chain count
  // and shows the answer within C_MAX + 4 cycles of lencheck_start. Until
  // then its output is noise.
  int check_age;
  bit check_running;
  int check_delay[NODES];
  bit check_truth[NODES];
  bit slow_nodes;
  int starts_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      check_running = 1'b0;
    end else if (lencheck_start === 1'b1) begin
      int b;
      b = lencheck_bank;
      starts_seen++;
      check_running = 1'b1;
      check_age     = 0;
      for (int n = 0; n < node_count; n++) begin
        int count;
        int l;
        count          = field(reg_map[b][n], 16, 7);
        l              = field(reg_l[b], 0, 16);
        check_truth[n] = longest(n, count) <= l;
        check_delay[n] = slow_nodes ? LEN_WAIT : 1 + ($urandom() % LEN_WAIT);
      end
    end
    if (check_running) check_age++;
    for (int n = 0; n < node_count; n++) begin
      lencheck_ok[n] <= (check_running && check_age >= check_delay[n]) ? check_truth[n] :
          1'($urandom());
    end
  end

  // ==========================================================================
  // Nodes' side of the X-masks
  // ==========================================================================

  // The nodes hold the X-masks written over the write bus and answer reads
  // of XMASK_LO and XMASK_HI three cycles after the request, where the
  // scheduler must stay silent. bus_rsp is the answer that the register
  // block would see.
  logic        [63:0] node_xmask      [2][NODES];
  int                 xmask_beats;
  int                 beat_cycle;
  xmask_wr_t          last_beat;
  sw_cfg_rsp_t        node_rsp;
  sw_cfg_rsp_t        bus_rsp;
  bit                 node_read_held;
  int                 node_read_wait;
  logic        [ 1:0] busy_now;
  logic        [ 1:0] busy_before;

  assign bus_rsp = cfg_rsp | node_rsp;

  function automatic bit node_read(sw_cfg_req_t request);
    logic [11:0] offset;
    offset = request.addr[11:0];
    return request.valid === 1'b1 && !request.write && request.addr[19:12] == 8'h01 &&
        !offset[11] && offset[9] && offset[1:0] == 2'b00 && int'(offset[8:3]) < NODES;
  endfunction

  always @(negedge clk) begin
    busy_before = busy_now;
    busy_now    = u_dut.busy;
    if (rst_n !== 1'b1) begin
      for (int b = 0; b < 2; b++) for (int n = 0; n < NODES; n++) node_xmask[b][n] = '0;
    end else if (xmask_wr.valid === 1'b1) begin
      logic [63:0] word;
      xmask_beats++;
      beat_cycle = cycle_count;
      last_beat  = xmask_wr;
      if (int'(xmask_wr.node) >= NODES) begin
        error($sformatf("X-mask write for node %0d beyond the last node", xmask_wr.node));
      end else begin
        word = node_xmask[xmask_wr.bank][xmask_wr.node];
        for (int i = 0; i < 4; i++)
          if (xmask_wr.strb[i]) word[32*xmask_wr.half+8*i+:8] = xmask_wr.data[8*i+:8];
        node_xmask[xmask_wr.bank][xmask_wr.node] = word & MASK_CHAINS;
      end
    end else if (xmask_wr.valid !== 1'b0) begin
      error("X-mask write bus valid unknown");
    end
  end

  always @(posedge clk) begin
    node_rsp <= '0;
    if (rst_n !== 1'b1 || !node_read(cfg_req)) begin
      node_read_held = 1'b0;
    end else begin
      if (cfg_rsp.ready === 1'b1) error($sformatf("scheduler answered a read of %h", cfg_req.addr));
      if (!node_read_held) begin
        node_read_held = 1'b1;
        node_read_wait = 2;
      end else if (node_read_wait > 0) begin
        node_read_wait--;
        if (node_read_wait == 0) begin
          logic [63:0] word;
          word = node_xmask[cfg_req.addr[10]][cfg_req.addr[8:3]];
          node_rsp.ready <= 1'b1;
          node_rsp.rdata <= cfg_req.addr[2] ? word[63:32] : word[31:0];
        end
      end
    end
  end

  // ==========================================================================
  // Header acceptance
  // ==========================================================================

  // Acceptance pulses and the in-use flag that follows them
  int accept_cycle[2];
  bit valid_at_accept[2];

  always @(posedge clk) begin
    if (accept_valid === 1'b1) begin
      accept_cycle[accept_bank]    <= cycle_count;
      valid_at_accept[accept_bank] <= bank[accept_bank].valid;
    end
  end

  // ==========================================================================
  // Configuration bus
  // ==========================================================================

  int last_ready_cycle;
  int last_request_cycle;
  logic [1:0] in_use_at_ready;
  logic [1:0] busy_at_take;

  task automatic cycle();
    @(negedge clk);
  endtask

  task automatic bus(bit write, int offset, logic [31:0] wdata, logic [3:0] strb,
                     output logic [31:0] rdata, output bit err);
    int waited;
    cfg_req.valid      = 1'b1;
    cfg_req.write      = write;
    cfg_req.addr       = BASE + 20'(offset);
    cfg_req.wdata      = wdata;
    cfg_req.strb       = strb;
    last_request_cycle = cycle_count;
    waited             = 0;
    forever begin
      #1;
      if (bus_rsp.ready === 1'b1) break;
      if (bus_rsp.ready !== 1'b0) error("ready unknown");
      if (waited > BUS_WATCHDOG) begin
        error($sformatf("watchdog: no ready for %h in %0d cycles", cfg_req.addr, BUS_WATCHDOG));
        break;
      end
      cycle();
      waited++;
    end
    rdata            = bus_rsp.rdata;
    err              = bus_rsp.err;
    last_ready_cycle = cycle_count;
    in_use_at_ready  = in_use;
    busy_at_take     = busy_before;
    cycle();
    cfg_req = '0;
    if (bus_rsp.ready === 1'b1) error("ready longer than one cycle");
    cycle();
  endtask

  function automatic bit accept_seen_at_ready(int b);
    return accept_cycle[b] == last_ready_cycle;
  endfunction

  function automatic int bank_reg(int b, int offset);
    return b * BANK_STRIDE + offset;
  endfunction

  function automatic logic [31:0] strobe(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] result;
    for (int i = 0; i < 4; i++) result[8*i+:8] = strb[i] ? data[8*i+:8] : old[8*i+:8];
    return result;
  endfunction

  // A write to a bank register, refused while the bank is in use
  task automatic write_bank(int b, int offset, logic [31:0] data, logic [3:0] strb = 4'hF,
                            bit race = 1'b0);
    logic [31:0] rdata;
    bit          err;
    bit          refuse;
    int          beats_before;
    beats_before = xmask_beats;
    bus(1'b1, bank_reg(b, offset), data, strb, rdata, err);
    refuse = in_use_at_ready[b] === 1'b1 || accept_seen_at_ready(b) || busy_at_take[b] === 1'b1;

    // Against a header acceptance the answer may go either way, but a
    // taken write must already have cleared VALID where the header saw it.
    if (race && err === 1'b0 && accept_cycle[b] >= last_request_cycle && valid_at_accept[b])
      error($sformatf("write of bank %0d taken, but a header accepted in cycle %0d saw the bank valid",
                      b, accept_cycle[b]));
    if (race && err === 1'b1 && (accept_cycle[b] < last_request_cycle ||
                                 accept_cycle[b] > last_ready_cycle) && !in_use_at_ready[b])
      error($sformatf("write of bank %0d refused with no acceptance during it", b));
    if (race) refuse = err === 1'b1;
    if (err !== refuse)
      error($sformatf("write of bank %0d offset %h: err %b, expected %b", b, offset, err, refuse));
    check_xmask_beat(b, offset, data, strb, !refuse && offset >= REG_XMASK, beats_before);
    if (refuse) return;
    if (offset >= REG_XMASK) begin
      int          n;
      int          half;
      logic [63:0] word;
      n    = (offset - REG_XMASK) / 8;
      half = (offset / 4) % 2;
      word = reg_xmask[b][n];
      word[32*half+:32] = strobe(word[32*half+:32], data, strb);
      reg_xmask[b][n] = word & MASK_CHAINS;
    end else begin
      case (offset)
        REG_P:     reg_p[b] = strobe(reg_p[b], data, strb) & MASK_P;
        REG_L:     reg_l[b] = strobe(reg_l[b], data, strb) & MASK_L;
        REG_LIMIT: reg_limit[b] = strobe(reg_limit[b], data, strb) & MASK_LIMIT;
        default:
        reg_map[b][(offset-REG_MAP)/4] = strobe(reg_map[b][(offset-REG_MAP)/4], data, strb) & MASK_MAP;
      endcase
    end
    model_valid[b]  = 1'b0;
    result_known[b] = 1'b0;
  endtask

  // An accepted X-mask write leaves on the write bus in the cycle of its
  // answer, and every other write leaves nothing there
  function automatic void check_xmask_beat(int b, int offset, logic [31:0] data, logic [3:0] strb,
                                           bit expected, int beats_before);
    if (xmask_beats != beats_before + int'(expected)) begin
      error($sformatf("write of bank %0d offset %h: %0d X-mask beats, expected %0d", b, offset,
                      xmask_beats - beats_before, expected));
    end else if (expected) begin
      if (beat_cycle != last_ready_cycle)
        error($sformatf("X-mask beat in cycle %0d, answer in cycle %0d", beat_cycle,
                        last_ready_cycle));
      if (int'(last_beat.node) != (offset - REG_XMASK) / 8 || last_beat.bank !== 1'(b) ||
          last_beat.half !== 1'((offset / 4) % 2) || last_beat.strb !== strb ||
          last_beat.data !== data)
        error($sformatf("X-mask beat %p for bank %0d offset %h, data %h, strobes %b", last_beat,
                        b, offset, data, strb));
    end
  endfunction

  function automatic logic [31:0] expected_word(int b, int offset);
    if (offset >= REG_XMASK)
      return reg_xmask[b][(offset-REG_XMASK)/8][32*((offset/4)%2)+:32];
    case (offset)
      REG_P:     return reg_p[b];
      REG_L:     return reg_l[b];
      REG_LIMIT: return reg_limit[b];
      default:   return reg_map[b][(offset-REG_MAP)/4];
    endcase
  endfunction

  task automatic read_check(int b, int offset);
    logic [31:0] rdata;
    bit          err;
    bus(1'b0, bank_reg(b, offset), '0, 4'h0, rdata, err);
    if (err !== 1'b0 || rdata !== expected_word(b, offset))
      error($sformatf("read of bank %0d offset %h: %h err %b, expected %h", b, offset, rdata, err,
                      expected_word(b, offset)));
  endtask

  task automatic read_status(output logic [31:0] status);
    bit err;
    bus(1'b0, REG_STATUS, '0, 4'h0, status, err);
    if (err !== 1'b0) error("BANK_STATUS read with an error");
  endtask

  // Status fields the model knows
  task automatic check_status(string label);
    logic [31:0] status;
    read_status(status);
    for (int b = 0; b < 2; b++) begin
      if (status[2+b] !== 1'b0) error($sformatf("%s: BUSY%0d set", label, b));
      if (status[b] !== model_valid[b])
        error($sformatf("%s: VALID%0d %b, expected %b", label, b, status[b], model_valid[b]));
      if (status[4+b] !== in_use[b]) error($sformatf("%s: IN_USE%0d %b", label, b, status[4+b]));
      if (result_known[b]) begin
        int code;
        code = field(status, 8 + 4 * b, 4);
        if (code != model_err[b])
          error($sformatf("%s: ERR%0d %0d, expected %0d", label, b, code, model_err[b]));
        if (model_err[b] != ERR_NONE && field(status, 16 + 8 * b, 6) != model_node[b])
          error($sformatf("%s: ERR_NODE%0d %0d, expected %0d", label, b, field(status, 16 + 8 * b,
                                                                               6), model_node[b]));
      end
    end
  endtask

  // Bank outputs of a valid bank carry its registers
  task automatic check_outputs(int b);
    if (bank[b].valid !== model_valid[b])
      error($sformatf("bank[%0d].valid %b, expected %b", b, bank[b].valid, model_valid[b]));
    if (!model_valid[b]) return;
    if (bank[b].plen != field(reg_p[b], 0, 13) || bank[b].patlen != field(reg_l[b], 0, 16) ||
        bank[b].limit != field(reg_limit[b], 0, 12))
      error($sformatf("bank[%0d] outputs differ from its registers", b));
    for (int n = 0; n < node_count; n++) begin
      if (nmap[b][n].enable !== reg_map[b][n][31] ||
          (reg_map[b][n][31] && (nmap[b][n].compare !== reg_map[b][n][30] ||
                                 nmap[b][n].count != field(reg_map[b][n], 16, 7) ||
                                 nmap[b][n].offset != field(reg_map[b][n], 0, 13) ||
                                 nmap[b][n].compress !== reg_map[b][n][23] ||
                                 nmap[b][n].channels != field(reg_map[b][n], 24, 4) ||
                                 nmap[b][n].qlog != field(reg_map[b][n], 28, 2))))
        error($sformatf("nmap[%0d][%0d] differs from NODE_MAP %h", b, n, reg_map[b][n]));
      if (node_xmask[b][n] !== reg_xmask[b][n])
        error($sformatf("X-mask of node %0d in bank %0d is %h at the nodes, expected %h", n, b,
                        node_xmask[b][n], reg_xmask[b][n]));
    end
  endtask

  // ==========================================================================
  // Commit and validation
  // ==========================================================================

  // Writes BANK_CTRL and waits for every committed bank to finish
  task automatic commit(logic [1:0] banks, string label, bit expect_refused = 1'b0,
                        logic [1:0] also = 2'b00);
    logic [31:0] rdata;
    logic [31:0] status;
    bit          err;
    int          start;
    int          last_busy [2];
    bit          pending   [2];
    int          code;
    int          node;

    bus(1'b1, REG_CTRL, {30'd0, banks}, 4'hF, rdata, err);
    if (err !== expect_refused)
      error($sformatf("%s: commit err %b, expected %b", label, err, expect_refused));
    if (expect_refused) return;
    start = last_ready_cycle;
    for (int b = 0; b < 2; b++) begin
      pending[b]   = banks[b] || also[b];
      last_busy[b] = start;
      if (banks[b]) begin
        validate(b, code, node);
        model_err[b]    = code;
        model_node[b]   = node;
        model_valid[b]  = code == ERR_NONE;
        result_known[b] = 1'b1;
        code_count[code]++;
      end
    end

    while (pending[0] || pending[1]) begin
      int polled;
      polled = last_request_cycle;
      read_status(status);
      for (int b = 0; b < 2; b++) begin
        if (!pending[b]) continue;
        if (status[2+b] === 1'b1) begin
          last_busy[b] = polled;
          if (status[b] !== 1'b0) error($sformatf("%s: VALID%0d with BUSY%0d", label, b, b));
        end else begin
          pending[b] = 1'b0;
          if (last_busy[b] - start > worst_busy) worst_busy = last_busy[b] - start;
          if (last_busy[b] - start > BUSY_LIMIT)
            error($sformatf("%s: BUSY%0d held for over %0d cycles", label, b,
                            last_busy[b] - start));
        end
      end
      if (cycle_count - start > BUSY_WATCHDOG) begin
        error($sformatf("%s: watchdog, validation never ended", label));
        break;
      end
    end
    check_status(label);
    for (int b = 0; b < 2; b++) check_outputs(b);
  endtask

  // ==========================================================================
  // Bank contents
  // ==========================================================================

  task automatic load_bank(int b, int p, int l, int limit, logic [31:0] maps[NODES]);
    write_bank(b, REG_P, p);
    write_bank(b, REG_L, l);
    write_bank(b, REG_LIMIT, limit);
    for (int n = 0; n < node_count; n++) begin
      if (maps[n] !== reg_map[b][n] || ($urandom() % 8) == 0)
        write_bank(b, REG_MAP + 4 * n, maps[n]);
      if (($urandom() % 8) == 0)
        write_bank(b, REG_XMASK + 8 * n + 4 * draw(0, 1), $urandom(), 4'($urandom()));
    end
  endtask

  function automatic logic [31:0] map_word(bit enable, bit compare, int count, int offset,
                                           bit compress = 1'b0, int m = 0, int qlog = 0);
    return {enable, compare, 2'(qlog), 4'(m), compress, 7'(count), 3'd0, 13'(offset)};
  endfunction

  function automatic int draw(int low, int high);
    return low + int'($urandom() % (high - low + 1));
  endfunction

  // Constrained-random bank: slots packed in a random node order with random
  // gaps, then at most one fault planted.
  int last_longest;

  function automatic void random_bank(output int p, output int l, output int limit,
                                      output logic [31:0] maps[NODES]);
    int order  [NODES];
    int offset;
    int active;
    int fault;
    int worst;

    p      = draw(W, P_MAX);
    limit  = draw(0, 4095);
    active = draw(0, NODES);
    for (int n = 0; n < node_count; n++) order[n] = n;
    for (int n = node_count - 1; n > 0; n--) begin
      int other;
      int swap;
      other        = draw(0, n);
      swap         = order[n];
      order[n]     = order[other];
      order[other] = swap;
    end
    for (int n = 0; n < node_count; n++)
      maps[n] = map_word(1'b0, $urandom() % 2, draw(0, 127), draw(0, 8191), $urandom() % 2,
                         draw(0, 15), draw(0, 3));

    offset = draw(0, 3);
    worst  = 0;
    for (int k = 0; k < active; k++) begin
      int n;
      int count;
      bit compare;
      int width;
      n       = order[k];
      compare = ($urandom() % 3) == 0;
      count   = draw(1, (p > 8 * NODES) ? C_MAX : 4);

      // Compressed entries within rules 7 and 8, the others with the
      // compression fields left as noise
      if (($urandom() % 3) == 0) begin
        int m;
        int qlog;
        m    = draw(1, CH_MAX);
        qlog = 0;
        while (qlog < 3 && (2 << qlog) <= CH_MAX && (2 << qlog) <= count && $urandom() % 2) qlog++;
        maps[n] = map_word(1'b1, compare, count, offset, 1'b1, m, qlog);
      end else begin
        maps[n] = map_word(1'b1, compare, count, offset, 1'b0, draw(0, 15), draw(0, 3));
      end
      width = slot_width(maps[n]);
      if (offset + width > p) begin
        maps[n][31] = 1'b0;
        break;
      end
      if (longest(n, count) > worst) worst = longest(n, count);
      offset += width + ((($urandom() % 3) == 0) ? draw(1, 5) : 0);
    end
    l = ($urandom() % 4 == 0) ? worst : draw(worst, 65535);
    if (l == 0) l = 1;

    // One planted fault in most banks
    fault = draw(0, 11);
    case (fault)
      1: p = ($urandom() % 2) ? W - 1 : draw(P_MAX + 1, 8191);
      2: l = 0;
      3: begin
        int n;
        n       = draw(0, NODES - 1);
        maps[n] = map_word(1'b1, maps[n][30], ($urandom() % 2) ? 0 : draw(C_MAX + 1, 127),
                           field(maps[n], 0, 13));
      end
      4: begin
        int n;
        n       = draw(0, NODES - 1);
        maps[n][31] = 1'b1;
        maps[n][22:16] = 7'(draw(1, C_MAX));
        maps[n][12:0] = 13'(p - slot_width(maps[n]) + draw(0, 2));
      end
      5: begin
        int n;
        int other;
        n     = draw(0, NODES - 1);
        other = draw(0, NODES - 1);
        if (maps[other][31] && other != n) begin
          maps[n][31]    = 1'b1;
          maps[n][30]    = 1'b0;
          maps[n][22:16] = 7'(draw(1, 4));
          maps[n][12:0]  = 13'(field(maps[other], 0, 13) + draw(0, slot_width(maps[other]) - 1));
        end
      end
      6: if (worst > 1) l = worst - draw(1, 3);
      7: begin
        int n;
        n              = draw(0, NODES - 1);
        maps[n][31]    = 1'b1;
        maps[n][23]    = 1'b1;
        if (field(maps[n], 16, 7) == 0 || field(maps[n], 16, 7) > C_MAX)
          maps[n][22:16] = 7'(draw(1, C_MAX));
        maps[n][27:24] = 4'(($urandom() % 2) ? 0 : draw(CH_MAX + 1, 15));
      end
      8: begin
        int n;
        n           = draw(0, NODES - 1);
        maps[n][31] = 1'b1;
        maps[n][23] = 1'b1;
        if (field(maps[n], 16, 7) == 0 || field(maps[n], 16, 7) > C_MAX)
          maps[n][22:16] = 7'(draw(1, C_MAX));
        maps[n][27:24] = 4'(draw(1, CH_MAX));
        while ((1 << field(maps[n], 28, 2)) <= CH_MAX && (1 << field(maps[n], 28, 2)) <=
               field(maps[n], 16, 7) && maps[n][29:28] != 2'd3)
          maps[n][29:28] = maps[n][29:28] + 2'd1;
      end
      default: ;
    endcase
    if (l < 0) l = 0;
    last_longest = worst;
  endfunction

  // Chain lengths of every node, mostly short with a few long ones
  task automatic draw_chain_lengths();
    for (int n = 0; n < node_count; n++)
      for (int c = 0; c < chain_count; c++)
        chain_len[n][c] = ($urandom() % 16 == 0) ? draw(0, 65535) : draw(0, 400);
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  task automatic verdict(string label);
    if (errors == 0) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: %0d errors, first: %s", label, errors, first_error);
    end
    errors = 0;
  endtask

  task automatic reset();
    rst_n = 1'b0;
    repeat (3) cycle();
    rst_n = 1'b1;
    for (int b = 0; b < 2; b++) begin
      reg_p[b]        = '0;
      reg_l[b]        = '0;
      reg_limit[b]    = '0;
      model_valid[b]  = 1'b0;
      result_known[b] = 1'b0;
      for (int n = 0; n < node_count; n++) begin
        reg_map[b][n]   = '0;
        reg_xmask[b][n] = '0;
      end
    end
    cycle();
  endtask

  // One bank from a directed description, committed and checked
  task automatic directed_bank(string label, int b, int p, int l, logic [31:0] maps[NODES],
                               int expect_code, int expect_node = 0);
    load_bank(b, p, l, draw(0, 4095), maps);
    commit(2'b01 << b, label);
    if (model_err[b] != expect_code || (expect_code >= ERR_COUNT && model_node[b] != expect_node))
      error($sformatf("%s: bench model gives code %0d node %0d, case expects %0d node %0d", label,
                      model_err[b], model_node[b], expect_code, expect_node));
    verdict(label);
  endtask

  task automatic clear_maps(ref logic [31:0] maps[NODES]);
    for (int n = 0; n < node_count; n++) maps[n] = map_word(1'b0, 1'b0, 0, 0);
  endtask

  task automatic directed();
    logic [31:0] maps    [NODES];
    logic [31:0] rdata;
    bit          err;
    int          last;
    int          longest_node;

    // Reset values
    reset();
    for (int b = 0; b < 2; b++) begin
      read_check(b, REG_P);
      read_check(b, REG_L);
      read_check(b, REG_LIMIT);
      for (int n = 0; n < node_count; n++) begin
        read_check(b, REG_MAP + 4 * n);
        read_check(b, REG_XMASK + 8 * n);
        read_check(b, REG_XMASK + 8 * n + 4);
      end
    end
    check_status("reset");
    bus(1'b0, REG_CTRL, '0, 4'h0, rdata, err);
    if (rdata !== '0 || err !== 1'b0) error("BANK_CTRL reads other than zero");
    verdict("reset values");

    // Field masks and byte strobes
    for (int b = 0; b < 2; b++) begin
      write_bank(b, REG_P, '1);
      write_bank(b, REG_L, '1);
      write_bank(b, REG_LIMIT, '1);
      write_bank(b, REG_MAP + 4 * (NODES - 1), '1);
      write_bank(b, REG_XMASK + 8 * (NODES - 1), '1);
      write_bank(b, REG_XMASK + 8 * (NODES - 1) + 4, '1);
      write_bank(b, REG_XMASK, 32'hA5C3_96F0, 4'b0101);
      write_bank(b, REG_XMASK + 4, 32'h0F1E_2D3C, 4'b1010);
      write_bank(b, REG_L, 32'h1234_5678, 4'b0001);
      write_bank(b, REG_P, 32'h0000_0A00, 4'b0010);
      read_check(b, REG_P);
      read_check(b, REG_L);
      read_check(b, REG_LIMIT);
      read_check(b, REG_MAP + 4 * (NODES - 1));
      for (int half = 0; half < 2; half++) begin
        read_check(b, REG_XMASK + 8 * (NODES - 1) + 4 * half);
        read_check(b, REG_XMASK + 4 * half);
      end
    end
    bus(1'b1, REG_STATUS, '1, 4'hF, rdata, err);
    if (err !== 1'b1) error("write of BANK_STATUS accepted");

    // Holes in the window and misaligned addresses
    foreach (UNMAPPED[k]) begin
      for (int write = 0; write < 2; write++) begin
        bus(write[0], UNMAPPED[k], '1, 4'hF, rdata, err);
        if (err !== 1'b1)
          error($sformatf("%s of unmapped offset %h accepted", write ? "write" : "read",
                          UNMAPPED[k]));
      end
    end
    for (int b = 0; b < 2; b++) begin
      read_check(b, REG_P);
      read_check(b, REG_L);
      read_check(b, REG_LIMIT);
    end
    check_status("after a BANK_STATUS write");
    verdict("field masks and byte strobes");

    // Empty bank and P range
    clear_maps(maps);
    directed_bank("empty bank, P = W", 0, W, 1, maps, ERR_NONE);
    directed_bank("empty bank, P = P_MAX", 1, P_MAX, 65535, maps, ERR_NONE);
    directed_bank("P = W - 1", 0, W - 1, 1, maps, ERR_PLEN);
    directed_bank("P = P_MAX + 1", 1, P_MAX + 1, 1, maps, ERR_PLEN);
    directed_bank("P = 0 and L = 0", 0, 0, 0, maps, ERR_PLEN);
    directed_bank("L = 0", 1, W, 0, maps, ERR_PATLEN);

    // Chain count limits
    for (int n = 0; n < node_count; n++) for (int c = 0; c < chain_count; c++) chain_len[n][c] = 10;
    clear_maps(maps);
    maps[NODES-1] = map_word(1'b1, 1'b0, C_MAX, 0);
    directed_bank("chain count C_MAX", 0, P_MAX, 10, maps, ERR_NONE);
    maps[0] = map_word(1'b1, 1'b0, 0, P_MAX - 1);
    directed_bank("chain count zero", 0, P_MAX, 10, maps, ERR_COUNT, 0);
    maps[0] = map_word(1'b1, 1'b0, C_MAX + 1, C_MAX);
    directed_bank("chain count C_MAX + 1", 0, P_MAX, 10, maps, ERR_COUNT, 0);

    // Slot at the end of the packet
    clear_maps(maps);
    maps[0] = map_word(1'b1, 1'b0, 5, W - 5);
    directed_bank("slot ending exactly at P = W", 1, W, 10, maps, ERR_NONE);
    maps[0] = map_word(1'b1, 1'b0, 5, W - 4);
    directed_bank("slot one bit beyond P", 1, W, 10, maps, ERR_SLOT, 0);
    clear_maps(maps);
    maps[NODES/2] = map_word(1'b1, 1'b1, C_MAX, P_MAX - 3 * C_MAX);
    directed_bank("compare slot ending exactly at P_MAX", 0, P_MAX, 10, maps, ERR_NONE);
    maps[NODES/2] = map_word(1'b1, 1'b1, C_MAX, P_MAX - 3 * C_MAX + 1);
    directed_bank("compare slot one bit beyond P_MAX", 0, P_MAX, 10, maps, ERR_SLOT, NODES / 2);

    // Touching and overlapping slots
    clear_maps(maps);
    maps[1] = map_word(1'b1, 1'b1, 3, 0);
    maps[0] = map_word(1'b1, 1'b0, 4, 9);
    maps[NODES-1] = map_word(1'b1, 1'b0, 2, 13);
    directed_bank("touching slots", 1, W + 8, 10, maps, ERR_NONE);
    maps[NODES-1] = map_word(1'b1, 1'b0, 2, 12);
    directed_bank("overlap by one bit with a higher node", 1, W + 8, 10, maps, ERR_OVERLAP, 0);
    maps[NODES-1] = map_word(1'b1, 1'b0, 2, 13);
    maps[0]       = map_word(1'b1, 1'b0, 4, 8);
    directed_bank("overlap by one bit at the start of a slot", 1, W + 8, 10, maps, ERR_OVERLAP, 0);
    maps[0] = map_word(1'b0, 1'b0, 4, 8);
    maps[2] = map_word(1'b1, 1'b0, 0, 0);
    directed_bank("count zero inside another slot", 1, W + 8, 10, maps, ERR_COUNT, 2);

    // Pattern length against the longest chain
    draw_chain_lengths();
    clear_maps(maps);
    longest_node = NODES - 1;
    for (int c = 0; c < chain_count; c++) chain_len[longest_node][c] = 100 + c;
    chain_len[longest_node][C_MAX-1] = 60000;
    maps[longest_node] = map_word(1'b1, 1'b0, C_MAX - 1, 0);
    last = 100 + C_MAX - 2;
    slow_nodes = 1'b1;
    directed_bank("L equal to the longest chain", 0, P_MAX, last, maps, ERR_NONE);
    directed_bank("L one below the longest chain", 0, P_MAX, last - 1, maps, ERR_CHAIN,
                  longest_node);
    slow_nodes = 1'b0;
    directed_bank("L one below the longest chain, fast nodes", 0, P_MAX, last - 1, maps,
                  ERR_CHAIN, longest_node);
    maps[0] = map_word(1'b1, 1'b0, 1, C_MAX);
    chain_len[0][0] = last;
    directed_bank("L below a chain of a lower node", 0, P_MAX, last - 1, maps, ERR_CHAIN, 0);
    maps[longest_node] = map_word(1'b1, 1'b0, 2, 0);
    maps[0]            = map_word(1'b1, 1'b0, 0, 0);
    directed_bank("count error ahead of a length error", 0, P_MAX, 50, maps, ERR_COUNT, 0);

    // A write clears VALID, a refused one does not
    clear_maps(maps);
    maps[0] = map_word(1'b1, 1'b0, 1, 0);
    chain_len[0][0] = 1;
    directed_bank("valid bank for the write tests", 1, W, 1, maps, ERR_NONE);
    in_use[1] = 1'b1;
    write_bank(1, REG_L, 5);
    write_bank(1, REG_MAP, map_word(1'b1, 1'b0, 2, 0));
    commit(2'b10, "commit of a bank in use", 1'b1);
    check_status("bank in use");
    read_check(1, REG_L);
    read_check(1, REG_MAP);
    if (model_valid[1] !== 1'b1) error("bench lost VALID1");
    in_use[1] = 1'b0;
    verdict("write and commit of a bank in use");
    write_bank(1, REG_L, 1);
    check_status("after a write");
    commit(2'b10, "recommit");
    verdict("a write clears VALID");

    // Chain length write
    directed_bank("valid bank 0 for a length write", 0, W, 1, maps, ERR_NONE);
    commit(2'b10, "valid bank 1 for a length write");
    len_written = 1'b1;
    cycle();
    len_written = 1'b0;
    model_valid[0] = 1'b0;
    model_valid[1] = 1'b0;
    repeat (2) cycle();
    check_status("after a chain length write");
    verdict("a chain length write clears both VALID bits");

    // Chain length written during validation
    slow_nodes = 1'b1;
    begin
      logic [31:0] status;
      int          waited;
      bus(1'b1, REG_CTRL, 32'd1, 4'hF, rdata, err);
      repeat (4) cycle();
      len_written = 1'b1;
      cycle();
      len_written     = 1'b0;
      model_valid[0]  = 1'b0;
      model_valid[1]  = 1'b0;
      result_known[0] = 1'b0;
      waited          = 0;
      do begin
        read_status(status);
        waited++;
      end while (status[2] === 1'b1 && waited < BUSY_WATCHDOG);
      check_status("validation with a chain length write inside it");
    end
    slow_nodes = 1'b0;
    verdict("a chain length write during validation leaves the bank invalid");

    // Write in the cycle of a header acceptance
    clear_maps(maps);
    maps[0] = map_word(1'b1, 1'b0, 1, 0);
    chain_len[0][0] = 1;
    load_bank(0, W, 1, 0, maps);
    for (int offset = 0; offset <= 8; offset++) begin
      for (int named = 0; named < 2; named++) accept_race(offset, named);
    end
    verdict("bank write against header acceptance");

    // Commit of bank 1 in the cycles of a header acceptance naming bank 0
    load_bank(1, W, 1, 0, maps);
    for (int offset = 0; offset <= 8; offset++) commit_accept_race(offset);
    verdict("commit against an acceptance of the other bank");

    // Commit while the other bank validates
    draw_chain_lengths();
    for (int round = 0; round < 4; round++) begin
      int          p;
      int          l;
      int          limit;
      for (int n = 0; n < node_count; n++) maps[n] = map_word(1'b1, 1'b0, 1, n);
      load_bank(0, P_MAX, 65535, 0, maps);
      if (round == 0) begin
        for (int n = 0; n < node_count; n++) chain_len[n][0] = n;
      end else begin
        random_bank(p, l, limit, maps);
      end
      if (round == 0) load_bank(1, P_MAX, 65535, 0, maps);
      else load_bank(1, p, l, limit, maps);
      slow_nodes = round < 2;
      commit_overlapped();
    end
    commit(2'b11, "commit of both banks in one write");
    verdict("commit while the other bank validates");
  endtask

  // ==========================================================================
  // Compressed modes and X-masks
  // ==========================================================================

  task automatic directed_compress();
    logic [31:0] maps  [NODES];
    logic [31:0] status;
    logic [31:0] rdata;
    bit          err;
    int          top_q;
    int          p;

    for (int n = 0; n < node_count; n++) for (int c = 0; c < chain_count; c++) chain_len[n][c] = 10;
    top_q = 0;
    while ((2 << top_q) <= CH_MAX) top_q++;

    // Compression fields with COMPRESS clear
    clear_maps(maps);
    maps[0] = map_word(1'b1, 1'b1, 3, 0, 1'b0, 15, 3);
    maps[1] = map_word(1'b1, 1'b0, 1, 9, 1'b0, 0, 3);
    maps[NODES-1] = map_word(1'b1, 1'b0, 2, 10, 1'b0, CH_MAX + 1, 2);
    directed_bank("fields with COMPRESS clear, touching slots", 0, W + 8, 10, maps, ERR_NONE);
    maps[1] = map_word(1'b1, 1'b0, 1, 8, 1'b0, 0, 3);
    directed_bank("fields with COMPRESS clear, overlap by the compare width", 0, W + 8, 10, maps,
                  ERR_OVERLAP, 0);
    maps[1] = map_word(1'b1, 1'b0, 1, 9, 1'b0, 0, 3);
    maps[NODES-1] = map_word(1'b1, 1'b0, 2, W + 7, 1'b0, 1, 0);
    directed_bank("fields with COMPRESS clear, stream slot beyond P", 0, W + 8, 10, maps, ERR_SLOT,
                  NODES - 1);
    maps[NODES-1] = map_word(1'b1, 1'b0, 2, 10, 1'b0, 1, 0);
    maps[0]       = map_word(1'b1, 1'b1, 0, 0, 1'b0, 0, 0);
    directed_bank("fields with COMPRESS clear, count zero", 0, W + 8, 10, maps, ERR_COUNT, 0);

    // Rule 7
    clear_maps(maps);
    maps[1] = map_word(1'b1, 1'b0, C_MAX, 0, 1'b1, 1, 0);
    directed_bank("M = 1", 1, P_MAX, 10, maps, ERR_NONE);
    maps[1] = map_word(1'b1, 1'b1, C_MAX, 0, 1'b1, CH_MAX, top_q);
    directed_bank("M = CH_MAX, q = CH_MAX", 1, P_MAX, 10, maps, ERR_NONE);
    maps[1] = map_word(1'b1, 1'b0, C_MAX, 0, 1'b1, 0, 0);
    directed_bank("M = 0", 1, P_MAX, 10, maps, ERR_CHANNELS, 1);
    maps[1] = map_word(1'b1, 1'b1, C_MAX, 0, 1'b1, CH_MAX + 1, 0);
    directed_bank("M = CH_MAX + 1", 1, P_MAX, 10, maps, ERR_CHANNELS, 1);
    maps[1] = map_word(1'b1, 1'b0, C_MAX, 0, 1'b1, 15, 0);
    directed_bank("M = 15", 1, P_MAX, 10, maps, ERR_CHANNELS, 1);

    // Rule 8
    maps[1] = map_word(1'b1, 1'b0, 1, 0, 1'b1, 1, 1);
    directed_bank("q = 2 above n = 1", 1, P_MAX, 10, maps, ERR_OUTPUTS, 1);
    maps[1] = map_word(1'b1, 1'b0, CH_MAX - 1, 0, 1'b1, 2, top_q);
    directed_bank("q = CH_MAX above n = CH_MAX - 1", 1, P_MAX, 10, maps, ERR_OUTPUTS, 1);
    maps[1] = map_word(1'b1, 1'b1, CH_MAX, 0, 1'b1, 2, top_q);
    directed_bank("q = CH_MAX at n = CH_MAX", 1, P_MAX, 10, maps, ERR_NONE);
    maps[1] = map_word(1'b1, 1'b0, C_MAX, 0, 1'b1, 2, 3);
    directed_bank("q = 8 at n = C_MAX", 1, P_MAX, 10, maps, (CH_MAX < 8) ? ERR_OUTPUTS : ERR_NONE,
                  1);
    maps[1] = map_word(1'b1, 1'b1, 8, 0, 1'b1, CH_MAX, 3);
    directed_bank("q = 8 at n = 8", 1, P_MAX, 10, maps, (CH_MAX < 8) ? ERR_OUTPUTS : ERR_NONE, 1);

    // Rule order around rules 7 and 8
    maps[1] = map_word(1'b1, 1'b0, 0, 0, 1'b1, 0, 3);
    directed_bank("count error ahead of rules 7 and 8", 1, P_MAX, 10, maps, ERR_COUNT, 1);
    maps[1] = map_word(1'b1, 1'b0, 1, 0, 1'b1, 0, 3);
    directed_bank("rule 7 ahead of rule 8", 1, P_MAX, 10, maps, ERR_CHANNELS, 1);
    maps[1] = map_word(1'b1, 1'b1, 1, P_MAX - 1, 1'b1, 1, 1);
    directed_bank("rule 8 ahead of rule 4", 1, P_MAX, 10, maps, ERR_OUTPUTS, 1);
    maps[1] = map_word(1'b1, 1'b1, 1, P_MAX - 1, 1'b1, 0, 0);
    directed_bank("rule 7 ahead of rule 4", 1, P_MAX, 10, maps, ERR_CHANNELS, 1);
    maps[1] = map_word(1'b1, 1'b0, 2, 0, 1'b1, 1, 0);
    maps[0] = map_word(1'b1, 1'b0, 2, 0, 1'b0, 0, 0);
    maps[NODES-1] = map_word(1'b1, 1'b0, 1, 40, 1'b1, 0, 0);
    directed_bank("overlap at a lower node ahead of rule 7 at a higher node", 1, P_MAX, 10, maps,
                  ERR_OVERLAP, 0);
    maps[0] = map_word(1'b1, 1'b0, 2, 2, 1'b0, 0, 0);
    directed_bank("rule 7 at the last node", 1, P_MAX, 10, maps, ERR_CHANNELS, NODES - 1);
    maps[0] = map_word(1'b1, 1'b0, 1, 2, 1'b1, 1, 1);
    directed_bank("rule 8 at a lower node ahead of rule 7", 1, P_MAX, 10, maps, ERR_OUTPUTS, 0);
    maps[0] = map_word(1'b1, 1'b0, 1, 2, 1'b1, 1, 0);
    maps[NODES-1] = map_word(1'b1, 1'b0, 1, 40, 1'b0, 0, 0);
    maps[2] = map_word(1'b1, 1'b0, 5, 60, 1'b1, 1, 0);
    chain_len[2][4] = 11;
    directed_bank("length error of a compressed node", 1, P_MAX, 10, maps, ERR_CHAIN, 2);
    chain_len[2][4] = 10;

    // Compressed stream slot, max(m, q), at the end of the packet
    clear_maps(maps);
    maps[0] = map_word(1'b1, 1'b0, C_MAX, W - CH_MAX, 1'b1, CH_MAX, 0);
    directed_bank("compressed stream m > q ending at P", 0, W, 10, maps, ERR_NONE);
    maps[0] = map_word(1'b1, 1'b0, C_MAX, W - CH_MAX + 1, 1'b1, CH_MAX, 0);
    directed_bank("compressed stream m > q one bit beyond P", 0, W, 10, maps, ERR_SLOT, 0);
    maps[0] = map_word(1'b1, 1'b0, C_MAX, W - CH_MAX, 1'b1, 1, top_q);
    directed_bank("compressed stream q > m ending at P", 0, W, 10, maps, ERR_NONE);
    maps[0] = map_word(1'b1, 1'b0, C_MAX, W - CH_MAX + 1, 1'b1, 1, top_q);
    directed_bank("compressed stream q > m one bit beyond P", 0, W, 10, maps, ERR_SLOT, 0);

    // Compressed compare slot, m + 2q, at the end of the packet
    p = 3 * CH_MAX + 5;
    if (p < W) p = W;
    clear_maps(maps);
    maps[NODES-1] = map_word(1'b1, 1'b1, C_MAX, p - 3 * CH_MAX, 1'b1, CH_MAX, top_q);
    directed_bank("compressed compare ending at P", 0, p, 10, maps, ERR_NONE);
    maps[NODES-1] = map_word(1'b1, 1'b1, C_MAX, p - 3 * CH_MAX + 1, 1'b1, CH_MAX, top_q);
    directed_bank("compressed compare one bit beyond P", 0, p, 10, maps, ERR_SLOT, NODES - 1);
    maps[NODES-1] = map_word(1'b1, 1'b1, 1, p - 3, 1'b1, 1, 0);
    directed_bank("compressed compare with m = q = 1 ending at P", 0, p, 10, maps, ERR_NONE);
    maps[NODES-1] = map_word(1'b1, 1'b1, 1, p - 2, 1'b1, 1, 0);
    directed_bank("compressed compare with m = q = 1 one bit beyond P", 0, p, 10, maps, ERR_SLOT,
                  NODES - 1);

    // Overlap with compressed slots
    clear_maps(maps);
    maps[1] = map_word(1'b1, 1'b1, 4, 0, 1'b1, 2, 1);
    maps[0] = map_word(1'b1, 1'b0, 2, 6, 1'b0, 0, 0);
    directed_bank("stream slot touching a compressed compare slot", 1, W + 8, 10, maps, ERR_NONE);
    maps[0] = map_word(1'b1, 1'b0, 2, 5, 1'b0, 0, 0);
    directed_bank("stream slot inside a compressed compare slot", 1, W + 8, 10, maps, ERR_OVERLAP,
                  0);
    clear_maps(maps);
    maps[1] = map_word(1'b1, 1'b0, 4, 10, 1'b1, 1, 2);
    maps[0] = map_word(1'b1, 1'b0, 2, 14, 1'b0, 0, 0);
    directed_bank("stream slot touching a compressed stream slot of width q", 1, W + 8, 10, maps,
                  ERR_NONE);
    maps[0] = map_word(1'b1, 1'b0, 2, 13, 1'b0, 0, 0);
    directed_bank("stream slot inside a compressed stream slot of width q", 1, W + 8, 10, maps,
                  ERR_OVERLAP, 0);
    maps[1] = map_word(1'b1, 1'b0, 1, 10, 1'b1, 3, 0);
    maps[0] = map_word(1'b1, 1'b0, 2, 8, 1'b0, 0, 0);
    directed_bank("stream slot touching a compressed stream slot of width m", 1, W + 8, 10, maps,
                  ERR_NONE);
    maps[0] = map_word(1'b1, 1'b0, 2, 9, 1'b0, 0, 0);
    directed_bank("stream slot overlapping a compressed stream slot of width m", 1, W + 8, 10,
                  maps, ERR_OVERLAP, 0);
    clear_maps(maps);
    maps[0] = map_word(1'b1, 1'b1, 2, 0, 1'b1, 1, 1);
    maps[2] = map_word(1'b1, 1'b1, 1, 5, 1'b1, 1, 0);
    maps[NODES-1] = map_word(1'b1, 1'b0, 2, 8, 1'b1, 2, 1);
    directed_bank("three compressed slots touching", 1, W + 8, 10, maps, ERR_NONE);
    maps[NODES-1] = map_word(1'b1, 1'b0, 2, 7, 1'b1, 2, 1);
    directed_bank("compressed compare overlapping a compressed stream slot", 1, W + 8, 10, maps,
                  ERR_OVERLAP, 2);
    clear_maps(maps);
    maps[0] = map_word(1'b1, 1'b0, 4, 0, 1'b0, 0, 0);
    maps[1] = map_word(1'b1, 1'b0, 0, 2, 1'b1, 2, 0);
    directed_bank("stream slot over a compressed slot with count zero", 1, W + 8, 10, maps,
                  ERR_OVERLAP, 0);

    // Four-bit error fields of both banks
    clear_maps(maps);
    maps[0] = map_word(1'b1, 1'b0, 1, 0, 1'b1, 1, 1);
    load_bank(0, W, 10, 0, maps);
    maps[0] = map_word(1'b1, 1'b0, 1, 0, 1'b1, 0, 0);
    load_bank(1, W, 10, 0, maps);
    commit(2'b11, "codes 8 and 7 in one commit");
    read_status(status);
    if (status[11:8] !== 4'd8 || status[15:12] !== 4'd7 || status[1:0] !== 2'b00 ||
        status[21:16] !== 6'd0 || status[29:24] !== 6'd0 || status[7:6] !== 2'b00 ||
        status[23:22] !== 2'b00 || status[31:30] !== 2'b00)
      error($sformatf("BANK_STATUS %h after codes 8 and 7, expected ERR0 8 and ERR1 7", status));
    maps[0] = map_word(1'b1, 1'b0, 1, 0, 1'b1, 1, 1);
    load_bank(1, W, 10, 0, maps);
    commit(2'b10, "code 8 in bank 1");
    read_status(status);
    if (status[15:12] !== 4'd8) error($sformatf("ERR1 of BANK_STATUS %h, expected 8", status));
    verdict("four-bit error fields");

    // X-mask writes against the banks in use
    clear_maps(maps);
    maps[0] = map_word(1'b1, 1'b0, C_MAX, 0, 1'b1, CH_MAX, top_q);
    maps[NODES-1] = map_word(1'b1, 1'b1, 2, C_MAX, 1'b0, 0, 0);
    load_bank(0, P_MAX, 10, 0, maps);
    load_bank(1, P_MAX, 10, 0, maps);
    commit(2'b11, "valid banks for the X-mask tests");
    for (int b = 0; b < 2; b++) begin
      for (int half = 0; half < 2; half++) begin
        write_bank(b, REG_XMASK + 4 * half, $urandom());
        write_bank(b, REG_XMASK + 8 * (NODES - 1) + 4 * half, $urandom());
        check_status($sformatf("VALID%0d after an XMASK_%s write", b, half ? "HI" : "LO"));
        read_check(b, REG_XMASK + 4 * half);
        commit(2'b01 << b, "recommit after an X-mask write");
      end
    end
    verdict("X-mask write clears VALID");

    for (int b = 0; b < 2; b++) begin
      in_use[b] = 1'b1;
      for (int half = 0; half < 2; half++) begin
        write_bank(b, REG_XMASK + 4 * half, $urandom());
        write_bank(b, REG_XMASK + 8 * (NODES - 1) + 4 * half, $urandom(), 4'b0110);
        read_check(b, REG_XMASK + 4 * half);
        read_check(b, REG_XMASK + 8 * (NODES - 1) + 4 * half);
      end
      check_status($sformatf("X-mask writes refused while bank %0d is in use", b));
      check_outputs(b);
      write_bank(1 - b, REG_XMASK + 4 * (b % 2), $urandom());
      write_bank(1 - b, REG_XMASK + 8 * (NODES - 1), $urandom(), 4'b1001);
      check_status($sformatf("X-mask writes to bank %0d while bank %0d is in use", 1 - b, b));
      read_check(1 - b, REG_XMASK + 4 * (b % 2));
      read_check(1 - b, REG_XMASK + 8 * (NODES - 1));
      commit(2'b01 << (1 - b), "commit of the other bank while one is in use");
      if (model_valid[1-b] !== 1'b1) error("bench model leaves the other bank invalid");
      check_outputs(b);
      in_use[b] = 1'b0;
    end
    verdict("X-mask writes refused in use, taken in the other bank");

    // X-mask write against a header acceptance
    clear_maps(maps);
    maps[0] = map_word(1'b1, 1'b0, 1, 0);
    chain_len[0][0] = 1;
    load_bank(0, W, 1, 0, maps);
    for (int offset = 0; offset <= 8; offset++) begin
      for (int named = 0; named < 2; named++) accept_race(offset, named, REG_XMASK + 8 * (NODES - 1));
    end
    verdict("X-mask write against header acceptance");
  endtask

  // Commit bank 0, then bank 1 while bank 0 is still busy
  task automatic commit_overlapped();
    logic [31:0] rdata;
    logic [31:0] status;
    bit          err;
    int          code;
    int          node;
    bus(1'b1, REG_CTRL, 32'd1, 4'hF, rdata, err);
    if (err !== 1'b0) error("commit of bank 0 refused");
    validate(0, code, node);
    model_err[0]    = code;
    model_node[0]   = node;
    model_valid[0]  = code == ERR_NONE;
    result_known[0] = 1'b1;
    read_status(status);
    if (status[2] !== 1'b1) error("bank 0 no longer busy when bank 1 is committed");
    commit(2'b10, "commit while the other bank validates", 1'b0, 2'b01);
  endtask

  // A bank write whose answer meets a header acceptance, with the bank in
  // use from the cycle after the acceptance
  bit race_reported;

  task automatic accept_race(int offset, int named, int register = REG_L);
    logic [31:0] value;
    int          b;
    b     = 0;
    value = 32'(draw(1, 65535));
    write_bank(b, register, 32'(draw(1, 65535)));
    commit(2'b01, "valid bank before a header acceptance");
    if (model_valid[b] !== 1'b1) error("bank for the acceptance race is not valid");
    fork
      write_bank(b, register, value, 4'hF, 1'b1);
      begin
        repeat (offset) cycle();
        accept_valid = 1'b1;
        accept_bank  = (named == 1) ? 1'(b) : 1'(1 - b);
        cycle();
        accept_valid     = 1'b0;
        in_use[accept_bank] = 1'b1;
      end
    join
    if (errors != 0 && !race_reported) begin
      race_reported = 1'b1;
      $display("  race: acceptance %0d cycles after the request, bank %0d named, request cycle %0d, ready cycle %0d, acceptance cycle %0d",
               offset, accept_bank, last_request_cycle, last_ready_cycle, accept_cycle[accept_bank]);
    end
    repeat (3) cycle();
    read_check(b, register);
    check_status("after the acceptance race");
    in_use = '0;
    repeat (2) cycle();
  endtask

  // A header naming the other bank never refuses a commit
  task automatic commit_accept_race(int offset);
    fork
      commit(2'b10, $sformatf("commit of bank 1 with bank 0 accepted after %0d cycles", offset));
      begin
        repeat (offset) cycle();
        accept_valid = 1'b1;
        accept_bank  = 1'b0;
        cycle();
        accept_valid = 1'b0;
        in_use[0]    = 1'b1;
      end
    join
    repeat (3) cycle();
    in_use = '0;
    repeat (2) cycle();
  endtask

  // Random banks on both sides, with refusals and length writes between
  task automatic random_banks();
    logic [31:0] maps[NODES];
    int          p;
    int          l;
    int          limit;
    for (int k = 0; k < RANDOM_BANKS; k++) begin
      int b;
      b = k % 2;
      if (k % 10 == 0) begin
        draw_chain_lengths();
        len_written = 1'b1;
        cycle();
        len_written    = 1'b0;
        model_valid[0] = 1'b0;
        model_valid[1] = 1'b0;
        cycle();
      end
      random_bank(p, l, limit, maps);
      load_bank(b, p, l, limit, maps);
      slow_nodes = ($urandom() % 4) == 0;
      if (($urandom() % 5) == 0) begin
        in_use[b] = 1'b1;
        write_bank(b, REG_P, draw(0, 8191));
        commit(2'b01 << b, "refused random commit", 1'b1);
        in_use[b] = 1'b0;
      end
      commit(2'b01 << b, $sformatf("random bank %0d", k));
      verdict($sformatf("random bank %0d on bank %0d", k, b));
    end
  endtask


  // ==========================================================================
  // Races
  // ==========================================================================

  function automatic void model_commit(int b);
    int code;
    int node;
    validate(b, code, node);
    model_err[b]    = code;
    model_node[b]   = node;
    model_valid[b]  = code == ERR_NONE;
    result_known[b] = 1'b1;
    code_count[code]++;
  endfunction

  // Polls BANK_STATUS until neither bank is busy, then checks it
  task automatic await_idle(string label);
    logic [31:0] status;
    int          start;
    start = cycle_count;
    do begin
      read_status(status);
      if (cycle_count - start > BUSY_WATCHDOG) begin
        error($sformatf("%s: watchdog, validation never ended", label));
        break;
      end
    end while (status[3:2] !== 2'b00);
    check_status(label);
    for (int b = 0; b < 2; b++) check_outputs(b);
  endtask

  // A bank register write, an X-mask write, a commit of the bank and a commit
  // of both banks, each swept over the bank's validation from its first cycle
  // to past its end. Each is refused with no effect while BUSY is set in the
  // cycle that takes it, and taken after. Both outcomes must occur in every
  // sweep.
  task automatic validation_races();
    logic [31:0] maps[NODES];
    logic [31:0] rdata;
    bit          err;
    int          span;
    int          refused[4];
    int          taken[4];
    string       kinds[4] = '{"bank register write", "X-mask write", "commit", "commit of both banks"};
    clear_maps(maps);
    for (int n = 0; n < node_count; n++) for (int c = 0; c < chain_count; c++) chain_len[n][c] = 1;
    maps[NODES-1] = map_word(1'b1, 1'b0, 1, 0);
    span = LEN_WAIT + NODES + 6;
    for (int b = 0; b < 2; b++) begin
      refused = '{0, 0, 0, 0};
      taken   = '{0, 0, 0, 0};
      load_bank(1 - b, W, 1, 0, maps);
      for (int delay = 0; delay <= span; delay++) begin
        for (int kind = 0; kind < 4; kind++) begin
          load_bank(b, W, 1, 0, maps);
          bus(1'b1, REG_CTRL, 32'd1 << b, 4'hF, rdata, err);
          if (err !== 1'b0) error($sformatf("commit of bank %0d refused before the race", b));
          model_commit(b);
          repeat (delay) cycle();
          case (kind)
            0: write_bank(b, REG_L, 32'(draw(1, 65535)));
            1: write_bank(b, REG_XMASK + 8 * (NODES - 1), $urandom(), 4'($urandom()));
            default: begin
              logic [1:0] banks;
              banks = (kind == 2) ? 2'b01 << b : 2'b11;
              bus(1'b1, REG_CTRL, {30'd0, banks}, 4'hF, rdata, err);
              if (err !== busy_at_take[b])
                error($sformatf("commit %b with BUSY%0d %b when taken: err %b", banks, b,
                                busy_at_take[b], err));
              if (err === 1'b0) for (int k = 0; k < 2; k++) if (banks[k]) model_commit(k);
            end
          endcase
          if (busy_at_take[b] === 1'b1) refused[kind]++;
          else taken[kind]++;
          await_idle($sformatf("%s %0d cycles into the validation of bank %0d", kinds[kind], delay,
                               b));
          if (kind < 2) read_check(b, (kind == 0) ? REG_L : REG_XMASK + 8 * (NODES - 1));
        end
      end
      for (int kind = 0; kind < 4; kind++) begin
        $display("  %s against the validation of bank %0d: %0d refused, %0d taken", kinds[kind], b,
                 refused[kind], taken[kind]);
        if (refused[kind] == 0 || taken[kind] == 0)
          error($sformatf("%s sweep of bank %0d did not straddle the validation", kinds[kind], b));
      end
      verdict($sformatf("writes and commits during the validation of bank %0d", b));
    end
  endtask

  // A commit of both banks is refused whole when one of them is in use, busy
  // or named by a header accepted in the cycle that takes it, and then leaves
  // the other bank as it was.
  task automatic two_bank_commit_races();
    logic [31:0] maps[NODES];
    logic [31:0] rdata;
    logic [31:0] status_before;
    logic [31:0] status_after;
    bit          err;
    clear_maps(maps);
    maps[0] = map_word(1'b1, 1'b0, 1, 0);
    chain_len[0][0] = 1;

    // One bank in use, the other written since its last commit
    for (int b = 0; b < 2; b++) begin
      load_bank(0, W, 1, 0, maps);
      load_bank(1, W, 1, 0, maps);
      commit(2'b11, "valid banks before a two-bank commit");
      write_bank(1 - b, REG_L, 2);
      read_status(status_before);
      in_use[b] = 1'b1;
      bus(1'b1, REG_CTRL, 32'd3, 4'hF, rdata, err);
      if (err !== 1'b1) error($sformatf("commit of both banks taken with bank %0d in use", b));
      read_status(status_after);
      if (status_after[3:2] !== 2'b00 || status_after[1:0] !== status_before[1:0] ||
          status_after[29:8] !== status_before[29:8])
        error($sformatf("refused commit with bank %0d in use changed BANK_STATUS from %h to %h", b,
                        status_before, status_after));
      in_use[b] = 1'b0;
      check_status($sformatf("two-bank commit refused, bank %0d in use", b));
      commit(2'b01 << (1 - b), "commit of the written bank alone");
      verdict($sformatf("two-bank commit with bank %0d in use", b));
    end

    // One bank busy
    for (int b = 0; b < 2; b++) begin
      write_bank(1 - b, REG_L, 3);
      bus(1'b1, REG_CTRL, 32'd1 << b, 4'hF, rdata, err);
      if (err !== 1'b0) error($sformatf("commit of bank %0d refused", b));
      model_commit(b);
      bus(1'b1, REG_CTRL, 32'd3, 4'hF, rdata, err);
      if (err !== 1'b1 || busy_at_take[b] !== 1'b1)
        error($sformatf("commit of both banks with bank %0d busy: err %b, BUSY %b", b, err,
                        busy_at_take[b]));
      read_status(status_after);
      if (status_after[3-b] !== 1'b0 || status_after[1-b] !== 1'b0)
        error($sformatf("refused two-bank commit started bank %0d: BANK_STATUS %h", 1 - b,
                        status_after));
      await_idle($sformatf("two-bank commit refused, bank %0d busy", b));
      verdict($sformatf("two-bank commit with bank %0d busy", b));
    end

    // A header naming one bank accepted in the cycles around the commit
    for (int named = 0; named < 2; named++) begin
      for (int offset = 0; offset <= 6; offset++) begin
        load_bank(0, W, 1, 0, maps);
        load_bank(1, W, 1, 0, maps);
        commit(2'b11, "valid banks before a two-bank commit against an acceptance");
        fork
          bus(1'b1, REG_CTRL, 32'd3, 4'hF, rdata, err);
          begin
            repeat (offset) cycle();
            accept_valid = 1'b1;
            accept_bank  = 1'(named);
            cycle();
            accept_valid     = 1'b0;
            in_use[named]    = 1'b1;
          end
        join
        if (err === 1'b0 && accept_cycle[named] >= last_request_cycle && valid_at_accept[named])
          error($sformatf("two-bank commit taken, but a header accepted in cycle %0d saw bank %0d valid",
                          accept_cycle[named], named));
        if (err === 1'b1 && (accept_cycle[named] < last_request_cycle ||
                             accept_cycle[named] > last_ready_cycle) && !in_use_at_ready[named])
          error($sformatf("two-bank commit refused with no acceptance of bank %0d during it", named));
        repeat (3) cycle();
        read_status(status_after);
        if (err === 1'b1 && status_after[3:2] !== 2'b00)
          error($sformatf("refused two-bank commit left a bank busy: BANK_STATUS %h", status_after));
        if (err === 1'b0) begin
          model_commit(0);
          model_commit(1);
        end
        in_use = '0;
        await_idle($sformatf("two-bank commit, bank %0d accepted %0d cycles after the request",
                             named, offset));
      end
      verdict($sformatf("two-bank commit against an acceptance of bank %0d", named));
    end
  endtask

  // ERR_NODE reads zero after rule 1 or 2 fails, also where the bank's
  // previous validation left another node there
  task automatic err_node_races();
    logic [31:0] maps[NODES];
    for (int b = 0; b < 2; b++) begin
      clear_maps(maps);
      maps[NODES-1] = map_word(1'b1, 1'b0, 0, 0);
      directed_bank($sformatf("count error at the last node of bank %0d", b), b, W, 1, maps,
                    ERR_COUNT, NODES - 1);
      directed_bank($sformatf("rule 1 after a node error in bank %0d", b), b, W - 1, 1, maps,
                    ERR_PLEN);
      directed_bank($sformatf("node error again in bank %0d", b), b, W, 1, maps, ERR_COUNT,
                    NODES - 1);
      directed_bank($sformatf("rule 2 after a node error in bank %0d", b), b, W, 0, maps,
                    ERR_PATLEN);
    end
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  int unsigned seed;

  initial begin
    node_count  = NODES;
    chain_count = C_MAX;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("slot scheduler testbench: W %0d, %0d nodes, C_MAX %0d, P_MAX %0d, seed %0d", W,
             NODES, C_MAX, P_MAX, seed);
    cfg_req      = '0;
    in_use       = '0;
    accept_valid = 1'b0;
    accept_bank  = 1'b0;
    len_written  = 1'b0;
    slow_nodes   = 1'b0;
    accept_cycle = '{-10, -10};

    // A falling edge, so that the asynchronous reset takes the random state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    cycle();

    directed();
    directed_compress();
    validation_races();
    two_bank_commit_races();
    err_node_races();
    random_banks();

    // Reset in mid-validation
    commit(2'b00, "empty commit");
    begin
      logic [31:0] rdata;
      bit          err;
      bus(1'b1, REG_CTRL, 32'd3, 4'hF, rdata, err);
      repeat (5) cycle();
      reset();
      check_status("reset in mid-validation");
      read_check(0, REG_P);
      read_check(1, REG_MAP);
      verdict("reset in mid-validation");
    end

    $display("validation codes: valid %0d, P %0d, L %0d, count %0d, slot %0d, overlap %0d",
             code_count[0], code_count[1], code_count[2], code_count[3], code_count[4],
             code_count[5]);
    $display("validation codes: chain %0d, channels %0d, outputs %0d", code_count[6],
             code_count[7], code_count[8]);
    $display("longest BUSY seen: at least %0d cycles, %0d length checks", worst_busy,
             starts_seen);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "slot scheduler testbench failed");
    $finish;
  end

endmodule
