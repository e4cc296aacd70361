// ============================================================================
// sw_src_out.sv : source frame banks, reader and output
// ============================================================================

module sw_src_out #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    localparam int unsigned W = CFG.bus_width,
    localparam int unsigned WORD_W = sw_pkg::SW_AXI_DATA_W,
    localparam int unsigned BANK_WORDS = 1024,
    localparam int unsigned BANK_ADDR_W = $clog2(BANK_WORDS),
    localparam int unsigned PLEN_W = $clog2(CFG.packet_max) + 1,
    localparam int unsigned PRODUCT_W = sw_pkg::SW_COUNT_W + PLEN_W,
    localparam int unsigned FBEATS_W = PRODUCT_W + 1,
    localparam int unsigned FWORDS_W = FBEATS_W,
    localparam int unsigned COUNT_W = 16
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   start,
    input  logic                   abort,
    input  logic                   busy,
    input  logic                   aborting,
    input  logic                   run_end,
    input  logic                   fill_write,
    input  logic                   fill_bank,
    input  logic [BANK_ADDR_W-1:0] fill_addr,
    input  logic [     WORD_W-1:0] fill_data,
    input  logic                   frame_good,
    input  logic [   FBEATS_W-1:0] frame_beats,
    input  logic [   FWORDS_W-1:0] frame_words,
    output logic [            1:0] bank_full,
    output logic                   drain_quiet,
    output logic [    COUNT_W-1:0] frames_sent,
    input  logic                   hold,
    input  logic                   pins_idle,
    output logic                   active,
    output logic                   out_valid,
    output logic [          W-1:0] out_data
);

  localparam int unsigned BPW = WORD_W / W;
  localparam int unsigned BPW_W = (BPW > 1) ? $clog2(BPW) : 1;

  // --------------------------------------------------------------------------
  // Frame buffer banks
  // --------------------------------------------------------------------------

  logic [            1:0]                  bank_clear;
  logic [            1:0]                  bank_set;
  logic [            1:0][   FBEATS_W-1:0] bank_beats;
  logic [            1:0][   FWORDS_W-1:0] bank_words;
  logic                                    drain_busy;
  logic                                    drain_bank;
  logic                                    drain_end;
  logic                                    drain_read;
  logic                                    read_bank;
  logic [BANK_ADDR_W-1:0]                  drain_addr;
  logic [            1:0]                  ram_en;
  logic [            1:0]                  ram_we;
  logic [            1:0][BANK_ADDR_W-1:0] ram_addr;
  logic [            1:0][     WORD_W-1:0] ram_rdata;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign ram_we[b]   = fill_write && (fill_bank == 1'(b));
    assign ram_en[b]   = ram_we[b] || (drain_read && (read_bank == 1'(b)));
    assign ram_addr[b] = ram_we[b] ? fill_addr : drain_addr;

    sw_ram_sp #(
        .WIDTH(WORD_W),
        .DEPTH(BANK_WORDS)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en[b]),
        .we   (ram_we[b]),
        .addr (ram_addr[b]),
        .wdata(fill_data),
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
  logic                     read_busy;
  logic [              1:0] read_done;
  logic [              1:0] read_started;
  logic                     read_last;
  logic                     read_next;
  logic                     pending_bank;
  logic                     next_bank;
  logic                     discard;
  logic [     FWORDS_W-1:0] words_left;
  logic [     FBEATS_W-1:0] beats_left;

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

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_bank_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fill_write && drain_read && (fill_bank == read_bank)));
  a_drain_bank_full :
  assert property (@(posedge clk) disable iff (!rst_n) drain_busy |-> bank_full[drain_bank]);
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
  a_read_bank_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_busy && !aborting |-> bank_full[read_bank]);
  a_output_behind_reader :
  assert property (@(posedge clk) disable iff (!rst_n) drain_busy |-> read_started[drain_bank]);
`endif

endmodule
