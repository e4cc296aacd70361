// ============================================================================
// sw_node_resp.sv : node response window and unload replies
// ============================================================================

module sw_node_resp #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    parameter type unload_t = sw_build_pkg::unload_t,
    parameter type reply_t = sw_build_pkg::reply_t,
    localparam int unsigned CHAINS = CFG.max_chains,
    localparam int unsigned CH_MAX = CFG.max_channels,
    localparam int unsigned PHASE_W = $clog2(CFG.packet_max),
    localparam int unsigned PLEN_W = PHASE_W + 1,
    localparam int unsigned ENTRY_W = $clog2(sw_pkg::SW_WINDOW)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               write,
    input  logic    [ENTRY_W-1:0]              entry,
    input  logic                               bank,
    input  logic    [ CHAINS-1:0]              resp,
    input  logic    [ CHAINS-1:0]              fail,
    input  logic                               write_compress,
    input  logic                               write_compare,
    input  logic    [        3:0]              write_channels,
    input  logic    [ CH_MAX-1:0]              outputs,
    input  logic    [ CH_MAX-1:0]              out_fail,
    input  unload_t [        1:0]              unload,
    input  logic    [        1:0]              map_enable,
    input  logic    [        1:0]              map_compare,
    input  logic    [        1:0]              map_compress,
    input  logic    [        1:0][PHASE_W-1:0] map_offset,
    input  logic    [        1:0][   PLEN_W:0] map_end,
    input  logic    [        1:0][   PLEN_W:0] map_next,
    input  logic    [        1:0][ PLEN_W+1:0] map_next_end,
    output reply_t                             reply
);

  import sw_pkg::*;

  localparam int unsigned W = CFG.bus_width;
  localparam int unsigned SLOT_W = 3 * CHAINS;
  localparam int unsigned POS_W = PLEN_W + 3;
  localparam int unsigned ENTRIES = SW_WINDOW;
  localparam int unsigned BOUND_W = $clog2(W) + 1;
  localparam int unsigned EXTRACT_W = SLOT_W + W;
  localparam int unsigned EXTRACT_SH_W = $clog2(EXTRACT_W);

  // The window is read L_C cycles after the unload arrives, so that an unload
  // in the command of its own shift sees the entry that shift writes.
  localparam int unsigned READ_STAGE = SW_NODE_CMD_LAT;

  typedef logic signed [POS_W-1:0] pos_t;

  // One packet of an unload beat, resolved against the node's map
  typedef struct packed {
    logic [ENTRY_W-1:0]      entry;
    logic                    shifted;
    logic [BOUND_W-1:0]      low;
    logic [BOUND_W-1:0]      high;
    logic [EXTRACT_SH_W-1:0] shift;
  } part_t;

  typedef struct packed {
    logic  valid;
    logic  bank;
    logic  compare;
    logic  done;
    part_t this_part;
    part_t next_part;
  } lookup_t;

  // Lane bound of the W-lane reply window, limited to 0..W
  function automatic logic [BOUND_W-1:0] lane_bound(input pos_t value);
    if (value < 0) return '0;
    if (value > pos_t'(W)) return BOUND_W'(W);
    return BOUND_W'(value);
  endfunction

  // Bit of the packed slot image at the lowest reply lane, offset by W
  function automatic logic [EXTRACT_SH_W-1:0] extract_shift(input pos_t origin);
    pos_t position;
    position = origin + pos_t'(W);
    if (position < 0 || position >= pos_t'(EXTRACT_W)) return '0;
    return EXTRACT_SH_W'(position);
  endfunction

  // Packed slot image of one window entry
  function automatic logic [SLOT_W-1:0] slot_image(
      input logic [CHAINS-1:0] resp_bits, input logic [CHAINS-1:0] fail_bits, input logic compare);
    logic [SLOT_W-1:0] image;
    image = '0;
    for (int unsigned c = 0; c < CHAINS; c++) begin
      if (compare) begin
        image[3*c]   = resp_bits[c];
        image[3*c+1] = fail_bits[c];
      end else begin
        image[c] = resp_bits[c];
      end
    end
    return image;
  endfunction

  // Reply lanes of one packet: owned lanes, and the image on them when shifted
  function automatic logic [W-1:0] owned_lanes(input logic [BOUND_W-1:0] low,
                                               input logic [BOUND_W-1:0] high);
    logic [W-1:0] lanes;
    for (int unsigned j = 0; j < W; j++) begin
      lanes[j] = (BOUND_W'(j) >= low) && (BOUND_W'(j) < high);
    end
    return lanes;
  endfunction

  // --------------------------------------------------------------------------
  // Compressed slot image
  // --------------------------------------------------------------------------

  // A compressed node stores its returned slot bits in the response field at
  // their stream-mode places and leaves the fail field zero. The field holds
  // them because m + 2q is at most 3 x CH_MAX.
  logic [2*CH_MAX-1:0] out_pairs;
  logic [  CHAINS-1:0] compressed_image;
  logic [  CHAINS-1:0] write_resp;
  logic [  CHAINS-1:0] write_fail;

  always_comb begin
    for (int unsigned j = 0; j < CH_MAX; j++) begin
      out_pairs[2*j]   = outputs[j];
      out_pairs[2*j+1] = out_fail[j];
    end
  end

  assign compressed_image = write_compare ? (CHAINS'(out_pairs) << write_channels) : CHAINS'(outputs);
  assign write_resp = write_compress ? compressed_image : resp;
  assign write_fail = write_compress ? '0 : fail;

  // --------------------------------------------------------------------------
  // Window entries
  // --------------------------------------------------------------------------

  logic [ENTRIES-1:0]             entry_valid;
  logic [ENTRIES-1:0]             entry_bank;
  logic [ENTRIES-1:0][CHAINS-1:0] entry_resp;
  logic [ENTRIES-1:0][CHAINS-1:0] entry_fail;
  logic [ENTRIES-1:0]             entry_freed;
  logic [ENTRY_W-1:0]             write_entry;

  assign write_entry = entry;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    logic written;

    assign written = write && (write_entry == ENTRY_W'(e));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) entry_valid[e] <= 1'b0;
      else if (written) entry_valid[e] <= 1'b1;
      else if (entry_freed[e]) entry_valid[e] <= 1'b0;
    end

    always_ff @(posedge clk) begin
      if (written) begin
        entry_bank[e] <= bank;
        entry_resp[e] <= write_resp;
        entry_fail[e] <= write_fail;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Unload lookup (stage 0)
  // --------------------------------------------------------------------------

  lookup_t [1:0] lookup;

  // Both banks are resolved side by side and the unload's bank picks one at
  // the end. The bank bit reaches every map field, and its buffering would
  // otherwise sit in front of the bound arithmetic.
  for (genvar u = 0; u < 2; u++) begin : g_lookup
    lookup_t [1:0] by_bank;

    for (genvar b = 0; b < 2; b++) begin : g_bank
      logic own_this;
      logic own_next;
      pos_t origin_this;
      pos_t origin_next;

      assign own_this = unload[u].valid && map_enable[b];
      assign own_next = own_this && unload[u].has_next;
      assign origin_this = pos_t'(unload[u].phase) - pos_t'(map_offset[b]);
      assign origin_next = pos_t'(unload[u].phase) - pos_t'(map_next[b]);

      always_comb begin
        by_bank[b] = '0;
        by_bank[b].valid = unload[u].valid;
        by_bank[b].bank = 1'(b);
        by_bank[b].compare = map_compare[b] && !map_compress[b];
        by_bank[b].done = unload[u].valid && unload[u].done && unload[u].shifted[0];
        by_bank[b].this_part.entry = unload[u].psn[ENTRY_W-1:0];
        by_bank[b].this_part.shifted = unload[u].shifted[0];
        by_bank[b].this_part.low = lane_bound(pos_t'(map_offset[b]) - pos_t'(unload[u].phase));
        by_bank[b].this_part.high = own_this ?
            lane_bound(pos_t'(map_end[b]) - pos_t'(unload[u].phase)) : '0;
        by_bank[b].this_part.shift = extract_shift(origin_this);
        by_bank[b].next_part.entry = ENTRY_W'(unload[u].psn + 1'b1);
        by_bank[b].next_part.shifted = unload[u].shifted[1];
        by_bank[b].next_part.low = lane_bound(pos_t'(map_next[b]) - pos_t'(unload[u].phase));
        by_bank[b].next_part.high = own_next ?
            lane_bound(pos_t'(map_next_end[b]) - pos_t'(unload[u].phase)) : '0;
        by_bank[b].next_part.shift = extract_shift(origin_next);
      end
    end

    assign lookup[u] = by_bank[unload[u].bank];
  end

  // --------------------------------------------------------------------------
  // Delay to the window read (stages 1 to L_C)
  // --------------------------------------------------------------------------

  lookup_t [READ_STAGE:1][1:0] stage;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage <= '0;
    end else begin
      stage[1] <= lookup;
      for (int unsigned s = 2; s <= READ_STAGE; s++) stage[s] <= stage[s-1];
    end
  end

  // --------------------------------------------------------------------------
  // Window read and release (stage L_C)
  // --------------------------------------------------------------------------

  lookup_t [1:0] at_read;

  assign at_read = stage[READ_STAGE];

  // A done beat frees its entry as it is read, so a later shift may refill it
  always_comb begin
    entry_freed = '0;
    for (int unsigned u = 0; u < 2; u++) begin
      if (at_read[u].done) entry_freed[at_read[u].this_part.entry] = 1'b1;
    end
  end

  // Extract at the read, so that only W lanes per packet are registered
  logic [1:0][W-1:0] read_data;
  logic [1:0][W-1:0] read_own;

  for (genvar u = 0; u < 2; u++) begin : g_extract
    part_t              part_this;
    part_t              part_next;
    logic  [SLOT_W-1:0] image_this;
    logic  [SLOT_W-1:0] image_next;
    logic  [     W-1:0] own_this;
    logic  [     W-1:0] own_next;
    logic  [     W-1:0] data_this;
    logic  [     W-1:0] data_next;

    assign part_this = at_read[u].this_part;
    assign part_next = at_read[u].next_part;
    assign image_this = part_this.shifted ? slot_image(
        entry_resp[part_this.entry], entry_fail[part_this.entry], at_read[u].compare
    ) : '0;
    assign image_next = part_next.shifted ? slot_image(
        entry_resp[part_next.entry], entry_fail[part_next.entry], at_read[u].compare
    ) : '0;
    assign own_this = owned_lanes(part_this.low, part_this.high);
    assign own_next = owned_lanes(part_next.low, part_next.high);
    assign data_this = W'({image_this, {W{1'b0}}} >> part_this.shift);
    assign data_next = W'({image_next, {W{1'b0}}} >> part_next.shift);
    assign read_data[u] = (own_this & data_this) | (own_next & data_next);
    assign read_own[u] = own_this | own_next;
  end

  // --------------------------------------------------------------------------
  // Reply registers (stages L_C + 1 and L_U)
  // --------------------------------------------------------------------------

  logic [1:0][W-1:0] held_data;
  logic [1:0][W-1:0] held_own;
  logic [1:0][W-1:0] reply_data;
  logic [1:0][W-1:0] reply_own;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_data  <= '0;
      held_own   <= '0;
      reply_data <= '0;
      reply_own  <= '0;
    end else begin
      held_data  <= read_data;
      held_own   <= read_own;
      reply_data <= held_data;
      reply_own  <= held_own;
    end
  end

  always_comb begin
    reply      = '0;
    reply.data = reply_data;
    reply.own  = reply_own;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reply exactly L_U cycles after its unload
  a_reply_latency :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      unload[0].valid, SW_NODE_UNL_LAT
  ) && !$past(
      unload[1].valid, SW_NODE_UNL_LAT
  ) |-> reply == '0);
  initial begin
    a_reply_stages : assert (SW_NODE_UNL_LAT == READ_STAGE + 2);
  end
  a_unload_order :
  assert property (@(posedge clk) disable iff (!rst_n) unload[1].valid |-> unload[0].valid);
  a_disjoint_parts :
  assert property (@(posedge clk) disable iff (!rst_n)
      (g_extract[0].own_this & g_extract[0].own_next) == '0 &&
      (g_extract[1].own_this & g_extract[1].own_next) == '0);
  a_reply_inside_own :
  assert property (@(posedge clk) disable iff (!rst_n) (reply.data & ~reply.own) == '0);
  initial begin
    a_image_fits : assert (3 * CH_MAX <= CHAINS);
  end
  a_known_image :
  assert property (@(posedge clk) disable iff (!rst_n) write && write_compress && !$isunknown(
      {write_compare, write_channels, outputs, out_fail}
  ) |-> !$isunknown(
      write_resp
  ));
  a_write_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      write |-> !entry_valid[write_entry] || entry_freed[write_entry]);

  for (genvar u = 0; u < 2; u++) begin : g_check
    a_shifted_entry_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        at_read[u].valid && at_read[u].this_part.shifted && at_read[u].this_part.high != '0 |->
        entry_valid[at_read[u].this_part.entry] &&
        entry_bank[at_read[u].this_part.entry] == at_read[u].bank);
    a_known_read :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        at_read[u]
    ) && (!at_read[u].this_part.shifted || !$isunknown(
        {entry_resp[at_read[u].this_part.entry], entry_fail[at_read[u].this_part.entry]}
    )) && (!at_read[u].next_part.shifted || !$isunknown(
        {entry_resp[at_read[u].next_part.entry], entry_fail[at_read[u].next_part.entry]}
    )) |-> !$isunknown(
        {read_data[u], read_own[u]}
    ));
    a_shifted_next_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        at_read[u].valid && at_read[u].next_part.shifted && at_read[u].next_part.high != '0 |->
        entry_valid[at_read[u].next_part.entry] &&
        entry_bank[at_read[u].next_part.entry] == at_read[u].bank);
  end
`endif

endmodule
