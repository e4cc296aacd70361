// ============================================================================
// sw_fuse_load.sv : fuse image scan and insertion check
// ============================================================================

module sw_fuse_load #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    localparam int unsigned FUSE_WORDS = CFG.fuse_bits / 64,
    localparam int unsigned FUSE_ADDR_W = $clog2(FUSE_WORDS),
    localparam int unsigned HALF = FUSE_WORDS / 2,
    localparam int unsigned INDEX_W = $clog2(HALF) + 1,
    localparam int unsigned BUF_ADDR_W = $clog2(HALF),
    localparam int unsigned DATA_W = 56,
    localparam int unsigned COUNT_W = 8
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   start,
    output logic                   busy,
    output logic                   clear,
    output logic                   req_read,
    output logic [FUSE_ADDR_W-1:0] req_addr,
    input  logic                   req_ready,
    input  logic                   word_valid,
    input  logic [     DATA_W-1:0] word_data,
    input  logic                   word_corrected,
    input  logic                   word_bad,
    input  logic                   word_blank,
    output logic                   buf_wr_en,
    output logic [ BUF_ADDR_W-1:0] buf_wr_addr,
    output logic [     DATA_W-1:0] buf_wr_data,
    output logic                   buf_rd_en,
    output logic [ BUF_ADDR_W-1:0] buf_rd_addr,
    input  logic [     DATA_W-1:0] buf_rd_data,
    output logic                   send_start,
    output logic [    INDEX_W-1:0] send_limit,
    input  logic                   send_done,
    input  logic                   append_done,
    input  logic [    INDEX_W-1:0] append_next,
    output logic [    INDEX_W-1:0] next_free,
    output logic                   load_done,
    output logic                   load_fail,
    output logic                   event_done,
    output logic                   event_fail,
    output logic [    COUNT_W-1:0] corrected_a,
    output logic [    COUNT_W-1:0] corrected_b,
    output logic [    COUNT_W-1:0] uncorrectable_a,
    output logic [    COUNT_W-1:0] uncorrectable_b,
    output logic [    COUNT_W-1:0] insertions,
    output logic [    COUNT_W-1:0] retries,
    output logic [    COUNT_W-1:0] words_read
);

  // --------------------------------------------------------------------------
  // Image format
  // --------------------------------------------------------------------------

  localparam logic [7:0] MARKER = 8'hA5;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam int unsigned COUNT_FIELD_W = 6;

  typedef struct packed {
    logic                     header;
    logic [7:0]               marker;
    logic [COUNT_FIELD_W-1:0] count;
    logic [8:0]               reserved;
  } header_top_t;

  typedef enum logic [3:0] {
    L_IDLE,
    L_START,
    L_HEADER_A,
    L_HEADER_B,
    L_HEADER_OTHER,
    L_DECIDE,
    L_DATA_PRIMARY,
    L_DATA_OTHER,
    L_DATA_REUSE,
    L_CRC_WAIT,
    L_CHECK,
    L_BROADCAST,
    L_FAIL
  } state_e;

  // A word at a header position is skipped when it is blank or a data word
  // with clear reserved bits. Up to four bit errors leave a header with at
  // least one marker bit set, so a damaged header is never skipped.
  function automatic logic skip_word(logic [DATA_W-1:0] word);
    return !word[DATA_W-1] && (word[DATA_W-2:40] == '0);
  endfunction

  function automatic logic header_valid(header_top_t top, logic [INDEX_W-1:0] index);
    return top.header && (top.marker == MARKER) && (top.reserved == '0) && (top.count != '0) &&
        ((32'(index) + 32'(top.count)) < HALF);
  endfunction

  function automatic logic [COUNT_W-1:0] bump(logic [COUNT_W-1:0] value, logic enable);
    return (enable && value != '1) ? value + 1'b1 : value;
  endfunction

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  state_e                     state;
  logic   [      INDEX_W-1:0] scan_index;
  logic   [      INDEX_W-1:0] word_count;
  logic   [      INDEX_W-1:0] word_total;
  logic   [      INDEX_W-1:0] first_taken;
  logic   [      INDEX_W-1:0] commit_ptr;
  logic                       read_from_b;
  logic                       retry;
  logic                       buf_fresh;
  logic   [         HALF-1:0] used_b;
  logic                       pass_stopped;
  logic                       first_stopped;

  logic                       valid_a;
  logic                       valid_b;
  logic                       blank_b;
  logic   [COUNT_FIELD_W-1:0] count_a;
  logic   [COUNT_FIELD_W-1:0] count_b;
  logic   [             31:0] crc_a;
  logic   [             31:0] crc_b;
  logic                       first_from_b;
  logic   [      INDEX_W-1:0] second_total;
  logic   [             31:0] second_crc;

  logic   [             31:0] crc;
  logic   [             31:0] crc_expected;
  logic                       crc_pending;
  logic   [       DATA_W-1:0] crc_data;

  assign busy       = state != L_IDLE;
  assign clear      = state == L_START;
  assign send_limit = commit_ptr;

  // --------------------------------------------------------------------------
  // CRC of the taken words
  // --------------------------------------------------------------------------

  // The taken word is registered before its CRC step, so the step starts
  // from flops and not from the decoder or the buffer.
  logic [31:0] crc_low;
  logic [31:0] crc_next;

  sw_crc32c #(
      .DATA_W(32)
  ) u_crc_low (
      .crc_in (crc),
      .data   (crc_data[31:0]),
      .crc_out(crc_low)
  );

  sw_crc32c #(
      .DATA_W(DATA_W - 32)
  ) u_crc_high (
      .crc_in (crc_low),
      .data   (crc_data[DATA_W-1:32]),
      .crc_out(crc_next)
  );

  // --------------------------------------------------------------------------
  // Steps
  // --------------------------------------------------------------------------

  // Lint reports a variable written from two tasks as multiply driven, so
  // each shared variable has one setter task.
  task automatic move(input state_e next);
    state <= next;
  endtask

  task automatic read_word(input logic copy_b, input logic [INDEX_W-1:0] index);
    req_read    <= 1'b1;
    req_addr    <= copy_b ? FUSE_ADDR_W'(HALF + 32'(index)) : FUSE_ADDR_W'(index);
    read_from_b <= copy_b;
  endtask

  task automatic buffer_read(input logic [BUF_ADDR_W-1:0] address);
    buf_rd_en   <= 1'b1;
    buf_rd_addr <= address;
    buf_fresh   <= 1'b0;
  endtask

  task automatic next_header(input logic [INDEX_W-1:0] index);
    scan_index <= index;
    if (index == INDEX_W'(HALF)) begin
      move(L_BROADCAST);
      send_start <= 1'b1;
    end else begin
      move(L_HEADER_A);
      read_word(1'b0, index);
    end
  endtask

  // Data word j of the current pass. The second pass takes copy B's word, or
  // the buffered word where the first pass already had to read copy B.
  task automatic start_word(input logic [INDEX_W-1:0] j, input logic second_pass);
    buffer_read(BUF_ADDR_W'(commit_ptr + j));
    if (second_pass && j < first_taken && used_b[BUF_ADDR_W'(j)]) begin
      move(L_DATA_REUSE);
    end else begin
      move(L_DATA_PRIMARY);
      read_word(second_pass, scan_index + j + 1'b1);
    end
  endtask

  // A blank word or one that is not skippable ends the pass as a miss. It is
  // still buffered, because the second pass may need copy A's word there.
  task automatic accept_word(input logic [DATA_W-1:0] value, input logic from_b, input logic blank);
    buf_wr_en   <= 1'b1;
    buf_wr_addr <= BUF_ADDR_W'(commit_ptr + word_count);
    buf_wr_data <= value;
    if (!retry && from_b) used_b[BUF_ADDR_W'(word_count)] <= 1'b1;
    word_count <= word_count + 1'b1;
    if (blank || !skip_word(value)) begin
      pass_stopped <= 1'b1;
      if (!retry) begin
        first_stopped <= 1'b1;
        first_taken   <= word_count + 1'b1;
      end
      move(L_CHECK);
    end else begin
      crc_data    <= value;
      crc_pending <= 1'b1;
      if (word_count + 1'b1 == word_total) move(L_CRC_WAIT);
      else start_word(word_count + 1'b1, retry);
    end
  endtask

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------

  logic        load_read;
  logic        use_b_first;
  logic        buffered_stop;
  header_top_t word_top;

  assign word_top = header_top_t'(word_data[DATA_W-1:32]);

  assign load_read = state == L_HEADER_A || state == L_HEADER_B || state == L_HEADER_OTHER ||
      state == L_DATA_PRIMARY || state == L_DATA_OTHER;
  assign use_b_first = !valid_a || (valid_b && count_b < count_a);

  // The buffer keeps no blank flag. A buffered word that is blank can only be
  // the first pass's stop word, so the second pass stops at that word.
  assign buffered_stop = first_stopped && (word_count + 1'b1 == first_taken);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= L_START;
      req_read        <= 1'b0;
      req_addr        <= '0;
      read_from_b     <= 1'b0;
      scan_index      <= '0;
      word_count      <= '0;
      word_total      <= '0;
      first_taken     <= '0;
      commit_ptr      <= '0;
      next_free       <= '0;
      retry           <= 1'b0;
      buf_fresh       <= 1'b0;
      used_b          <= '0;
      pass_stopped    <= 1'b0;
      first_stopped   <= 1'b0;
      valid_a         <= 1'b0;
      valid_b         <= 1'b0;
      blank_b         <= 1'b0;
      count_a         <= '0;
      count_b         <= '0;
      crc_a           <= '0;
      crc_b           <= '0;
      first_from_b    <= 1'b0;
      second_total    <= '0;
      second_crc      <= '0;
      crc             <= CRC_INIT;
      crc_expected    <= '0;
      crc_pending     <= 1'b0;
      crc_data        <= '0;
      buf_wr_en       <= 1'b0;
      buf_wr_addr     <= '0;
      buf_wr_data     <= '0;
      buf_rd_en       <= 1'b0;
      buf_rd_addr     <= '0;
      send_start      <= 1'b0;
      load_done       <= 1'b0;
      load_fail       <= 1'b0;
      event_done      <= 1'b0;
      event_fail      <= 1'b0;
      corrected_a     <= '0;
      corrected_b     <= '0;
      uncorrectable_a <= '0;
      uncorrectable_b <= '0;
      insertions      <= '0;
      retries         <= '0;
      words_read      <= '0;
    end else begin
      buf_wr_en   <= 1'b0;
      buf_rd_en   <= 1'b0;
      send_start  <= 1'b0;
      event_done  <= 1'b0;
      event_fail  <= 1'b0;
      crc_pending <= 1'b0;
      if (buf_rd_en) buf_fresh <= 1'b1;
      if (req_read && req_ready) req_read <= 1'b0;
      if (crc_pending) crc <= crc_next;

      // Error counts and first free word
      if (word_valid && load_read) begin
        words_read <= bump(words_read, 1'b1);
        if (read_from_b) begin
          corrected_b     <= bump(corrected_b, word_corrected);
          uncorrectable_b <= bump(uncorrectable_b, word_bad);
        end else begin
          corrected_a     <= bump(corrected_a, word_corrected);
          uncorrectable_a <= bump(uncorrectable_a, word_bad);
          if (!word_blank && INDEX_W'(req_addr) + 1'b1 > next_free) begin
            next_free <= INDEX_W'(req_addr) + 1'b1;
          end
        end
      end

      if (append_done) next_free <= append_next;

      case (state)

        L_IDLE: begin
          if (start) move(L_START);
        end

        L_START: begin
          load_done       <= 1'b0;
          load_fail       <= 1'b0;
          commit_ptr      <= '0;
          next_free       <= '0;
          corrected_a     <= '0;
          corrected_b     <= '0;
          uncorrectable_a <= '0;
          uncorrectable_b <= '0;
          insertions      <= '0;
          retries         <= '0;
          words_read      <= '0;
          next_header('0);
        end

        // Header position, copy A first
        L_HEADER_A: begin
          if (word_valid) begin
            if (word_bad) begin
              move(L_HEADER_B);
              read_word(1'b1, scan_index);
            end else if (skip_word(word_data)) begin
              next_header(scan_index + 1'b1);
            end else begin
              valid_a <= header_valid(word_top, scan_index);
              count_a <= word_top.count;
              crc_a   <= word_data[31:0];
              move(L_HEADER_OTHER);
              read_word(1'b1, scan_index);
            end
          end
        end

        // Copy A uncorrectable, so copy B's word stands for the position
        L_HEADER_B: begin
          if (word_valid) begin
            if (word_bad) begin
              move(L_FAIL);
            end else if (skip_word(word_data)) begin
              next_header(scan_index + 1'b1);
            end else begin
              valid_a <= 1'b0;
              valid_b <= header_valid(word_top, scan_index);
              blank_b <= 1'b0;
              count_b <= word_top.count;
              crc_b   <= word_data[31:0];
              move(L_DECIDE);
            end
          end
        end

        // Copy B's header beside a header-like word of copy A
        L_HEADER_OTHER: begin
          if (word_valid) begin
            valid_b <= !word_bad && header_valid(word_top, scan_index);
            blank_b <= word_blank;
            count_b <= word_top.count;
            crc_b   <= word_data[31:0];
            move(L_DECIDE);
          end
        end

        // The shorter valid header is tried first, with copy A preferred,
        // and the other one second, with copy B preferred. Trying the
        // shorter one first keeps a header position from reading any word
        // twice.
        L_DECIDE: begin
          retry         <= 1'b0;
          word_count    <= '0;
          crc           <= CRC_INIT;
          used_b        <= '0;
          pass_stopped  <= 1'b0;
          first_stopped <= 1'b0;
          if (!valid_a && !valid_b) begin
            // A blank copy B header marks a run cut before its last burn.
            if (blank_b) next_header(scan_index + 1'b1);
            else move(L_FAIL);
          end else begin
            first_from_b <= use_b_first;
            word_total   <= INDEX_W'(use_b_first ? count_b : count_a);
            first_taken  <= INDEX_W'(use_b_first ? count_b : count_a);
            crc_expected <= use_b_first ? crc_b : crc_a;
            if (valid_a && valid_b) begin
              second_total <= INDEX_W'(use_b_first ? count_a : count_b);
              second_crc   <= use_b_first ? crc_a : crc_b;
            end else begin
              second_total <= INDEX_W'(use_b_first ? count_b : count_a);
              second_crc   <= use_b_first ? crc_b : crc_a;
            end
            start_word('0, 1'b0);
          end
        end

        // Data words of one pass
        L_DATA_PRIMARY, L_DATA_OTHER, L_DATA_REUSE: begin
          if (state == L_DATA_REUSE) begin
            if (buf_fresh) accept_word(buf_rd_data, 1'b1, buffered_stop);
          end else if (word_valid) begin
            if (!word_bad) begin
              accept_word(word_data, read_from_b, word_blank);
            end else if (state == L_DATA_PRIMARY && retry && word_count < first_taken) begin
              // Copy B failed here, and the first pass's word is still buffered
              accept_word(buf_rd_data, 1'b0, buffered_stop);
            end else if (state == L_DATA_PRIMARY) begin
              move(L_DATA_OTHER);
              read_word(!retry, scan_index + word_count + 1'b1);
            end else begin
              move(L_FAIL);
            end
          end
        end

        L_CRC_WAIT: begin
          move(L_CHECK);
        end

        L_CHECK: begin
          if (!pass_stopped && (crc ^ 32'hFFFF_FFFF) == crc_expected) begin
            commit_ptr <= commit_ptr + word_count;
            insertions <= bump(insertions, 1'b1);
            retries    <= bump(retries, retry || first_from_b);
            if (scan_index + word_count + 1'b1 > next_free) begin
              next_free <= scan_index + word_count + 1'b1;
            end
            next_header(scan_index + word_count + 1'b1);
          end else if (!retry) begin
            retry        <= 1'b1;
            pass_stopped <= 1'b0;
            word_count   <= '0;
            word_total   <= second_total;
            crc_expected <= second_crc;
            crc          <= CRC_INIT;
            start_word('0, 1'b1);
          end else if (blank_b) begin
            // A torn copy A header can carry a miscorrected COUNT that
            // reaches into a later insertion. The scan goes back to the word
            // at which the first pass stopped and reads it again as a header
            // position.
            next_header(scan_index + first_taken + INDEX_W'(!first_stopped));
          end else begin
            move(L_FAIL);
          end
        end

        L_BROADCAST: begin
          if (send_done) begin
            move(L_IDLE);
            load_done  <= 1'b1;
            event_done <= 1'b1;
          end
        end

        L_FAIL: begin
          move(L_IDLE);
          load_done  <= 1'b1;
          load_fail  <= 1'b1;
          event_done <= 1'b1;
          event_fail <= 1'b1;
        end

        default: move(L_IDLE);
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic                  read_taken;
  logic                  read_copy_b;
  logic [BUF_ADDR_W-1:0] read_index;
  logic                  torn_exit;
  logic [          31:0] reads_issued;
  logic [          31:0] reads_allowed;
  logic [FUSE_WORDS-1:0] read_seen;
  logic                  position_open;
  logic [BUF_ADDR_W-1:0] position_last;
  logic                  resume_seen;
  logic [BUF_ADDR_W-1:0] resume_word;
  logic                  torn_back;
  logic [BUF_ADDR_W-1:0] torn_target;

  assign read_taken = req_read && req_ready;
  assign read_copy_b = req_addr[FUSE_ADDR_W-1];
  assign read_index = req_addr[BUF_ADDR_W-1:0];
  assign torn_exit   = state == L_CHECK && retry && blank_b &&
      (pass_stopped || (crc ^ 32'hFFFF_FFFF) != crc_expected);

  // Read history of one load
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_issued  <= '0;
      reads_allowed <= FUSE_WORDS;
      read_seen     <= '0;
      position_open <= 1'b0;
      position_last <= '0;
      resume_seen   <= 1'b0;
      resume_word   <= '0;
      torn_back     <= 1'b0;
      torn_target   <= '0;
    end else if (state == L_START) begin
      reads_issued  <= '0;
      reads_allowed <= FUSE_WORDS;
      read_seen     <= '0;
      position_open <= 1'b0;
      resume_seen   <= 1'b0;
      torn_back     <= 1'b0;
    end else begin
      if (state == L_DECIDE) resume_seen <= 1'b0;

      // Stop word of the first pass, taken from the read data
      if ((state == L_DATA_PRIMARY || state == L_DATA_OTHER) && word_valid && !word_bad &&
          !retry && !resume_seen && (word_blank || !skip_word(
              word_data
          ))) begin
        resume_seen <= 1'b1;
        resume_word <= read_index;
      end

      // Only the stop word may be read once more, in each copy
      if (torn_exit && resume_seen) begin
        torn_back                                      <= 1'b1;
        torn_target                                    <= resume_word;
        reads_allowed                                  <= reads_allowed + 2;
        read_seen[FUSE_ADDR_W'(resume_word)]           <= 1'b0;
        read_seen[FUSE_ADDR_W'(HALF+32'(resume_word))] <= 1'b0;
      end

      if (read_taken) begin
        reads_issued        <= reads_issued + 1;
        read_seen[req_addr] <= 1'b1;
        if (state == L_HEADER_A) begin
          position_open <= 1'b1;
          position_last <= read_index;
          torn_back     <= 1'b0;
        end else if (read_index > position_last) begin
          position_last <= read_index;
        end
      end
    end
  end

  a_read_in_array :
  assert property (@(posedge clk) disable iff (!rst_n) req_read |-> 32'(req_addr) < FUSE_WORDS);
  a_reads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) reads_issued <= reads_allowed);
  a_read_once :
  assert property (@(posedge clk) disable iff (!rst_n) read_taken |-> !read_seen[req_addr]);
  a_scan_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_taken && state == L_HEADER_A |->
      !position_open || read_index > position_last || (torn_back && read_index == torn_target));
  a_torn_resume :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_taken && state == L_HEADER_A && torn_back |-> read_index == torn_target);
  a_header_read_copy_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_taken && state == L_HEADER_A |-> !read_copy_b);
  a_request_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_read && !req_ready |=> req_read && $stable(
      req_addr
  ));
  a_commit_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) commit_ptr < INDEX_W'(HALF));
  a_fail_is_done :
  assert property (@(posedge clk) disable iff (!rst_n) load_fail |-> load_done);
  a_scan_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) scan_index <= INDEX_W'(HALF));
`endif

endmodule
