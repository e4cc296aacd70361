// ============================================================================
// sw_axi_src.sv : in-system source, checked frames from memory
// ============================================================================

module sw_axi_src #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    parameter type bank_t = sw_build_pkg::bank_t,
    parameter type axi_req_t = sw_pkg::sw_axi_req_t,
    parameter type axi_rsp_t = sw_pkg::sw_axi_rsp_t,
    parameter type cfg_req_t = sw_pkg::sw_cfg_req_t,
    parameter type cfg_rsp_t = sw_pkg::sw_cfg_rsp_t,
    localparam int unsigned W = CFG.bus_width
) (
    input  logic             clk,
    input  logic             rst_n,
    output axi_req_t         axi_req,
    input  axi_rsp_t         axi_rsp,
    input  bank_t    [  1:0] bank,
    input  logic             hold,
    input  logic             pins_idle,
    input  logic             pin_beat,
    output logic             pins_cut,
    output logic             pins_off,
    output logic             active,
    output logic             out_valid,
    output logic     [W-1:0] out_data,
    input  cfg_req_t         cfg_req,
    output cfg_rsp_t         cfg_rsp,
    output logic             irq
);

  import sw_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  localparam int unsigned WORD_W = SW_AXI_DATA_W;
  localparam int unsigned WADDR_W = SW_AXI_ADDR_W - 2;
  localparam int unsigned BANK_WORDS = 1024;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_WORDS);
  localparam int unsigned INDEX_W = BANK_ADDR_W + 1;
  localparam int unsigned SEG_W = BANK_ADDR_W + 1;
  localparam int unsigned OUTSTANDING = 4;
  localparam int unsigned BPW = WORD_W / W;
  localparam int unsigned BPW_W = (BPW > 1) ? $clog2(BPW) : 1;
  localparam int unsigned W_SHIFT = $clog2(W);
  localparam int unsigned BPW_SHIFT = $clog2(BPW);
  localparam int unsigned BEATS_ROUND = 3 * 32 + W - 1;
  localparam int unsigned HEAD_WORDS = 3;
  localparam int unsigned PLEN_W = $clog2(CFG.packet_max) + 1;
  localparam int unsigned PRODUCT_W = SW_COUNT_W + PLEN_W;
  localparam int unsigned SPLIT = PLEN_W / 2;
  localparam int unsigned FBEATS_W = PRODUCT_W + 1;
  localparam int unsigned FWORDS_W = FBEATS_W;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned RETRY_W = 4;
  localparam int unsigned CODE_W = 3;

  localparam logic [CODE_W-1:0] CODE_CHECK = 3'd1;
  localparam logic [CODE_W-1:0] CODE_RESPONSE = 3'd2;
  localparam logic [CODE_W-1:0] CODE_LENGTH = 3'd3;

  // Register value after a frame followed by its own CRC
  localparam logic [31:0] CRC_RESIDUE = sw_crc32c_step(SW_CRC32C_INIT, 32'd0, 32);

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  logic               start;
  logic               abort;
  logic [WADDR_W-1:0] base_addr;
  logic [COUNT_W-1:0] frame_count;
  logic [RETRY_W-1:0] retry_limit;
  logic               busy;
  logic               run_done;
  logic               run_error;
  logic               run_aborted;
  logic [ CODE_W-1:0] error_code;
  logic [WADDR_W-1:0] error_addr;
  logic [COUNT_W-1:0] frames_sent;
  logic               refetch;
  logic               check_fail;
  logic               resp_fail;
  logic [       15:0] pin_timeout;

  sw_src_regs #(
      .cfg_req_t(cfg_req_t),
      .cfg_rsp_t(cfg_rsp_t)
  ) u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_req    (cfg_req),
      .cfg_rsp    (cfg_rsp),
      .start      (start),
      .abort      (abort),
      .base_addr  (base_addr),
      .frame_count(frame_count),
      .retry_limit(retry_limit),
      .pin_timeout(pin_timeout),
      .busy       (busy),
      .active     (active),
      .run_done   (run_done),
      .run_error  (run_error),
      .run_aborted(run_aborted),
      .error_code (error_code),
      .error_addr (error_addr),
      .frames_sent(frames_sent),
      .refetch    (refetch),
      .check_fail (check_fail),
      .resp_fail  (resp_fail),
      .pins_cut   (pins_cut),
      .irq        (irq)
  );

  // --------------------------------------------------------------------------
  // Read engine
  // --------------------------------------------------------------------------

  logic               seg_start;
  logic [WADDR_W-1:0] seg_addr;
  logic [  SEG_W-1:0] seg_words;
  logic               rd_stop;
  logic               rd_idle;
  logic               beat_valid;
  logic [ WORD_W-1:0] beat_data;
  logic               beat_err;

  sw_axi_rd #(
      .axi_req_t  (axi_req_t),
      .axi_rsp_t  (axi_rsp_t),
      .OUTSTANDING(OUTSTANDING),
      .WORDS_W    (SEG_W)
  ) u_rd (
      .clk       (clk),
      .rst_n     (rst_n),
      .axi_req   (axi_req),
      .axi_rsp   (axi_rsp),
      .seg_start (seg_start),
      .seg_addr  (seg_addr),
      .seg_words (seg_words),
      .stop      (rd_stop),
      .idle      (rd_idle),
      .beat_valid(beat_valid),
      .beat_data (beat_data),
      .beat_err  (beat_err)
  );

  // --------------------------------------------------------------------------
  // Fetch attempt state
  // --------------------------------------------------------------------------

  typedef enum logic [1:0] {
    FETCH_IDLE,
    FETCH_HEAD,
    FETCH_BODY,
    FETCH_CHECK
  } fetch_state_e;

  fetch_state_e                  fetch_state;
  logic                          stopping;
  logic                          aborting;
  logic         [   COUNT_W-1:0] frames_fetched;
  logic         [   WADDR_W-1:0] fetch_addr;
  logic         [   WADDR_W-1:0] body_addr;
  logic         [   WADDR_W-1:0] next_frame_addr;
  logic         [   RETRY_W-1:0] retries;
  logic                          fill_bank;
  logic         [           1:0] bank_full;
  logic         [           1:0] bank_clear;
  logic         [           1:0] bank_set;
  logic         [   INDEX_W-1:0] word_index;
  logic                          sync_ok;
  logic                          header_ok;
  logic                          resp_bad;
  logic                          check_bad;
  logic                          too_long;
  logic         [          31:0] crc;
  logic                          want_frame;
  logic                          attempt_start;
  logic                          head_decide;
  logic                          frame_fits;
  logic                          frame_good;
  logic                          frame_failed;
  logic                          give_up;

  // --------------------------------------------------------------------------
  // Frame length pipeline
  // --------------------------------------------------------------------------

  logic         [           3:0] len_step;
  logic         [SW_COUNT_W-1:0] hdr_count;
  logic         [    PLEN_W-1:0] hdr_plen;
  logic                          hdr_bank_ok;
  logic         [           1:0][PRODUCT_W-1:0] partial;
  logic         [  FBEATS_W-1:0] frame_beats;
  logic         [  FWORDS_W-1:0] frame_words;
  logic         [           1:0] tail_top;
  logic                          body_needed;
  logic         [     SEG_W-1:0] body_words;
  logic                          len_known;
  logic                          header_beat;

  assign header_beat = beat_valid && (word_index == INDEX_W'(1)) && (fetch_state == FETCH_HEAD);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len_step    <= '0;
      hdr_count   <= '0;
      hdr_plen    <= '0;
      hdr_bank_ok <= 1'b0;
      partial     <= '0;
      frame_beats <= '0;
      frame_words <= '0;
      tail_top    <= '0;
      frame_fits  <= 1'b0;
      body_needed <= 1'b0;
      body_words  <= '0;
    end else begin
      len_step <= {len_step[2:0], header_beat};
      if (header_beat) begin
        hdr_count   <= beat_data[19:8];
        hdr_plen    <= bank[beat_data[30]].plen;
        hdr_bank_ok <= bank[beat_data[30]].valid;
      end

      // Partial products of COUNT and P
      if (len_step[0]) partial[0] <= hdr_count * hdr_plen[SPLIT-1:0];
      if (len_step[0]) partial[1] <= hdr_count * hdr_plen[PLEN_W-1:SPLIT];

      // Beats, sync, header and CRC included
      if (len_step[1]) begin
        frame_beats <= FBEATS_W'(((FBEATS_W'(partial[1]) << SPLIT) + FBEATS_W'(partial[0]) +
                                  FBEATS_W'(BEATS_ROUND)) >> W_SHIFT);
      end

      // Words, bytes of the last word and the body request. The request is
      // decided from the beat count a cycle ahead of its use, which keeps
      // compares on frame_words off the read engine's load path.
      if (len_step[2]) begin
        frame_words <= (frame_beats + FWORDS_W'(BPW - 1)) >> BPW_SHIFT;
        frame_fits  <= hdr_bank_ok && (frame_beats <= FBEATS_W'(BANK_WORDS * BPW));
        body_needed <= (frame_beats > FBEATS_W'(HEAD_WORDS * BPW));
        body_words  <= SEG_W'((frame_beats + FBEATS_W'(BPW - 1) - FBEATS_W'(HEAD_WORDS * BPW)) >>
                              BPW_SHIFT);
        if (BPW == 1) tail_top <= 2'd3;
        else if (frame_beats[BPW_W-1:0] == '0) tail_top <= 2'd3;
        else tail_top <= 2'(int'(frame_beats[BPW_W-1:0]) * (W / 8) - 1);
      end
    end
  end

  assign len_known = (fetch_state == FETCH_BODY);

  // --------------------------------------------------------------------------
  // CRC on arrival
  // --------------------------------------------------------------------------

  logic [ 3:0][31:0] crc_by_bytes;
  logic [31:0]       crc_next;
  logic [ 1:0]       beat_top;

  for (genvar b = 0; b < 4; b++) begin : g_crc
    sw_crc32c #(
        .DATA_W(8 * (b + 1))
    ) u_crc (
        .crc_in (crc),
        .data   (beat_data[8*(b+1)-1:0]),
        .crc_out(crc_by_bytes[b])
    );
  end

  // Only the last word of a frame can be partial, and its index is above 2,
  // so the length is known by the time it arrives.
  assign beat_top = (len_known && (FWORDS_W'(word_index) == frame_words - 1'b1)) ? tail_top : 2'd3;
  assign crc_next = crc_by_bytes[beat_top];

  // --------------------------------------------------------------------------
  // Attempt control
  // --------------------------------------------------------------------------

  assign want_frame = busy && !stopping && !aborting && (frames_fetched != frame_count);
  assign attempt_start = (fetch_state == FETCH_IDLE) && want_frame && !bank_full[fill_bank] &&
      rd_idle;
  assign head_decide = (fetch_state == FETCH_HEAD) && len_step[3];
  assign rd_stop = (fetch_state == FETCH_BODY) && (resp_bad || aborting);

  always_comb begin
    seg_start = 1'b0;
    seg_addr  = fetch_addr;
    seg_words = SEG_W'(HEAD_WORDS);
    if (attempt_start) begin
      seg_start = 1'b1;
    end else if (head_decide && header_ok && frame_fits && body_needed && !resp_bad &&
                 !aborting) begin
      seg_start = 1'b1;
      seg_addr  = body_addr;
      seg_words = body_words;
    end
  end

  assign frame_failed = (fetch_state == FETCH_CHECK) && !aborting &&
      (resp_bad || too_long || check_bad || (crc != CRC_RESIDUE));
  assign frame_good = (fetch_state == FETCH_CHECK) && !aborting && !frame_failed;
  assign give_up = frame_failed && (retries == retry_limit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_state <= FETCH_IDLE;
    end else begin
      case (fetch_state)
        FETCH_IDLE:  if (attempt_start) fetch_state <= FETCH_HEAD;
        FETCH_HEAD:  if (head_decide) fetch_state <= FETCH_BODY;
        FETCH_BODY:  if (rd_idle) fetch_state <= FETCH_CHECK;
        FETCH_CHECK: fetch_state <= FETCH_IDLE;
        default:     fetch_state <= FETCH_IDLE;
      endcase
    end
  end

  // Beat checks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_index <= '0;
      sync_ok    <= 1'b0;
      header_ok  <= 1'b0;
      resp_bad   <= 1'b0;
      check_bad  <= 1'b0;
      too_long   <= 1'b0;
      crc        <= SW_CRC32C_INIT;
    end else if (attempt_start) begin
      word_index <= '0;
      sync_ok    <= 1'b0;
      header_ok  <= 1'b0;
      resp_bad   <= 1'b0;
      check_bad  <= 1'b0;
      too_long   <= 1'b0;
      crc        <= SW_CRC32C_INIT;
    end else begin
      if (beat_valid) begin
        word_index <= word_index + 1'b1;
        if (beat_err) resp_bad <= 1'b1;
        if (word_index == '0) sync_ok <= (beat_data == SW_SYNC_WORD);
        if (header_beat) begin
          header_ok <= sync_ok && (sw_hcrc8(beat_data) == beat_data[7:0]);
        end
        if (word_index != '0) crc <= crc_next;
      end
      if (head_decide) begin
        if (!header_ok) check_bad <= 1'b1;
        else if (!frame_fits) too_long <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Run control
  // --------------------------------------------------------------------------

  logic drain_busy;
  logic drain_bank;
  logic drain_end;
  logic drain_quiet;
  logic run_end;
  logic all_sent;

  assign all_sent = (frames_sent == frame_count);
  assign run_end = busy && (all_sent || ((stopping || aborting) && (fetch_state == FETCH_IDLE) &&
      rd_idle && drain_quiet && (bank_full == '0)));
  assign run_done = run_end && all_sent && !aborting;
  assign run_error = run_end && !all_sent && stopping && !aborting;
  assign run_aborted = run_end && aborting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy           <= 1'b0;
      stopping       <= 1'b0;
      aborting       <= 1'b0;
      frames_fetched <= '0;
      fetch_addr     <= '0;
      retries        <= '0;
      fill_bank      <= 1'b0;
      error_code     <= '0;
      error_addr     <= '0;
    end else if (start) begin
      busy           <= 1'b1;
      stopping       <= 1'b0;
      aborting       <= 1'b0;
      frames_fetched <= '0;
      fetch_addr     <= base_addr;
      retries        <= '0;
      fill_bank      <= 1'b0;
    end else begin
      if (run_end) busy <= 1'b0;
      if (abort) aborting <= 1'b1;
      if (frame_failed) begin
        if (give_up) begin
          stopping   <= 1'b1;
          error_code <= resp_bad ? CODE_RESPONSE : (too_long ? CODE_LENGTH : CODE_CHECK);
          error_addr <= fetch_addr;
        end else begin
          retries <= retries + 1'b1;
        end
      end
      if (frame_good) begin
        retries        <= '0;
        fetch_addr     <= next_frame_addr;
        frames_fetched <= frames_fetched + 1'b1;
        fill_bank      <= !fill_bank;
      end
    end
  end

  // Both sums are ready at least a cycle before their use: the body address
  // from the attempt start, the next frame address from the header decision.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      body_addr       <= '0;
      next_frame_addr <= '0;
    end else begin
      body_addr       <= fetch_addr + WADDR_W'(HEAD_WORDS);
      next_frame_addr <= fetch_addr + WADDR_W'(frame_words);
    end
  end

  assign refetch = frame_failed && !give_up;
  assign resp_fail = frame_failed && resp_bad;
  assign check_fail = frame_failed && !resp_bad;

  // --------------------------------------------------------------------------
  // Frame buffer banks
  // --------------------------------------------------------------------------

  logic [            1:0][   FBEATS_W-1:0] bank_beats;
  logic [            1:0][   FWORDS_W-1:0] bank_words;
  logic                                    fill_write;
  logic                                    drain_read;
  logic                                    read_bank;
  logic [BANK_ADDR_W-1:0]                  drain_addr;
  logic [            1:0]                  ram_en;
  logic [            1:0]                  ram_we;
  logic [            1:0][BANK_ADDR_W-1:0] ram_addr;
  logic [            1:0][     WORD_W-1:0] ram_rdata;

  assign fill_write = beat_valid && (word_index < INDEX_W'(BANK_WORDS));

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign ram_we[b]   = fill_write && (fill_bank == 1'(b));
    assign ram_en[b]   = ram_we[b] || (drain_read && (read_bank == 1'(b)));
    assign ram_addr[b] = ram_we[b] ? BANK_ADDR_W'(word_index) : drain_addr;

    sw_ram_sp #(
        .WIDTH(WORD_W),
        .DEPTH(BANK_WORDS)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en[b]),
        .we   (ram_we[b]),
        .addr (ram_addr[b]),
        .wdata(beat_data),
        .rdata(ram_rdata[b])
    );
  end

  assign bank_set = frame_good ? (2'b01 << fill_bank) : 2'b00;

  always_comb begin
    bank_clear = '0;
    if (drain_end) bank_clear[drain_bank] = 1'b1;
    if (abort || aborting) begin
      bank_clear = 2'b11;
      if (drain_busy) bank_clear[drain_bank] = drain_end;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_full  <= '0;
      bank_beats <= '0;
      bank_words <= '0;
    end else begin
      bank_full <= (bank_full & ~bank_clear) | bank_set;
      if (frame_good) begin
        bank_beats[fill_bank] <= frame_beats;
        bank_words[fill_bank] <= frame_words;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Drain
  // --------------------------------------------------------------------------

  localparam int unsigned STAGE_DEPTH = 4;
  localparam int unsigned STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);

  logic                     drain_go;
  logic                     read_go;
  logic [  BANK_ADDR_W-1:0] words_read;
  logic                     read_pending;
  logic [       WORD_W-1:0] stage_data;
  logic                     stage_empty;
  logic                     stage_full;
  logic [STAGE_COUNT_W-1:0] stage_count;
  logic                     stage_pop;
  logic                     emit;
  logic                     last_beat;
  logic [        BPW_W-1:0] beat_in_word;

  // The reader runs one frame ahead of the output, so the words of the next
  // frame follow those of the current one through the stage without a gap.
  logic                 read_busy;
  logic [          1:0] read_done;
  logic [          1:0] read_started;
  logic                 read_last;
  logic                 read_next;
  logic                 pending_bank;
  logic                 next_bank;
  logic                 discard;
  logic [FWORDS_W-1:0] words_left;
  logic [FBEATS_W-1:0] beats_left;

  assign read_started = read_done | ({1'b0, read_busy} << read_bank);
  assign read_next = read_busy ? !read_bank : read_bank;
  assign read_go = active && (!read_busy || read_last) && bank_full[read_next] &&
      !read_done[read_next] && !aborting && !abort;
  assign drain_read = read_busy && (words_left != '0) &&
      (STAGE_COUNT_W'(stage_count + STAGE_COUNT_W'(read_pending)) < STAGE_COUNT_W'(STAGE_DEPTH));
  assign read_last = drain_read && (words_left == FWORDS_W'(1));
  assign drain_addr = words_read;

  sw_fifo #(
      .T    (logic [WORD_W-1:0]),
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (read_pending),
      .push_data(ram_rdata[pending_bank]),
      .full     (stage_full),
      .pop      (stage_pop),
      .pop_data (stage_data),
      .empty    (stage_empty),
      .count    (stage_count)
  );

  // The output register takes hold one cycle late, which the framer mux
  // tolerates because the stimulus FIFO absorbs beats in a capture window.
  assign emit = drain_busy && !hold && !stage_empty;
  assign last_beat = emit && (beats_left == FBEATS_W'(1));
  assign drain_end = last_beat;
  assign next_bank = drain_busy ? !drain_bank : drain_bank;
  assign drain_go = (!drain_busy || drain_end) && read_started[next_bank] && !aborting && !abort;

  // Words read ahead for a frame that an abort drops
  assign discard = aborting && !drain_busy && !stage_empty;
  assign stage_pop = discard ||
      (emit && (last_beat || (beat_in_word == BPW_W'(BPW - 1)) || (BPW == 1)));
  assign drain_quiet = !drain_busy && !read_busy && !read_pending && stage_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_busy    <= 1'b0;
      read_bank    <= 1'b0;
      read_done    <= '0;
      words_read   <= '0;
      words_left   <= '0;
      read_pending <= 1'b0;
      pending_bank <= 1'b0;
    end else if (start) begin
      read_busy <= 1'b0;
      read_bank <= 1'b0;
      read_done <= '0;
    end else begin
      read_pending <= drain_read;
      pending_bank <= read_bank;
      read_done    <= read_done & ~bank_clear;
      if (read_last) begin
        read_busy            <= 1'b0;
        read_bank            <= !read_bank;
        read_done[read_bank] <= 1'b1;
      end else if ((abort || aborting) && !(drain_busy && (drain_bank == read_bank))) begin
        read_busy <= 1'b0;
      end
      if (drain_read) begin
        words_read <= words_read + 1'b1;
        words_left <= words_left - 1'b1;
      end
      if (read_go) begin
        read_busy  <= 1'b1;
        read_bank  <= read_next;
        words_read <= '0;
        words_left <= bank_words[read_next];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_busy   <= 1'b0;
      drain_bank   <= 1'b0;
      beats_left   <= '0;
      beat_in_word <= '0;
      frames_sent  <= '0;
    end else if (start) begin
      drain_bank  <= 1'b0;
      frames_sent <= '0;
    end else begin
      if (emit) begin
        beats_left   <= beats_left - 1'b1;
        beat_in_word <= stage_pop ? '0 : beat_in_word + 1'b1;
      end
      if (drain_end) begin
        drain_busy  <= 1'b0;
        drain_bank  <= !drain_bank;
        frames_sent <= frames_sent + 1'b1;
      end
      if (drain_go) begin
        drain_busy   <= 1'b1;
        beats_left   <= bank_beats[next_bank];
        beat_in_word <= '0;
      end
    end
  end

  logic [W-1:0] beat_out;

  if (BPW == 1) begin : g_full_word
    assign beat_out = stage_data;
  end else begin : g_word_split
    logic [BPW-1:0][W-1:0] stage_beats;

    assign stage_beats = stage_data;
    assign beat_out = stage_beats[beat_in_word];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_data  <= '0;
    end else begin
      out_valid <= emit;
      if (emit) out_data <= beat_out;
    end
  end


  // --------------------------------------------------------------------------
  // Input selection
  // --------------------------------------------------------------------------

  // The source takes the framer input only between pin frames, and gives it
  // back only between its own frames.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (run_end) begin
      active <= 1'b0;
    end else if (busy && !aborting && !abort && pins_idle && bank_full[drain_bank]) begin
      active <= 1'b1;
    end
  end

  sw_src_pins u_pins (
      .clk        (clk),
      .rst_n      (rst_n),
      .busy       (busy),
      .active     (active),
      .frame_ready(bank_full[drain_bank]),
      .pins_idle  (pins_idle),
      .pin_beat   (pin_beat),
      .run_end    (run_end),
      .pin_timeout(pin_timeout),
      .pins_cut   (pins_cut),
      .pins_off   (pins_off)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_bank_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fill_write && drain_read && (fill_bank == read_bank)));
  a_fill_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n) fill_write |-> !bank_full[fill_bank]);
  a_drain_bank_full :
  assert property (@(posedge clk) disable iff (!rst_n) drain_busy |-> bank_full[drain_bank]);
  a_body_addr_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_decide |-> body_addr == fetch_addr + WADDR_W'(HEAD_WORDS));
  a_body_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_decide |-> frame_fits == (hdr_bank_ok && frame_words <= FWORDS_W'(BANK_WORDS)) &&
      body_needed == (frame_words > FWORDS_W'(HEAD_WORDS)) &&
      (!frame_fits || !body_needed ||
       FWORDS_W'(body_words) == frame_words - FWORDS_W'(HEAD_WORDS)));
  a_next_frame_addr_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_good |-> next_frame_addr == fetch_addr + WADDR_W'(frame_words));
  a_frame_fits_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_good |-> frame_words <= FWORDS_W'(BANK_WORDS));
  a_beat_only_active :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> active);
  a_no_beat_after_hold :
  assert property (@(posedge clk) disable iff (!rst_n) hold |=> !out_valid);
  a_active_between_frames :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(active) |-> !$past(drain_busy));
  a_active_takes_idle_pins :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(active) |-> $past(pins_idle));
  a_stage_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> !stage_full || stage_pop);
  a_beats_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> fetch_state inside {FETCH_HEAD, FETCH_BODY});
  a_attempt_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) attempt_start |-> rd_idle);
  a_read_bank_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_busy && !aborting |-> bank_full[read_bank]);
  a_output_behind_reader :
  assert property (@(posedge clk) disable iff (!rst_n) drain_busy |-> read_started[drain_bank]);
  a_sent_not_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> frames_sent <= frames_fetched);
`endif

endmodule
