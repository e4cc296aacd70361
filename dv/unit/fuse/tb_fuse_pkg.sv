// ============================================================================
// tb_fuse_pkg.sv : fuse controller reference, chain model and tests
// ============================================================================

package tb_fuse_pkg;

  import sw_pkg::*;
  import sw_efuse_pkg::*;

  localparam sw_cfg_t CFG = sw_build_pkg::SW_CFG;
  localparam int WORDS = CFG.fuse_bits / 64;
  localparam int HALF = WORDS / 2;
  localparam int GROUPS = CFG.num_groups;
  localparam int MEMS = CFG.num_mems;
  localparam int MEMS_G = CFG.mems_per_group;
  localparam int LOCAL_W = $clog2(MEMS_G);
  localparam int SPARES = MEMS * 4;
  localparam int SLOW_LATENCY = 150;
  localparam int POWERUP_LIMIT = 12_000;
  localparam int LOAD_TIMEOUT = 40_000;
  // Bits of the word under programming that are blown when the cut comes
  localparam int CUTS = 8;
  localparam int CUT_POINTS[CUTS] = '{0, 1, 2, 3, 5, 9, 17, 64};
  localparam longint unsigned WATCHDOG = 64'd20_000_000;

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------

  localparam logic [19:0] R_CTRL = SW_BASE_FUSE + 20'h000;
  localparam logic [19:0] R_STATUS = SW_BASE_FUSE + 20'h004;
  localparam logic [19:0] R_IRQ_STATUS = SW_BASE_FUSE + 20'h008;
  localparam logic [19:0] R_IRQ_ENABLE = SW_BASE_FUSE + 20'h00C;
  localparam logic [19:0] R_ERRORS = SW_BASE_FUSE + 20'h010;
  localparam logic [19:0] R_LOAD_INFO = SW_BASE_FUSE + 20'h014;
  localparam logic [19:0] R_PROGRAM_INFO = SW_BASE_FUSE + 20'h018;
  localparam logic [19:0] R_LOAD_REFUSED = SW_BASE_FUSE + 20'h01C;
  localparam logic [19:0] R_IMAGE_INDEX = SW_BASE_FUSE + 20'h020;
  localparam logic [19:0] R_IMAGE_LOW = SW_BASE_FUSE + 20'h024;
  localparam logic [19:0] R_IMAGE_HIGH = SW_BASE_FUSE + 20'h028;

  localparam int ST_BUSY = 0;
  localparam int ST_LOAD_DONE = 1;
  localparam int ST_LOAD_FAIL = 2;
  localparam int ST_PROGRAM_DONE = 3;
  localparam int ST_PROGRAM_FAIL = 4;
  localparam int ST_FULL = 5;
  localparam int ST_IMAGE_VALID = 6;
  localparam int ST_FALLBACK = 7;

  typedef virtual fuse_if #(
      .GROUPS (GROUPS),
      .LOCAL_W(LOCAL_W),
      .ADDR_W (SW_MEM_ROW_W)
  ) fuse_vif_t;

  typedef struct {
    int mem;
    int elem;
    int addr;
  } rec_t;

  typedef enum int {
    WORD_CLEAN,
    WORD_CORRECTED,
    WORD_BAD
  } word_state_e;

  // --------------------------------------------------------------------------
  // Image format, written from the specification
  // --------------------------------------------------------------------------

  class fuse_code;

    // Hamming position of data bit d: the non-powers of two from 3 upward
    static function int position(int d);
      int p;
      int n;
      n = -1;
      for (p = 3; p < 64; p++) begin
        if ((p & (p - 1)) != 0) n++;
        if (n == d) return p;
      end
      return -1;
    endfunction

    static function logic [63:0] encode(logic [55:0] data);
      int          syndrome;
      logic [63:0] word;
      syndrome = 0;
      for (int d = 0; d < 56; d++) if (data[d]) syndrome ^= position(d);
      word[55:0]  = data;
      word[62:56] = 7'(syndrome);
      word[63]    = ^word[62:0];
      return word;
    endfunction

    static function word_state_e decode(logic [63:0] word, output logic [55:0] data);
      int syndrome;
      bit parity;
      syndrome = 0;
      for (int d = 0; d < 56; d++) if (word[d]) syndrome ^= position(d);
      for (int c = 0; c < 7; c++) if (word[56+c]) syndrome ^= (1 << c);
      parity = ^word;
      data   = word[55:0];
      if (syndrome == 0 && !parity) return WORD_CLEAN;
      if (!parity) return WORD_BAD;
      if (syndrome == 0 || (syndrome & (syndrome - 1)) == 0) return WORD_CORRECTED;
      for (int d = 0; d < 56; d++) begin
        if (position(d) == syndrome) begin
          data[d] = !data[d];
          return WORD_CORRECTED;
        end
      end
      return WORD_BAD;
    endfunction

    // CRC-32C, reflected, bit 0 of each word first
    static function logic [31:0] crc(logic [55:0] words[$]);
      logic [31:0] value;
      bit          feedback;
      value = 32'hFFFF_FFFF;
      foreach (words[k]) begin
        for (int b = 0; b < 56; b++) begin
          feedback = value[0] ^ words[k][b];
          value    = value >> 1;
          if (feedback) value ^= 32'h82F6_3B78;
        end
      end
      return ~value;
    endfunction

    static function logic [19:0] record_bits(rec_t r);
      return {1'b1, 8'(r.mem), 2'(r.elem), 9'(r.addr)};
    endfunction

    static function rec_t record_of(logic [19:0] bits);
      rec_t r;
      r.mem  = int'(bits[18:11]);
      r.elem = int'(bits[10:9]);
      r.addr = int'(bits[8:0]);
      return r;
    endfunction

    static function logic [55:0] data_word(rec_t first, rec_t second, bit has_second);
      return {1'b0, 15'h0, has_second ? record_bits(second) : 20'h0, record_bits(first)};
    endfunction

    static function logic [55:0] header_word(int count, logic [31:0] crc_value);
      return {1'b1, 8'hA5, 6'(count), 9'h0, crc_value};
    endfunction

    // Blank, or a data word with clear reserved bits
    static function bit skippable(logic [55:0] word);
      return !word[55] && word[54:40] == 0;
    endfunction

    static function bit header_ok(logic [55:0] word, int index);
      return word[55] && word[54:47] == 8'hA5 && word[40:32] == 0 && word[46:41] != 0 &&
          index + int'(word[46:41]) < HALF;
    endfunction

  endclass

  // --------------------------------------------------------------------------
  // Image builder
  // --------------------------------------------------------------------------

  class image_builder;
    logic [63:0] raw[WORDS];

    function new();
      foreach (raw[i]) raw[i] = '0;
    endfunction

    function int next_free();
      int last;
      last = -1;
      for (int i = 0; i < HALF; i++) if (raw[i] != 0) last = i;
      return last + 1;
    endfunction

    function void put(int index, logic [55:0] data, bit copy_a = 1, bit copy_b = 1);
      if (copy_a) raw[index] = fuse_code::encode(data);
      if (copy_b) raw[HALF+index] = fuse_code::encode(data);
    endfunction

    // Data words of records, two to a word
    static function void pack(rec_t records[$], ref logic [55:0] words[$]);
      words.delete();
      for (int k = 0; k < records.size(); k += 2) begin
        words.push_back(
            fuse_code::data_word(
            records[k], k + 1 < records.size() ? records[k+1] : records[k], k + 1 < records.size()
            ));
      end
    endfunction

    function int add(rec_t records[$], int at = -1);
      logic [55:0] words[$];
      pack(records, words);
      if (at < 0) at = next_free();
      foreach (words[k]) put(at + 1 + k, words[k]);
      put(at, fuse_code::header_word(words.size(), fuse_code::crc(words)));
      return at + 1 + words.size();
    endfunction

    function void install();
      state.erase();
      foreach (raw[i]) state.preset(i, raw[i]);
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Reference load
  // --------------------------------------------------------------------------

  class ref_load;
    bit          fail;
    rec_t        applied    [    $];
    int          insertions;
    int          records;
    int          retries;
    int          words_read;
    int          corrected  [    2];
    int          bad        [    2];
    int          next_free;
    int          torn;
    int          torn_reads;  // reads that the torn headers add at most
    logic [63:0] view       [WORDS];
    bit          seen       [WORDS];

    // A word is read once per load, so it is counted once, except where the
    // scan goes back after a torn header and seen[] is cleared for it. Every
    // read is counted, as ERRORS and LOAD_INFO do.
    function word_state_e fetch(int copy, int index, output logic [55:0] data);
      word_state_e result;
      result = fuse_code::decode(view[copy*HALF+index], data);
      if (!seen[copy*HALF+index]) begin
        seen[copy*HALF+index] = 1;
        words_read++;
        if (result == WORD_CORRECTED) corrected[copy]++;
        if (result == WORD_BAD) bad[copy]++;
        if (copy == 0 && view[index] != 0 && index + 1 > next_free) next_free = index + 1;
      end
      return result;
    endfunction

    // Word of one pass: the preferred copy, else the other
    function bit pick(int prefer, int index, output logic [55:0] data);
      if (fetch(prefer, index, data) != WORD_BAD) return 1;
      return fetch(1 - prefer, index, data) != WORD_BAD;
    endfunction

    // A pass misses and stops at a blank word or one that is not skippable,
    // as no data word of an intact insertion reads so; stop is that word
    function bit pass(int prefer, int index, int count, logic [31:0] crc_value,
                      ref logic [55:0] words[$], output int stop);
      logic [55:0] data;
      words.delete();
      stop = -1;
      for (int j = 1; j <= count; j++) begin
        if (!pick(prefer, index + j, data)) begin
          fail = 1;
          return 0;
        end
        if (data == 0 || !fuse_code::skippable(data)) begin
          stop = index + j;
          return 0;
        end
        words.push_back(data);
      end
      return fuse_code::crc(words) == crc_value;
    endfunction

    function void commit(ref logic [55:0] words[$]);
      foreach (words[k]) begin
        applied.push_back(fuse_code::record_of(words[k][19:0]));
        if (words[k][39]) applied.push_back(fuse_code::record_of(words[k][39:20]));
      end
    endfunction

    function void accept(ref logic [55:0] words[$], input int index, input bit fallback);
      commit(words);
      insertions++;
      if (fallback) retries++;
      if (index + 1 + words.size() > next_free) next_free = index + 1 + words.size();
    endfunction

    // Scan of section 19.2: a blank word or a clean data word at a header
    // position is skipped, anything else is checked against both copies.
    function void run();
      int          index;
      logic [55:0] word;
      logic [55:0] header_a;
      logic [55:0] header_b;
      logic [55:0] first;
      logic [55:0] second;
      logic [55:0] words    [$];
      bit          valid_a;
      bit          valid_b;
      bit          blank_b;
      bit          b_first;
      int          resume;
      int          stop;
      applied.delete();
      fail       = 0;
      insertions = 0;
      records    = 0;
      retries    = 0;
      words_read = 0;
      corrected  = '{0, 0};
      bad        = '{0, 0};
      next_free  = 0;
      torn       = 0;
      torn_reads = 0;
      index      = 0;
      foreach (seen[i]) seen[i] = 0;
      while (index < HALF && !fail) begin
        valid_a  = 0;
        valid_b  = 0;
        blank_b  = 0;
        header_a = 0;
        header_b = 0;
        if (fetch(0, index, word) == WORD_BAD) begin
          if (fetch(1, index, word) == WORD_BAD) begin
            fail = 1;
            break;
          end
          if (fuse_code::skippable(word)) begin
            index++;
            continue;
          end
          header_b = word;
          valid_b  = fuse_code::header_ok(word, index);
        end else begin
          if (fuse_code::skippable(word)) begin
            index++;
            continue;
          end
          header_a = word;
          valid_a  = fuse_code::header_ok(word, index);
          valid_b  = fetch(1, index, header_b) != WORD_BAD && fuse_code::header_ok(header_b, index);
          blank_b  = view[HALF+index] == 0;
        end
        if (!valid_a && !valid_b) begin
          if (blank_b) begin
            index++;
            continue;
          end
          fail = 1;
          break;
        end
        b_first = !valid_a || (valid_b && header_b[46:41] < header_a[46:41]);
        first   = b_first ? header_b : header_a;
        second  = (valid_a && valid_b) ? (b_first ? header_a : header_b) : first;
        if (pass(0, index, int'(first[46:41]), first[31:0], words, resume)) begin
          accept(words, index, b_first);
          index += 1 + int'(first[46:41]);
          continue;
        end
        if (fail) break;
        if (pass(1, index, int'(second[46:41]), second[31:0], words, stop)) begin
          accept(words, index, 1);
          index += 1 + int'(second[46:41]);
          continue;
        end
        if (fail) break;

        // Torn header: back to the word at which the first pass stopped,
        // which is read again, or on after the pass
        if (blank_b) begin
          torn++;
          if (resume < 0) begin
            index += 1 + int'(first[46:41]);
          end else begin
            seen[resume]      = 0;
            seen[HALF+resume] = 0;
            torn_reads += 2;
            index = resume;
          end
          continue;
        end
        fail = 1;
      end
      if (fail) applied.delete();
      foreach (applied[k]) if (applied[k].mem < MEMS) records++;
    endfunction

    function void from_model();
      foreach (view[i]) view[i] = state.read_value(i);
      run();
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Repair chain side
  // --------------------------------------------------------------------------

  class chain_side;
    fuse_vif_t vif;
    bit        enabled       [SPARES];
    int        address       [SPARES];
    int        received;
    int        ready_percent;
    int        valid_percent;
    rec_t      stream        [GROUPS] [$];
    bit        streaming;

    function new(fuse_vif_t vif);
      this.vif           = vif;
      this.ready_percent = 70;
      this.valid_percent = 70;
      clear();
    endfunction

    function void clear();
      foreach (enabled[i]) begin
        enabled[i] = 0;
        address[i] = 0;
      end
      received  = 0;
      streaming = 0;
      foreach (stream[g]) stream[g].delete();
    endfunction

    // A spare that the analysis would have enabled since the last load
    function void enable(rec_t r);
      enabled[r.mem*4+r.elem] = 1;
      address[r.mem*4+r.elem] = r.elem >= 2 ? (r.addr & 7) : r.addr;
    endfunction

    task run();
      fork
        forever begin
          @(posedge vif.clk);
          if (!vif.rst_n) begin
            clear();
          end else begin
            // Transfers at this edge
            for (int g = 0; g < GROUPS; g++) begin
              if (vif.rec_valid[g] && vif.rec_ready[g]) begin
                rec_t r;
                r.mem  = g * MEMS_G + int'(vif.rec_mem);
                r.elem = int'(vif.rec_elem);
                r.addr = int'(vif.rec_addr);
                enable(r);
                received++;
              end
              if (vif.col_valid[g] && vif.col_ready[g]) void'(stream[g].pop_front());
            end
            if (vif.collect_start) begin
              for (int m = 0; m < MEMS; m++) begin
                for (int e = 0; e < 4; e++) begin
                  if (enabled[m*4+e]) stream[m/MEMS_G].push_back('{m, e, address[m*4+e]});
                end
              end
              streaming = 1;
            end
          end
          @(negedge vif.clk);
          for (int g = 0; g < GROUPS; g++) begin
            vif.rec_ready[g] = vif.rst_n && ($urandom_range(99) < ready_percent);
            if (!vif.col_valid[g] || vif.col_ready[g] || !vif.rst_n) begin
              vif.col_valid[g] = 1'b0;
              if (vif.rst_n && stream[g].size() > 0 && $urandom_range(99) < valid_percent) begin
                vif.col_valid[g] = 1'b1;
                vif.col_mem[g]   = LOCAL_W'(stream[g][0].mem % MEMS_G);
                vif.col_elem[g]  = 2'(stream[g][0].elem);
                vif.col_addr[g]  = 9'(stream[g][0].addr);
              end
            end
            vif.collect_busy[g] = vif.rst_n && streaming && (stream[g].size() > 0);
          end
        end
      join_none
    endtask
  endclass

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------

  class fuse_env;
    fuse_vif_t vif;
    chain_side chains;
    int        passed;
    int        failed;
    int        test_errors;
    string     test_name;
    int        powerup_worst;

    function new(fuse_vif_t vif);
      this.vif      = vif;
      chains        = new(vif);
      passed        = 0;
      failed        = 0;
      powerup_worst = 0;
    endfunction

    function void check(bit condition, string message);
      if (!condition) begin
        test_errors++;
        $display("ERROR %s: %s", test_name, message);
      end
    endfunction

    function void begin_test(string name);
      test_name   = name;
      test_errors = 0;
    endfunction

    function void end_test();
      if (test_errors == 0) begin
        passed++;
        $display("PASS %s", test_name);
      end else begin
        failed++;
        $display("FAIL %s (%0d errors)", test_name, test_errors);
      end
    endfunction

    // Register access
    task access (bit write, logic [19:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
                 output bit err);
      @(negedge vif.clk);
      vif.cfg_req.valid = 1'b1;
      vif.cfg_req.write = write;
      vif.cfg_req.addr  = addr;
      vif.cfg_req.wdata = wdata;
      vif.cfg_req.strb  = 4'hF;
      do @(posedge vif.clk); while (!vif.cfg_rsp.ready);
      rdata = vif.cfg_rsp.rdata;
      err   = vif.cfg_rsp.err;
      @(negedge vif.clk);
      vif.cfg_req = '0;
    endtask

    task read_reg(logic [19:0] addr, output logic [31:0] value);
      bit err;
      access (0, addr, 0, value, err);
      check(!err, $sformatf("read of 0x%05h answered with an error", addr));
    endtask

    task write_reg(logic [19:0] addr, logic [31:0] value, output bit err);
      logic [31:0] unused;
      access (1, addr, value, unused, err);
    endtask

    // Power-up: reset, then cycles from release to load_done
    task power_up(output int cycles);
      longint unsigned start;
      vif.rst_n = 1'b0;
      repeat (4) @(posedge vif.clk);
      @(negedge vif.clk);
      vif.rst_n = 1'b1;
      start     = vif.cycle;
      cycles    = -1;
      while (vif.cycle - start < LOAD_TIMEOUT) begin
        @(posedge vif.clk);
        if (vif.load_done) begin
          cycles = int'(vif.cycle - start);
          break;
        end
      end
      check(cycles >= 0, "load did not finish");
    endtask

    task wait_idle(int limit = LOAD_TIMEOUT);
      logic [31:0] status;
      for (int k = 0; k < limit / 20; k++) begin
        repeat (16) @(posedge vif.clk);
        read_reg(R_STATUS, status);
        if (!status[ST_BUSY]) return;
      end
      check(0, "controller stayed busy");
    endtask

    // Spares of the chains that differ from a reference load
    function int spare_mismatches(ref_load expect_load);
      bit want_en   [SPARES];
      int want_addr [SPARES];
      int mismatches;
      foreach (want_en[i]) begin
        want_en[i]   = 0;
        want_addr[i] = 0;
      end
      foreach (expect_load.applied[k]) begin
        rec_t r;
        r = expect_load.applied[k];
        if (r.mem < MEMS) begin
          want_en[r.mem*4+r.elem]   = 1;
          want_addr[r.mem*4+r.elem] = r.elem >= 2 ? (r.addr & 7) : r.addr;
        end
      end
      mismatches = 0;
      foreach (want_en[i]) begin
        if (want_en[i] != chains.enabled[i] || (want_en[i] && want_addr[i] != chains.address[i]))
          mismatches++;
      end
      return mismatches;
    endfunction

    // Compare the chains with the reference load of the current array
    task check_load(ref_load expect_load, string what);
      logic [31:0] value;
      int          mismatches;
      check(vif.load_fail == expect_load.fail, $sformatf(
            "%s: load_fail %0b, reference %0b", what, vif.load_fail, expect_load.fail));
      mismatches = spare_mismatches(expect_load);
      check(mismatches == 0, $sformatf("%s: %0d spares differ from the reference", what, mismatches
            ));
      check(chains.received == expect_load.records, $sformatf(
            "%s: %0d records received, reference %0d", what, chains.received, expect_load.records));
      read_reg(R_ERRORS, value);
      check(
          value == {8'(expect_load.bad[1]), 8'(expect_load.bad[0]),
                      8'(expect_load.corrected[1]), 8'(expect_load.corrected[0])},
          $sformatf(
          "%s: ERRORS 0x%08h, reference %0d/%0d corrected, %0d/%0d bad",
          what,
          value,
          expect_load.corrected[0],
          expect_load.corrected[1],
          expect_load.bad[0],
          expect_load.bad[1]
          ));
      if (!expect_load.fail) begin
        read_reg(R_LOAD_INFO, value);
        check(
            value == {8'(expect_load.words_read), 8'(expect_load.retries),
                        8'(expect_load.records), 8'(expect_load.insertions)},
            $sformatf(
            "%s: LOAD_INFO 0x%08h, reference %0d read, %0d retries, %0d records, %0d insertions",
            what,
            value,
            expect_load.words_read,
            expect_load.retries,
            expect_load.records,
            expect_load.insertions
            ));
        read_reg(R_STATUS, value);
        check(int'(value[15:8]) == expect_load.next_free, $sformatf(
              "%s: next free word %0d, reference %0d", what, value[15:8], expect_load.next_free));
        check(
            value[ST_FALLBACK] == (expect_load.retries != 0), $sformatf(
            "%s: FALLBACK %0b, reference %0d retries", what, value[ST_FALLBACK], expect_load.retries
            ));
      end
    endtask

    task load_and_check(string what, output ref_load expect_load);
      int cycles;
      expect_load = new();
      expect_load.from_model();
      power_up(cycles);
      check_load(expect_load, what);
    endtask

    task program_run(output logic [31:0] status);
      bit err;
      write_reg(R_CTRL, 32'h2, err);
      check(!err, "PROGRAM refused");
      wait_idle(200_000);
      read_reg(R_STATUS, status);
      check(status[ST_PROGRAM_DONE], "PROGRAM_DONE not set");
    endtask

    // Records for tests
    function rec_t random_record();
      rec_t r;
      r.mem  = $urandom_range(MEMS - 1);
      r.elem = $urandom_range(3);
      r.addr = r.elem >= 2 ? $urandom_range(7) : $urandom_range(511);
      return r;
    endfunction

    function void random_records(int count, ref rec_t records[$]);
      bit used[SPARES];
      records.delete();
      while (records.size() < count) begin
        rec_t r;
        r = random_record();
        if (!used[r.mem*4+r.elem]) begin
          used[r.mem*4+r.elem] = 1;
          records.push_back(r);
        end
      end
    endfunction

    function void flip_bits(int index, int count);
      int b;
      for (int k = 0; k < count; k++) begin
        do b = $urandom_range(63); while (state.flip[index][b]);
        state.flip[index][b] = 1'b1;
      end
    endfunction

    // ------------------------------------------------------------------------
    // Images with faults
    // ------------------------------------------------------------------------

    task test_clean_image();
      image_builder image;
      rec_t         records     [$];
      ref_load      expect_load;
      begin_test("clean_image");
      image = new();
      random_records(5, records);
      void'(image.add(records));
      random_records(3, records);
      void'(image.add(records));
      image.install();
      load_and_check("clean", expect_load);
      check(!expect_load.fail && expect_load.insertions == 2, "reference did not apply both");
      end_test();
    endtask

    task test_single_both_copies();
      image_builder image;
      rec_t         records     [$];
      ref_load      expect_load;
      int           end_word;
      begin_test("single_errors_both_copies");
      image = new();
      random_records(2 * (HALF / 2 - 1), records);
      end_word = image.add(records);
      image.install();
      for (int i = 0; i < end_word; i++) flip_bits(i % 2 == 0 ? i : HALF + i, 1);
      load_and_check("single errors", expect_load);
      check(!expect_load.fail && expect_load.corrected[0] > 0 && expect_load.corrected[1] == 0,
            "reference saw no corrections");
      end_test();
    endtask

    task test_double_one_copy();
      image_builder image;
      rec_t         records     [$];
      ref_load      expect_load;
      begin_test("double_error_one_copy");
      image = new();
      random_records(6, records);
      void'(image.add(records));
      image.install();
      flip_bits(0, 2);
      flip_bits(2, 2);
      flip_bits(HALF + 3, 2);
      load_and_check("double error", expect_load);
      check(!expect_load.fail && expect_load.bad[0] == 2 && expect_load.bad[1] == 0,
            "reference did not fall back to copy B");
      end_test();
    endtask

    task test_double_both_copies();
      image_builder        image;
      rec_t                records     [$];
      ref_load             expect_load;
      logic         [31:0] value;
      begin_test("double_error_both_copies");
      image = new();
      random_records(6, records);
      void'(image.add(records));
      image.install();
      flip_bits(2, 2);
      flip_bits(HALF + 2, 2);
      load_and_check("same word", expect_load);
      check(expect_load.fail, "reference did not flag");
      check(vif.load_fail && chains.received == 0, "records applied or no flag");
      read_reg(R_STATUS, value);
      check(value[ST_LOAD_FAIL] && value[ST_LOAD_DONE], "STATUS does not show the flag");
      end_test();
    endtask

    // Three flipped bits that decode as a wrong single-bit correction. With
    // keep_type the wrong word keeps its type bit.
    function void miscorrect(int index, bit keep_type = 0);
      logic [63:0] flips;
      logic [55:0] data;
      logic [55:0] good;
      int          b;
      void'(fuse_code::decode(state.blown[index], good));
      do begin
        flips = '0;
        for (int k = 0; k < 3; k++) begin
          do b = $urandom_range(63); while (flips[b]);
          flips[b] = 1'b1;
        end
      end while (fuse_code::decode(
          state.blown[index] ^ flips, data
      ) != WORD_CORRECTED || data == good || (keep_type && data[55] != good[55]));
      state.flip[index] = flips;
    endfunction

    task test_retry();
      image_builder image;
      rec_t         records     [$];
      ref_load      expect_load;
      begin_test("miscorrected_words_retry_copy_b");
      image = new();
      random_records(6, records);
      void'(image.add(records));
      random_records(4, records);
      void'(image.add(records));
      image.install();
      miscorrect(2);
      flip_bits(HALF + 3, 2);
      load_and_check("data word", expect_load);
      check(!expect_load.fail && expect_load.retries == 1 && expect_load.insertions == 2,
            "reference did not retry the data word");
      image.install();
      miscorrect(4, 1);
      load_and_check("header word", expect_load);
      check(!expect_load.fail && expect_load.insertions == 2,
            "reference did not recover the header");
      // Copy B's header never written: the insertion is skipped, no flag
      begin
        image_builder        partial;
        logic         [55:0] words   [$];
        int                  at;
        partial = new();
        random_records(4, records);
        at = partial.add(records);
        random_records(4, records);
        image_builder::pack(records, words);
        foreach (words[k]) partial.put(at + 1 + k, words[k]);
        partial.put(at, fuse_code::header_word(words.size(), fuse_code::crc(words)), 1, 0);
        partial.install();
        miscorrect(at + 1);
        load_and_check("header in copy A only", expect_load);
        check(!expect_load.fail && expect_load.insertions == 2 && expect_load.retries == 1,
              "reference did not take the half-written insertion from copy B");
        // Copy B's data word missing as well: the insertion is skipped
        partial.raw[HALF+at+1] = '0;
        partial.install();
        flip_bits(at + 1, 2);
        load_and_check("header and data in copy A only", expect_load);
        check(!expect_load.fail && expect_load.insertions == 1 && expect_load.retries == 0,
              "reference did not skip the half-written insertion");
      end
      image.install();
      miscorrect(1);
      miscorrect(HALF + 1);
      load_and_check("both copies", expect_load);
      check(expect_load.fail && vif.load_fail && chains.received == 0,
            "miscorrection in both copies not flagged");
      end_test();
    endtask

    task test_blank();
      image_builder image;
      ref_load      expect_load;
      begin_test("blank_image");
      image = new();
      image.install();
      load_and_check("blank", expect_load);
      check(!vif.load_fail && chains.received == 0 && expect_load.words_read == HALF,
            "blank image not read as empty");
      end_test();
    endtask

    // ------------------------------------------------------------------------
    // Programming
    // ------------------------------------------------------------------------

    task test_record_zero();
      image_builder        image;
      rec_t                records     [$];
      rec_t                zero;
      ref_load             expect_load;
      logic         [31:0] status;
      begin_test("record_memory0_row0_address0");
      image = new();
      image.install();
      load_and_check("blank", expect_load);
      zero = '{0, 0, 0};
      chains.enable(zero);
      program_run(status);
      check(!status[ST_PROGRAM_FAIL] && !status[ST_FULL], "first programming failed");
      load_and_check("after first insertion", expect_load);
      check(expect_load.applied.size() == 1 && chains.enabled[0] && chains.address[0] == 0,
            "record for memory 0, row 0, address 0 not restored");
      random_records(3, records);
      foreach (records[k]) if (records[k].mem * 4 + records[k].elem != 0) chains.enable(records[k]);
      program_run(status);
      load_and_check("after second insertion", expect_load);
      check(expect_load.insertions == 2 && chains.enabled[0], "two insertions not restored");
      end_test();
    endtask

    task test_merge();
      image_builder        image;
      rec_t                first       [$];
      rec_t                second      [$];
      ref_load             expect_load;
      logic         [31:0] status;
      logic         [31:0] info;
      int                  end_word;
      begin_test("merge_second_insertion");
      image = new();
      random_records(8, first);
      end_word = image.add(first);
      image.install();
      load_and_check("first insertion", expect_load);
      random_records(4, second);
      foreach (second[k]) chains.enable(second[k]);
      program_run(status);
      read_reg(R_PROGRAM_INFO, info);
      check(int'(info[31:24]) == end_word, $sformatf(
            "second insertion at word %0d, not %0d", info[31:24], end_word));
      load_and_check("both insertions", expect_load);
      check(expect_load.insertions == 2, "reference did not see two insertions");
      foreach (second[k]) begin
        check(chains.enabled[second[k].mem*4+second[k].elem], "new record missing");
      end
      end_test();
    endtask

    task test_full();
      image_builder        image;
      rec_t                records     [    $];
      ref_load             expect_load;
      logic         [31:0] status;
      logic         [63:0] original    [WORDS];
      bit                  same;
      begin_test("full_image_refused");
      image = new();
      random_records(2 * (HALF - 2), records);
      void'(image.add(records));
      image.install();
      load_and_check("nearly full", expect_load);
      foreach (original[i]) original[i] = state.blown[i];
      random_records(3, records);
      foreach (records[k]) chains.enable(records[k]);
      program_run(status);
      check(status[ST_FULL] && !status[ST_PROGRAM_FAIL], "full image not reported");
      same = 1;
      foreach (original[i]) if (original[i] != state.blown[i]) same = 0;
      check(same, "a full image was written");
      end_test();
    endtask

    task test_dud_bits();
      image_builder        image;
      rec_t                records     [$];
      ref_load             expect_load;
      logic         [31:0] status;
      logic         [31:0] info;
      begin_test("bits_that_fail_to_blow");
      image = new();
      image.install();
      load_and_check("blank", expect_load);
      for (int i = 1; i < 4; i++) state.dud[i] = 64'h1 << $urandom_range(63);
      random_records(5, records);
      foreach (records[k]) chains.enable(records[k]);
      program_run(status);
      read_reg(R_PROGRAM_INFO, info);
      check(!status[ST_PROGRAM_FAIL], "single dud bits failed the verify");
      check(info[15:8] == 5, $sformatf("%0d new records, not 5", info[15:8]));
      load_and_check("dud bits", expect_load);
      check(expect_load.applied.size() == 5, "records not restored");
      // Both copies of one word unreadable: the header must not be written
      for (int i = 0; i < WORDS; i++) state.dud[i] = 0;
      foreach (records[k]) chains.enable(records[k]);
      random_records(2, records);
      foreach (records[k]) chains.enable(records[k]);
      begin
        int at;
        at = expect_load.next_free + 1;
        state.dud[at] = '1;
        state.dud[HALF+at] = '1;
      end
      program_run(status);
      check(status[ST_PROGRAM_FAIL], "verify failure not reported");
      load_and_check("after verify failure", expect_load);
      check(!expect_load.fail && expect_load.insertions == 1, "failed insertion was applied");
      end_test();
    endtask

    // STATUS and PROGRAM_INFO in the first cycle with BUSY clear after a start
    task wait_busy_clear(int limit, output logic [31:0] status, output logic [31:0] info);
      bit seen_busy;
      seen_busy = 0;
      status    = '0;
      info      = '0;
      for (int k = 0; k < limit; k++) begin
        @(negedge vif.clk);
        if (vif.status_now[ST_BUSY]) begin
          seen_busy = 1;
        end else if (seen_busy) begin
          status = vif.status_now;
          info   = vif.program_info_now;
          return;
        end
      end
      check(0, $sformatf("BUSY did not clear within %0d cycles", limit));
    endtask

    // Every field of a run is final in the cycle that clears BUSY, because
    // software takes the run as complete once it reads BUSY clear.
    task test_status_at_idle();
      image_builder        image;
      image_builder        planned;
      rec_t                records     [$];
      rec_t                base        [$];
      rec_t                extra       [$];
      ref_load             expect_load;
      logic         [31:0] status;
      logic         [31:0] info;
      int                  header_word;
      int                  first_free;
      bit                  err;
      begin_test("status_final_when_busy_clears");
      random_records(5, records);
      for (int k = 0; k < 2; k++) base.push_back(records[k]);
      for (int k = 2; k < 5; k++) extra.push_back(records[k]);
      image   = new();
      planned = new();
      void'(image.add(base, 0));
      void'(planned.add(base, 0));
      header_word = planned.next_free();
      first_free  = planned.add(extra);
      image.install();
      load_and_check("one insertion", expect_load);
      foreach (extra[k]) chains.enable(extra[k]);
      write_reg(R_CTRL, 32'h2, err);
      check(!err, "PROGRAM refused");
      wait_busy_clear(200_000, status, info);
      check(status[ST_PROGRAM_DONE] && !status[ST_PROGRAM_FAIL] && !status[ST_FULL],
            $sformatf("STATUS 0x%08h as BUSY clears, PROGRAM_DONE alone expected", status));
      check(int'(status[15:8]) == first_free, $sformatf(
            "first free word %0d as BUSY clears, model %0d", status[15:8], first_free));
      check(info == {8'(header_word), 8'd0, 8'(extra.size()), 8'(records.size())}, $sformatf(
            "PROGRAM_INFO 0x%08h as BUSY clears, model header %0d, %0d new, %0d collected", info,
            header_word, extra.size(), records.size()));
      read_reg(R_STATUS, status);
      check(int'(status[15:8]) == first_free, $sformatf(
            "first free word %0d after the run, model %0d", status[15:8], first_free));
      load_and_check("after the run", expect_load);
      check(expect_load.insertions == 2 && expect_load.applied.size() == records.size() &&
              expect_load.next_free == first_free,
            "reference does not restore both insertions");
      end_test();
    endtask

    // A second run before the next load writes only the spares enabled after
    // the first run's collect. Those are enabled while the first run burns,
    // and the second run starts in the cycle after BUSY clears.
    task test_program_again();
      image_builder        image;
      image_builder        planned;
      rec_t                records     [$];
      rec_t                first       [$];
      rec_t                second      [$];
      ref_load             expect_load;
      logic         [31:0] status;
      logic         [31:0] info;
      int                  header_second;
      int                  first_free;
      int                  burns;
      int                  waited;
      bit                  err;
      bit                  blank;
      begin_test("second_run_keeps_held_spares");
      random_records(5, records);
      for (int k = 0; k < 3; k++) first.push_back(records[k]);
      for (int k = 3; k < 5; k++) second.push_back(records[k]);
      planned = new();
      header_second = planned.add(first);
      first_free    = planned.add(second);
      image = new();
      image.install();
      load_and_check("blank", expect_load);
      foreach (first[k]) chains.enable(first[k]);
      burns = state.burns;
      write_reg(R_CTRL, 32'h2, err);
      check(!err, "first PROGRAM refused");
      waited = 0;
      while (state.burns == burns && waited < 100_000) begin
        @(posedge vif.clk);
        waited++;
      end
      check(state.burns != burns, "first run burned nothing");
      foreach (second[k]) chains.enable(second[k]);
      wait_busy_clear(200_000, status, info);
      check(status[ST_PROGRAM_DONE] && !status[ST_PROGRAM_FAIL] && !status[ST_FULL] &&
              int'(status[15:8]) == header_second,
            $sformatf("first run: STATUS 0x%08h, model first free word %0d", status,
                      header_second));
      check(info == {8'd0, 8'd0, 8'(first.size()), 8'(first.size())}, $sformatf(
            "first run: PROGRAM_INFO 0x%08h", info));
      write_reg(R_CTRL, 32'h2, err);
      check(!err, "second PROGRAM refused");
      wait_busy_clear(200_000, status, info);
      check(status[ST_PROGRAM_DONE] && !status[ST_PROGRAM_FAIL] && !status[ST_FULL] &&
              int'(status[15:8]) == first_free,
            $sformatf("second run: STATUS 0x%08h, model first free word %0d", status, first_free));
      check(info == {8'(header_second), 8'd0, 8'(second.size()), 8'(records.size())},
            $sformatf("second run: PROGRAM_INFO 0x%08h, model header %0d, %0d new, %0d collected",
                      info, header_second, second.size(), records.size()));
      blank = 1;
      for (int i = first_free; i < HALF; i++) begin
        if (state.blown[i] != 0 || state.blown[HALF+i] != 0) blank = 0;
      end
      check(blank, $sformatf("words from %0d on are not blank", first_free));
      load_and_check("after both runs", expect_load);
      check(expect_load.insertions == 2 && expect_load.applied.size() == records.size(),
            $sformatf("reference applies %0d records of %0d insertions, model %0d of 2",
                      expect_load.applied.size(), expect_load.insertions, records.size()));
      end_test();
    endtask

    // Reset at every burn of a programming run, then a load and a repeat run
    task test_program_cut();
      image_builder        image;
      rec_t                base        [$];
      rec_t                extra       [$];
      ref_load             expect_load;
      logic         [31:0] status;
      int                  burns;
      int                  partial;
      int                  complete;
      int                  base_count;
      bit                  err;
      begin_test("reset_at_every_programming_word");
      random_records(HALF > 8 ? 10 : 6, extra);
      for (int k = 0; k < 4; k++) base.push_back(extra.pop_front());
      burns = 2 * ((extra.size() + 1) / 2) + 2;
      partial = 0;
      complete = 0;
      for (int run = 0; run < burns * CUTS; run++) begin
        int cut;
        cut   = run / CUTS;
        image = new();
        void'(image.add(base));
        image.install();
        load_and_check($sformatf("cut %0d base", cut), expect_load);
        base_count = expect_load.applied.size();
        foreach (extra[k]) chains.enable(extra[k]);
        state.set_latency(3);
        state.arm_cut(cut, CUT_POINTS[run%CUTS]);
        write_reg(R_CTRL, 32'h2, err);
        check(!err, "PROGRAM refused");
        begin
          int waited;
          waited = 0;
          while (!vif.cut && waited < 100_000) begin
            @(posedge vif.clk);
            waited++;
          end
          check(vif.cut, $sformatf("cut %0d never reached", cut));
        end
        load_and_check($sformatf("cut %0d", cut), expect_load);
        check(!expect_load.fail, $sformatf("cut %0d: reference flags the image", cut));
        check(
            expect_load.applied.size() == base_count ||
              expect_load.applied.size() == base_count + extra.size(),
            $sformatf("cut %0d: partial insertion applied", cut));
        if (expect_load.applied.size() == base_count) partial++;
        else complete++;
        // The next run appends after the last blown word.
        foreach (extra[k]) chains.enable(extra[k]);
        program_run(status);
        check(!status[ST_PROGRAM_FAIL] && !status[ST_FULL], $sformatf(
              "cut %0d: repeat run failed, status 0x%08h", cut, status));
        load_and_check($sformatf("cut %0d repeat", cut), expect_load);
        check(!expect_load.fail && expect_load.applied.size() >= base_count + extra.size(),
              $sformatf("cut %0d: repeat run not restored", cut));
      end
      $display("INFO program cut: %0d burns, %0d cuts, %0d left the insertion out, %0d kept it",
               burns, burns * CUTS, partial, complete);
      check(partial > 0, "no cut left the insertion out");
      end_test();
    endtask

    // Insertion 1 at words 0 to 3, word 4 reserved and blank, data words 5
    // to 7 with no header, the next insertion at word 8.
    task test_abandoned();
      image_builder        image;
      rec_t                first       [$];
      rec_t                lost        [$];
      rec_t                later       [$];
      rec_t                extra       [$];
      logic         [55:0] words       [$];
      ref_load             expect_load;
      logic         [31:0] status;
      logic         [31:0] info;
      int                  scale;
      int                  at;
      begin_test("interrupted_insertion_then_append");
      scale = HALF >= 16 ? 3 : 1;
      image = new();
      random_records(2 * scale, first);
      at = image.add(first, 0);
      random_records(2 * scale, lost);
      image_builder::pack(lost, words);
      foreach (words[k]) image.put(at + 1 + k, words[k]);
      image.install();
      load_and_check("abandoned words", expect_load);
      check(expect_load.insertions == 1 && expect_load.next_free == at + 1 + words.size(),
            "reference next free word is wrong");
      random_records(2, later);
      foreach (later[k]) chains.enable(later[k]);
      program_run(status);
      read_reg(R_PROGRAM_INFO, info);
      check(int'(info[31:24]) == at + 1 + words.size(), $sformatf(
            "append at word %0d, not %0d", info[31:24], at + 1 + words.size()));
      load_and_check("after append", expect_load);
      check(!vif.load_fail && expect_load.insertions == 2,
            "insertion after the abandoned words not loaded");
      foreach (later[k]) check(chains.enabled[later[k].mem*4+later[k].elem], "record lost");
      foreach (lost[k]) begin
        bit in_first;
        in_first = 0;
        foreach (first[j])
        if (first[j].mem == lost[k].mem && first[j].elem == lost[k].elem) in_first = 1;
        foreach (later[j])
        if (later[j].mem == lost[k].mem && later[j].elem == lost[k].elem) in_first = 1;
        if (!in_first) check(!chains.enabled[lost[k].mem*4+lost[k].elem], "headless word applied");
      end
      end_test();
    endtask

    task test_reset_during_load();
      image_builder image;
      rec_t         records     [$];
      ref_load      expect_load;
      int           cycles;
      begin_test("reset_during_load");
      image = new();
      random_records(6, records);
      void'(image.add(records));
      random_records(4, records);
      void'(image.add(records));
      image.install();
      flip_bits(1, 1);
      flip_bits(HALF + 2, 2);
      state.set_latency(20);
      for (int k = 0; k < 6; k++) begin
        vif.rst_n = 1'b0;
        repeat (3) @(posedge vif.clk);
        @(negedge vif.clk);
        vif.rst_n = 1'b1;
        repeat ($urandom_range(20 * HALF)) @(posedge vif.clk);
      end
      expect_load = new();
      expect_load.from_model();
      power_up(cycles);
      check_load(expect_load, "after resets");
      state.set_latency(3);
      end_test();
    endtask

    task test_registers();
      logic         [31:0] value;
      logic         [31:0] high;
      bit                  err;
      image_builder        image;
      rec_t                records     [$];
      ref_load             expect_load;
      begin_test("registers");
      image = new();
      random_records(4, records);
      void'(image.add(records));
      image.install();
      state.flip[HALF+1] = 64'h10;
      load_and_check("registers", expect_load);
      write_reg(R_IMAGE_INDEX, HALF + 1, err);
      check(!err, "IMAGE_INDEX write refused");
      wait_idle();
      read_reg(R_STATUS, value);
      check(value[ST_IMAGE_VALID], "image word not valid");
      read_reg(R_IMAGE_LOW, value);
      read_reg(R_IMAGE_HIGH, high);
      check({high, value} == state.read_value(HALF + 1), "image readback differs");
      write_reg(R_CTRL, 32'h3, err);
      check(err, "LOAD with PROGRAM accepted");
      write_reg(R_ERRORS, 0, err);
      check(err, "write to a read-only register accepted");
      write_reg(R_IRQ_ENABLE, 32'h1, err);
      write_reg(R_IRQ_STATUS, 32'h1F, err);
      check(!vif.irq, "interrupt still pending after clear");
      write_reg(R_CTRL, 32'h1, err);
      check(!err, "LOAD refused");
      write_reg(R_CTRL, 32'h1, err);
      check(err, "LOAD accepted while busy");
      wait_idle();
      check(vif.irq, "load done interrupt missing");
      write_reg(R_IRQ_STATUS, 32'h1, err);
      check(!vif.irq, "interrupt not cleared");
      write_reg(R_IRQ_ENABLE, 32'h0, err);
      end_test();
    endtask

    // ------------------------------------------------------------------------
    // Load refused during a transparent test
    // ------------------------------------------------------------------------

    // While a group runs a transparent test, a LOAD is refused with an error,
    // starts nothing and is counted in LOAD_REFUSED, which only rst_n clears.
    // A programming run and a raw read stay allowed.
    task test_transparent_refusal();
      image_builder        image;
      rec_t                first       [$];
      rec_t                second      [$];
      ref_load             expect_load;
      logic         [31:0] value;
      logic         [31:0] status;
      bit                  err;
      int                  received;
      begin_test("load_refused_in_transparent_test");
      image = new();
      random_records(4, first);
      void'(image.add(first));
      image.install();
      load_and_check("before the test", expect_load);
      read_reg(R_LOAD_REFUSED, value);
      check(value == 0, $sformatf("LOAD_REFUSED %0d after reset", value));

      vif.transparent_busy = 1'b1;
      received             = chains.received;
      write_reg(R_CTRL, 32'h1, err);
      check(err, "LOAD accepted during a transparent test");
      repeat (4) @(posedge vif.clk);
      check(!vif.status_now[ST_BUSY] && vif.load_done, "refused LOAD started a load");
      read_reg(R_STATUS, status);
      check(!status[ST_BUSY] && status[ST_LOAD_DONE], $sformatf(
            "STATUS 0x%08h after a refused LOAD", status));
      write_reg(R_CTRL, 32'h3, err);
      check(err, "LOAD with PROGRAM accepted during a transparent test");
      read_reg(R_LOAD_REFUSED, value);
      check(value == 2, $sformatf("LOAD_REFUSED %0d after two refused loads, not 2", value));
      check(chains.received == received, "a refused LOAD sent records");
      write_reg(R_LOAD_REFUSED, 0, err);
      check(err, "write to LOAD_REFUSED accepted");

      random_records(3, second);
      foreach (second[k]) chains.enable(second[k]);
      program_run(status);
      check(!status[ST_PROGRAM_FAIL] && !status[ST_FULL], $sformatf(
            "programming during a transparent test ended with STATUS 0x%08h", status));
      write_reg(R_IMAGE_INDEX, 0, err);
      check(!err, "raw read refused during a transparent test");
      wait_idle();
      read_reg(R_STATUS, status);
      check(status[ST_IMAGE_VALID], "raw read during a transparent test gave no word");

      // The counter saturates
      for (int k = 0; k < 260; k++) write_reg(R_CTRL, 32'h1, err);
      read_reg(R_LOAD_REFUSED, value);
      check(value == 255, $sformatf("LOAD_REFUSED %0d after 262 refused loads, not 255", value));

      vif.transparent_busy = 1'b0;
      chains.clear();
      write_reg(R_CTRL, 32'h1, err);
      check(!err, "LOAD refused after the transparent test");
      repeat (4) @(posedge vif.clk);
      check(vif.status_now[ST_BUSY] && !vif.load_done, "no load after an accepted LOAD");
      wait_idle();
      expect_load = new();
      expect_load.from_model();
      check_load(expect_load, "load after the transparent test");
      foreach (second[k]) begin
        check(chains.enabled[second[k].mem*4+second[k].elem], "spare programmed in the test lost");
      end
      read_reg(R_LOAD_REFUSED, value);
      check(value == 255, $sformatf("LOAD_REFUSED %0d after a load, not kept at 255", value));
      load_and_check("after reset", expect_load);
      read_reg(R_LOAD_REFUSED, value);
      check(value == 0, $sformatf("LOAD_REFUSED %0d after reset", value));
      end_test();
    endtask

    // ------------------------------------------------------------------------
    // Random images
    // ------------------------------------------------------------------------

    task test_random(int runs);
      image_builder        image;
      rec_t                records     [$];
      logic         [55:0] words       [$];
      ref_load             expect_load;
      int                  at;
      int                  flags;
      begin_test("random_images");
      flags = 0;
      for (int run = 0; run < runs; run++) begin
        image = new();
        at = 0;
        while (at < HALF - 1) begin
          int size;
          int kind;
          size = $urandom_range(1, HALF > 8 ? 6 : 2);
          if (at + size >= HALF) break;
          random_records(2 * size - $urandom_range(1), records);
          kind = $urandom_range(9);
          if (kind == 0) begin
            // Abandoned: data words only
            image_builder::pack(records, words);
            foreach (words[k]) image.put(at + 1 + k, words[k]);
            at += 1 + words.size();
          end else if (kind == 1) begin
            at += 1;
          end else begin
            at = image.add(records, at);
          end
        end
        image.install();
        for (int f = $urandom_range(4); f > 0; f--)
        flip_bits($urandom_range(WORDS - 1), $urandom_range(1, 2));
        state.set_latency($urandom_range(1, 8));
        load_and_check($sformatf("random %0d", run), expect_load);
        if (expect_load.fail) flags++;
      end
      $display("INFO random images: %0d runs, %0d flagged", runs, flags);
      end_test();
    endtask

    // ------------------------------------------------------------------------
    // Header words with three or four bit errors
    // ------------------------------------------------------------------------

    // One header of a random image takes three or four flipped bits in both
    // copies, or in one copy only, and some data words take errors that
    // leave them readable in one copy. The load must match the reference, keep
    // to the read bound, and either restore every record of the clean image or
    // apply nothing and flag. A header damaged in one copy only must be
    // restored from the other.
    task test_header_errors(int runs);
      image_builder image;
      rec_t         records     [$];
      int           headers     [$];
      int           data_words  [$];
      ref_load      expect_load;
      ref_load      clean_load;
      int           at;
      int           target;
      int           copies;
      int           restored;
      int           flagged;
      begin_test("header_three_four_bit_errors");
      restored = 0;
      flagged  = 0;
      for (int run = 0; run < runs; run++) begin
        image = new();
        headers.delete();
        data_words.delete();
        at = 0;
        while (at < HALF - 1) begin
          int size;
          size = $urandom_range(1, HALF > 8 ? 5 : 2);
          if (at + size >= HALF) break;
          random_records(2 * size - $urandom_range(1), records);
          headers.push_back(at);
          for (int k = at + 1; k <= at + size; k++) data_words.push_back(k);
          at = image.add(records, at);
          if ($urandom_range(3) == 0) break;
        end
        image.install();
        clean_load = new();
        clean_load.from_model();
        target = headers[$urandom_range(headers.size()-1)];
        // 0 and 1: both copies, 2: copy A only, 3: copy B only
        copies = run % 4;
        if (copies != 3) flip_bits(target, $urandom_range(3, 4));
        if (copies != 2) flip_bits(HALF + target, $urandom_range(3, 4));
        // Data word errors that are never miscorrected, readable in one copy
        foreach (data_words[k]) begin
          if ($urandom_range(3) == 0) begin
            int worse;
            worse = $urandom_range(1);
            flip_bits(worse * HALF + data_words[k], $urandom_range(1, 2));
            flip_bits((1 - worse) * HALF + data_words[k], $urandom_range(1));
          end
        end
        state.reads = 0;
        load_and_check($sformatf("header errors %0d", run), expect_load);
        check(state.reads <= WORDS + expect_load.torn_reads, $sformatf(
              "header errors %0d: %0d words read, array %0d, %0d more after torn headers", run,
              state.reads, WORDS, expect_load.torn_reads));
        if (vif.load_fail) begin
          flagged++;
          check(chains.received == 0, $sformatf(
                "header errors %0d: records applied with the flag", run));
        end else begin
          logic [31:0] status;
          restored++;
          check(spare_mismatches(clean_load) == 0, $sformatf(
                "header errors %0d: no flag, but the spares differ from the clean image", run));
          read_reg(R_STATUS, status);
          if (copies != 3) begin
            check(status[ST_FALLBACK], $sformatf(
                  "header errors %0d: copy A's header damaged, FALLBACK clear", run));
          end
        end
        if (copies >= 2) begin
          check(!vif.load_fail, $sformatf("header errors %0d: one damaged copy not restored", run));
        end
      end
      $display("INFO header errors: %0d runs, %0d restored, %0d flagged", runs, restored, flagged);
      check(flagged > 0 && restored > 0, "header errors never flagged or never restored");
      end_test();
    endtask

    // ------------------------------------------------------------------------
    // Torn header words
    // ------------------------------------------------------------------------

    // Bits of word blown by a burn cut after `bits` of them, in burn order
    static function logic [63:0] partial_burn(logic [63:0] word, int unsigned order[64], int bits);
      logic [63:0] part;
      int          blown;
      part  = '0;
      blown = 0;
      for (int k = 0; k < 64 && blown < bits; k++) begin
        if (word[order[k]]) begin
          part[order[k]] = 1'b1;
          blown++;
        end
      end
      return part;
    endfunction

    // A torn word at header position `at` that decodes as a valid header
    // whose COUNT goes past the `own` data words of its insertion
    static function bit reaches(logic [63:0] word, int at, int own);
      logic [55:0] data;
      if (fuse_code::decode(word, data) == WORD_BAD) return 0;
      return fuse_code::header_ok(data, at) && int'(data[46:41]) > own;
    endfunction

    static function int reaching_cuts(logic [63:0] word, int unsigned order[64], int at, int own);
      int hits;
      hits = 0;
      for (int bits = 0; bits < $countones(word); bits++)
      if (reaches(partial_burn(word, order, bits), at, own)) hits++;
      return hits;
    endfunction

    function void lowest_first(output int unsigned order[64]);
      foreach (order[k]) order[k] = k;
    endfunction

    function void random_order(output int unsigned order[64]);
      int unsigned pool[$];
      for (int b = 0; b < 64; b++) pool.push_back(b);
      pool.shuffle();
      foreach (order[k]) order[k] = pool[k];
    endfunction

    // Spares of one group, in the order that its chain streams them, so the
    // insertion and its header do not depend on the collect timing
    function void group_records(int group, int count, ref bit used[SPARES], ref rec_t records[$]);
      records.delete();
      while (records.size() < count) begin
        rec_t r;
        r     = random_record();
        r.mem = group * MEMS_G + (r.mem % MEMS_G);
        if (!used[r.mem*4+r.elem]) begin
          used[r.mem*4+r.elem] = 1;
          records.push_back(r);
        end
      end
      records.sort() with (item.mem * 4 + item.elem);
    endfunction

    function logic [63:0] planned_header(rec_t records[$]);
      logic [55:0] words[$];
      image_builder::pack(records, words);
      return fuse_code::encode(fuse_code::header_word(words.size(), fuse_code::crc(words)));
    endfunction

    // Scan rule 7 on images built by hand, against counts worked out here.
    // Insertion 0 is one data word at words 0 to 1, the torn header sits at
    // word 2 over one data word, and the next insertion is at words 4 to 6.
    task test_torn_reference();
      image_builder        image;
      ref_load             expect_load;
      rec_t                base        [$];
      rec_t                torn        [$];
      rec_t                later       [$];
      rec_t                all         [$];
      logic         [55:0] words       [$];
      bit                  used        [SPARES];
      int                  reads;
      begin_test("torn_header_reference");
      group_records(0, 2, used, base);
      group_records(0, 2, used, torn);
      group_records(0, 4, used, later);

      // From COUNT 2 both passes stop at the header at word 4, which is
      // read again in both copies.
      for (int count = 1; count <= 4; count++) begin
        image = new();
        void'(image.add(base, 0));
        image_builder::pack(torn, words);
        image.put(3, words[0]);
        void'(image.add(later, 4));
        image.put(2, fuse_code::header_word(count, 32'h1234_5678), 1, 0);
        expect_load = new();
        expect_load.view = image.raw;
        expect_load.run();
        // Reads: word 0 in both copies and 1 in A, both copies of word 2,
        // both passes over word 3 and from COUNT 2 over word 4, then the
        // insertion at 4 in full, and copy A to the end.
        reads = 3 + 2 + 2 + ((count >= 2) ? 2 : 0) + 2 + 2 + (HALF - 7);
        check(!expect_load.fail && expect_load.insertions == 2 && expect_load.torn == 1,
              $sformatf("COUNT %0d: fail %0b, %0d insertions, %0d torn", count, expect_load.fail,
                        expect_load.insertions, expect_load.torn));
        check(expect_load.applied.size() == base.size() + later.size(), $sformatf(
              "COUNT %0d: %0d records applied", count, expect_load.applied.size()));
        check(expect_load.words_read == reads, $sformatf(
              "COUNT %0d: %0d reads, expected %0d", count, expect_load.words_read, reads));
        check(expect_load.next_free == 7, $sformatf(
              "COUNT %0d: next free word %0d", count, expect_load.next_free));
        check(expect_load.torn_reads == ((count >= 2) ? 2 : 0), $sformatf(
              "COUNT %0d: %0d reads allowed after the torn header", count,
              expect_load.torn_reads));
      end

      // Copy B's header word not blank: the load fails
      image.put(2, fuse_code::header_word(3, 32'h1234_5678), 0, 1);
      expect_load = new();
      expect_load.view = image.raw;
      expect_load.run();
      check(expect_load.fail && expect_load.applied.size() == 0 && expect_load.torn == 0,
            "header word in both copies with a wrong CRC is not a load failure");

      // The torn insertion's data word unreadable in copy A: copy B's stands in
      image = new();
      void'(image.add(base, 0));
      image.put(3, words[0]);
      void'(image.add(later, 4));
      image.put(2, fuse_code::header_word(3, 32'h1234_5678), 1, 0);
      image.raw[3] ^= 64'h3;
      expect_load = new();
      expect_load.view = image.raw;
      expect_load.run();
      check(!expect_load.fail && expect_load.insertions == 2 && expect_load.bad[0] == 1,
            $sformatf("unreadable torn data word: fail %0b, %0d insertions, %0d bad in A",
                      expect_load.fail, expect_load.insertions, expect_load.bad[0]));
      end_test();
    endtask

    // A reset after each bit of the header burn of copy A and of copy B, in
    // the burn orders below, then a run with the same spares and one more,
    // then a load. One order is searched so that some cut leaves a torn word
    // whose COUNT, after a miscorrection, reaches the later insertion.
    task test_torn_header();
      image_builder        image;
      ref_load             expect_load;
      rec_t                base        [$];
      rec_t                extra       [$];
      rec_t                more        [$];
      rec_t                wanted      [$];
      bit                  used        [SPARES];
      int unsigned         orders      [$][64];
      string               order_names [$];
      int unsigned         order       [64];
      logic         [63:0] header;
      logic         [31:0] status;
      int                  group;
      int                  first;
      int                  own;
      int                  reached     [$];
      int                  cases;
      int                  torn_applied;
      int                  tries;
      bit                  err;
      begin_test("torn_header_then_later_run");
      group = $urandom_range(GROUPS - 1);

      // Spares whose planned header reaches under lowest-first order
      lowest_first(order);
      for (tries = 0; tries < 400; tries++) begin
        foreach (used[i]) used[i] = 0;
        group_records(group, 2, used, base);
        group_records(group, HALF > 8 ? 3 : 2, used, extra);
        group_records(group, 1, used, more);
        first = 1 + (base.size() + 1) / 2;
        own   = (extra.size() + 1) / 2;
        if (reaching_cuts(planned_header(extra), order, first, own) > 0) break;
      end
      $display("INFO torn header: %0d record sets tried for a lowest-first reach", tries + 1);

      // The header word as the design writes it, from an uncut run
      image = new();
      void'(image.add(base));
      image.install();
      load_and_check("torn header, dry run base", expect_load);
      foreach (extra[k]) chains.enable(extra[k]);
      state.set_latency(3);
      program_run(status);
      // The packing order inside an insertion is not specified, so a header
      // other than the planned one is only noted; the orders are searched on
      // the word that was burned.
      header = state.blown[first];
      if (header != planned_header(extra))
        $display("INFO torn header: dry run header 0x%016h, planned 0x%016h", header,
                 planned_header(extra));

      orders.push_back(order);
      order_names.push_back("lowest bit first");
      foreach (order[k]) order[k] = 63 - k;
      orders.push_back(order);
      order_names.push_back("highest bit first");
      for (tries = 0; tries < 2000; tries++) begin
        random_order(order);
        if (reaching_cuts(header, order, first, own) > 0) break;
      end
      orders.push_back(order);
      order_names.push_back($sformatf("random order %0d", tries + 1));

      foreach (orders[o]) begin
        reached.push_back(0);
        for (int copy = 0; copy < 2; copy++) begin
          for (int bits = 0; bits < $countones(header); bits++) begin
            string what;
            bit    reach;
            what = $sformatf("%s, copy %s header cut after %0d of %0d bits", order_names[o],
                             (copy == 1) ? "B" : "A", bits, $countones(header));
            image = new();
            void'(image.add(base));
            image.install();
            state.set_burn_order(orders[o]);
            load_and_check({what, ", base"}, expect_load);
            foreach (extra[k]) chains.enable(extra[k]);
            state.set_latency(3);
            state.arm_cut(2 * own + copy, bits);
            write_reg(R_CTRL, 32'h2, err);
            check(!err, {what, ": PROGRAM refused"});
            begin
              int waited;
              waited = 0;
              while (!vif.cut && waited < 100_000) begin
                @(posedge vif.clk);
                waited++;
              end
              check(vif.cut, {what, ": cut never reached"});
            end

            // The torn insertion is the last one, so its load never fails
            load_and_check({what, ", after the cut"}, expect_load);
            check(!expect_load.fail && (expect_load.applied.size() == base.size() ||
                  expect_load.applied.size() == base.size() + extra.size()), $sformatf(
                  "%s: reference applies %0d records, fail %0b", what,
                  expect_load.applied.size(), expect_load.fail));
            if (expect_load.applied.size() != base.size()) torn_applied++;
            reach = copy == 0 && reaches(state.read_value(first), first, own);
            if (reach) reached[o]++;

            // Later run with the same spares and one more
            foreach (extra[k]) chains.enable(extra[k]);
            foreach (more[k]) chains.enable(more[k]);
            program_run(status);
            check(!status[ST_PROGRAM_FAIL] && !status[ST_FULL], $sformatf(
                  "%s: later run STATUS 0x%08h", what, status));
            state.reads = 0;
            load_and_check({what, ", later run"}, expect_load);
            check(!vif.load_fail && !expect_load.fail, $sformatf(
                  "%s: load_fail %0b, reference fail %0b", what, vif.load_fail, expect_load.fail));
            check(state.reads <= WORDS + expect_load.torn_reads, $sformatf(
                  "%s: %0d reads, bound %0d with %0d torn headers", what, state.reads,
                  WORDS + expect_load.torn_reads, expect_load.torn));
            if (reach)
              check(expect_load.torn == 1, $sformatf(
                    "%s: torn word reaches the later insertion, reference finds %0d torn", what,
                    expect_load.torn));
            wanted.delete();
            foreach (base[k]) wanted.push_back(base[k]);
            foreach (extra[k]) wanted.push_back(extra[k]);
            foreach (more[k]) wanted.push_back(more[k]);
            foreach (wanted[k]) begin
              int spare;
              spare = wanted[k].mem * 4 + wanted[k].elem;
              check(chains.enabled[spare] && chains.address[spare] ==
                    (wanted[k].elem >= 2 ? (wanted[k].addr & 7) : wanted[k].addr), $sformatf(
                    "%s: memory %0d spare %0d not restored", what, wanted[k].mem,
                    wanted[k].elem));
            end
            cases++;
          end
        end
        $display("INFO torn header, %s: %0d of %0d copy A cut points reach the later insertion",
                 order_names[o], reached[o], $countones(header));
      end
      $display("INFO torn header: %0d cases, header word 0x%016h with %0d ones, %0d kept the torn insertion",
               cases, header, $countones(header), torn_applied);
      check(reached.sum() > 0, "no cut point reached the later insertion");
      state.set_burn_order(orders[0]);
      end_test();
    endtask

    // ------------------------------------------------------------------------
    // Power-up bound
    // ------------------------------------------------------------------------

    task test_powerup_bound();
      image_builder image;
      rec_t         records     [$];
      ref_load      expect_load;
      int           cycles;
      int           worst;
      begin_test("powerup_bound");
      image = new();
      random_records(2 * (HALF - 1), records);
      void'(image.add(records));
      image.install();
      state.set_latency(SLOW_LATENCY);
      expect_load = new();
      expect_load.from_model();
      power_up(cycles);
      check_load(expect_load, "full image");
      $display("INFO power-up, full clean image, latency %0d: %0d cycles, %0d reads", SLOW_LATENCY,
               cycles, state.reads);
      worst = cycles;
      // Copy A unreadable everywhere, so every word is read twice
      for (int i = 0; i < HALF; i++) state.flip[i] = 64'h3;
      state.reads = 0;
      expect_load = new();
      expect_load.from_model();
      power_up(cycles);
      check_load(expect_load, "copy A unreadable");
      check(expect_load.words_read == WORDS, "reference did not read every word");
      $display("INFO power-up, copy A unreadable, latency %0d: %0d cycles, %0d reads",
               SLOW_LATENCY, cycles, state.reads);
      if (cycles > worst) worst = cycles;
      powerup_worst = worst;
      $display("POWERUP_CYCLES: %0d", worst);
      check(worst <= POWERUP_LIMIT, $sformatf(
            "power-up took %0d cycles, limit %0d", worst, POWERUP_LIMIT));
      state.set_latency(3);
      end_test();
    endtask

    task run_all();
      chains.run();
      state.set_latency(3);
      test_clean_image();
      test_single_both_copies();
      test_double_one_copy();
      test_double_both_copies();
      test_blank();
      test_retry();
      test_record_zero();
      test_merge();
      test_full();
      test_dud_bits();
      test_program_cut();
      test_abandoned();
      test_reset_during_load();
      test_registers();
      test_random(40);
      test_header_errors(80);
      if (CFG.fuse_bits == 4096) test_powerup_bound();
      else $display("INFO powerup_bound runs in the large build only");
      test_status_at_idle();
      test_program_again();
      // Last, so the random draws of the tests above and of the power-up
      // figure stay as they were
      test_torn_reference();
      test_torn_header();
      test_transparent_refusal();
    endtask
  endclass

endpackage
