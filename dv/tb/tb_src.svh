// ============================================================================
// tb_src.svh : in-system source agent and AXI monitor
// ============================================================================

// ----------------------------------------------------------------------------
// Register map
// ----------------------------------------------------------------------------

localparam bit [19:0] SRC_BASE = 20'h70000;
localparam bit [19:0] SRC_CTRL = SRC_BASE + 20'h000;
localparam bit [19:0] SRC_STATUS = SRC_BASE + 20'h004;
localparam bit [19:0] SRC_IRQ_STATUS = SRC_BASE + 20'h008;
localparam bit [19:0] SRC_IRQ_ENABLE = SRC_BASE + 20'h00C;
localparam bit [19:0] SRC_BASE_ADDR = SRC_BASE + 20'h010;
localparam bit [19:0] SRC_FRAME_COUNT = SRC_BASE + 20'h014;
localparam bit [19:0] SRC_RETRY_LIMIT = SRC_BASE + 20'h018;
localparam bit [19:0] SRC_ERR_ADDR = SRC_BASE + 20'h01C;
localparam bit [19:0] SRC_FRAMES_SENT = SRC_BASE + 20'h020;
localparam bit [19:0] SRC_REFETCHES = SRC_BASE + 20'h024;
localparam bit [19:0] SRC_CHECK_ERRORS = SRC_BASE + 20'h028;
localparam bit [19:0] SRC_RESP_ERRORS = SRC_BASE + 20'h02C;
localparam bit [19:0] SRC_PIN_TIMEOUT = SRC_BASE + 20'h030;

localparam int SRC_BUSY = 0;
localparam int SRC_ACTIVE = 1;
localparam int SRC_DONE = 2;
localparam int SRC_ERROR = 3;
localparam int SRC_ABORTED = 4;
localparam int SRC_PIN_CUT = 5;
localparam int SRC_RETRY_RESET = 3;
localparam int SRC_MAX_OUTSTANDING = 4;
localparam int SRC_FIRST_WORDS = 3;
localparam int PAGE_WORDS = 1024;

// ----------------------------------------------------------------------------
// One frame in memory
// ----------------------------------------------------------------------------

class tb_src_slot;
  tb_frame frame;
  int unsigned start;
  int words;
  // Expected reads of words 0 to 2 (-1: not checked) and range for the rest
  int first_reads = 1;
  int rest_min = 1;
  int rest_max = 1;

  function int unsigned byte_address();
    return start * 4;
  endfunction

  function int unsigned last_word();
    return start + words - 1;
  endfunction

  function bit crosses_page();
    return (start / PAGE_WORDS) != (last_word() / PAGE_WORDS);
  endfunction

  function void expect_fetches(int fetches, int header_fails = 0);
    first_reads = fetches;
    rest_min = fetches - header_fails;
    rest_max = fetches - header_fails;
  endfunction

  function void expect_unread();
    first_reads = 0;
    rest_min = 0;
    rest_max = 0;
  endfunction
endclass

// Register values at the end of a run
class tb_src_outcome;
  bit done = 1;
  bit error;
  int err_code;
  int unsigned err_addr;
  int frames_sent;
  int refetches;
  int check_errors;
  int resp_errors;
  bit pin_cut;
  // Counters that the test does not decide
  bit check_errors_free;
endclass

typedef struct {
  int unsigned word;
  int len;
  int taken;
} tb_axi_burst_t;

// ----------------------------------------------------------------------------
// Source agent
// ----------------------------------------------------------------------------

class tb_src;
  virtual sw_tb_if vif;
  tb_log log;
  tb_apb apb;
  tb_model model;
  tb_pkt_driver driver;
  sw_axi_mem_pkg::axi_mem_store store;

  tb_src_slot slots[$];
  tb_frame to_model[$];
  int runs;

  // AXI monitor
  tb_axi_burst_t outstanding[$];
  int reads[int unsigned];
  int max_outstanding;
  int bursts;
  int beats;
  int crossing_bursts;
  int last_page_bursts;
  bit in_reset;
  bit reset_seen;

  function new(virtual sw_tb_if vif, tb_log log, tb_apb apb, tb_model model, tb_pkt_driver driver);
    this.vif = vif;
    this.log = log;
    this.apb = apb;
    this.model = model;
    this.driver = driver;
  endfunction

  // --------------------------------------------------------------------------
  // Placement in memory
  // --------------------------------------------------------------------------

  function int words_of(tb_frame frame);
    return (frame.beats.size() * W + 31) / 32;
  endfunction

  // Frames back to back from a word, padding filled with noise that the source skips
  function void place(tb_frame frames[$], int unsigned start, tb_rng rng);
    int unsigned word = start;
    slots.delete();
    foreach (frames[f]) begin
      tb_src_slot slot = new();
      bit [31:0] image[$];
      slot.frame = frames[f];
      slot.start = word;
      slot.words = words_of(frames[f]);
      for (int i = 0; i < slot.words; i++) image.push_back(rng.next());
      foreach (frames[f].beats[b])
      for (int i = 0; i < W; i++) image[(b*W+i)/32][(b*W+i)%32] = frames[f].beats[b][i];
      foreach (image[i]) store.write_word(word + i, image[i]);
      slots.push_back(slot);
      word += slot.words;
    end
  endfunction

  function int unsigned next_word();
    return slots[$].start + slots[$].words;
  endfunction

  // Word and mask of a stream bit of a frame in memory
  function void locate(tb_src_slot slot, int stream_bit, output int unsigned word,
                       output bit [31:0] mask);
    word = slot.start + stream_bit / 32;
    mask = 32'h1 << (stream_bit % 32);
  endfunction

  function void corrupt(tb_src_slot slot, int stream_bit, int times);
    int unsigned word;
    bit [31:0] mask;
    locate(slot, stream_bit, word, mask);
    store.corrupt(word, mask, times);
  endfunction

  function int payload_bits(tb_src_slot slot);
    return slot.frame.count * slot.frame.packet_width;
  endfunction

  // --------------------------------------------------------------------------
  // Runs
  // --------------------------------------------------------------------------

  // The given frames reach the framer after any pin traffic that is queued now
  function void deliver(tb_frame frames[$]);
    foreach (frames[i]) begin
      model.frame_pattern[frames[i].id] = frames[i].pattern_id;
      to_model.push_back(frames[i]);
    end
  endfunction

  task automatic configure(int unsigned first_word, int count, int retry_limit = -1,
                           bit [1:0] irq_enable = 2'b11);
    apb.write(SRC_BASE_ADDR, first_word * 4);
    apb.write(SRC_FRAME_COUNT, count);
    if (retry_limit >= 0) apb.write(SRC_RETRY_LIMIT, retry_limit);
    apb.write(SRC_IRQ_ENABLE, irq_enable);
  endtask

  task automatic start();
    reads.delete();
    max_outstanding = 0;
    runs++;
    apb.write(SRC_CTRL, 1);
  endtask

  // Polls STATUS until DONE, ERROR or ABORTED
  task automatic wait_end(output bit [31:0] status, input int limit = 2_000_000);
    longint begun = driver.cycle;
    bit error;
    do begin
      apb.transfer(0, SRC_STATUS, 0, status, error);
      if (error) begin
        log.error("STATUS read of the source answered PSLVERR");
        return;
      end
    end while (status[4:2] == 0 && driver.cycle - begun < limit);
    if (status[4:2] == 0)
      log.error($sformatf("source run still busy after %0d cycles (STATUS 0x%08h)", limit, status));
  endtask

  task automatic check_outcome(tb_src_outcome expected, string what);
    bit [31:0] value;
    bit [31:0] status;
    status = 0;
    status[SRC_DONE] = expected.done;
    status[SRC_ERROR] = expected.error;
    status[SRC_PIN_CUT] = expected.pin_cut;
    status[10:8] = 3'(expected.err_code);
    apb.check(SRC_STATUS, status, {what, ": STATUS"}, 32'h0000_073F);
    apb.check(SRC_FRAMES_SENT, expected.frames_sent, {what, ": FRAMES_SENT"}, 32'h0000_FFFF);
    apb.check(SRC_REFETCHES, expected.refetches, {what, ": REFETCHES"});
    if (!expected.check_errors_free)
      apb.check(SRC_CHECK_ERRORS, expected.check_errors, {what, ": CHECK_ERRORS"});
    apb.check(SRC_RESP_ERRORS, expected.resp_errors, {what, ": RESP_ERRORS"});
    if (expected.error) apb.check(SRC_ERR_ADDR, expected.err_addr, {what, ": ERR_ADDR"});
    apb.check(SRC_IRQ_STATUS, {30'b0, expected.error, expected.done}, {what, ": IRQ_STATUS"}, 3);
  endtask

  // The top-level interrupt with only the source enabled, then cleared by W1C
  task automatic check_irq(bit expected, string what);
    bit [31:0] global_enable;
    apb.read(REG_IRQ_ENABLE, global_enable);
    apb.write(REG_IRQ_ENABLE, 0);
    repeat (2) @(negedge vif.clk);
    if (vif.irq !== expected)
      log.error($sformatf("%s: irq %b, expected %b", what, vif.irq, expected));
    apb.write(SRC_IRQ_STATUS, 3);
    apb.check(SRC_IRQ_STATUS, 0, {what, ": IRQ_STATUS after W1C"}, 3);
    repeat (2) @(negedge vif.clk);
    if (vif.irq !== 1'b0)
      log.error($sformatf("%s: irq %b after IRQ_STATUS was cleared", what, vif.irq));
    apb.write(REG_IRQ_ENABLE, global_enable);
  endtask

  // Read requests per word against what every slot of the run expects
  function void check_reads(string what);
    int unsigned first = slots[0].start;
    int unsigned last = slots[$].last_word();
    foreach (reads[word])
    if (word < first || word > last)
      log.error($sformatf("%s: word 0x%0h read outside the frames of the run", what, word));
    foreach (slots[s]) begin
      tb_src_slot slot = slots[s];
      for (int i = 0; i < slot.words; i++) begin
        int unsigned word = slot.start + i;
        int count = reads.exists(word) ? reads[word] : 0;
        if (i < SRC_FIRST_WORDS) begin
          if (slot.first_reads >= 0 && count != slot.first_reads) begin
            log.error($sformatf(
                      "%s: frame %0d word %0d read %0d times, expected %0d",
                      what,
                      s,
                      i,
                      count,
                      slot.first_reads
                      ));
            break;
          end
        end else if (count < slot.rest_min || count > slot.rest_max) begin
          log.error($sformatf(
                    "%s: frame %0d word %0d read %0d times, expected %0d to %0d",
                    what,
                    s,
                    i,
                    count,
                    slot.rest_min,
                    slot.rest_max
                    ));
          break;
        end
      end
    end
    if (max_outstanding > SRC_MAX_OUTSTANDING)
      log.error($sformatf("%s: %0d bursts outstanding", what, max_outstanding));
  endfunction

  function void check_memory(string what);
    if (store.violations != 0)
      log.error($sformatf("%s: %0d AXI protocol violations", what, store.violations));
  endfunction

  // --------------------------------------------------------------------------
  // Every falling clock edge
  // --------------------------------------------------------------------------

  function void step();
    sw_axi_req_t request = vif.axi_req;
    sw_axi_rsp_t response = vif.axi_rsp;

    // Frames of a run follow the pin traffic already queued, and the fill of a give-up
    if (to_model.size() > 0 && !driver.busy() && !model.pin_waiting) begin
      foreach (to_model[f])
      foreach (to_model[f].beats[b]) model.push_beat(to_model[f].beats[b], to_model[f].id, b);
      to_model.delete();
    end

    // Checked from the edge after rst_n fell, which races with the assertion itself
    if (!vif.rst_n) begin
      if (reset_seen) begin
        if (request.arvalid !== 1'b0 || request.rready !== 1'b0)
          log.error("ARVALID or RREADY high during reset");
        if (vif.irq !== 1'b0) log.error("irq high during reset");
      end
      reset_seen = 1;
      outstanding.delete();
      return;
    end
    reset_seen = 0;
    if ($isunknown(request.arvalid) || $isunknown(request.rready)) begin
      log.error("ARVALID or RREADY unknown");
      return;
    end
    if (runs == 0 && request.arvalid) log.error("ARVALID with no source run started");

    // Read data first, so a burst that ends as another is accepted counts once
    if (outstanding.size() > 0 && !request.rready) log.error("RREADY low with a burst outstanding");
    if (response.rvalid && request.rready) begin
      beats++;
      if (outstanding.size() == 0) log.error("read beat with no burst outstanding");
      else begin
        outstanding[0].taken++;
        if (response.rlast) void'(outstanding.pop_front());
      end
    end

    // Address channel
    if (request.arvalid) begin
      if (request.arid != 0) log.error($sformatf("ARID %0d", request.arid));
      if (request.arsize != 3'd2 || request.arburst != 2'b01 || request.arlen > 8'd15)
        log.error($sformatf(
                  "AR size %0d burst %0d len %0d", request.arsize, request.arburst, request.arlen));
    end
    if (request.arvalid && response.arready) begin
      tb_axi_burst_t burst;
      burst.word  = request.araddr >> 2;
      burst.len   = int'(request.arlen) + 1;
      burst.taken = 0;
      if ((burst.word % PAGE_WORDS) + burst.len > PAGE_WORDS) crossing_bursts++;
      if ((burst.word % PAGE_WORDS) + burst.len == PAGE_WORDS) last_page_bursts++;
      for (int i = 0; i < burst.len; i++)
      reads[burst.word+i] = reads.exists(burst.word + i) ? reads[burst.word+i] + 1 : 1;
      outstanding.push_back(burst);
      bursts++;
      if (outstanding.size() > max_outstanding) max_outstanding = outstanding.size();
    end
  endfunction

  function bit mid_burst();
    return outstanding.size() > 0 && outstanding[0].taken > 0 &&
        outstanding[0].taken < outstanding[0].len;
  endfunction
endclass
