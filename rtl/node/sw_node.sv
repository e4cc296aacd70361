// ============================================================================
// sw_node.sv : scan node, slot assembly, core port and responses
// ============================================================================

module sw_node #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    parameter int unsigned INDEX = 0,
    parameter type cmd_t = sw_build_pkg::cmd_t,
    parameter type nstat_t = sw_build_pkg::nstat_t,
    parameter type unload_t = sw_build_pkg::unload_t,
    parameter type reply_t = sw_build_pkg::reply_t,
    parameter type bank_t = sw_build_pkg::bank_t,
    parameter type nmap_t = sw_build_pkg::nmap_t,
    parameter type xmask_wr_t = sw_build_pkg::xmask_wr_t,
    parameter type core_req_t = sw_build_pkg::core_req_t,
    parameter type core_rsp_t = sw_build_pkg::core_rsp_t,
    parameter type cfg_req_t = sw_pkg::sw_cfg_req_t,
    parameter type cfg_rsp_t = sw_pkg::sw_cfg_rsp_t
) (
    input  logic            clk,
    input  logic            rst_n,
    input  cmd_t            cmd,
    input  bank_t     [1:0] bank,
    input  nmap_t     [1:0] nmap,
    input  xmask_wr_t       xmask_wr,
    output core_req_t       core_req,
    input  core_rsp_t       core_rsp,
    output nstat_t          stat,
    output reply_t          reply,
    input  cfg_req_t        cfg_req,
    output cfg_rsp_t        cfg_rsp,
    input  logic            any_in_use,
    output logic            len_written,
    input  logic            lencheck_start,
    input  logic            lencheck_bank,
    output logic            lencheck_ok
);

  import sw_pkg::*;

  localparam int unsigned W = CFG.bus_width;
  localparam int unsigned CHAINS = CFG.max_chains;
  localparam int unsigned CH_MAX = CFG.max_channels;
  localparam int unsigned PHASE_W = $clog2(CFG.packet_max);
  localparam int unsigned PLEN_W = PHASE_W + 1;
  localparam int unsigned COUNT_W = $clog2(CHAINS) + 1;
  localparam int unsigned SLOT_W = 3 * CHAINS;
  localparam int unsigned LANES = 2 * W;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned BLOCKS = (SLOT_W + LANES - 1) / LANES;
  localparam int unsigned POS_W = PLEN_W + 3;
  localparam int unsigned BLOCK_W = POS_W - LANE_W;
  localparam int unsigned ENTRY_W = $clog2(SW_WINDOW);
  localparam int unsigned LEN_W = SW_CHAINLEN_W;
  localparam int unsigned PAT_W = SW_PATLEN_W;
  localparam int unsigned LOG_DEPTH = 32;
  localparam int unsigned LOG_ADDR_W = $clog2(LOG_DEPTH);
  localparam int unsigned LOG_COUNT_W = LOG_ADDR_W + 1;
  localparam int unsigned LOG_W = 33 + CHAINS;
  localparam int unsigned FAIL_COUNT_W = 8;

  typedef logic signed [POS_W-1:0] pos_t;

  // Left rotate: lane l of the result is bit (l - amount) mod LANES
  function automatic logic [LANES-1:0] rotate(input logic [LANES-1:0] value,
                                              input logic [LANE_W-1:0] amount);
    return LANES'(({value, value} << amount) >> LANES);
  endfunction

  // --------------------------------------------------------------------------
  // Static map values
  // --------------------------------------------------------------------------

  // Sums of map fields are registered here to keep adders off the command and
  // request paths. Maps only change while their bank is not in use, so the
  // extra cycle is never seen by a frame.
  logic [1:0]              map_enable;
  logic [1:0]              map_compare;
  logic [1:0]              map_compress;
  logic [1:0][        3:0] map_channels;
  logic [1:0][ CH_MAX-1:0] map_channel_mask;
  logic [1:0][        1:0] map_qlog;
  logic [1:0][PHASE_W-1:0] map_offset;
  logic [1:0][   PLEN_W:0] map_end;
  logic [1:0][   PLEN_W:0] map_next;
  logic [1:0][ PLEN_W+1:0] map_next_end;
  logic [1:0][  PAT_W-1:0] map_patlen;
  logic [1:0][ CHAINS-1:0] map_chains;

  for (genvar b = 0; b < 2; b++) begin : g_map
    logic [COUNT_W+1:0] slot_width;
    logic [COUNT_W+1:0] channel_count;
    logic [COUNT_W+1:0] output_count;
    logic [        1:0] mode;

    assign channel_count = (COUNT_W + 2)'(nmap[b].channels);
    assign output_count = (COUNT_W + 2)'(1 << nmap[b].qlog);
    assign mode = {nmap[b].compress, nmap[b].compare};

    always_comb begin
      case (mode)
        2'b01:   slot_width = (COUNT_W + 2)'(3 * nmap[b].count);
        2'b10:   slot_width = (channel_count > output_count) ? channel_count : output_count;
        2'b11:   slot_width = channel_count + 2 * output_count;
        default: slot_width = (COUNT_W + 2)'(nmap[b].count);
      endcase
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        map_enable[b]       <= 1'b0;
        map_compare[b]      <= 1'b0;
        map_compress[b]     <= 1'b0;
        map_channels[b]     <= '0;
        map_channel_mask[b] <= '0;
        map_qlog[b]         <= '0;
        map_offset[b]       <= '0;
        map_end[b]          <= '0;
        map_next[b]         <= '0;
        map_next_end[b]     <= '0;
        map_patlen[b]       <= '0;
        map_chains[b]       <= '0;
      end else begin
        map_enable[b] <= nmap[b].enable;
        map_compare[b] <= nmap[b].compare;
        map_compress[b] <= nmap[b].compress;
        map_channels[b] <= nmap[b].channels;
        map_qlog[b] <= nmap[b].qlog;
        for (int unsigned i = 0; i < CH_MAX; i++) begin
          map_channel_mask[b][i] <= (5'(i) < 5'(nmap[b].channels));
        end
        map_offset[b] <= nmap[b].offset;
        map_end[b] <= (PLEN_W + 1)'(nmap[b].offset) + (PLEN_W + 1)'(slot_width);
        map_next[b] <= (PLEN_W + 1)'(nmap[b].offset) + (PLEN_W + 1)'(bank[b].plen);
        map_next_end[b] <= (PLEN_W + 2)'(nmap[b].offset) + (PLEN_W + 2)'(slot_width) +
            (PLEN_W + 2)'(bank[b].plen);
        map_patlen[b] <= bank[b].patlen;
        for (int unsigned c = 0; c < CHAINS; c++) begin
          map_chains[b][c] <= ((COUNT_W + 1)'(c) < (COUNT_W + 1)'(nmap[b].count));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Command decode (stage 0)
  // --------------------------------------------------------------------------

  logic                          frame_bank;
  logic                          current_bank;
  logic                          enabled;
  logic                          pattern_start;
  logic [  PAT_W-1:0]            shift_index;
  logic [  PAT_W-1:0]            index_use;
  logic [  PAT_W-1:0]            index_next;
  logic [        1:0][  PAT_W:0] remain;
  logic [        1:0][PAT_W-1:0] remain_bank;
  logic [  PAT_W-1:0]            remain_use;
  pos_t                          origin_this;
  pos_t                          origin_next;
  logic [BLOCK_W-1:0]            block_this;
  logic [BLOCK_W-1:0]            block_next;
  logic [  LANES-1:0]            beat_mask;

  assign frame_bank = cmd.frame ? cmd.bank : current_bank;
  assign enabled = map_enable[frame_bank];
  assign pattern_start = cmd.frame && cmd.first;
  assign index_use = pattern_start ? '0 : shift_index;
  assign index_next = index_use + PAT_W'(cmd.ends && enabled);

  // The remaining length is formed for both banks from the registered index
  // and picked at the end, so that the buffer tree of the command's bank does
  // not sit in front of the subtraction.
  for (genvar b = 0; b < 2; b++) begin : g_remain
    assign remain[b] = {1'b0, map_patlen[b]} - {1'b0, shift_index};
    assign remain_bank[b] = remain[b][PAT_W] ? '0 : remain[b][PAT_W-1:0];
  end

  assign remain_use  = pattern_start ? map_patlen[frame_bank] : remain_bank[frame_bank];

  assign origin_this = pos_t'(cmd.phase) - pos_t'(map_offset[frame_bank]);
  assign origin_next = pos_t'(cmd.phase) - pos_t'(map_next[frame_bank]);
  assign block_this  = origin_this[POS_W-1:LANE_W];
  assign block_next  = origin_next[POS_W-1:LANE_W];

  always_comb begin
    case (cmd.nbeats)
      2'd1: beat_mask = {{W{1'b0}}, {W{1'b1}}};
      2'd2: beat_mask = '1;
      default: beat_mask = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_bank <= 1'b0;
      shift_index  <= '0;
    end else begin
      if (cmd.frame) current_bank <= cmd.bank;
      shift_index <= index_next;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1 registers
  // --------------------------------------------------------------------------

  logic               s1_frame;
  logic               s1_beats;
  logic               s1_carry;
  logic               s1_shift;
  logic               s1_enabled;
  logic               s1_pattern_start;
  logic               s1_verdict;
  logic               s1_commit;
  logic               s1_invalidate;
  logic               s1_capture;
  logic               s1_bank;
  logic               s1_compare;
  logic [ CHAINS-1:0] s1_chains;
  logic [  LANES-1:0] s1_data;
  logic [  LANES-1:0] s1_beat_mask;
  logic [ LANE_W-1:0] s1_rotate_this;
  logic [ LANE_W-1:0] s1_rotate_next;
  logic [ BLOCKS-1:0] s1_select_this_low;
  logic [ BLOCKS-1:0] s1_select_this_high;
  logic [ BLOCKS-1:0] s1_select_next_low;
  logic [ BLOCKS-1:0] s1_select_next_high;
  logic [  PAT_W-1:0] s1_index;
  logic [  PAT_W-1:0] s1_remain;
  logic [ENTRY_W-1:0] s1_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_frame         <= 1'b0;
      s1_beats         <= 1'b0;
      s1_carry         <= 1'b0;
      s1_shift         <= 1'b0;
      s1_enabled       <= 1'b0;
      s1_pattern_start <= 1'b0;
      s1_verdict       <= 1'b0;
      s1_commit        <= 1'b0;
      s1_invalidate    <= 1'b0;
      s1_capture       <= 1'b0;
    end else begin
      s1_frame         <= cmd.frame;
      s1_beats         <= enabled && (cmd.nbeats != 2'd0);
      s1_carry         <= enabled && cmd.ends && cmd.has_next;
      s1_shift         <= enabled && cmd.ends;
      s1_enabled       <= enabled;
      s1_pattern_start <= pattern_start;
      s1_verdict       <= cmd.verdict;
      s1_commit        <= cmd.commit;
      s1_invalidate    <= cmd.invalidate;
      s1_capture       <= cmd.capture;
    end
  end

  always_ff @(posedge clk) begin
    s1_bank        <= frame_bank;
    s1_compare     <= map_compare[frame_bank];
    s1_chains      <= map_chains[frame_bank];
    s1_data        <= cmd.data;
    s1_beat_mask   <= beat_mask;
    s1_rotate_this <= origin_this[LANE_W-1:0];
    s1_rotate_next <= origin_next[LANE_W-1:0];
    s1_index       <= index_use;
    s1_remain      <= remain_use;
    s1_entry       <= cmd.psn[ENTRY_W-1:0];
    for (int unsigned b = 0; b < BLOCKS; b++) begin
      s1_select_this_low[b]  <= (block_this == BLOCK_W'(b));
      s1_select_this_high[b] <= (block_this + 1'b1 == BLOCK_W'(b));
      s1_select_next_low[b]  <= (block_next == BLOCK_W'(b));
      s1_select_next_high[b] <= (block_next + 1'b1 == BLOCK_W'(b));
    end
  end

  // --------------------------------------------------------------------------
  // Slot assembly (stage 1)
  // --------------------------------------------------------------------------

  logic [ LANES-1:0] lane_this;
  logic [ LANES-1:0] lane_next;
  logic [ LANES-1:0] valid_this;
  logic [ LANES-1:0] valid_next;
  logic [SLOT_W-1:0] assembly;
  logic [SLOT_W-1:0] assembly_base;
  logic [SLOT_W-1:0] slot;
  logic [SLOT_W-1:0] assembly_new;
  logic [SLOT_W-1:0] write_this;
  logic [SLOT_W-1:0] write_next;

  assign lane_this = rotate(s1_data, s1_rotate_this);
  assign lane_next = rotate(s1_data, s1_rotate_next);
  assign valid_this = rotate(s1_beat_mask, s1_rotate_this) & {LANES{s1_beats}};
  assign valid_next = rotate(s1_beat_mask, s1_rotate_next) & {LANES{s1_carry}};

  assign assembly_base = s1_frame ? '0 : assembly;

  // Slot bit i sits in lane i mod LANES; the lanes below the rotate amount
  // wrapped around and belong to the next block of LANES slot bits.
  always_comb begin
    for (int unsigned i = 0; i < SLOT_W; i++) begin
      write_this[i] = valid_this[i%LANES] && ((LANE_W'(i % LANES) < s1_rotate_this) ?
          s1_select_this_high[i/LANES] : s1_select_this_low[i/LANES]);
      write_next[i] = valid_next[i%LANES] && ((LANE_W'(i % LANES) < s1_rotate_next) ?
          s1_select_next_high[i/LANES] : s1_select_next_low[i/LANES]);
      slot[i] = write_this[i] ? lane_this[i%LANES] : assembly_base[i];
      assembly_new[i] = s1_shift ? (write_next[i] && lane_next[i%LANES]) : slot[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) assembly <= '0;
    else assembly <= assembly_new;
  end

  // --------------------------------------------------------------------------
  // Load and response windows (stage 1)
  // --------------------------------------------------------------------------

  logic [CHAINS-1:0][ LEN_W-1:0] chain_len;
  logic [CHAINS-1:0]             load_enable;
  logic [CHAINS-1:0]             resp_enable;
  logic [CHAINS-1:0]             stimulus;
  logic [CHAINS-1:0]             expected;
  logic [CHAINS-1:0]             mask;
  logic [       1:0][CHAINS-1:0] xmask;

  // --------------------------------------------------------------------------
  // Decompressor (stage 1)
  // --------------------------------------------------------------------------

  // The mode fields are selected with the registered bank, because the
  // command's bank already drives the stage 0 adders through a deep buffer
  // tree.
  logic                          s1_compress;
  logic                          s1_first;
  logic [       3:0]             s1_channels;
  logic [CH_MAX-1:0]             s1_channel_mask;

  assign s1_compress = map_compress[s1_bank];
  assign s1_first = (s1_index == '0);
  assign s1_channels = map_channels[s1_bank];
  assign s1_channel_mask = map_channel_mask[s1_bank];

  // The ring steps only at a shift in a compressed mode. Capture windows,
  // skipped packets and frames that the node does not shift leave it as is.
  logic                ring_advance;
  logic [  CHAINS-1:0] ring_stimulus;
  logic [3*CH_MAX-1:0] output_bits;

  assign ring_advance = s1_shift && s1_compress;

  sw_node_decomp #(
      .CFG(CFG)
  ) u_decomp (
      .clk     (clk),
      .rst_n   (rst_n),
      .advance (ring_advance),
      .first   (s1_first),
      .channels(slot[CH_MAX-1:0] & s1_channel_mask),
      .stimulus(ring_stimulus)
  );

  // Expected value and mask of output j from slot bits m + 2j and m + 2j + 1
  assign output_bits = slot[3*CH_MAX-1:0] >> s1_channels;

  always_comb begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      load_enable[c] = (chain_len[c] >= s1_remain) && s1_chains[c];
      resp_enable[c] = (chain_len[c] > s1_index) && s1_chains[c];
      if (s1_compress) begin
        stimulus[c] = ring_stimulus[c];
        expected[c] = (c < CH_MAX) && output_bits[2*(c%CH_MAX)];
        mask[c] = (c < CH_MAX) && s1_compare && output_bits[2*(c%CH_MAX)+1];
      end else begin
        stimulus[c] = s1_compare ? slot[3*c] : slot[c];
        expected[c] = slot[3*c+1];
        mask[c] = s1_compare && slot[3*c+2] && s1_chains[c];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Core port
  // --------------------------------------------------------------------------

  logic              req_shift;
  logic              req_capture;
  logic [CHAINS-1:0] req_scan_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_shift   <= 1'b0;
      req_scan_in <= '0;
    end else begin
      req_shift   <= s1_shift;
      req_scan_in <= s1_shift ? (stimulus & load_enable) : '0;
    end
  end

  always_comb begin
    core_req             = '0;
    core_req.shift       = req_shift;
    core_req.capture_req = req_capture;
    core_req.scan_in     = req_scan_in;
  end

  // --------------------------------------------------------------------------
  // Stage 2 and 3 registers
  // --------------------------------------------------------------------------

  logic               s2_shift;
  logic               s2_enabled;
  logic               s2_pattern_start;
  logic               s2_verdict;
  logic               s2_commit;
  logic               s2_invalidate;
  logic               s2_capture;
  logic               s2_bank;
  logic               s2_compress;
  logic               s2_compare;
  logic [ CHAINS-1:0] s2_expected;
  logic [ CHAINS-1:0] s2_mask;
  logic [ CHAINS-1:0] s2_resp_enable;
  logic [  PAT_W-1:0] s2_index;
  logic [ENTRY_W-1:0] s2_entry;

  logic               s3_shift;
  logic               s3_enabled;
  logic               s3_pattern_start;
  logic               s3_verdict;
  logic               s3_commit;
  logic               s3_invalidate;
  logic               s3_capture;
  logic               s3_bank;
  logic               s3_compress;
  logic               s3_compare;
  logic [ CHAINS-1:0] s3_expected;
  logic [ CHAINS-1:0] s3_mask;
  logic [ CHAINS-1:0] s3_resp_enable;
  logic [ CHAINS-1:0] s3_scan_out;
  logic [ CHAINS-1:0] s3_xmask;
  logic [        1:0] s3_qlog;
  logic [  PAT_W-1:0] s3_index;
  logic [ENTRY_W-1:0] s3_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_shift         <= 1'b0;
      s2_enabled       <= 1'b0;
      s2_pattern_start <= 1'b0;
      s2_verdict       <= 1'b0;
      s2_commit        <= 1'b0;
      s2_invalidate    <= 1'b0;
      s2_capture       <= 1'b0;
      s2_compress      <= 1'b0;
      s2_compare       <= 1'b0;
      s3_shift         <= 1'b0;
      s3_enabled       <= 1'b0;
      s3_pattern_start <= 1'b0;
      s3_verdict       <= 1'b0;
      s3_commit        <= 1'b0;
      s3_invalidate    <= 1'b0;
      s3_capture       <= 1'b0;
      s3_compress      <= 1'b0;
      s3_compare       <= 1'b0;
    end else begin
      s2_shift         <= s1_shift;
      s2_enabled       <= s1_enabled;
      s2_pattern_start <= s1_pattern_start;
      s2_verdict       <= s1_verdict;
      s2_commit        <= s1_commit;
      s2_invalidate    <= s1_invalidate;
      s2_capture       <= s1_capture;
      s2_compress      <= s1_compress;
      s2_compare       <= s1_compare;
      s3_shift         <= s2_shift;
      s3_enabled       <= s2_enabled;
      s3_pattern_start <= s2_pattern_start;
      s3_verdict       <= s2_verdict;
      s3_commit        <= s2_commit;
      s3_invalidate    <= s2_invalidate;
      s3_capture       <= s2_capture;
      s3_compress      <= s2_compress;
      s3_compare       <= s2_compare;
    end
  end

  // The core drives scan_out from its last flop, so the value in the shift
  // cycle is the response before the chain moves.
  always_ff @(posedge clk) begin
    s2_expected    <= expected;
    s2_mask        <= mask;
    s2_resp_enable <= resp_enable;
    s2_index       <= s1_index;
    s2_entry       <= s1_entry;
    s2_bank        <= s1_bank;
    s3_expected    <= s2_expected;
    s3_mask        <= s2_mask;
    s3_resp_enable <= s2_resp_enable;
    s3_scan_out    <= core_rsp.scan_out;
    s3_xmask       <= xmask[s2_bank];
    s3_qlog        <= map_qlog[s2_bank];
    s3_index       <= s2_index;
    s3_entry       <= s2_entry;
    s3_bank        <= s2_bank;
  end

  // --------------------------------------------------------------------------
  // Compare, counts and fail log (stage 3)
  // --------------------------------------------------------------------------

  logic                                     unload_valid;
  logic [     CHAINS-1:0]                   resp;
  logic [     CHAINS-1:0]                   fail;
  logic                                     cmp_fail;
  logic                                     clear;
  logic                                     clear_timeout;
  logic [     CHAINS-1:0][FAIL_COUNT_W-1:0] fail_count;
  logic [     CH_MAX-1:0][FAIL_COUNT_W-1:0] out_fail_count;
  logic [     CH_MAX-1:0]                   outputs;
  logic [     CH_MAX-1:0]                   out_fail;
  logic                                     log_full;
  logic [LOG_COUNT_W-1:0]                   log_count;
  logic                                     log_rd_en;
  logic [ LOG_ADDR_W-1:0]                   log_rd_entry;
  logic [      LOG_W-1:0]                   log_rd_data;

  sw_node_cmp #(
      .CFG(CFG)
  ) u_cmp (
      .clk           (clk),
      .rst_n         (rst_n),
      .shift         (s3_shift),
      .compress      (s3_compress),
      .scan_out      (s3_scan_out),
      .xmask         (s3_xmask),
      .qlog          (s3_qlog),
      .resp_enable   (s3_resp_enable),
      .expected      (s3_expected),
      .mask          (s3_mask),
      .shift_index   (s3_index),
      .pattern_start (s3_pattern_start),
      .verdict       (s3_verdict),
      .commit        (s3_commit),
      .unload_valid  (unload_valid),
      .resp          (resp),
      .fail          (fail),
      .outputs       (outputs),
      .out_fail      (out_fail),
      .cmp_fail      (cmp_fail),
      .clear         (clear),
      .fail_count    (fail_count),
      .out_fail_count(out_fail_count),
      .log_full      (log_full),
      .log_count     (log_count),
      .log_rd_en     (log_rd_en),
      .log_rd_entry  (log_rd_entry),
      .log_rd_data   (log_rd_data)
  );

  // --------------------------------------------------------------------------
  // Response window and unload replies
  // --------------------------------------------------------------------------

  sw_node_resp #(
      .CFG     (CFG),
      .unload_t(unload_t),
      .reply_t (reply_t)
  ) u_resp (
      .clk           (clk),
      .rst_n         (rst_n),
      .write         (s3_shift),
      .entry         (s3_entry),
      .bank          (s3_bank),
      .resp          (resp),
      .fail          (fail),
      .write_compress(s3_compress),
      .write_compare (s3_compare),
      .write_channels(map_channels[s3_bank]),
      .outputs       (outputs),
      .out_fail      (out_fail),
      .unload        (cmd.unload),
      .map_enable    (map_enable),
      .map_compare   (map_compare),
      .map_compress  (map_compress),
      .map_offset    (map_offset),
      .map_end       (map_end),
      .map_next      (map_next),
      .map_next_end  (map_next_end),
      .reply         (reply)
  );

  // --------------------------------------------------------------------------
  // Capture handshake
  // --------------------------------------------------------------------------

  logic busy;
  logic timeout;
  logic timeout_sticky;
  logic capture_window;

  sw_node_capture #(
      .CFG(CFG)
  ) u_capture (
      .clk           (clk),
      .rst_n         (rst_n),
      .capture       (cmd.capture),
      .enabled       (enabled),
      .s2_capture    (s2_capture),
      .s3_invalidate (s3_invalidate),
      .s3_capture    (s3_capture),
      .s3_enabled    (s3_enabled),
      .capture_ack   (core_rsp.capture_ack),
      .clear_timeout (clear_timeout),
      .req_capture   (req_capture),
      .busy          (busy),
      .timeout       (timeout),
      .timeout_sticky(timeout_sticky),
      .unload_valid  (unload_valid),
      .window        (capture_window)
  );

  always_comb begin
    stat          = '0;
    stat.busy     = busy;
    stat.timeout  = timeout;
    stat.cmp_fail = cmp_fail;
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  sw_node_regs #(
      .CFG       (CFG),
      .INDEX     (INDEX),
      .bank_t    (bank_t),
      .nmap_t    (nmap_t),
      .xmask_wr_t(xmask_wr_t),
      .cfg_req_t (cfg_req_t),
      .cfg_rsp_t (cfg_rsp_t)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_req       (cfg_req),
      .cfg_rsp       (cfg_rsp),
      .any_in_use    (any_in_use),
      .len_written   (len_written),
      .chain_len     (chain_len),
      .unload_valid  (unload_valid),
      .timeout_sticky(timeout_sticky),
      .log_full      (log_full),
      .log_count     (log_count),
      .fail_count    (fail_count),
      .out_fail_count(out_fail_count),
      .log_rd_en     (log_rd_en),
      .log_rd_entry  (log_rd_entry),
      .log_rd_data   (log_rd_data),
      .clear         (clear),
      .clear_timeout (clear_timeout),
      .bank          (bank),
      .nmap          (nmap),
      .lencheck_start(lencheck_start),
      .lencheck_bank (lencheck_bank),
      .lencheck_ok   (lencheck_ok),
      .xmask_wr      (xmask_wr),
      .xmask         (xmask)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_no_shift_in_capture :
  assert property (@(posedge clk) disable iff (!rst_n) core_req.shift |-> !core_req.capture_req);
  a_no_shift_in_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_req.shift |-> !core_rsp.capture_ack || timeout);
  a_no_shift_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) core_req.shift |-> !capture_window);
  a_capture_after_last_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd.capture && enabled |-> index_next == map_patlen[frame_bank]);
  // Unload-only commands continue through the window
  a_no_shift_part_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_window |->
      !cmd.frame && cmd.nbeats == 2'd0 && !cmd.verdict && !cmd.invalidate && !cmd.capture);
  a_end_needs_beats :
  assert property (@(posedge clk) disable iff (!rst_n) cmd.ends |-> cmd.nbeats != 2'd0);
  a_beats_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) cmd.nbeats != 2'd3);
  a_carry_needs_end :
  assert property (@(posedge clk) disable iff (!rst_n) cmd.has_next |-> cmd.ends);
  a_one_shift_per_command :
  assert property (@(posedge clk) disable iff (!rst_n) core_req.shift |-> s2_shift);
  a_quiet_scan_in :
  assert property (@(posedge clk) disable iff (!rst_n) !core_req.shift |-> core_req.scan_in == '0);

  // --------------------------------------------------------------------------
  // Map shadow
  // --------------------------------------------------------------------------

  localparam int unsigned CMD_LAT = SW_NODE_CMD_LAT;
  localparam int unsigned UNL_LAT = SW_NODE_UNL_LAT;

  // Slot width S of a mode, from n chains, m channels and q = 2^Q outputs
  function automatic int unsigned mode_slot_width(
      input logic compress, input logic compare, input int unsigned chains,
      input int unsigned inputs, input logic [1:0] qlog);
    int unsigned output_count;
    output_count = 1 << qlog;
    case ({
      compress, compare
    })
      2'b00:   return chains;
      2'b01:   return 3 * chains;
      2'b10:   return (inputs > output_count) ? inputs : output_count;
      default: return inputs + 2 * output_count;
    endcase
  endfunction

  // Lanes of one unload beat that fall in the slot, in this packet or the next
  function automatic logic [W-1:0] slot_lanes(input logic [PHASE_W-1:0] phase, input logic has_next,
                                              input int unsigned first, input int unsigned last,
                                              input int unsigned packet_width);
    int unsigned position;
    for (int unsigned j = 0; j < W; j++) begin
      position = int'(phase) + j;
      if (position >= packet_width) begin
        position -= packet_width;
        slot_lanes[j] = has_next && position >= first && position < last;
      end else begin
        slot_lanes[j] = position >= first && position < last;
      end
    end
  endfunction

  // The map registers take the map one cycle late, and so does the shadow
  nmap_t       [1:0]             shadow_map;
  logic        [1:0][PLEN_W-1:0] shadow_plen;
  logic        [1:0]             shadow_known;
  int unsigned                   slot_first   [2];
  int unsigned                   slot_last    [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_map  <= '0;
      shadow_plen <= '0;
    end else begin
      shadow_map  <= nmap;
      shadow_plen <= {bank[1].plen, bank[0].plen};
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_map_check
    assign shadow_known[b] = !$isunknown({shadow_map[b], shadow_plen[b]});
    assign slot_first[b] = int'(shadow_map[b].offset);
    assign slot_last[b] = slot_first[b] + mode_slot_width(
        shadow_map[b].compress,
        shadow_map[b].compare,
        int'(shadow_map[b].count),
        int'(shadow_map[b].channels),
        shadow_map[b].qlog
    );

    a_map_end :
    assert property (@(posedge clk) disable iff (!rst_n) shadow_known[b] |->
        int'(map_end[b]) == slot_last[b] &&
        int'(map_next_end[b]) == slot_last[b] + int'(shadow_plen[b]));
  end

  // --------------------------------------------------------------------------
  // Command shadow (stages 0 to 3)
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic              compress;
    logic [CHAINS-1:0] xmask;
  } stage_map_t;

  logic             shadow_frame_bank;
  logic             command_bank;
  stage_map_t [3:1] stage_map;

  assign command_bank = cmd.frame ? cmd.bank : shadow_frame_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) shadow_frame_bank <= 1'b0;
    else if (cmd.frame) shadow_frame_bank <= cmd.bank;
  end

  always_ff @(posedge clk) begin
    stage_map[1].compress <= nmap[command_bank].compress;
    stage_map[1].xmask    <= xmask[command_bank];
    stage_map[2]          <= stage_map[1];
    stage_map[3]          <= stage_map[2];
  end

  // The ring moves only in the cycle of the node's shift in a compressed
  // mode, where the core sees the shift. The clear of the first shift is part
  // of that shift.
  a_ring_with_compressed_shift :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      u_decomp.state
  ) |-> core_req.shift && stage_map[2].compress);

  // The compactor takes the X-mask of the shift's own bank, also when a frame
  // of the other bank has entered stage 0 meanwhile.
  a_xmask_of_shift_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_shift && s3_compress |-> u_cmp.xmask == stage_map[3].xmask);

  // The scheduler refuses an X-mask write to a bank in use, so no write
  // reaches the bank of a shift in the pipeline.
  logic xmask_write_here;

  assign xmask_write_here = xmask_wr.valid && (32'(xmask_wr.node) == INDEX);

  a_xmask_not_written_in_shift :
  assert property (@(posedge clk) disable iff (!rst_n)
      xmask_write_here |-> !(enabled && cmd.ends && frame_bank == xmask_wr.bank) &&
      !(s1_shift && s1_bank == xmask_wr.bank) &&
      !(s2_shift && s2_bank == xmask_wr.bank) && !(s3_shift && s3_bank == xmask_wr.bank));

  // Ring and core timing, alike in every mode
  a_shift_after_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      enabled && cmd.ends |=> s1_shift ##1 core_req.shift);
  a_shift_from_command :
  assert property (@(posedge clk) disable iff (!rst_n) core_req.shift |-> $past(
      s1_shift
  ) && $past(
      enabled && cmd.ends, 2
  ));
  a_capture_after_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd.capture && enabled |-> ##3 core_req.capture_req && !core_req.shift);
  a_capture_from_command :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      core_req.capture_req
  ) |-> $past(
      s2_capture
  ) && $past(
      cmd.capture && enabled, 3
  ));

  // --------------------------------------------------------------------------
  // Reply lanes
  // --------------------------------------------------------------------------

  // Slot lanes of each unload from the map shadow, delayed to the reply
  logic [UNL_LAT:1][2*W-1:0] lanes_stage;
  logic [UNL_LAT:1]          lanes_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_stage <= '0;
      lanes_known <= '0;
    end else begin
      for (int unsigned u = 0; u < 2; u++) begin
        if (cmd.unload[u].valid && shadow_map[cmd.unload[u].bank].enable) begin
          lanes_stage[1][u*W+:W] <= slot_lanes(
              cmd.unload[u].phase,
              cmd.unload[u].has_next,
              slot_first[cmd.unload[u].bank],
              slot_last[cmd.unload[u].bank],
              int'(shadow_plen[cmd.unload[u].bank])
          );
        end else begin
          lanes_stage[1][u*W+:W] <= '0;
        end
      end
      lanes_known[1] <= !$isunknown(cmd.unload) && &shadow_known;
      for (int unsigned s = 2; s <= UNL_LAT; s++) begin
        lanes_stage[s] <= lanes_stage[s-1];
        lanes_known[s] <= lanes_known[s-1];
      end
    end
  end

  a_reply_own_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      lanes_known[UNL_LAT] |-> reply.own == lanes_stage[UNL_LAT]);
  a_reply_inside_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      lanes_known[UNL_LAT] |-> (reply.data & ~lanes_stage[UNL_LAT]) == '0);

  // --------------------------------------------------------------------------
  // Unknown values
  // --------------------------------------------------------------------------

  // A window entry is marked when its shift had an unknown scan_out on a
  // chain that the shift's X-mask does not take out. Only a reply that reads
  // a marked entry may carry an unknown value.
  localparam int unsigned ENTRIES = SW_WINDOW;

  logic    [       CHAINS-1:0]      unknown_scan_out;
  logic    [       CHAINS-1:0]      unmasked_unknown;
  logic    [      ENTRY_W-1:0]      shadow_entry         [3:1];
  logic    [      ENTRIES-1:0]      entry_unknown;
  unload_t [        CMD_LAT:1][1:0] unload_stage;
  logic    [UNL_LAT:CMD_LAT+1][1:0] reply_may_be_unknown;

  always_comb begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      unknown_scan_out[c] = $isunknown(s3_scan_out[c] & s3_resp_enable[c]);
    end
  end

  assign unmasked_unknown = unknown_scan_out & ~(s3_compress ? stage_map[3].xmask : '0);

  always_ff @(posedge clk) begin
    shadow_entry[1] <= cmd.psn[ENTRY_W-1:0];
    shadow_entry[2] <= shadow_entry[1];
    shadow_entry[3] <= shadow_entry[2];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_unknown        <= '0;
      unload_stage         <= '0;
      reply_may_be_unknown <= '0;
    end else begin
      if (s3_shift) entry_unknown[shadow_entry[3]] <= |unmasked_unknown;
      unload_stage[1] <= cmd.unload;
      for (int unsigned s = 2; s <= CMD_LAT; s++) unload_stage[s] <= unload_stage[s-1];
      for (int unsigned u = 0; u < 2; u++) begin
        reply_may_be_unknown[CMD_LAT+1][u] <=
            (unload_stage[CMD_LAT][u].shifted[0] &&
             entry_unknown[unload_stage[CMD_LAT][u].psn[ENTRY_W-1:0]]) ||
            (unload_stage[CMD_LAT][u].has_next && unload_stage[CMD_LAT][u].shifted[1] &&
             entry_unknown[ENTRY_W'(unload_stage[CMD_LAT][u].psn + 1'b1)]);
      end
      for (int unsigned s = CMD_LAT + 2; s <= UNL_LAT; s++) begin
        reply_may_be_unknown[s] <= reply_may_be_unknown[s-1];
      end
    end
  end

  a_known_compressed_compare :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_shift && s3_compress && unmasked_unknown == '0 |-> !$isunknown(
      {outputs, out_fail, fail}
  ));

  for (genvar u = 0; u < 2; u++) begin : g_known_reply
    a_known_reply :
    assert property (@(posedge clk) disable iff (!rst_n)
        !reply_may_be_unknown[UNL_LAT][u] |-> !$isunknown(
        {reply.data[u*W+:W], reply.own[u*W+:W]}
    ));
  end
`endif

endmodule
