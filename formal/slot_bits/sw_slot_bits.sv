// ============================================================================
// sw_slot_bits.sv : node slot extraction bit accounting harness
// ============================================================================

module sw_slot_bits #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    parameter type cmd_t = sw_build_pkg::cmd_t,
    parameter type nstat_t = sw_build_pkg::nstat_t,
    parameter type unload_t = sw_build_pkg::unload_t,
    parameter type reply_t = sw_build_pkg::reply_t,
    parameter type bank_t = sw_build_pkg::bank_t,
    parameter type nmap_t = sw_build_pkg::nmap_t,
    parameter type core_req_t = sw_build_pkg::core_req_t,
    parameter type core_rsp_t = sw_build_pkg::core_rsp_t,
    parameter int unsigned PACKET_MAX = 32,
    parameter int unsigned LENGTH_MAX = 7,
    parameter bit SPARSE_DATA = 1'b1,
    parameter int unsigned WATCH_W = 2,
    parameter int unsigned PICK_W = 2,
    parameter bit WATCH_SLOT = 1'b1,
    parameter bit COMPRESSED = 1'b0,
    localparam int unsigned W = CFG.bus_width,
    localparam int unsigned CHAINS = CFG.max_chains,
    localparam int unsigned CH_MAX = CFG.max_channels,
    localparam int unsigned CHAIN_W = $clog2(CHAINS),
    localparam int unsigned LEN_W = sw_pkg::SW_CHAINLEN_W
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  bank_t     [        1:0] bank,
    input  nmap_t     [        1:0] nmap,
    input  logic      [  LEN_W-1:0] watch_len,
    input  logic      [WATCH_W-1:0] watch_shift,
    input  logic      [CHAIN_W-1:0] watch_chain,
    input  logic                    idle_pick,
    input  logic                    start_pick,
    input  logic                    first_pick,
    input  logic                    bank_pick,
    input  logic      [ PICK_W-1:0] count_pick,
    input  logic                    carry_pick,
    input  logic                    pair_pick,
    input  logic      [    2*W-1:0] data_pick,
    input  core_rsp_t               core_rsp,
    output logic                    checked,
    output logic                    ring_checked
);

  import sw_pkg::*;

  localparam int unsigned PHASE_W = $clog2(CFG.packet_max);
  localparam int unsigned PLEN_W = PHASE_W + 1;
  localparam int unsigned SPAN_W = PLEN_W + 2;
  localparam int unsigned BEATS_W = PICK_W + PLEN_W;
  localparam int unsigned PAT_W = SW_PATLEN_W;
  localparam int unsigned PSN_W = SW_PSN_W;
  localparam logic [SW_ADDR_W-1:0] LEN_BASE = SW_BASE_NODE + 20'h100;

  // --------------------------------------------------------------------------
  // Chain length write
  // --------------------------------------------------------------------------

  // Only the watched chain gets a length. The others keep their reset length
  // of zero, which loads nothing but pad bits into them.
  logic        written_q;
  logic        configured;
  sw_cfg_req_t cfg_req;
  sw_cfg_rsp_t cfg_rsp;

  assign configured = written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) written_q <= 1'b0;
    else if (cfg_rsp.ready) written_q <= 1'b1;
  end

  always_comb begin
    cfg_req       = '0;
    cfg_req.valid = !written_q;
    cfg_req.write = 1'b1;
    cfg_req.addr  = LEN_BASE + SW_ADDR_W'({watch_chain, 2'b00});
    cfg_req.wdata = 32'(watch_len);
    cfg_req.strb  = 4'b0011;
  end

  // --------------------------------------------------------------------------
  // Command source
  // --------------------------------------------------------------------------

  logic               frame_open_q;
  logic [BEATS_W-1:0] beats_left_q;
  logic [ PICK_W-1:0] packets_left_q;
  logic [ PLEN_W-1:0] phase_q;
  logic [  PSN_W-1:0] psn_q;
  logic               frame_bank_q;
  logic [  PAT_W-1:0] index_q;

  logic               issue;
  logic               start;
  logic               frame_bank;
  logic [ PLEN_W-1:0] plen;
  logic [BEATS_W-1:0] start_bits;
  logic [BEATS_W-1:0] start_beats;
  logic [BEATS_W-1:0] beats_avail;
  logic [ PICK_W-1:0] packets;
  logic [ PLEN_W-1:0] phase;
  logic               send;
  logic [ SPAN_W-1:0] reach_first;
  logic               ends_first;
  logic               beyond_first;
  logic [ SPAN_W-1:0] phase_second;
  logic [ SPAN_W-1:0] reach_second;
  logic               ends_second;
  logic               beyond_second;
  logic               last_packet;
  logic               pair;
  logic [        1:0] nbeats;
  logic               ends;
  logic               has_next;
  logic [ SPAN_W-1:0] phase_after;
  logic               enabled;
  logic               pattern_start;
  logic [  PAT_W-1:0] index_use;
  logic [    2*W-1:0] data;
  cmd_t               cmd;

  assign issue = configured && !idle_pick;
  assign start = issue && (beats_left_q == '0) && start_pick;
  assign frame_bank = start ? bank_pick : frame_bank_q;
  assign plen = bank[frame_bank].plen;
  assign start_bits = BEATS_W'(count_pick) * BEATS_W'(plen);
  assign start_beats = (start_bits + BEATS_W'(W - 1)) >> $clog2(W);
  assign beats_avail = start ? start_beats : beats_left_q;
  assign packets = start ? count_pick : packets_left_q;
  assign phase = start ? '0 : phase_q;
  assign send = issue && (beats_avail != '0) && (!start || carry_pick);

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

  assign enabled = nmap[frame_bank].enable;
  assign pattern_start = start && first_pick;
  assign index_use = pattern_start ? '0 : index_q;

  always_comb begin
    cmd          = '0;
    cmd.frame    = start;
    cmd.first    = start && first_pick;
    cmd.bank     = start && bank_pick;
    cmd.nbeats   = nbeats;
    cmd.data     = data;
    cmd.phase    = PHASE_W'(phase);
    cmd.psn      = psn_q;
    cmd.has_next = has_next;
    cmd.ends     = ends;

    // The done unload of each ended packet rides in its own command, so the
    // node's response window frees the entry as the sequencer would have it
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
      index_q        <= '0;
    end else if (issue) begin
      if (start) begin
        frame_open_q <= 1'b1;
        frame_bank_q <= bank_pick;
      end
      beats_left_q   <= beats_avail - BEATS_W'(nbeats);
      packets_left_q <= packets - PICK_W'(ends);
      phase_q        <= send ? PLEN_W'(phase_after) : phase;
      psn_q          <= psn_q + PSN_W'(ends);
      index_q        <= index_use + PAT_W'(ends && enabled);
    end
  end

  // Set while the pattern has moved past its first frame
  logic later_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) later_frame_q <= 1'b0;
    else if (start) later_frame_q <= !first_pick;
  end

  // --------------------------------------------------------------------------
  // Node under test
  // --------------------------------------------------------------------------

  core_req_t core_req;
  nstat_t    stat;
  reply_t    reply;
  logic      len_written;
  logic      lencheck_ok;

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
  ) u_node (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd           (cmd),
      .bank          (bank),
      .nmap          (nmap),
      .core_req      (core_req),
      .core_rsp      (core_rsp),
      .stat          (stat),
      .reply         (reply),
      .cfg_req       (cfg_req),
      .cfg_rsp       (cfg_rsp),
      .any_in_use    (1'b0),
      .len_written   (len_written),
      .lencheck_start(1'b0),
      .lencheck_bank (1'b0),
      .lencheck_ok   (lencheck_ok),
      .xmask_wr      ('0)
  );

  // --------------------------------------------------------------------------
  // Watched slot bit
  // --------------------------------------------------------------------------

  // Slot bit of the watched chain, as a position in its packet
  logic [SPAN_W-1:0] watch_pos;
  logic [SPAN_W-1:0] span;
  logic [SPAN_W-1:0] lane_this;
  logic [SPAN_W-1:0] lane_next;
  logic              hit_this;
  logic              hit_next;
  logic              hit_bit;
  logic              seen_q;
  logic              bit_q;
  logic              seen;
  logic              bit_now;

  assign watch_pos = SPAN_W'(nmap[frame_bank].offset) +
      (nmap[frame_bank].compare ? SPAN_W'(3 * watch_chain) : SPAN_W'(watch_chain));
  assign span = SPAN_W'(nbeats) * SPAN_W'(W);
  assign lane_this = watch_pos - SPAN_W'(phase);
  assign lane_next = SPAN_W'(plen) - SPAN_W'(phase) + watch_pos;

  assign hit_this = WATCH_SLOT && send && (index_use == PAT_W'(watch_shift)) &&
      (watch_pos >= SPAN_W'(phase)) && (lane_this < span);
  assign hit_next = WATCH_SLOT && has_next && (index_use + 1'b1 == PAT_W'(watch_shift)) &&
      (lane_next < span);
  assign hit_bit = hit_this ? data[lane_this] : data[lane_next];

  // --------------------------------------------------------------------------
  // Channel bits
  // --------------------------------------------------------------------------

  // Channel i of a compressed frame is slot bit i of every packet. Without
  // COMPRESSED the channel and ring logic is tied off for the solver.
  logic                          compressed;
  logic [CH_MAX-1:0]             channel_used;
  logic [CH_MAX-1:0][SPAN_W-1:0] channel_pos;
  logic [CH_MAX-1:0][SPAN_W-1:0] channel_lane_this;
  logic [CH_MAX-1:0][SPAN_W-1:0] channel_lane_next;
  logic [CH_MAX-1:0]             channel_hit_this;
  logic [CH_MAX-1:0]             channel_hit_next;
  logic [CH_MAX-1:0]             channel_this;
  logic [CH_MAX-1:0]             channel_next;
  logic [CH_MAX-1:0]             channel_q;

  assign compressed = COMPRESSED && nmap[frame_bank].compress;

  always_comb begin
    for (int unsigned i = 0; i < CH_MAX; i++) begin
      channel_used[i] = compressed && (4'(i) < nmap[frame_bank].channels);
      channel_pos[i] = SPAN_W'(nmap[frame_bank].offset) + SPAN_W'(i);
      channel_lane_this[i] = channel_pos[i] - SPAN_W'(phase);
      channel_lane_next[i] = SPAN_W'(plen) - SPAN_W'(phase) + channel_pos[i];
      channel_hit_this[i] = send && channel_used[i] && (channel_pos[i] >= SPAN_W'(phase)) &&
          (channel_lane_this[i] < span);
      channel_hit_next[i] = has_next && channel_used[i] && (channel_lane_next[i] < span);
      channel_this[i] = channel_hit_this[i] ? data[channel_lane_this[i]] : channel_q[i];
      channel_next[i] = channel_hit_next[i] && data[channel_lane_next[i]];
    end
  end

  // A packet's channel bits are complete in the command that ends it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) channel_q <= '0;
    else if (issue) channel_q <= ends ? channel_next : channel_this;
  end

  // The node routes bits without looking at them, so in the proof every bit
  // but the watched one and the channel bits is zero, and a bit from any
  // other place reads as zero
  always_comb begin
    if (!SPARSE_DATA) begin
      data = data_pick;
    end else begin
      data = '0;
      if (hit_this) data[lane_this] = data_pick[0];
      else if (hit_next) data[lane_next] = data_pick[0];
      for (int unsigned i = 0; i < CH_MAX; i++) begin
        if (channel_hit_this[i]) data[channel_lane_this[i]] = data_pick[1+i];
        if (channel_hit_next[i]) data[channel_lane_next[i]] = data_pick[1+CH_MAX+i];
      end
    end
  end

  assign seen    = (hit_this || hit_next) || (!pattern_start && seen_q);
  assign bit_now = (hit_this || hit_next) ? hit_bit : bit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
      bit_q  <= 1'b0;
    end else if (issue) begin
      seen_q <= seen;
      bit_q  <= bit_now;
    end
  end

  // --------------------------------------------------------------------------
  // Expected core port
  // --------------------------------------------------------------------------

  // Shift k loads the chain once k + l_c >= L, chains past the count get zero
  logic       chain_active;
  logic       expect_shift;
  logic       expect_watch;
  logic       expect_bit;
  logic [1:0] shift_line_q;
  logic [1:0] watch_line_q;
  logic [1:0] need_line_q;
  logic [1:0] seen_line_q;
  logic [1:0] bit_line_q;

  assign chain_active = (CHAIN_W + 1)'(watch_chain) < (CHAIN_W + 1)'(nmap[frame_bank].count) &&
      ((PAT_W + 1)'(watch_shift) + (PAT_W + 1)'(watch_len) >=
       (PAT_W + 1)'(bank[frame_bank].patlen));
  assign expect_shift = ends && enabled;
  assign expect_watch = WATCH_SLOT && expect_shift && !compressed &&
      (index_use == PAT_W'(watch_shift));
  assign expect_bit = chain_active && bit_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_line_q <= '0;
      watch_line_q <= '0;
      need_line_q  <= '0;
      seen_line_q  <= '0;
      bit_line_q   <= '0;
    end else begin
      shift_line_q <= {shift_line_q[0], expect_shift};
      watch_line_q <= {watch_line_q[0], expect_watch};
      need_line_q  <= {need_line_q[0], chain_active};
      seen_line_q  <= {seen_line_q[0], seen};
      bit_line_q   <= {bit_line_q[0], expect_bit};
    end
  end

  assign checked = watch_line_q[1];

  // --------------------------------------------------------------------------
  // Ring model
  // --------------------------------------------------------------------------

  `include "sw_ring_model.svh"

  localparam int unsigned RING_W = 32;

  logic                         ring_shift;
  logic [RING_W-1:0]            ring_q;
  logic [RING_W-1:0]            ring_advanced;
  logic [RING_W-1:0]            ring_base;
  logic [RING_W-1:0]            ring_new;
  logic [CHAINS-1:0]            ring_load;
  logic [CHAINS-1:0]            ring_expect;
  logic [       1:0]            ring_line_q;
  logic [       1:0][CHAINS-1:0] ring_bits_line_q;

  assign ring_shift = expect_shift && compressed;

  // Multiply by x modulo x^32 + x^22 + x^2 + x + 1
  always_comb begin
    ring_advanced = {ring_q[RING_W-2:0], ring_q[RING_W-1]};
    ring_advanced[1] ^= ring_q[RING_W-1];
    ring_advanced[2] ^= ring_q[RING_W-1];
    ring_advanced[22] ^= ring_q[RING_W-1];
  end

  assign ring_base = (index_use == '0) ? '0 : ring_advanced;

  always_comb begin
    ring_new = ring_base;
    for (int unsigned i = 0; i < CH_MAX; i++) begin
      if (channel_used[i]) begin
        ring_new[MODEL_INJECT[i][0]] ^= channel_this[i];
        ring_new[MODEL_INJECT[i][1]] ^= channel_this[i];
      end
    end
  end

  // Only the watched chain has a length, the others keep zero
  always_comb begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      ring_load[c] = ((CHAIN_W + 1)'(c) < (CHAIN_W + 1)'(nmap[frame_bank].count)) &&
          ((PAT_W + 1)'(index_use) + ((CHAIN_W'(c) == watch_chain) ? (PAT_W + 1)'(watch_len) : '0)
           >= (PAT_W + 1)'(bank[frame_bank].patlen));
      ring_expect[c] = ring_load[c] &&
          (ring_new[MODEL_TAPS[c][0]] ^ ring_new[MODEL_TAPS[c][1]] ^ ring_new[MODEL_TAPS[c][2]]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_q           <= '0;
      ring_line_q      <= '0;
      ring_bits_line_q <= '0;
    end else begin
      if (ring_shift) ring_q <= ring_new;
      ring_line_q      <= {ring_line_q[0], ring_shift};
      ring_bits_line_q <= {ring_bits_line_q[0], ring_expect};
    end
  end

  assign ring_checked = ring_line_q[1];

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

`ifdef FORMAL
  logic init_q = 1'b0;

  always_ff @(posedge clk) init_q <= 1'b1;

  always_comb begin
    if (!init_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  always_ff @(posedge clk) begin
    if (init_q) begin
      assume (bank == $past(bank));
      assume (nmap == $past(nmap));
      assume (watch_len == $past(watch_len));
      assume (watch_shift == $past(watch_shift));
      assume (watch_chain == $past(watch_chain));
    end
  end

  // Slot widths of the mode table
  logic [1:0][SPAN_W-1:0] slot_width;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      case ({nmap[b].compress, nmap[b].compare})
        2'b01: slot_width[b] = SPAN_W'(3 * nmap[b].count);
        2'b10:
        slot_width[b] = (nmap[b].channels > (4'd1 << nmap[b].qlog)) ?
            SPAN_W'(nmap[b].channels) : SPAN_W'(4'd1 << nmap[b].qlog);
        2'b11: slot_width[b] = SPAN_W'(nmap[b].channels) + SPAN_W'(2 * (4'd1 << nmap[b].qlog));
        default: slot_width[b] = SPAN_W'(nmap[b].count);
      endcase
    end
  end

  // Slot map rules 1, 3, 4, 7 and 8, with the proof's packet and pattern
  // sizes. Without COMPRESSED the maps are uncompressed.
  always_comb begin
    assume (watch_len <= LEN_W'(LENGTH_MAX));
    for (int b = 0; b < 2; b++) begin
      assume (bank[b].plen >= PLEN_W'(W));
      assume (bank[b].plen <= PLEN_W'(PACKET_MAX));
      assume (bank[b].patlen <= PAT_W'(LENGTH_MAX));
      assume (COMPRESSED || !nmap[b].compress);
      assume (nmap[b].count >= 1);
      assume (nmap[b].count <= CHAINS);
      if (nmap[b].compress) begin
        assume (nmap[b].channels >= 4'd1);
        assume (nmap[b].channels <= 4'(CH_MAX));
        assume ((4'd1 << nmap[b].qlog) <= 4'(CH_MAX));
        assume (SPAN_W'(4'd1 << nmap[b].qlog) <= SPAN_W'(nmap[b].count));
      end
      assume (SPAN_W'(nmap[b].offset) + slot_width[b] <= SPAN_W'(bank[b].plen));
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_shift_per_end : assert (core_req.shift == shift_line_q[1]);
      a_quiet_scan_in : assert (core_req.shift || (core_req.scan_in == '0));
      if (watch_line_q[1]) begin
        a_slot_bit_arrived : assert (seen_line_q[1] || !need_line_q[1]);
        a_slot_bit : assert (core_req.scan_in[watch_chain] == bit_line_q[1]);
      end
      if (ring_line_q[1]) begin
        a_ring_scan_in : assert (core_req.scan_in == ring_bits_line_q[1]);
      end
    end
  end

  if (WATCH_SLOT) begin : g_watch_cover
    always_ff @(posedge clk) begin
      if (rst_n) begin
        c_pair_into_next_packet : cover (pair && ends_first && hit_next);
        c_shift_in_later_frame :
        cover (expect_watch && later_frame_q && !start && chain_active && watch_shift != 0);
        c_compare_mode : cover (expect_watch && nmap[frame_bank].compare && chain_active);
      end
    end
  end

  // Set after an uncompressed shift, cleared by a compressed one
  logic plain_since_ring_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) plain_since_ring_q <= 1'b0;
    else if (expect_shift) plain_since_ring_q <= !compressed;
  end

  if (COMPRESSED) begin : g_ring_cover
    always_ff @(posedge clk) begin
      if (rst_n) begin
        c_ring_later_shift : cover (ring_shift && index_use >= PAT_W'(6) && |ring_load);
        c_ring_compare_mode : cover (ring_shift && nmap[frame_bank].compare && |ring_load);
        c_ring_pair_into_next_packet : cover (pair && ends_first && |channel_hit_next);
        c_ring_after_plain_shift :
        cover (ring_shift && plain_since_ring_q && index_use != '0 && |ring_load);
      end
    end
  end
`else
  // Failed checks, for the bench's summary. A failure still ends the run
  // with an error.
  int unsigned failures = 0;

  a_shift_per_end :
  assert property (@(posedge clk) rst_n |-> core_req.shift == shift_line_q[1])
  else begin
    failures++;
    $error("a_shift_per_end");
  end
  a_quiet_scan_in :
  assert property (@(posedge clk) rst_n && !core_req.shift |-> core_req.scan_in == '0)
  else begin
    failures++;
    $error("a_quiet_scan_in");
  end
  a_slot_bit_arrived :
  assert property (@(posedge clk) rst_n && watch_line_q[1] && need_line_q[1] |-> seen_line_q[1])
  else begin
    failures++;
    $error("a_slot_bit_arrived");
  end
  a_slot_bit :
  assert property (@(posedge clk)
    rst_n && watch_line_q[1] |-> core_req.scan_in[watch_chain] == bit_line_q[1])
  else begin
    failures++;
    $error("a_slot_bit");
  end
  a_ring_scan_in :
  assert property (@(posedge clk)
    rst_n && ring_line_q[1] |-> core_req.scan_in == ring_bits_line_q[1])
  else begin
    failures++;
    $error("a_ring_scan_in");
  end
`endif

endmodule
