// ============================================================================
// sw_node_modes.sv : shift and capture timing alike in every node mode
// ============================================================================

module sw_node_modes #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    parameter type cmd_t = sw_build_pkg::cmd_t,
    parameter type nstat_t = sw_build_pkg::nstat_t,
    parameter type unload_t = sw_build_pkg::unload_t,
    parameter type reply_t = sw_build_pkg::reply_t,
    parameter type bank_t = sw_build_pkg::bank_t,
    parameter type nmap_t = sw_build_pkg::nmap_t,
    parameter type xmask_wr_t = sw_build_pkg::xmask_wr_t,
    parameter type core_req_t = sw_build_pkg::core_req_t,
    parameter type core_rsp_t = sw_build_pkg::core_rsp_t,
    parameter int unsigned PACKET_MAX = 16,
    parameter int unsigned LENGTH_MAX = 3,
    parameter int unsigned PICK_W = 2,
    localparam int unsigned W = CFG.bus_width,
    localparam int unsigned CHAINS = CFG.max_chains,
    localparam int unsigned CH_MAX = CFG.max_channels
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  bank_t       [       1:0] bank,
    input  nmap_t       [       1:0] nmap,
    input  logic        [       1:0] other_compare,
    input  logic        [       1:0] other_compress,
    input  logic        [1:0][  3:0] other_channels,
    input  logic        [1:0][  1:0] other_qlog,
    input  xmask_wr_t                xmask_write,
    input  xmask_wr_t                other_xmask_write,
    input  logic                     idle_pick,
    input  logic                     start_pick,
    input  logic                     first_pick,
    input  logic                     bank_pick,
    input  logic        [PICK_W-1:0] count_pick,
    input  logic                     carry_pick,
    input  logic                     pair_pick,
    input  logic        [   2*W-1:0] data_pick,
    input  logic                     verdict_pick,
    input  logic                     commit_pick,
    input  logic                     invalidate_pick,
    input  logic                     capture_pick,
    input  logic                     ack_pick,
    input  logic        [CHAINS-1:0] scan_out,
    output logic                     captured
);

  import sw_pkg::*;

  localparam int unsigned PHASE_W = $clog2(CFG.packet_max);
  localparam int unsigned PLEN_W = PHASE_W + 1;
  localparam int unsigned SPAN_W = PLEN_W + 2;
  localparam int unsigned BEATS_W = PICK_W + PLEN_W;
  localparam int unsigned PAT_W = SW_PATLEN_W;
  localparam int unsigned PSN_W = SW_PSN_W;
  localparam int unsigned TOTAL_W = PICK_W + 4;

  // The commands reach the nodes without a tree, so the sequencer's wait
  // after a capture command is 2 x 0 + 3 cycles before it looks at busy
  localparam int unsigned WINDOW_WAIT = 3;

  // --------------------------------------------------------------------------
  // Maps of the second node
  // --------------------------------------------------------------------------

  // Only the mode fields differ between the two nodes
  nmap_t [1:0] other_map;

  always_comb begin
    other_map = nmap;
    for (int b = 0; b < 2; b++) begin
      other_map[b].compare  = other_compare[b];
      other_map[b].compress = other_compress[b];
      other_map[b].channels = other_channels[b];
      other_map[b].qlog     = other_qlog[b];
    end
  end

  // --------------------------------------------------------------------------
  // Command source
  // --------------------------------------------------------------------------

  logic                frame_open_q;
  logic [ BEATS_W-1:0] beats_left_q;
  logic [  PICK_W-1:0] packets_left_q;
  logic [  PLEN_W-1:0] phase_q;
  logic [   PSN_W-1:0] psn_q;
  logic                frame_bank_q;
  logic                pattern_open_q;
  logic [ TOTAL_W-1:0] total_q;
  logic [         2:0] wait_q;
  logic                window_q;

  logic                busy;
  logic                window;
  logic                issue;
  logic                start;
  logic                frame_bank;
  logic [  PLEN_W-1:0] plen;
  logic [ BEATS_W-1:0] start_bits;
  logic [ BEATS_W-1:0] start_beats;
  logic [ BEATS_W-1:0] beats_avail;
  logic [  PICK_W-1:0] packets;
  logic [  PLEN_W-1:0] phase;
  logic                send;
  logic [  SPAN_W-1:0] reach_first;
  logic                ends_first;
  logic                beyond_first;
  logic [  SPAN_W-1:0] phase_second;
  logic [  SPAN_W-1:0] reach_second;
  logic                ends_second;
  logic                beyond_second;
  logic                last_packet;
  logic                pair;
  logic [         1:0] nbeats;
  logic                ends;
  logic                has_next;
  logic [  SPAN_W-1:0] phase_after;
  logic                frame_active;
  logic                beats_done;
  logic                verdict;
  logic [ TOTAL_W-1:0] total_use;
  logic [ TOTAL_W-1:0] total_next;
  logic                capture;
  cmd_t                cmd;

  // The command tree's registers are reset, so no command reaches a node in
  // the cycle after reset. No shift part goes out while a capture window is
  // open.
  logic ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  assign window = window_q && ((wait_q != '0) || busy);
  assign issue = ready_q && !idle_pick && !window;

  // A new frame starts only after the verdict of the one before
  assign start = issue && !frame_open_q && start_pick;
  assign frame_bank = (start && first_pick) ? bank_pick : frame_bank_q;
  assign plen = bank[frame_bank].plen;
  assign start_bits = BEATS_W'(count_pick) * BEATS_W'(plen);
  assign start_beats = (start_bits + BEATS_W'(W - 1)) >> $clog2(W);
  assign beats_avail = start ? start_beats : beats_left_q;
  assign packets = start ? count_pick : packets_left_q;
  assign phase = start ? '0 : phase_q;
  assign frame_active = start || frame_open_q;
  assign send = issue && frame_active && (beats_avail != '0) && (!start || carry_pick);

  // Two beats go together only while they hold at most one packet end
  assign reach_first = SPAN_W'(phase) + SPAN_W'(W);
  assign ends_first = (reach_first >= SPAN_W'(plen));
  assign beyond_first = (reach_first > SPAN_W'(plen));
  assign phase_second = ends_first ? (reach_first - SPAN_W'(plen)) : reach_first;
  assign reach_second = phase_second + SPAN_W'(W);
  assign ends_second = (reach_second >= SPAN_W'(plen));
  assign beyond_second = (reach_second > SPAN_W'(plen));
  assign last_packet = (packets == PICK_W'(1));
  assign pair = pair_pick && (beats_avail >= BEATS_W'(2)) && !(ends_first && ends_second);

  assign nbeats = send ? (pair ? 2'd2 : 2'd1) : 2'd0;
  assign ends = send && (ends_first || (pair && ends_second));
  assign has_next = send && (pair ? (ends_first || (ends_second && beyond_second && !last_packet)) :
      (ends_first && beyond_first && !last_packet));
  assign phase_after = pair ? (ends_second ? (reach_second - SPAN_W'(plen)) : reach_second) :
      phase_second;

  // The verdict follows the frame's last beat, in that command or later.
  // A capture rides on the verdict of a frame that brings the pattern's
  // packet total to L.
  assign beats_done = (beats_avail == BEATS_W'(nbeats));
  assign verdict = issue && frame_active && beats_done && verdict_pick;
  assign total_use = (start && first_pick) ? '0 : total_q;
  assign total_next = total_use + TOTAL_W'(ends);
  assign capture = verdict && capture_pick && (pattern_open_q || (start && first_pick)) &&
      (TOTAL_W'(bank[frame_bank].patlen) == total_next);

  always_comb begin
    cmd            = '0;
    cmd.frame      = start;
    cmd.first      = start && first_pick;
    cmd.bank       = start && frame_bank;
    cmd.nbeats     = nbeats;
    cmd.data       = send ? data_pick : '0;
    cmd.phase      = PHASE_W'(phase);
    cmd.psn        = psn_q;
    cmd.has_next   = has_next;
    cmd.ends       = ends;
    cmd.verdict    = verdict;
    cmd.commit     = verdict && commit_pick;
    cmd.invalidate = issue && invalidate_pick;
    cmd.capture    = capture;

    // The done unload of each ended packet rides in its own command, so the
    // response window frees its entry at once
    cmd.unload[0].valid   = ends;
    cmd.unload[0].bank    = frame_bank;
    cmd.unload[0].psn     = psn_q;
    cmd.unload[0].shifted = 2'b01;
    cmd.unload[0].done    = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open_q   <= 1'b0;
      beats_left_q   <= '0;
      packets_left_q <= '0;
      phase_q        <= '0;
      psn_q          <= '0;
      frame_bank_q   <= 1'b0;
      pattern_open_q <= 1'b0;
      total_q        <= '0;
    end else if (issue) begin
      if (start) frame_bank_q <= frame_bank;
      if (frame_active) begin
        frame_open_q   <= !verdict;
        beats_left_q   <= beats_avail - BEATS_W'(nbeats);
        packets_left_q <= packets - PICK_W'(ends);
        phase_q        <= send ? PLEN_W'(phase_after) : phase;
      end
      psn_q <= psn_q + PSN_W'(ends);

      // Totals saturate well above every L of the proof
      if (start && first_pick) pattern_open_q <= 1'b1;
      if (capture) pattern_open_q <= 1'b0;
      total_q <= (total_next == '1) ? total_use : total_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= 1'b0;
      wait_q   <= '0;
    end else if (capture) begin
      window_q <= 1'b1;
      wait_q   <= 3'(WINDOW_WAIT);
    end else begin
      if (wait_q != '0) wait_q <= wait_q - 1'b1;
      else if (!busy) window_q <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Nodes and cores
  // --------------------------------------------------------------------------

  core_req_t core_req_a;
  core_req_t core_req_b;
  core_rsp_t core_rsp_a;
  core_rsp_t core_rsp_b;
  nstat_t    stat_a;
  nstat_t    stat_b;
  reply_t    reply_a;
  reply_t    reply_b;
  logic      ack_a_q;
  logic      ack_b_q;

  assign busy = stat_a.busy || stat_b.busy;

  // Each core raises and lowers its acknowledge on the same free pick
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_a_q <= 1'b0;
      ack_b_q <= 1'b0;
    end else if (ack_pick) begin
      ack_a_q <= core_req_a.capture_req;
      ack_b_q <= core_req_b.capture_req;
    end
  end

  assign core_rsp_a.capture_ack = ack_a_q;
  assign core_rsp_a.scan_out    = scan_out;
  assign core_rsp_b.capture_ack = ack_b_q;
  assign core_rsp_b.scan_out    = scan_out;

  sw_node #(
      .CFG       (CFG),
      .INDEX     (0),
      .cmd_t     (cmd_t),
      .nstat_t   (nstat_t),
      .unload_t  (unload_t),
      .reply_t   (reply_t),
      .bank_t    (bank_t),
      .nmap_t    (nmap_t),
      .core_req_t(core_req_t),
      .core_rsp_t(core_rsp_t)
  ) u_node_a (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd           (cmd),
      .bank          (bank),
      .nmap          (nmap),
      .xmask_wr      (xmask_write),
      .core_req      (core_req_a),
      .core_rsp      (core_rsp_a),
      .stat          (stat_a),
      .reply         (reply_a),
      .cfg_req       ('0),
      .cfg_rsp       (),
      .any_in_use    (1'b0),
      .len_written   (),
      .lencheck_start(1'b0),
      .lencheck_bank (1'b0),
      .lencheck_ok   ()
  );

  sw_node #(
      .CFG       (CFG),
      .INDEX     (0),
      .cmd_t     (cmd_t),
      .nstat_t   (nstat_t),
      .unload_t  (unload_t),
      .reply_t   (reply_t),
      .bank_t    (bank_t),
      .nmap_t    (nmap_t),
      .core_req_t(core_req_t),
      .core_rsp_t(core_rsp_t)
  ) u_node_b (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd           (cmd),
      .bank          (bank),
      .nmap          (other_map),
      .xmask_wr      (other_xmask_write),
      .core_req      (core_req_b),
      .core_rsp      (core_rsp_b),
      .stat          (stat_b),
      .reply         (reply_b),
      .cfg_req       ('0),
      .cfg_rsp       (),
      .any_in_use    (1'b0),
      .len_written   (),
      .lencheck_start(1'b0),
      .lencheck_bank (1'b0),
      .lencheck_ok   ()
  );

  // Set in the cycle after an acknowledged capture request falls
  logic request_q;
  logic acked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= 1'b0;
      acked_q   <= 1'b0;
    end else begin
      request_q <= core_req_a.capture_req;
      if (core_req_a.capture_req && ack_a_q) acked_q <= 1'b1;
      else if (!core_req_a.capture_req) acked_q <= 1'b0;
    end
  end

  assign captured = request_q && !core_req_a.capture_req && acked_q;

  logic captured_before_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) captured_before_q <= 1'b0;
    else if (captured) captured_before_q <= 1'b1;
  end

  // --------------------------------------------------------------------------
  // Map rules
  // --------------------------------------------------------------------------

  // Slot width S of a map entry in its mode, as the bank check takes it
  function automatic logic [SPAN_W-1:0] slot_width(nmap_t entry);
    logic [SPAN_W-1:0] count;
    logic [SPAN_W-1:0] m;
    logic [SPAN_W-1:0] q;
    count = SPAN_W'(entry.count);
    m     = SPAN_W'(entry.channels);
    q     = SPAN_W'(1) << entry.qlog;
    case ({entry.compress, entry.compare})
      2'b00:   return count;
      2'b01:   return 3 * count;
      2'b10:   return (m > q) ? m : q;
      default: return m + 2 * q;
    endcase
  endfunction

  // Validation rules 1 to 4, 7 and 8, with the proof's packet and pattern
  // sizes. Chain lengths stay at their reset value of zero, so rule 6 holds.
  function automatic logic map_legal(bank_t entry_bank, nmap_t entry);
    logic legal;
    legal = (entry_bank.plen >= PLEN_W'(W)) && (entry_bank.plen <= PLEN_W'(PACKET_MAX)) &&
        (entry_bank.patlen >= 1) && (entry_bank.patlen <= PAT_W'(LENGTH_MAX)) &&
        (entry.count >= 1) && (entry.count <= CHAINS);
    if (entry.compress)
      legal &= (entry.channels >= 1) && (entry.channels <= CH_MAX) &&
          ((SPAN_W'(1) << entry.qlog) <= SPAN_W'(CH_MAX)) &&
          ((SPAN_W'(1) << entry.qlog) <= SPAN_W'(entry.count));
    legal &= (SPAN_W'(entry.offset) + slot_width(entry) <= SPAN_W'(entry_bank.plen));
    return legal;
  endfunction

  logic maps_legal;

  always_comb begin
    maps_legal = 1'b1;
    for (int b = 0; b < 2; b++)
      maps_legal &= bank[b].valid && map_legal(bank[b], nmap[b]) &&
          map_legal(bank[b], other_map[b]);
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

`ifdef FORMAL
  logic init_q = 1'b0;

  always_ff @(posedge clk) init_q <= 1'b1;

  always_comb begin
    if (!init_q) assume (!rst_n);
    else assume (rst_n);
    assume (maps_legal);
  end

  always_ff @(posedge clk) begin
    if (init_q) begin
      assume (bank == $past(bank));
      assume (nmap == $past(nmap));
      assume (other_map == $past(other_map));
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_same_shift : assert (core_req_a.shift == core_req_b.shift);
      a_same_capture_req : assert (core_req_a.capture_req == core_req_b.capture_req);
      c_capture_req : cover (core_req_a.capture_req);
      c_captured : cover (captured);
      c_captured_other_mode :
      cover (captured && (nmap[frame_bank_q].compress != other_map[frame_bank_q].compress));
      c_captured_length_three : cover (captured && bank[frame_bank_q].patlen == 3);
      c_shift_after_capture : cover (core_req_a.shift && captured_before_q);
    end
  end
`else
  m_maps_legal : assume property (@(posedge clk) rst_n |-> maps_legal);
  a_same_shift :
  assert property (@(posedge clk) rst_n |-> core_req_a.shift == core_req_b.shift);
  a_same_capture_req :
  assert property (@(posedge clk) rst_n |-> core_req_a.capture_req == core_req_b.capture_req);
`endif

endmodule
