// ============================================================================
// tb_src_pkg.sv : in-system source frames, reference and tests
// ============================================================================

package tb_src_pkg;

  import sw_pkg::*;
  import sw_axi_mem_pkg::*;

  localparam sw_cfg_t CFG = sw_build_pkg::SW_CFG;
  localparam int W = CFG.bus_width;
  localparam longint unsigned WATCHDOG = 64'd3_000_000;
  localparam int unsigned MEM_BASE_WORD = 32'h2000_0000;
  localparam int unsigned MEM_WORDS = 32'h0001_0000;
  localparam int BANK_WORDS = 1024;
  localparam int WAIT_CYCLES = 200_000;

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------

  localparam logic [19:0] R_CTRL = SW_BASE_SRC + 20'h000;
  localparam logic [19:0] R_STATUS = SW_BASE_SRC + 20'h004;
  localparam logic [19:0] R_IRQ_STATUS = SW_BASE_SRC + 20'h008;
  localparam logic [19:0] R_IRQ_ENABLE = SW_BASE_SRC + 20'h00C;
  localparam logic [19:0] R_BASE = SW_BASE_SRC + 20'h010;
  localparam logic [19:0] R_COUNT = SW_BASE_SRC + 20'h014;
  localparam logic [19:0] R_RETRY = SW_BASE_SRC + 20'h018;
  localparam logic [19:0] R_ERR_ADDR = SW_BASE_SRC + 20'h01C;
  localparam logic [19:0] R_SENT = SW_BASE_SRC + 20'h020;
  localparam logic [19:0] R_REFETCHES = SW_BASE_SRC + 20'h024;
  localparam logic [19:0] R_CHECK_ERRORS = SW_BASE_SRC + 20'h028;
  localparam logic [19:0] R_RESP_ERRORS = SW_BASE_SRC + 20'h02C;
  localparam logic [19:0] R_PIN_TIMEOUT = SW_BASE_SRC + 20'h030;

  localparam int ST_BUSY = 0;
  localparam int ST_ACTIVE = 1;
  localparam int ST_DONE = 2;
  localparam int ST_ERROR = 3;
  localparam int ST_ABORTED = 4;
  localparam int ST_PIN_CUT = 5;

  // Pin wait bound of the interface specification: PIN_TIMEOUT at reset,
  // and the least limit
  localparam int PIN_TIMEOUT_RESET = 1024;
  localparam int PIN_LIMIT_MIN = 8;

  localparam int CODE_CHECK = 1;
  localparam int CODE_RESPONSE = 2;
  localparam int CODE_LENGTH = 3;

  // Packet widths of the two banks
  localparam int P0 = (W == 32) ? 49 : 13;
  localparam int P1 = W;

  // --------------------------------------------------------------------------
  // Frame builder
  // --------------------------------------------------------------------------

  // Header check: polynomial 0x07, initial value 0xFF, bits 8 to 31 in turn
  function automatic logic [7:0] ref_hcrc(logic [31:0] header);
    logic [7:0] crc;
    crc = 8'hFF;
    for (int i = 8; i < 32; i++) begin
      logic feedback;
      feedback = crc[7] ^ header[i];
      crc = {crc[6:0], 1'b0};
      if (feedback) crc = crc ^ 8'h07;
    end
    return crc;
  endfunction

  class src_frame;
    int                 bank;
    int                 p;
    int                 count;
    bit                 first;
    bit                 last;
    int                 seq;
    logic        [31:0] header;
    bit                 bits   [$];
    int unsigned        addr;

    function new(int bank, int count, int seq, bit first, bit last);
      this.bank  = bank;
      this.p     = (bank == 0) ? P0 : P1;
      this.count = count;
      this.seq   = seq;
      this.first = first;
      this.last  = last;
      build();
    endfunction

    function void push_field(logic [31:0] value);
      for (int i = 0; i < 32; i++) bits.push_back(value[i]);
    endfunction

    // Frame CRC: reflected CRC-32C over header and payload, bit by bit
    function void build();
      int payload_bits;
      logic [31:0] crc;
      header = {1'b0, 1'(bank), last, first, 8'(seq), 12'(count), 8'h00};
      header[7:0] = ref_hcrc(header);
      bits.delete();
      push_field(32'h1ACF_FC1D);
      push_field(header);
      payload_bits = ((count * p + W - 1) / W) * W;
      for (int i = 0; i < payload_bits; i++) begin
        bits.push_back((i < count * p) ? 1'($urandom_range(1)) : 1'b0);
      end
      crc = 32'hFFFF_FFFF;
      for (int i = 32; i < bits.size(); i++) begin
        bit feedback;
        feedback = crc[0] ^ bits[i];
        crc = crc >> 1;
        if (feedback) crc = crc ^ 32'h82F6_3B78;
      end
      push_field(crc ^ 32'hFFFF_FFFF);
    endfunction

    function int beats();
      return bits.size() / W;
    endfunction

    function logic [W-1:0] beat(int k);
      logic [W-1:0] value;
      for (int i = 0; i < W; i++) value[i] = bits[k*W+i];
      return value;
    endfunction

    function int words();
      return (bits.size() + 31) / 32;
    endfunction

    function logic [31:0] word(int k);
      logic [31:0] value;
      for (int i = 0; i < 32; i++) value[i] = (k * 32 + i < bits.size()) ? bits[k*32+i] : 1'b0;
      return value;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------

  class src_env;
    virtual src_if #(.W(W))         vif;
    axi_mem_store                   store;
    int                             passed;
    int                             failed;
    logic                   [W-1:0] got          [$];
    longint unsigned                got_cycle    [$];
    logic                   [W-1:0] stream       [$];
    int                             verdicts_ok;
    int                             verdicts_bad;
    int                             verdicts_cut;
    int                             cut_records;
    int                             hold_percent;
    bit                             monitor_on;
    longint unsigned                cut_cycles   [$];
    int                             seq;

    function new(virtual src_if #(.W(W)) vif, axi_mem_store store);
      this.vif   = vif;
      this.store = store;
      passed     = 0;
      failed     = 0;
      seq        = 0;
    endfunction

    function void check(bit ok, string text);
      if (ok) passed++;
      else begin
        failed++;
        $error("FAIL: %s", text);
      end
    endfunction

    // Bus access
    task automatic cycles(int n);
      repeat (n) @(posedge vif.clk);
    endtask

    task automatic access (bit write, logic [19:0] addr, logic [31:0] wdata,
                           output logic [31:0] rdata, output bit err);
      int waited;
      @(negedge vif.clk);
      vif.cfg_req.valid = 1'b1;
      vif.cfg_req.write = write;
      vif.cfg_req.addr  = addr;
      vif.cfg_req.wdata = wdata;
      vif.cfg_req.strb  = 4'hF;
      waited            = 0;
      do begin
        @(posedge vif.clk);
        waited++;
      end while (!vif.cfg_rsp.ready && waited < 64);
      rdata = vif.cfg_rsp.rdata;
      err   = vif.cfg_rsp.err || !vif.cfg_rsp.ready;
      if (!vif.cfg_rsp.ready) check(0, $sformatf("no answer at 0x%05h", addr));
      @(negedge vif.clk);
      vif.cfg_req = '0;
    endtask

    task automatic write(logic [19:0] addr, logic [31:0] data, bit expect_err = 0);
      logic [31:0] rdata;
      bit err;
      access (1, addr, data, rdata, err);
      if (err != expect_err) check(0, $sformatf("write 0x%05h err %0d", addr, err));
    endtask

    task automatic read(logic [19:0] addr, output logic [31:0] data);
      bit err;
      access (0, addr, '0, data, err);
      if (err) check(0, $sformatf("read 0x%05h err", addr));
    endtask

    task automatic reset(int length = 4);
      @(negedge vif.clk);
      vif.rst_n = 1'b0;
      repeat (length) @(negedge vif.clk);
      vif.rst_n = 1'b1;
      cycles(2);
    endtask

    // Output monitor and stimulus of hold
    task automatic monitor();
      fork
        forever begin
          @(posedge vif.clk);
          if (vif.rst_n && vif.pins_cut) cut_cycles.push_back(vif.cycle);
          if (vif.rst_n && vif.out_valid && monitor_on) begin
            got.push_back(vif.out_data);
            got_cycle.push_back(vif.cycle);
          end
          if (vif.rst_n && vif.use_framer) begin
            if (vif.framer_in_valid) stream.push_back(vif.framer_in_data);
            if (vif.verdict_valid && vif.verdict_ok) verdicts_ok++;
            if (vif.verdict_valid && !vif.verdict_ok) verdicts_bad++;
            if (vif.verdict_valid && vif.verdict_cut) verdicts_cut++;
            if (vif.cut_record) cut_records++;
          end
        end
        forever begin
          @(negedge vif.clk);
          vif.hold = (hold_percent > 0) && ($urandom_range(99) < hold_percent);
        end
      join_none
    endtask

    // Frames and memory
    function void place(src_frame frames[$], int unsigned base_word);
      int unsigned addr;
      addr = base_word;
      foreach (frames[i]) begin
        frames[i].addr = addr;
        for (int k = 0; k < frames[i].words(); k++) store.write_word(addr + k, frames[i].word(k));
        addr += frames[i].words();
      end
    endfunction

    function void make_frames(ref src_frame frames[$], input int n, int min_count, int max_count);
      frames.delete();
      for (int i = 0; i < n; i++) begin
        src_frame frame;
        int bank;
        bank  = $urandom_range(1);
        frame = new(bank, $urandom_range(max_count, min_count), seq, i == 0, i == n - 1);
        seq   = (seq + 1) % 256;
        frames.push_back(frame);
      end
    endfunction

    function void expect_beats(src_frame frames[$], int delivered, string name);
      int index;
      bit same;
      int total;
      total = 0;
      for (int i = 0; i < delivered; i++) total += frames[i].beats();
      same  = (got.size() == total);
      index = 0;
      for (int i = 0; i < delivered && same; i++) begin
        for (int k = 0; k < frames[i].beats(); k++) begin
          if (got[index] !== frames[i].beat(k)) begin
            same = 0;
            $display("%s: frame %0d beat %0d got %h expected %h", name, i, k, got[index],
                     frames[i].beat(k));
            break;
          end
          index++;
        end
      end
      check(same, $sformatf(
            "%s: %0d beats of %0d frames expected, %0d received", name, total, delivered, got.size()
            ));
    endfunction

    // Frames whose beats make up the received stream exactly, or -1
    function int whole_frames(src_frame frames[$]);
      int total;
      int index;
      total = 0;
      if (got.size() == 0) return 0;
      foreach (frames[i]) begin
        total += frames[i].beats();
        if (total == got.size()) return i + 1;
        if (total > got.size()) return -1;
      end
      return -1;
    endfunction

    function void set_banks(bit valid1 = 1);
      vif.bank[0].valid = 1'b1;
      vif.bank[0].plen  = $bits(vif.bank[0].plen)'(P0);
      vif.bank[1].valid = valid1;
      vif.bank[1].plen  = $bits(vif.bank[1].plen)'(P1);
      vif.bank[0].limit = '1;
      vif.bank[1].limit = '1;
    endfunction

    task automatic start_run(int unsigned base_word, int count, int retry);
      got.delete();
      got_cycle.delete();
      store.clear_stats();
      write(R_BASE, base_word << 2);
      write(R_COUNT, count);
      write(R_RETRY, retry);
      write(R_IRQ_STATUS, 32'h7);
      write(R_IRQ_ENABLE, 32'h7);
      write(R_CTRL, 32'h1);
    endtask

    // Header corruption that keeps HCRC valid and sets COUNT to its maximum
    function logic [31:0] long_header_mask(src_frame frame);
      logic [31:0] mask;
      mask        = '0;
      mask[19:8]  = ~frame.header[19:8];
      mask[7:0]   = ref_hcrc(mask) ^ ref_hcrc(32'h0);
      return mask;
    endfunction

    task automatic wait_irq(string name);
      int waited;
      waited = 0;
      while (!vif.irq && waited < WAIT_CYCLES) begin
        @(posedge vif.clk);
        waited++;
      end
      check(vif.irq, $sformatf("%s: no interrupt within %0d cycles", name, WAIT_CYCLES));
      cycles(4);
    endtask

    task automatic wait_idle(string name);
      logic [31:0] status;
      int waited;
      waited = 0;
      do begin
        cycles(16);
        waited += 16;
        read(R_STATUS, status);
      end while (status[ST_BUSY] && waited < WAIT_CYCLES);
      check(!status[ST_BUSY], $sformatf("%s: still busy after %0d cycles", name, WAIT_CYCLES));
    endtask

    task automatic expect_reg(logic [19:0] addr, logic [31:0] value, string name);
      logic [31:0] data;
      read(addr, data);
      check(data == value, $sformatf(
            "%s: register 0x%05h reads 0x%08h, expected 0x%08h", name, addr, data, value));
    endtask

    task automatic expect_end(int code, int delivered, logic [31:0] err_addr, string name);
      logic [31:0] status;
      read(R_STATUS, status);
      check(status[ST_BUSY] == 0 && status[ST_ACTIVE] == 0, $sformatf(
            "%s: status 0x%08h still busy or active", name, status));
      if (code == 0) begin
        check(status[ST_DONE] && !status[ST_ERROR] && !status[ST_ABORTED], $sformatf(
              "%s: status 0x%08h, expected done", name, status));
        expect_reg(R_IRQ_STATUS, 32'h1, name);
      end else begin
        check(!status[ST_DONE] && status[ST_ERROR] && int'(status[10:8]) == code, $sformatf(
              "%s: status 0x%08h, expected error code %0d", name, status, code));
        expect_reg(R_IRQ_STATUS, 32'h2, name);
        expect_reg(R_ERR_ADDR, err_addr << 2, name);
      end
      expect_reg(R_SENT, delivered, name);
      check(store.violations == 0, $sformatf("%s: %0d AXI rule violations", name, store.violations
            ));
    endtask

    // ------------------------------------------------------------------------
    // Tests
    // ------------------------------------------------------------------------

    task automatic test_normal();
      src_frame frames[$];
      int waited;
      bit early;
      make_frames(frames, 12, 0, 60);
      place(frames, MEM_BASE_WORD + 16);
      store.defaults();
      store.latency_min     = 2;
      store.latency_max     = 12;
      store.arready_percent = 60;
      store.rgap_percent    = 20;
      // The pins are busy for a while after the start
      vif.pins_idle         = 1'b0;
      start_run(MEM_BASE_WORD + 16, frames.size(), 3);
      early  = 0;
      waited = 0;
      repeat (300) begin
        @(posedge vif.clk);
        if (vif.active || vif.out_valid) early = 1;
      end
      check(!early, "normal: source took the input while the pins were busy");
      @(negedge vif.clk);
      vif.pins_idle = 1'b1;
      wait_irq("normal");
      expect_beats(frames, frames.size(), "normal");
      expect_end(0, frames.size(), 0, "normal");
      expect_reg(R_REFETCHES, 0, "normal");
      expect_reg(R_CHECK_ERRORS, 0, "normal");
      expect_reg(R_RESP_ERRORS, 0, "normal");
    endtask

    task automatic test_corrupt();
      src_frame frames[$];
      make_frames(frames, 8, 2, 40);
      place(frames, MEM_BASE_WORD + 2000);
      store.defaults();
      store.rgap_percent = 10;
      store.corrupt(frames[1].addr + 3, 32'h0000_0100, 1);
      store.corrupt(frames[3].addr + 1, 32'h0010_0000, 2);
      store.corrupt(frames[4].addr, 32'h8000_0000, 1);
      store.corrupt(frames[6].addr + frames[6].words() - 1, 32'h0000_0001, 3);
      start_run(MEM_BASE_WORD + 2000, frames.size(), 3);
      wait_irq("corrupt");
      expect_beats(frames, frames.size(), "corrupt");
      expect_end(0, frames.size(), 0, "corrupt");
      expect_reg(R_REFETCHES, 7, "corrupt");
      expect_reg(R_CHECK_ERRORS, 7, "corrupt");
      expect_reg(R_RESP_ERRORS, 0, "corrupt");
    endtask

    task automatic test_resp_error();
      src_frame frames[$];
      make_frames(frames, 6, 2, 40);
      place(frames, MEM_BASE_WORD + 4000);
      store.defaults();
      store.inject_slverr(frames[1].addr + 4, 2);
      store.inject_slverr(frames[3].addr + 1, 1);
      start_run(MEM_BASE_WORD + 4000, frames.size(), 2);
      wait_irq("slverr");
      expect_beats(frames, frames.size(), "slverr");
      expect_end(0, frames.size(), 0, "slverr");
      expect_reg(R_REFETCHES, 3, "slverr");
      expect_reg(R_CHECK_ERRORS, 0, "slverr");
      expect_reg(R_RESP_ERRORS, 3, "slverr");
    endtask

    task automatic test_retry_limit();
      src_frame frames[$];
      make_frames(frames, 6, 2, 30);
      place(frames, MEM_BASE_WORD + 6000);
      store.defaults();
      store.corrupt(frames[3].addr + 2, 32'h0000_4000, 3);
      start_run(MEM_BASE_WORD + 6000, frames.size(), 2);
      wait_irq("retry limit");
      expect_beats(frames, 3, "retry limit");
      expect_end(CODE_CHECK, 3, frames[3].addr, "retry limit");
      expect_reg(R_REFETCHES, 2, "retry limit");
      expect_reg(R_CHECK_ERRORS, 3, "retry limit");
    endtask

    task automatic test_decerr();
      src_frame frames[$];
      int unsigned base;
      make_frames(frames, 4, 20, 30);
      // The third frame runs past the end of the memory
      base = MEM_BASE_WORD + MEM_WORDS - frames[0].words() - frames[1].words() - 5;
      place(frames, base);
      store.defaults();
      start_run(base, frames.size(), 1);
      wait_irq("decerr");
      expect_beats(frames, 2, "decerr");
      expect_end(CODE_RESPONSE, 2, frames[2].addr, "decerr");
      expect_reg(R_RESP_ERRORS, 2, "decerr");
      check(store.decerr_beats > 0, "decerr: no beat was out of range");
    endtask

    task automatic test_page_crossing();
      src_frame frames[$];
      int unsigned base;
      make_frames(frames, 8, 100 * 32 / W, 300 * 32 / W);
      // The first header and many bursts straddle 4 KB boundaries
      base = MEM_BASE_WORD + 3 * 1024 - 2;
      place(frames, base);
      store.defaults();
      store.latency_min = 4;
      store.latency_max = 20;
      start_run(base, frames.size(), 3);
      wait_irq("4 KB");
      expect_beats(frames, frames.size(), "4 KB");
      expect_end(0, frames.size(), 0, "4 KB");
      check(store.page_end_bursts >= 2, $sformatf(
            "4 KB: %0d bursts end at a boundary", store.page_end_bursts));
    endtask

    task automatic test_outstanding();
      src_frame frames[$];
      int unsigned base;
      longint unsigned begin_cycle;
      make_frames(frames, 4, 200, 300);
      base = MEM_BASE_WORD + 12000;
      place(frames, base);
      store.defaults();
      store.latency_min     = 30;
      store.latency_max     = 40;
      store.max_outstanding = 8;
      start_run(base, frames.size(), 3);
      wait_irq("outstanding");
      expect_beats(frames, frames.size(), "outstanding");
      expect_end(0, frames.size(), 0, "outstanding");
      check(store.max_in_flight >= 3, $sformatf(
            "outstanding: at most %0d bursts in flight", store.max_in_flight));
    endtask

    task automatic test_ready_after_valid();
      src_frame frames[$];
      make_frames(frames, 4, 0, 50);
      place(frames, MEM_BASE_WORD + 16000);
      store.defaults();
      store.ready_after_valid = 1;
      store.arready_percent   = 50;
      start_run(MEM_BASE_WORD + 16000, frames.size(), 3);
      wait_irq("ready after valid");
      expect_beats(frames, frames.size(), "ready after valid");
      expect_end(0, frames.size(), 0, "ready after valid");
    endtask

    task automatic test_hold();
      src_frame frames[$];
      make_frames(frames, 8, 10, 80);
      place(frames, MEM_BASE_WORD + 18000);
      store.defaults();
      hold_percent = 25;
      start_run(MEM_BASE_WORD + 18000, frames.size(), 3);
      wait_irq("hold");
      hold_percent = 0;
      expect_beats(frames, frames.size(), "hold");
      expect_end(0, frames.size(), 0, "hold");
    endtask

    task automatic test_too_long();
      src_frame frames[$];
      src_frame big;
      int       count;
      make_frames(frames, 4, 5, 20);
      // One word more than a bank
      count = ((BANK_WORDS - 3) * 32) / P0 - 2;
      do begin
        big = new(0, count, 0, 1, 1);
        count++;
      end while (big.words() <= BANK_WORDS);
      check(big.words() > BANK_WORDS, $sformatf("too long: frame of %0d words", big.words()));
      frames[2] = big;
      place(frames, MEM_BASE_WORD + 20000);
      store.defaults();
      start_run(MEM_BASE_WORD + 20000, frames.size(), 3);
      wait_irq("too long");
      expect_beats(frames, 2, "too long");
      expect_end(CODE_LENGTH, 2, frames[2].addr, "too long");
      expect_reg(R_REFETCHES, 3, "too long");
      expect_reg(R_CHECK_ERRORS, 4, "too long");
      check(store.beats == frames[0].words() + frames[1].words() + 4 * 3, $sformatf(
            "too long: %0d words read, payload of the long frame read", store.beats));

      // A frame naming a bank that is not valid is refused the same way
      set_banks(0);
      make_frames(frames, 2, 5, 20);
      frames[0] = new(1, 4, 0, 1, 1);
      place(frames, MEM_BASE_WORD + 24000);
      start_run(MEM_BASE_WORD + 24000, frames.size(), 1);
      wait_irq("bank not valid");
      expect_beats(frames, 0, "bank not valid");
      expect_end(CODE_LENGTH, 0, frames[0].addr, "bank not valid");
      expect_reg(R_REFETCHES, 1, "bank not valid");
      set_banks(1);
    endtask

    // A corrupted header that passes HCRC but decodes as longer than a bank
    // is read again like any other failed frame.
    task automatic test_header_too_long();
      src_frame frames[$];
      make_frames(frames, 6, 2, 40);
      place(frames, MEM_BASE_WORD + 22000);
      store.defaults();
      store.corrupt(frames[2].addr + 1, long_header_mask(frames[2]), 1);
      store.corrupt(frames[4].addr + 1, long_header_mask(frames[4]), 2);
      start_run(MEM_BASE_WORD + 22000, frames.size(), 3);
      wait_irq("long header");
      expect_beats(frames, frames.size(), "long header");
      expect_end(0, frames.size(), 0, "long header");
      expect_reg(R_REFETCHES, 3, "long header");
      expect_reg(R_CHECK_ERRORS, 3, "long header");
      expect_reg(R_RESP_ERRORS, 0, "long header");

      // Past the limit the run ends with the length code
      make_frames(frames, 4, 2, 40);
      place(frames, MEM_BASE_WORD + 23000);
      store.defaults();
      store.corrupt(frames[1].addr + 1, long_header_mask(frames[1]), 3);
      start_run(MEM_BASE_WORD + 23000, frames.size(), 2);
      wait_irq("long header limit");
      expect_beats(frames, 1, "long header limit");
      expect_end(CODE_LENGTH, 1, frames[1].addr, "long header limit");
      expect_reg(R_REFETCHES, 2, "long header limit");
      expect_reg(R_CHECK_ERRORS, 3, "long header limit");
    endtask

    task automatic test_largest_frame();
      src_frame frames[$];
      src_frame big;
      int       count;
      // Exactly one bank
      count = ((BANK_WORDS - 3) * 32) / P0;
      while (1) begin
        big = new(0, count, 0, 1, 1);
        if (big.words() <= BANK_WORDS) break;
        count--;
      end
      frames.delete();
      frames.push_back(big);
      big = new(1, 3, 1, 1, 1);
      frames.push_back(big);
      place(frames, MEM_BASE_WORD + 26000);
      store.defaults();
      start_run(MEM_BASE_WORD + 26000, frames.size(), 3);
      wait_irq("largest frame");
      expect_beats(frames, frames.size(), "largest frame");
      expect_end(0, frames.size(), 0, "largest frame");
    endtask

    task automatic test_abort();
      src_frame frames[$];
      logic [31:0] status;
      int delivered;
      int waited;
      make_frames(frames, 10, 60, 120);
      place(frames, MEM_BASE_WORD + 30000);
      store.defaults();
      store.latency_min = 10;
      store.latency_max = 20;
      start_run(MEM_BASE_WORD + 30000, frames.size(), 3);
      waited = 0;
      while (got.size() < frames[0].beats() + frames[1].beats() + 5 && waited < WAIT_CYCLES) begin
        @(posedge vif.clk);
        waited++;
      end
      write(R_CTRL, 32'h2);
      wait_idle("abort");
      read(R_STATUS, status);
      check(status[ST_ABORTED] && !status[ST_DONE] && !status[ST_ERROR] && !status[ST_ACTIVE],
            $sformatf("abort: status 0x%08h", status));
      expect_reg(R_IRQ_STATUS, 32'h4, "abort");
      check(vif.irq, "abort: no interrupt");
      delivered = whole_frames(frames);
      check(delivered >= 2 && delivered < frames.size(), $sformatf(
            "abort: %0d beats are not whole frames after the second", got.size()));
      if (delivered > 0) expect_beats(frames, delivered, "abort");
      expect_reg(R_SENT, delivered, "abort");
      check(store.violations == 0, "abort: AXI rule violations");

      // The next run starts clean
      make_frames(frames, 3, 0, 30);
      place(frames, MEM_BASE_WORD + 40000);
      start_run(MEM_BASE_WORD + 40000, frames.size(), 3);
      wait_irq("after abort");
      expect_beats(frames, frames.size(), "after abort");
      expect_end(0, frames.size(), 0, "after abort");
    endtask

    task automatic test_reset();
      src_frame frames[$];
      logic [31:0] rdata;
      bit err;
      int waited;
      bit quiet;
      make_frames(frames, 8, 150, 250);
      place(frames, MEM_BASE_WORD + 42000);
      store.defaults();
      store.latency_min  = 10;
      store.latency_max  = 25;
      store.rgap_percent = 10;
      start_run(MEM_BASE_WORD + 42000, frames.size(), 3);

      // Reset while bursts are in flight and a beat is on the bus
      waited = 0;
      while (!(store.beats > 300 && vif.axi_rsp.rvalid && vif.axi_req.rready &&
               !vif.axi_rsp.rlast) && waited < WAIT_CYCLES) begin
        @(posedge vif.clk);
        waited++;
      end
      check(waited < WAIT_CYCLES, "reset: no burst in flight");
      #1;
      vif.rst_n = 1'b0;
      quiet = 1;
      repeat (3) begin
        @(posedge vif.clk);
        if (vif.axi_req.arvalid || vif.axi_req.rready || vif.out_valid || vif.active) quiet = 0;
      end
      check(quiet, "reset: outputs not quiet in reset");

      // An access in the first cycle after release
      @(negedge vif.clk);
      vif.rst_n         = 1'b1;
      vif.cfg_req.valid = 1'b1;
      vif.cfg_req.write = 1'b1;
      vif.cfg_req.addr  = R_RETRY;
      vif.cfg_req.wdata = 32'd5;
      vif.cfg_req.strb  = 4'hF;
      waited            = 0;
      do begin
        @(posedge vif.clk);
        waited++;
      end while (!vif.cfg_rsp.ready && waited < 64);
      check(vif.cfg_rsp.ready && !vif.cfg_rsp.err, "reset: first access not answered");
      @(negedge vif.clk);
      vif.cfg_req = '0;
      expect_reg(R_RETRY, 5, "reset");
      expect_reg(R_STATUS, 0, "reset");
      expect_reg(R_COUNT, 0, "reset");
      expect_reg(R_SENT, 0, "reset");
      check(store.violations == 0, "reset: AXI rule violations");

      got.delete();
      make_frames(frames, 3, 0, 40);
      place(frames, MEM_BASE_WORD + 50000);
      start_run(MEM_BASE_WORD + 50000, frames.size(), 3);
      wait_irq("after reset");
      expect_beats(frames, frames.size(), "after reset");
      expect_end(0, frames.size(), 0, "after reset");
    endtask

    task automatic test_registers();
      logic [31:0] rdata;
      bit err;
      src_frame frames[$];
      expect_reg(R_PIN_TIMEOUT, PIN_TIMEOUT_RESET, "registers");
      access (0, SW_BASE_SRC + 20'h034, 0, rdata, err);
      check(err, "registers: unmapped offset answered without error");
      access (1, R_STATUS, 0, rdata, err);
      check(err, "registers: write to STATUS accepted");
      access (0, SW_BASE_SRC + 20'h012, 0, rdata, err);
      check(err, "registers: misaligned read accepted");
      write(R_COUNT, 0);
      write(R_CTRL, 1, 1);
      write(R_BASE, 32'h1234_5677);
      expect_reg(R_BASE, 32'h1234_5674, "registers");
      expect_reg(R_CTRL, 0, "registers");

      // Settings are frozen while busy
      make_frames(frames, 6, 40, 60);
      place(frames, MEM_BASE_WORD + 52000);
      store.defaults();
      start_run(MEM_BASE_WORD + 52000, frames.size(), 3);
      write(R_BASE, 32'h0, 1);
      write(R_COUNT, 1, 1);
      write(R_RETRY, 1, 1);
      write(R_PIN_TIMEOUT, 16, 1);
      write(R_CTRL, 1, 1);
      expect_reg(R_COUNT, frames.size(), "registers");
      expect_reg(R_PIN_TIMEOUT, PIN_TIMEOUT_RESET, "registers");
      wait_irq("registers");
      expect_beats(frames, frames.size(), "registers");
      expect_end(0, frames.size(), 0, "registers");
      write(R_IRQ_STATUS, 1);
      expect_reg(R_IRQ_STATUS, 0, "registers");
      check(!vif.irq, "registers: interrupt stays after clear");
    endtask

    // The first header starts on the last word of a 4 KB page, so its three
    // words take a one-word burst and a two-word burst. ARREADY is held low
    // until the abort has been written, so the abort finds the second burst
    // not yet issued.
    task automatic test_abort_split_header();
      src_frame frames[$];
      logic [31:0] status;
      int unsigned base;
      int waited;
      make_frames(frames, 3, 10, 30);
      base = MEM_BASE_WORD + 60 * 1024 - 1;
      place(frames, base);
      store.defaults();
      store.arready_percent = 0;
      start_run(base, frames.size(), 3);
      waited = 0;
      while (!vif.axi_req.arvalid && waited < WAIT_CYCLES) begin
        @(posedge vif.clk);
        waited++;
      end
      check(vif.axi_req.arvalid && vif.axi_req.arlen == 0 && (vif.axi_req.araddr >> 2) == base,
            "split header: no one-word burst at the page end");
      write(R_CTRL, 32'h2);
      store.arready_percent = 100;
      wait_idle("split header abort");
      read(R_STATUS, status);
      check(status[ST_ABORTED] && !status[ST_DONE] && !status[ST_ERROR] && !status[ST_ACTIVE],
            $sformatf("split header abort: status 0x%08h", status));
      expect_reg(R_IRQ_STATUS, 32'h4, "split header abort");
      write(R_IRQ_ENABLE, 32'h3);
      check(!vif.irq, "split header abort: interrupt with ABORTED masked");
      write(R_IRQ_ENABLE, 32'h4);
      cycles(2);
      check(vif.irq, "split header abort: no interrupt with ABORTED enabled");
      write(R_IRQ_STATUS, 32'h4);
      cycles(2);
      expect_reg(R_IRQ_STATUS, 0, "split header abort");
      check(!vif.irq, "split header abort: interrupt stays after clear");
      check(got.size() == 0, $sformatf("split header abort: %0d beats sent", got.size()));
      expect_reg(R_SENT, 0, "split header abort");
      check(store.violations == 0, "split header abort: AXI rule violations");

      // The same frames read again without an abort
      start_run(base, frames.size(), 3);
      wait_irq("split header");
      expect_beats(frames, frames.size(), "split header");
      expect_end(0, frames.size(), 0, "split header");
    endtask

    // A pin frame stops after a few beats while a run starts. The source must
    // not take the framer input until the pin frame has ended, so the framer
    // sees the whole pin frame and then the source's frames.
    task automatic handover(int stop_after, int pause, string name);
      src_frame pin;
      src_frame frames[$];
      logic [W-1:0] expected[$];
      bit early;
      pin = new(1, 3, seq, 1, 1);
      seq = (seq + 1) % 256;
      frames.delete();
      for (int i = 0; i < 3; i++) begin
        src_frame frame;
        frame = new($urandom_range(1), $urandom_range(12, 1), seq, 1, 1);
        frames.push_back(frame);
        seq = (seq + 1) % 256;
      end
      place(frames, MEM_BASE_WORD + 56000);
      store.defaults();
      stream.delete();
      verdicts_ok  = 0;
      verdicts_bad = 0;

      // The first beats of the pin frame
      for (int k = 0; k < stop_after; k++) begin
        @(negedge vif.clk);
        vif.pin_valid = 1'b1;
        vif.pin_data  = pin.beat(k);
      end
      @(negedge vif.clk);
      vif.pin_valid = 1'b0;
      vif.pin_data  = '0;

      // A run starts and its first frame is checked while the pins pause
      start_run(MEM_BASE_WORD + 56000, frames.size(), 3);
      early = 0;
      repeat (pause) begin
        @(posedge vif.clk);
        if (vif.active) early = 1;
      end
      check(!early || stop_after == pin.beats(), $sformatf(
            "%s: source took the input %0d beats into a pin frame", name, stop_after));

      // The rest of the pin frame, unless the source has the input
      for (int k = stop_after; k < pin.beats(); k++) begin
        @(negedge vif.clk);
        vif.pin_valid = 1'b1;
        vif.pin_data  = pin.beat(k);
      end
      @(negedge vif.clk);
      vif.pin_valid = 1'b0;
      vif.pin_data  = '0;

      wait_irq(name);
      cycles(64);
      for (int k = 0; k < pin.beats(); k++) expected.push_back(pin.beat(k));
      foreach (frames[i]) for (int k = 0; k < frames[i].beats(); k++) expected.push_back(frames[i].beat(k));
      check(stream == expected, $sformatf(
            "%s: framer input of %0d beats is not the pin frame and %0d frames (%0d beats)",
            name, stream.size(), frames.size(), expected.size()));
      check(verdicts_ok >= 1 && verdicts_bad == 0, $sformatf(
            "%s: framer verdicts %0d passed, %0d failed", name, verdicts_ok, verdicts_bad));
      expect_end(0, frames.size(), 0, name);
    endtask

    // A pin frame stops after stop_after beats and the pins stay quiet, so
    // the run gives them up. The framer sees the pin beats and then the
    // source's frames. A frame that was in progress fails with CUT, and
    // other pin state gives one CUT record. The input is taken at most
    // F + 12 cycles after the pulse, where F is the beats the frame lacked.
    task automatic handover_cut(int stop_after, string name);
      src_frame pin;
      src_frame frames[$];
      logic [W-1:0] expected[$];
      logic [31:0] status;
      longint unsigned taken;
      int lacked;
      bit in_frame;
      pin = new(1, 3, seq, 1, 1);
      seq = (seq + 1) % 256;
      frames.delete();
      for (int i = 0; i < 3; i++) begin
        src_frame frame;
        frame = new($urandom_range(1), $urandom_range(12, 1), seq, 1, 1);
        frames.push_back(frame);
        seq = (seq + 1) % 256;
      end
      place(frames, MEM_BASE_WORD + 57000);
      store.defaults();
      stream.delete();
      verdicts_ok  = 0;
      verdicts_bad = 0;
      verdicts_cut = 0;
      cut_records  = 0;
      in_frame = stop_after >= 2 * 32 / W;
      lacked   = in_frame ? pin.beats() - stop_after : 0;
      write(R_PIN_TIMEOUT, 16);

      for (int k = 0; k < stop_after; k++) begin
        @(negedge vif.clk);
        vif.pin_valid = 1'b1;
        vif.pin_data  = pin.beat(k);
      end
      @(negedge vif.clk);
      vif.pin_valid = 1'b0;
      vif.pin_data  = '0;

      cut_cycles.delete();
      start_run(MEM_BASE_WORD + 57000, frames.size(), 3);
      while (!vif.active) @(posedge vif.clk);
      taken = vif.cycle;
      check(cut_cycles.size() == 1, $sformatf("%s: %0d pulses", name, cut_cycles.size()));
      if (cut_cycles.size() == 1) begin
        $display("SOURCE_PIN_CUT: %s, input taken %0d cycles after the pulse, F = %0d", name,
                 taken - cut_cycles[0], lacked);
        check(taken - cut_cycles[0] <= longint'(lacked + 12), $sformatf(
              "%s: input taken %0d cycles after the pulse, %0d beats lacked", name,
              taken - cut_cycles[0], lacked));
      end

      wait_irq(name);
      cycles(64);
      for (int k = 0; k < stop_after; k++) expected.push_back(pin.beat(k));
      foreach (frames[i]) for (int k = 0; k < frames[i].beats(); k++) expected.push_back(frames[i].beat(k));
      check(stream == expected, $sformatf(
            "%s: framer input of %0d beats is not the pin beats and %0d frames (%0d beats)",
            name, stream.size(), frames.size(), expected.size()));
      if (in_frame) begin
        check(verdicts_bad == 1 && verdicts_cut == 1 && cut_records == 0 && verdicts_ok == 3,
              $sformatf("%s: verdicts %0d passed, %0d failed, %0d cut, %0d CUT records", name,
                        verdicts_ok, verdicts_bad, verdicts_cut, cut_records));
      end else begin
        check(verdicts_bad == 0 && verdicts_cut == 0 && cut_records == 1 && verdicts_ok == 3,
              $sformatf("%s: verdicts %0d passed, %0d failed, %0d cut, %0d CUT records", name,
                        verdicts_ok, verdicts_bad, verdicts_cut, cut_records));
      end
      expect_end(0, frames.size(), 0, name);
      read(R_STATUS, status);
      check(status[ST_PIN_CUT], $sformatf("%s: PIN_CUT clear in status 0x%08h", name, status));
      write(R_PIN_TIMEOUT, PIN_TIMEOUT_RESET);
    endtask

    // The pins keep sending beats of zero, which never make a sync word, so
    // no beat is inside a frame and the count runs on. The run gives the pins
    // up after PIN_TIMEOUT waiting cycles, the framer holds no pin state, so
    // there is no CUT record and no cut verdict, and the run takes the input.
    // The framer sees the zero beats until the pulse and then the frames.
    task automatic handover_noise(string name);
      src_frame frames[$];
      logic [W-1:0] expected[$];
      logic [31:0] status;
      bit sending;
      int leading;
      int zeros_ok;
      longint unsigned taken;
      frames.delete();
      for (int i = 0; i < 3; i++) begin
        src_frame frame;
        frame = new($urandom_range(1), $urandom_range(12, 1), seq, 1, 1);
        frames.push_back(frame);
        seq = (seq + 1) % 256;
      end
      place(frames, MEM_BASE_WORD + 59000);
      store.defaults();
      stream.delete();
      verdicts_ok  = 0;
      verdicts_bad = 0;
      verdicts_cut = 0;
      cut_records  = 0;
      cut_cycles.delete();
      write(R_PIN_TIMEOUT, 16);

      sending = 1;
      fork
        begin
          while (sending) begin
            @(negedge vif.clk);
            vif.pin_valid = 1'b1;
            vif.pin_data  = '0;
          end
          vif.pin_valid = 1'b0;
        end
      join_none
      cycles(20);
      start_run(MEM_BASE_WORD + 59000, frames.size(), 3);
      while (!vif.active) @(posedge vif.clk);
      taken = vif.cycle;
      wait_irq(name);
      sending = 0;
      cycles(64);

      // No fill beat is fed, so F is zero
      check(cut_cycles.size() == 1, $sformatf("%s: %0d pulses", name, cut_cycles.size()));
      if (cut_cycles.size() == 1) begin
        $display("SOURCE_PIN_CUT: %s, input taken %0d cycles after the pulse, F = 0", name,
                 taken - cut_cycles[0]);
        check(taken - cut_cycles[0] <= 12, $sformatf(
              "%s: input taken %0d cycles after the pulse", name, taken - cut_cycles[0]));
      end
      leading = 0;
      while (leading < stream.size() && stream[leading] == '0) leading++;
      foreach (frames[i]) for (int k = 0; k < frames[i].beats(); k++) expected.push_back(frames[i].beat(k));
      zeros_ok = (stream.size() >= expected.size()) &&
          (stream[stream.size()-expected.size():stream.size()-1] == expected);
      check(zeros_ok && leading > 0 && leading == stream.size() - expected.size(), $sformatf(
            "%s: framer input of %0d beats is not %0d zero beats and the %0d frames", name,
            stream.size(), leading, frames.size()));
      check(verdicts_ok == 3 && verdicts_bad == 0 && verdicts_cut == 0 && cut_records == 0,
            $sformatf("%s: verdicts %0d passed, %0d failed, %0d cut, %0d CUT records", name,
                      verdicts_ok, verdicts_bad, verdicts_cut, cut_records));
      expect_end(0, frames.size(), 0, name);
      read(R_STATUS, status);
      check(status[ST_PIN_CUT], $sformatf("%s: PIN_CUT clear in status 0x%08h", name, status));
      write(R_PIN_TIMEOUT, PIN_TIMEOUT_RESET);
    endtask

    // A pin frame stops in its payload and the run gives the pins up. The run
    // is aborted while the framer still fills the cut frame, and the pins
    // send beats from then on. pins_off stays high until the run has ended
    // and the framer holds no pin state, so no pin beat reaches the framer
    // during the fill. The cut frame still fails with CUT.
    task automatic handover_abort(string name);
      src_frame pin;
      src_frame frames[$];
      logic [31:0] status;
      bit sending;
      bit fill_seen;
      bit ended_in_fill;
      bit overlap;
      int pin_beats_after;
      int stop_after;
      pin = new(1, 40, seq, 1, 1);
      seq = (seq + 1) % 256;
      make_frames(frames, 3, 1, 12);
      place(frames, MEM_BASE_WORD + 60000);
      store.defaults();
      stream.delete();
      verdicts_ok  = 0;
      verdicts_bad = 0;
      verdicts_cut = 0;
      cut_records  = 0;
      cut_cycles.delete();
      write(R_PIN_TIMEOUT, 8);
      stop_after = 2 * 32 / W + 2;

      for (int k = 0; k < stop_after; k++) begin
        @(negedge vif.clk);
        vif.pin_valid = 1'b1;
        vif.pin_data  = pin.beat(k);
      end
      @(negedge vif.clk);
      vif.pin_valid = 1'b0;
      vif.pin_data  = '0;

      start_run(MEM_BASE_WORD + 60000, frames.size(), 3);
      while (cut_cycles.size() == 0) @(posedge vif.clk);
      write(R_CTRL, 32'h2);

      // Pin beats of a pattern that never makes a sync word
      sending = 1;
      fork
        begin
          while (sending) begin
            @(negedge vif.clk);
            vif.pin_valid = 1'b1;
            vif.pin_data  = W'(32'hA5A5_A5A5);
          end
          vif.pin_valid = 1'b0;
          vif.pin_data  = '0;
        end
      join_none

      fill_seen       = 0;
      ended_in_fill   = 0;
      overlap         = 0;
      pin_beats_after = 0;
      repeat (400) begin
        @(posedge vif.clk);
        if (vif.framer_filling) fill_seen = 1;
        if (vif.framer_filling && !vif.src_busy) ended_in_fill = 1;
        if (vif.framer_filling && vif.framer_in_valid) overlap = 1;
        if (!vif.framer_filling && vif.framer_in_valid && !vif.active) pin_beats_after++;
      end
      sending = 0;
      cycles(8);

      read(R_STATUS, status);
      check(status[ST_ABORTED] && status[ST_PIN_CUT], $sformatf(
            "%s: status 0x%08h after the abort", name, status));
      check(fill_seen && ended_in_fill, $sformatf(
            "%s: the run did not end during the fill (fill seen %0b)", name, fill_seen));
      check(!overlap, $sformatf("%s: a pin beat reached the framer during the fill", name));
      check(!vif.pins_off && pin_beats_after > 0, $sformatf(
            "%s: pins_off %0b and %0d pin beats after the fill", name, vif.pins_off,
            pin_beats_after));
      check(verdicts_cut == 1 && verdicts_bad == 1 && cut_records == 0, $sformatf(
            "%s: verdicts %0d failed, %0d cut, %0d CUT records", name, verdicts_bad,
            verdicts_cut, cut_records));
      write(R_PIN_TIMEOUT, PIN_TIMEOUT_RESET);
    endtask

    task automatic test_handover();
      int beats;
      src_frame probe;
      probe = new(1, 3, 0, 1, 1);
      beats = probe.beats();
      vif.use_framer = 1'b1;
      // Inside the sync word, inside the header, in the header check and in
      // the payload, and a whole frame
      for (int k = 1; k <= 2 * 32 / W + 3; k++) begin
        handover(k, 300, $sformatf("handover %0d", k));
      end
      handover(beats, 300, "handover whole frame");
      // Inside the sync word, inside the header, in the payload and in the
      // CRC field
      handover_cut(1, "cut in the sync word");
      handover_cut(32 / W + 1, "cut in the header");
      handover_cut(2 * 32 / W + 2, "cut in the payload");
      handover_cut(beats - 1, "cut in the CRC field");
      handover_noise("pins send beats that form no frame");
      handover_abort("abort while the framer fills a cut frame");
      vif.use_framer = 1'b0;
    endtask

    // The pins stream a frame while a run starts, so the run does not wait.
    // They stop in cycle c0 and, when beat_at is positive, give one more beat
    // in cycle c0 + beat_at, inside a frame when beat_framed is set. The pins
    // are given up in the cycle in which the run has waited max(PIN_TIMEOUT,
    // 8) cycles without a beat inside a frame.
    task automatic pin_cut_run(int timeout, int beat_at, string name, bit beat_framed = 1);
      src_frame frames[$];
      logic [31:0] status;
      longint unsigned c0;
      longint unsigned expected;
      int limit;
      bit off_low;
      bit off_early;
      bit active_seen;
      make_frames(frames, 2, 4, 12);
      place(frames, MEM_BASE_WORD + 62000);
      store.defaults();
      store.latency_min = 2;
      store.latency_max = 4;
      limit = (timeout < PIN_LIMIT_MIN) ? PIN_LIMIT_MIN : timeout;
      expected = (beat_framed && beat_at > 0 && beat_at < limit) ? longint'(beat_at + limit) :
          longint'(limit - 1);

      write(R_PIN_TIMEOUT, timeout);
      expect_reg(R_PIN_TIMEOUT, timeout & 32'hFFFF, name);
      @(negedge vif.clk);
      vif.pins_idle = 1'b0;
      vif.pin_valid = 1'b1;
      start_run(MEM_BASE_WORD + 62000, frames.size(), 3);
      cut_cycles.delete();

      // Long enough for the first frame to be checked
      repeat (300) @(posedge vif.clk);
      check(!vif.active && cut_cycles.size() == 0, $sformatf(
            "%s: input taken or pins given up while the pins stream", name));
      write(R_PIN_TIMEOUT, 5, 1);
      expect_reg(R_PIN_TIMEOUT, timeout & 32'hFFFF, name);

      @(negedge vif.clk);
      vif.pin_valid = 1'b0;
      @(posedge vif.clk);
      c0 = vif.cycle;
      off_early = 0;
      for (int i = 1; i < 3 * limit + 8; i++) begin
        @(negedge vif.clk);
        vif.pin_valid   = (i == beat_at);
        vif.pins_framed = (i != beat_at) || beat_framed;
        @(posedge vif.clk);
        if (vif.pins_off && vif.cycle <= c0 + expected) off_early = 1;
      end
      @(negedge vif.clk);
      vif.pin_valid   = 1'b0;
      vif.pins_framed = 1'b1;
      check(cut_cycles.size() == 1 && cut_cycles[0] == c0 + expected, $sformatf(
            "%s: %0d pulses, first in cycle c0 + %0d, expected one in c0 + %0d", name,
            cut_cycles.size(), (cut_cycles.size() != 0) ? cut_cycles[0] - c0 : 0, expected));
      check(!off_early && vif.pins_off, $sformatf("%s: pins_off not from the cycle after the pulse",
                                                  name));
      read(R_STATUS, status);
      check(status[ST_BUSY] && !status[ST_ACTIVE] && status[ST_PIN_CUT] && !status[ST_DONE],
            $sformatf("%s: status 0x%08h after the pulse", name, status));

      // The pins go idle, the run takes the input and ends as usual
      vif.pins_idle = 1'b1;
      off_low = 0;
      active_seen = 0;
      // The run ends in the cycle before active falls, and pins_off with it
      while (!vif.irq) begin
        @(posedge vif.clk);
        if (vif.active) active_seen = 1;
        if (vif.pins_off != (vif.active || !active_seen)) off_low = 1;
      end
      check(!off_low && active_seen, $sformatf("%s: pins_off does not end with the run", name));
      cycles(4);
      check(!vif.pins_off, $sformatf("%s: pins_off still high after the run", name));
      expect_beats(frames, frames.size(), name);
      expect_end(0, frames.size(), 0, name);
      read(R_STATUS, status);
      check(status[ST_PIN_CUT], $sformatf("%s: PIN_CUT cleared by the end of the run", name));
      check(cut_cycles.size() == 1, $sformatf("%s: %0d pulses in the run", name, cut_cycles.size()));
    endtask

    task automatic test_pin_cut();
      src_frame frames[$];
      logic [31:0] status;
      pin_cut_run(20, 0, "pin cut at the limit");
      pin_cut_run(20, 19, "pin beat in the limit cycle");
      pin_cut_run(20, 7, "pin beat before the limit");
      pin_cut_run(3, 0, "PIN_TIMEOUT below 8");
      pin_cut_run(0, 0, "PIN_TIMEOUT zero");
      pin_cut_run(8, 7, "PIN_TIMEOUT 8, beat in the limit cycle");
      // Beats that form no frame leave the count running
      pin_cut_run(20, 19, "unframed beat in the limit cycle", 0);
      pin_cut_run(20, 7, "unframed beat before the limit", 0);

      // START clears PIN_CUT, and a run whose pins stay idle gives up nothing
      make_frames(frames, 1, 2, 6);
      place(frames, MEM_BASE_WORD + 63000);
      store.defaults();
      write(R_PIN_TIMEOUT, 8);
      cut_cycles.delete();
      start_run(MEM_BASE_WORD + 63000, frames.size(), 3);
      read(R_STATUS, status);
      check(!status[ST_PIN_CUT], $sformatf("pin cut: START left PIN_CUT in status 0x%08h", status));
      wait_irq("pin cut idle pins");
      expect_end(0, frames.size(), 0, "pin cut idle pins");
      check(cut_cycles.size() == 0, "pin cut: pins given up while idle");
      write(R_PIN_TIMEOUT, PIN_TIMEOUT_RESET);
    endtask

    // Output cycles lost between frames when memory keeps up
    task automatic test_frame_gap();
      src_frame frames[$];
      int first_beat;
      int gap_min;
      int gap_max;
      int gap_sum;
      make_frames(frames, 10, 40, 80);
      place(frames, MEM_BASE_WORD + 58000);
      store.defaults();
      store.latency_min = 2;
      store.latency_max = 2;
      start_run(MEM_BASE_WORD + 58000, frames.size(), 3);
      wait_irq("frame gap");
      expect_beats(frames, frames.size(), "frame gap");
      expect_end(0, frames.size(), 0, "frame gap");
      gap_min    = 1 << 30;
      gap_max    = 0;
      gap_sum    = 0;
      first_beat = 0;
      for (int i = 1; i < frames.size() && got_cycle.size() == got.size(); i++) begin
        int gap;
        first_beat += frames[i-1].beats();
        gap = int'(got_cycle[first_beat] - got_cycle[first_beat-1]) - 1;
        gap_min = (gap < gap_min) ? gap : gap_min;
        gap_max = (gap > gap_max) ? gap : gap_max;
        gap_sum += gap;
      end
      $display("SOURCE_FRAME_GAP: %0d to %0d idle cycles between frames, %0d in %0d gaps",
               gap_min, gap_max, gap_sum, frames.size() - 1);
      // Below 32 bits memory outruns the output, so every next frame is
      // checked before the current one ends and must follow it directly.
      if (W < 32) check(gap_max == 0, $sformatf("frame gap: up to %0d idle cycles", gap_max));
    endtask

    task automatic run();
      set_banks(1);
      reset();
      monitor_on   = 1;
      hold_percent = 0;
      monitor();
      test_registers();
      test_normal();
      test_corrupt();
      test_resp_error();
      test_retry_limit();
      test_decerr();
      test_page_crossing();
      test_outstanding();
      test_ready_after_valid();
      test_hold();
      test_too_long();
      test_header_too_long();
      test_largest_frame();
      test_abort();
      test_abort_split_header();
      test_reset();
      test_handover();
      test_pin_cut();
      test_frame_gap();
    endtask
  endclass

endpackage
