// ============================================================================
// tb_fuse_image.svh : repair image builder and reference loader
// ============================================================================

// ----------------------------------------------------------------------------
// Repair record
// ----------------------------------------------------------------------------

typedef struct {
  int memory;
  int spare;
  int address;
} tb_fuse_record_t;

typedef enum int {
  WORD_CLEAN,
  WORD_CORRECTED,
  WORD_UNCORRECTABLE
} tb_word_state_e;

// ----------------------------------------------------------------------------
// SEC-DED code, CRC and word formats
// ----------------------------------------------------------------------------

class tb_fuse_code;
  localparam bit [7:0] MARKER = 8'hA5;

  // Hamming position of data bit k, from 3 upward, skipping powers of two
  static function int position(int k);
    int found = 0;
    for (int p = 3; p < 64; p++) begin
      if ((p & (p - 1)) == 0) continue;
      if (found == k) return p;
      found++;
    end
    return -1;
  endfunction

  static function bit [6:0] checks(bit [55:0] data);
    bit [6:0] result = '0;
    for (int k = 0; k < 56; k++) if (data[k]) result ^= 7'(position(k));
    return result;
  endfunction

  static function bit [63:0] encode(bit [55:0] data);
    bit [63:0] word;
    word[55:0]  = data;
    word[62:56] = checks(data);
    word[63]    = ^word[62:0];
    return word;
  endfunction

  static function tb_word_state_e decode(bit [63:0] word, output bit [55:0] data);
    bit [6:0] syndrome;
    bit odd;
    data = word[55:0];
    syndrome = word[62:56] ^ checks(word[55:0]);
    odd = ^word;
    if (!odd) return (syndrome == 0) ? WORD_CLEAN : WORD_UNCORRECTABLE;
    if (syndrome == 0 || (syndrome & (syndrome - 1)) == 0) return WORD_CORRECTED;
    for (int k = 0; k < 56; k++) begin
      if (position(k) == int'(syndrome)) begin
        data[k] = !data[k];
        return WORD_CORRECTED;
      end
    end
    return WORD_UNCORRECTABLE;
  endfunction

  // CRC-32C over the 56 data bits of each word, bit 0 first
  static function bit [31:0] crc(bit [55:0] words[$]);
    bit [31:0] value = 32'hFFFF_FFFF;
    foreach (words[i]) begin
      value = crc32c_word(value, words[i][31:0], 32);
      value = crc32c_word(value, 32'(words[i][55:32]), 24);
    end
    return value ^ 32'hFFFF_FFFF;
  endfunction

  static function bit [19:0] pack(tb_fuse_record_t record);
    return {1'b1, 8'(record.memory), 2'(record.spare), 9'(record.address)};
  endfunction

  static function bit [55:0] header(int count, bit [31:0] checksum);
    return {1'b1, MARKER, 6'(count), 9'b0, checksum};
  endfunction

  // TYPE 0 and bits 54:40 clear, as in a blank word or a data word
  static function bit skippable(bit [55:0] data);
    return !data[55] && data[54:40] == '0;
  endfunction

  static function int count_of(bit [55:0] data);
    return int'(data[46:41]);
  endfunction

  // Marker, reserved bits and COUNT of a header at word index
  static function bit header_valid(bit [55:0] data, int index, int words_per_copy);
    int count = count_of(data);
    return data[55] && data[54:47] == MARKER && data[40:32] == '0 && count >= 1 &&
        count <= words_per_copy - 1 - index;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Image and reference loader
// ----------------------------------------------------------------------------

class tb_fuse_image;
  int half;
  bit [63:0] raw[];  // values as the array returns them
  int first_free;

  // Result of the last reference load
  bit fail;
  tb_fuse_record_t applied[$];
  int insertions;
  int fallbacks;
  int reads;
  int corrected[2];
  int uncorrectable[2];
  int torn;
  int torn_reads;  // reads that the torn headers add at most
  int read_map[];
  int reread_map[];  // second reads allowed where the scan went back
  bit [55:0] read_data[int];
  tb_word_state_e read_state[int];

  function new();
    half = FUSE_WORDS / 2;
    raw = new[FUSE_WORDS];
    read_map = new[FUSE_WORDS];
    reread_map = new[FUSE_WORDS];
    clear();
  endfunction

  function void clear();
    foreach (raw[i]) raw[i] = '0;
    first_free = 0;
  endfunction

  // --------------------------------------------------------------------------
  // Building
  // --------------------------------------------------------------------------

  static function int words_for(int records);
    return (records + 1) / 2;
  endfunction

  function bit fits(int records);
    return first_free + 1 + words_for(records) <= half;
  endfunction

  // Header at the first free word, data words behind it, in both copies
  function int add_insertion(tb_fuse_record_t records[$]);
    bit [55:0] data[$];
    int at = first_free;
    if (records.size() == 0 || !fits(records.size())) return -1;
    for (int r = 0; r < records.size(); r += 2) begin
      bit [55:0] word = '0;
      word[19:0] = tb_fuse_code::pack(records[r]);
      if (r + 1 < records.size()) word[39:20] = tb_fuse_code::pack(records[r+1]);
      data.push_back(word);
    end
    put(at, tb_fuse_code::header(data.size(), tb_fuse_code::crc(data)));
    foreach (data[i]) put(at + 1 + i, data[i]);
    first_free = at + 1 + data.size();
    return at;
  endfunction

  function void put(int index, bit [55:0] data);
    raw[index] = tb_fuse_code::encode(data);
    raw[half+index] = tb_fuse_code::encode(data);
  endfunction

  // --------------------------------------------------------------------------
  // Reference load
  // --------------------------------------------------------------------------

  // Word index of copy, read from the array once per load unless forget()
  // clears it. Every read is counted, as ERRORS and LOAD_INFO do.
  function tb_word_state_e take(int copy, int index, output bit [55:0] data);
    int address = copy * half + index;
    if (!read_state.exists(address)) begin
      bit [55:0] decoded;
      read_state[address] = tb_fuse_code::decode(raw[address], decoded);
      read_data[address] = decoded;
      reads++;
      read_map[address]++;
      if (read_state[address] == WORD_CORRECTED) corrected[copy]++;
      if (read_state[address] == WORD_UNCORRECTABLE) uncorrectable[copy]++;
    end
    data = read_data[address];
    return read_state[address];
  endfunction

  function void forget(int index);
    for (int copy = 0; copy < 2; copy++) begin
      read_state.delete(copy * half + index);
      read_data.delete(copy * half + index);
      reread_map[copy*half+index]++;
      torn_reads++;
    end
  endfunction

  // Data words behind the header at index, each from the preferred copy or
  // from the other where it is uncorrectable. The pass misses and stops at
  // a blank word or one that is not skippable, which no data word of an
  // intact insertion is. stop is that word, or the word after the pass.
  function bit take_pass(int prefer, int header_index, bit [55:0] header,
                         output tb_fuse_record_t records[$], output bit crc_ok,
                         output int stop);
    bit [55:0] words[$];
    records.delete();
    crc_ok = 0;
    stop = header_index + 1 + tb_fuse_code::count_of(header);
    for (int j = header_index + 1; j <= header_index + tb_fuse_code::count_of(header); j++) begin
      bit [55:0] data;
      if (take(prefer, j, data) == WORD_UNCORRECTABLE &&
          take(1 - prefer, j, data) == WORD_UNCORRECTABLE)
        return 0;
      if (data == '0 || !tb_fuse_code::skippable(data)) begin
        stop = j;
        return 1;
      end
      words.push_back(data);
      for (int slot = 0; slot < 2; slot++) begin
        bit [19:0] record = data[20*slot+:20];
        if (record[19]) records.push_back('{int'(record[18:11]), int'(record[10:9]),
                                            int'(record[8:0])});
      end
    end
    crc_ok = tb_fuse_code::crc(words) == header[31:0];
    return 1;
  endfunction

  function void accept(tb_fuse_record_t records[$], bit fallback);
    insertions++;
    if (fallback) fallbacks++;
    foreach (records[r]) applied.push_back(records[r]);
  endfunction

  function void load();
    int i = 0;
    fail = 0;
    applied.delete();
    insertions = 0;
    fallbacks = 0;
    reads = 0;
    corrected = '{0, 0};
    uncorrectable = '{0, 0};
    torn = 0;
    torn_reads = 0;
    foreach (read_map[a]) read_map[a] = 0;
    foreach (reread_map[a]) reread_map[a] = 0;
    read_data.delete();
    read_state.delete();

    while (i < half) begin
      bit [55:0] word_a;
      bit [55:0] word_b;
      tb_word_state_e state_b;
      bit valid_a;
      bit valid_b;
      bit blank_b;
      int first_copy;
      bit [55:0] first_header;
      bit [55:0] second_header;
      tb_fuse_record_t records[$];
      bit crc_ok;
      int resume;
      int second_resume;

      // Header words of the position
      if (take(0, i, word_a) == WORD_UNCORRECTABLE) begin
        state_b = take(1, i, word_b);
        if (state_b == WORD_UNCORRECTABLE) begin
          fail = 1;
          break;
        end
        if (tb_fuse_code::skippable(word_b)) begin
          i++;
          continue;
        end
        valid_a = 0;
      end else begin
        if (tb_fuse_code::skippable(word_a)) begin
          i++;
          continue;
        end
        state_b = take(1, i, word_b);
        valid_a = tb_fuse_code::header_valid(word_a, i, half);
      end
      valid_b = state_b != WORD_UNCORRECTABLE && tb_fuse_code::header_valid(word_b, i, half);
      blank_b = state_b != WORD_UNCORRECTABLE && word_b == '0;
      if (!valid_a && !valid_b) begin
        if (blank_b) begin
          i++;
          continue;
        end
        fail = 1;
        break;
      end

      // Smaller COUNT first, copy A on a tie
      first_copy = (valid_a && (!valid_b ||
                    tb_fuse_code::count_of(word_a) <= tb_fuse_code::count_of(word_b))) ? 0 : 1;
      first_header = (first_copy == 0) ? word_a : word_b;
      second_header = (valid_a && valid_b) ? ((first_copy == 0) ? word_b : word_a) :
          first_header;

      // First pass, copy A preferred
      if (!take_pass(0, i, first_header, records, crc_ok, resume)) begin
        fail = 1;
        break;
      end
      if (crc_ok) begin
        accept(records, first_copy == 1);
        i += 1 + tb_fuse_code::count_of(first_header);
        continue;
      end

      // Second pass, copy B preferred
      if (!take_pass(1, i, second_header, records, crc_ok, second_resume)) begin
        fail = 1;
        break;
      end
      if (crc_ok) begin
        accept(records, 1);
        i += 1 + tb_fuse_code::count_of(second_header);
        continue;
      end

      // Both missed under a torn header: the scan goes back to the word at
      // which the first pass stopped and reads it again, or goes on after
      // the pass
      if (blank_b) begin
        torn++;
        if (resume <= i + tb_fuse_code::count_of(first_header)) forget(resume);
        i = resume;
        continue;
      end
      fail = 1;
      break;
    end
    if (fail) applied.delete();
  endfunction

  // Repair port of every memory after the records are applied in order
  function void expected_ports(output sw_repair_t ports[MEMS]);
    foreach (ports[m]) ports[m] = '0;
    foreach (applied[r]) begin
      int m = applied[r].memory;
      int s = applied[r].spare;
      if (m >= MEMS) continue;
      if (s < 2) begin
        ports[m].row_en[s]   = 1'b1;
        ports[m].row_addr[s] = 9'(applied[r].address);
      end else begin
        ports[m].col_en[s-2]   = 1'b1;
        ports[m].col_addr[s-2] = 3'(applied[r].address);
      end
    end
  endfunction

  // One past the last word of copy A with any bit set as read
  function int used_words();
    for (int i = half - 1; i >= 0; i--) if (raw[i] != '0) return i + 1;
    return 0;
  endfunction
endclass
