// ============================================================================
// tb_base.svh : constants, random source, CRCs and slot map banks
// ============================================================================

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------

localparam int FIELD_BEATS = 32 / W;
localparam int WINDOW_BUDGET = 32;
localparam int ACK_TIMEOUT = 8;
localparam int ACK_MAX = 4;
localparam int LOG_DEPTH = 32;
localparam bit [31:0] SYNC_WORD = 32'h1ACF_FC1D;
localparam bit [31:0] CRC32C_REFLECTED = 32'h82F6_3B78;

typedef bit [W-1:0] beat_t;
typedef bit [CHAINS-1:0] chains_t;

// ----------------------------------------------------------------------------
// Random source
// ----------------------------------------------------------------------------

// Own generator, so the stimulus is the same in both simulators for one seed
class tb_rng;
  bit [63:0] state;

  function new(bit [63:0] seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 1;
    void'(next());
  endfunction

  function bit [31:0] next();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state[31:0] ^ state[63:32];
  endfunction

  function int range(int low, int high);
    if (high <= low) return low;
    return low + int'(next() % (high - low + 1));
  endfunction

  function bit percent(int chance);
    return int'(next() % 100) < chance;
  endfunction

  function bit flip();
    return next() & 1;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Check sequences
// ----------------------------------------------------------------------------

function automatic bit [31:0] crc32c_bit(bit [31:0] crc, bit data);
  bit feedback;
  feedback = crc[0] ^ data;
  crc = crc >> 1;
  if (feedback) crc ^= CRC32C_REFLECTED;
  return crc;
endfunction

function automatic bit [31:0] crc32c_word(bit [31:0] crc, bit [31:0] data, int nbits);
  for (int i = 0; i < nbits; i++) crc = crc32c_bit(crc, data[i]);
  return crc;
endfunction

function automatic bit [31:0] crc32c_string(string text);
  bit [31:0] crc;
  crc = 32'hFFFF_FFFF;
  for (int i = 0; i < text.len(); i++) crc = crc32c_word(crc, 32'(text[i]), 8);
  return crc ^ 32'hFFFF_FFFF;
endfunction

function automatic bit [7:0] header_crc(bit [31:0] header);
  bit [7:0] crc;
  bit feedback;
  crc = 8'hFF;
  for (int i = 8; i < 32; i++) begin
    feedback = crc[7] ^ header[i];
    crc = crc << 1;
    if (feedback) crc ^= 8'h07;
  end
  return crc;
endfunction

function automatic bit [31:0] make_header(bit bank, bit last, bit first, bit [7:0] seq, int count,
                                          bit reserved = 0);
  bit [31:0] header;
  header = {reserved, bank, last, first, seq, 12'(count), 8'h00};
  header[7:0] = header_crc(header);
  return header;
endfunction

// ----------------------------------------------------------------------------
// Ring generator of the compressed modes
// ----------------------------------------------------------------------------

localparam int RING_BITS = 32;
localparam int RING_CHANNELS = 8;
localparam int RING_CHAINS = 64;

// Injection positions a_i, b_i per channel
localparam int RING_INJECT[RING_CHANNELS][2] = '{
    '{ 1, 18}, '{ 5, 22}, '{ 9, 26}, '{13, 30},
    '{17,  2}, '{21,  6}, '{25, 10}, '{29, 14}
};

// Phase shifter taps t0, t1, t2 per chain
localparam int RING_TAPS[RING_CHAINS][3] = '{
    '{ 4, 10, 23}, '{ 9, 10, 28}, '{ 1,  6, 29}, '{ 1, 10, 23},
    '{ 0,  4, 10}, '{13, 16, 29}, '{ 9, 22, 24}, '{ 6, 11, 27},
    '{21, 29, 30}, '{ 8, 12, 29}, '{10, 20, 24}, '{16, 18, 31},
    '{ 4, 18, 25}, '{ 1,  4, 18}, '{12, 19, 29}, '{ 4,  6, 26},
    '{16, 26, 28}, '{ 1, 13, 21}, '{ 6, 16, 31}, '{ 1, 14, 21},
    '{24, 26, 29}, '{ 8, 20, 28}, '{ 1,  4, 13}, '{11, 19, 24},
    '{ 6,  8, 11}, '{ 4, 15, 29}, '{11, 18, 20}, '{ 2,  7, 27},
    '{14, 20, 29}, '{ 3, 15, 30}, '{ 7,  8, 20}, '{ 5, 10, 30},
    '{ 4,  9, 25}, '{ 8, 17, 19}, '{15, 22, 31}, '{ 3,  4, 25},
    '{ 6, 20, 22}, '{ 5, 24, 31}, '{ 9, 14, 16}, '{16, 22, 25},
    '{ 4, 26, 27}, '{ 8, 18, 31}, '{14, 16, 26}, '{10, 19, 28},
    '{ 0,  7,  9}, '{17, 18, 21}, '{ 7, 10, 20}, '{ 9, 17, 26},
    '{ 6,  8, 10}, '{ 3, 10, 14}, '{ 3, 14, 23}, '{ 5,  8, 21},
    '{10, 15, 18}, '{ 0,  1, 10}, '{ 3,  7, 20}, '{ 4, 14, 22},
    '{13, 15, 31}, '{ 4, 15, 31}, '{ 4, 20, 25}, '{ 6, 22, 23},
    '{11, 15, 17}, '{11, 23, 26}, '{ 8, 13, 26}, '{ 5, 10, 13}
};

// Clear, advance by x modulo x^32 + x^22 + x^2 + x + 1, inject
function automatic bit [RING_BITS-1:0] ring_next(bit [RING_BITS-1:0] state, bit clear,
                                                 bit [RING_CHANNELS-1:0] channels, int used);
  bit [RING_BITS-1:0] next;
  if (clear) state = '0;
  next = {state[RING_BITS-2:0], state[RING_BITS-1]};
  next[1] ^= state[RING_BITS-1];
  next[2] ^= state[RING_BITS-1];
  next[22] ^= state[RING_BITS-1];
  for (int i = 0; i < used && i < RING_CHANNELS; i++)
  if (channels[i]) begin
    next[RING_INJECT[i][0]] ^= 1'b1;
    next[RING_INJECT[i][1]] ^= 1'b1;
  end
  return next;
endfunction

function automatic bit ring_phase(bit [RING_BITS-1:0] state, int chain);
  return state[RING_TAPS[chain][0]] ^ state[RING_TAPS[chain][1]] ^ state[RING_TAPS[chain][2]];
endfunction

// ----------------------------------------------------------------------------
// Slot map bank
// ----------------------------------------------------------------------------

class tb_bank;
  int packet_width;
  int pattern_length;
  int limit;
  bit valid;
  bit enable[NODES];
  bit compare[NODES];
  int count[NODES];
  int offset[NODES];
  bit compress[NODES];
  int channels[NODES];
  int qlog[NODES];
  bit [CHAINS-1:0] xmask[NODES];

  function tb_bank copy();
    tb_bank other = new();
    other.packet_width = packet_width;
    other.pattern_length = pattern_length;
    other.limit = limit;
    other.valid = valid;
    other.enable = enable;
    other.compare = compare;
    other.count = count;
    other.offset = offset;
    other.compress = compress;
    other.channels = channels;
    other.qlog = qlog;
    other.xmask = xmask;
    return other;
  endfunction

  function int outputs(int node);
    return 1 << qlog[node];
  endfunction

  function int slot_width(int node);
    if (!compress[node]) return compare[node] ? 3 * count[node] : count[node];
    if (compare[node]) return channels[node] + 2 * outputs(node);
    return (channels[node] > outputs(node)) ? channels[node] : outputs(node);
  endfunction

  // Place nodes in ascending order from bit zero
  function void pack(int node_list[$], int chain_list[$], bit compare_list[$], int gap = 0);
    int position = 0;
    for (int n = 0; n < NODES; n++) begin
      enable[n]   = 0;
      compare[n]  = 0;
      count[n]    = 0;
      offset[n]   = 0;
      compress[n] = 0;
      channels[n] = 0;
      qlog[n]     = 0;
      xmask[n]    = '0;
    end
    foreach (node_list[i]) begin
      enable[node_list[i]]  = 1;
      compare[node_list[i]] = compare_list[i];
      count[node_list[i]]   = chain_list[i];
      offset[node_list[i]]  = position;
      position += slot_width(node_list[i]) + gap;
    end
  endfunction

  // Node in any of the four modes, placed after the highest slot bit in use. A negative
  // output exponent leaves the node uncompressed.
  function void place(int node, int chains, bit compare_mode, int inputs = 0, int exponent = -1,
                      int gap = 0);
    int position;
    enable[node]   = 0;
    position       = used_bits();
    enable[node]   = 1;
    compare[node]  = compare_mode;
    count[node]    = chains;
    compress[node] = exponent >= 0;
    channels[node] = (exponent >= 0) ? inputs : 0;
    qlog[node]     = (exponent >= 0) ? exponent : 0;
    offset[node]   = (position > 0) ? position + gap : 0;
  endfunction

  function int used_bits();
    int top = 0;
    for (int n = 0; n < NODES; n++)
    if (enable[n] && offset[n] + slot_width(n) > top) top = offset[n] + slot_width(n);
    return top;
  endfunction

  function string mode_name(int node);
    if (!compress[node]) return compare[node] ? "c" : "";
    return $sformatf("%s%0d/%0d", compare[node] ? "xc" : "x", channels[node], outputs(node));
  endfunction

  function string describe();
    string text;
    text = $sformatf("P=%0d L=%0d limit=%0d", packet_width, pattern_length, limit);
    for (int n = 0; n < NODES; n++)
    if (enable[n]) begin
      text = {text, $sformatf(" n%0d:%0d@%0d%s", n, count[n], offset[n], mode_name(n))};
      if (compress[n] && xmask[n] != 0) text = {text, $sformatf("/m%0h", xmask[n])};
    end
    return text;
  endfunction
endclass

class tb_cfg_version;
  longint tag;
  tb_bank bank[2];
endclass
