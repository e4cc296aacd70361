// ============================================================================
// sw_fuse_program.sv : insertion append, burn and read-back
// ============================================================================

module sw_fuse_program #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    localparam int unsigned FUSE_WORDS = CFG.fuse_bits / 64,
    localparam int unsigned FUSE_ADDR_W = $clog2(FUSE_WORDS),
    localparam int unsigned HALF = FUSE_WORDS / 2,
    localparam int unsigned INDEX_W = $clog2(HALF) + 1,
    localparam int unsigned BUF_ADDR_W = $clog2(HALF),
    localparam int unsigned DATA_W = 56,
    localparam int unsigned RECORD_W = 20,
    localparam int unsigned COUNT_W = 8
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   start,
    output logic                   busy,
    input  logic [    INDEX_W-1:0] next_free,
    output logic                   append_done,
    output logic [    INDEX_W-1:0] append_next,
    output logic                   collect_start,
    output logic                   collect_active,
    output logic                   collect_flush,
    input  logic                   pair_valid,
    input  logic [   RECORD_W-1:0] pair_second,
    input  logic [   RECORD_W-1:0] pair_first,
    input  logic                   collect_idle,
    output logic                   req_read,
    output logic                   req_burn,
    output logic [FUSE_ADDR_W-1:0] req_addr,
    output logic [           63:0] req_wdata,
    input  logic                   req_ready,
    input  logic                   word_valid,
    input  logic [     DATA_W-1:0] word_data,
    input  logic                   word_corrected,
    input  logic                   word_bad,
    output logic                   buf_wr_en,
    output logic [ BUF_ADDR_W-1:0] buf_wr_addr,
    output logic [     DATA_W-1:0] buf_wr_data,
    output logic                   buf_rd_en,
    output logic [ BUF_ADDR_W-1:0] buf_rd_addr,
    input  logic [     DATA_W-1:0] buf_rd_data,
    output logic                   mark_start,
    output logic [    INDEX_W-1:0] mark_limit,
    input  logic                   mark_done,
    output logic                   program_done,
    output logic                   program_fail,
    output logic                   full,
    output logic                   event_done,
    output logic                   event_fail,
    output logic                   event_full,
    output logic [    INDEX_W-1:0] program_start_word,
    output logic [    COUNT_W-1:0] verify_corrected
);

  localparam logic [7:0] MARKER = 8'hA5;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;

  typedef struct packed {
    logic        header;
    logic [7:0]  marker;
    logic [5:0]  count;
    logic [8:0]  reserved;
    logic [31:0] crc;
  } header_t;

  typedef struct packed {
    logic                header;
    logic [14:0]         reserved;
    logic [RECORD_W-1:0] second;
    logic [RECORD_W-1:0] first;
  } data_word_t;

  typedef enum logic [3:0] {
    P_IDLE,
    P_COLLECT_WAIT,
    P_COLLECT,
    P_COLLECT_END,
    P_CHECK,
    P_BURN_FETCH,
    P_BURN_ISSUE,
    P_BURN_WAIT,
    P_VERIFY_A,
    P_VERIFY_B,
    P_MARK,
    P_END
  } state_e;

  function automatic logic [COUNT_W-1:0] bump(logic [COUNT_W-1:0] value, logic enable);
    return (enable && value != '1) ? value + 1'b1 : value;
  endfunction

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  state_e               state;
  logic   [INDEX_W-1:0] program_words;
  logic   [INDEX_W-1:0] capacity;
  logic   [INDEX_W-1:0] word_count;
  logic                 overflow;
  logic   [        1:0] collect_wait;
  logic                 burn_copy_b;
  logic                 burn_header;
  logic                 good_a;
  logic                 buf_fresh;
  logic   [       31:0] crc;

  assign busy           = state != P_IDLE;
  assign collect_active = state == P_COLLECT;
  assign collect_flush  = state == P_COLLECT_END;
  assign mark_limit     = program_words;

  // The first free word moves on the edge that clears BUSY, so STATUS never
  // shows a finished run with the old first free word. A run that wrote any
  // data word moves it, even when it failed.
  assign append_done    = state == P_END && (burn_copy_b || burn_header);
  assign append_next    = program_start_word + program_words + 1'b1;

  // --------------------------------------------------------------------------
  // Word under programming
  // --------------------------------------------------------------------------

  header_t                  new_header;
  data_word_t               pair_word;
  logic       [ DATA_W-1:0] burn_data;
  logic       [       63:0] burn_word;
  logic       [INDEX_W-1:0] verify_index;
  logic       [INDEX_W-1:0] space_left;
  logic       [       31:0] crc_low;
  logic       [       31:0] crc_next;

  assign new_header = '{
          header: 1'b1,
          marker: MARKER,
          count: 6'(program_words),
          reserved: '0,
          crc: crc ^ 32'hFFFF_FFFF
      };
  assign pair_word = '{header: 1'b0, reserved: '0, second: pair_second, first: pair_first};
  assign burn_data = burn_header ? DATA_W'(new_header) : buf_rd_data;
  assign verify_index = burn_header ? program_start_word : program_start_word + word_count + 1'b1;
  assign space_left = (next_free < INDEX_W'(HALF)) ? INDEX_W'(HALF) - next_free - 1'b1 : '0;

  sw_secded_enc u_encoder (
      .data(burn_data),
      .word(burn_word)
  );

  sw_crc32c #(
      .DATA_W(32)
  ) u_crc_low (
      .crc_in (crc),
      .data   (buf_rd_data[31:0]),
      .crc_out(crc_low)
  );

  sw_crc32c #(
      .DATA_W(DATA_W - 32)
  ) u_crc_high (
      .crc_in (crc_low),
      .data   (buf_rd_data[DATA_W-1:32]),
      .crc_out(crc_next)
  );

  // --------------------------------------------------------------------------
  // Steps
  // --------------------------------------------------------------------------

  task automatic buffer_read(input logic [BUF_ADDR_W-1:0] address);
    buf_rd_en   <= 1'b1;
    buf_rd_addr <= address;
    buf_fresh   <= 1'b0;
  endtask

  task automatic read_word(input logic copy_b, input logic [INDEX_W-1:0] index);
    req_read <= 1'b1;
    req_addr <= copy_b ? FUSE_ADDR_W'(HALF + 32'(index)) : FUSE_ADDR_W'(index);
  endtask

  task automatic store_pair();
    if (program_words == capacity) begin
      overflow <= 1'b1;
    end else begin
      buf_wr_en     <= 1'b1;
      buf_wr_addr   <= BUF_ADDR_W'(program_words);
      buf_wr_data   <= DATA_W'(pair_word);
      program_words <= program_words + 1'b1;
    end
  endtask

  task automatic start_verify(input logic [INDEX_W-1:0] j);
    buffer_read(BUF_ADDR_W'(j));
    state <= P_VERIFY_A;
    read_word(1'b0, burn_header ? program_start_word : program_start_word + j + 1'b1);
  endtask

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state              <= P_IDLE;
      program_words      <= '0;
      capacity           <= '0;
      word_count         <= '0;
      overflow           <= 1'b0;
      collect_wait       <= '0;
      burn_copy_b        <= 1'b0;
      burn_header        <= 1'b0;
      good_a             <= 1'b0;
      buf_fresh          <= 1'b0;
      crc                <= CRC_INIT;
      req_read           <= 1'b0;
      req_burn           <= 1'b0;
      req_addr           <= '0;
      req_wdata          <= '0;
      buf_wr_en          <= 1'b0;
      buf_wr_addr        <= '0;
      buf_wr_data        <= '0;
      buf_rd_en          <= 1'b0;
      buf_rd_addr        <= '0;
      mark_start         <= 1'b0;
      collect_start      <= 1'b0;
      program_done       <= 1'b0;
      program_fail       <= 1'b0;
      full               <= 1'b0;
      event_done         <= 1'b0;
      event_fail         <= 1'b0;
      event_full         <= 1'b0;
      program_start_word <= '0;
      verify_corrected   <= '0;
    end else begin
      buf_wr_en   <= 1'b0;
      buf_rd_en   <= 1'b0;
      mark_start    <= 1'b0;
      collect_start <= 1'b0;
      event_done  <= 1'b0;
      event_fail  <= 1'b0;
      event_full  <= 1'b0;
      if (buf_rd_en) buf_fresh <= 1'b1;
      if ((req_read || req_burn) && req_ready) begin
        req_read <= 1'b0;
        req_burn <= 1'b0;
      end

      case (state)

        P_IDLE: begin
          if (start) begin
            state            <= P_COLLECT_WAIT;
            collect_start    <= 1'b1;
            collect_wait     <= '0;
            program_words    <= '0;
            overflow         <= 1'b0;
            verify_corrected <= '0;
            program_done     <= 1'b0;
            program_fail     <= 1'b0;
            full             <= 1'b0;
            burn_copy_b      <= 1'b0;
            burn_header      <= 1'b0;
            capacity         <= space_left;
          end
        end

        // Collect
        P_COLLECT_WAIT: begin
          collect_wait <= collect_wait + 1'b1;
          if (collect_wait == 2'd1) state <= P_COLLECT;
        end

        P_COLLECT: begin
          if (pair_valid) store_pair();
          if (collect_idle) state <= P_COLLECT_END;
        end

        P_COLLECT_END: begin
          state <= P_CHECK;
          if (pair_valid) store_pair();
        end

        P_CHECK: begin
          program_start_word <= next_free;
          word_count         <= '0;
          crc                <= CRC_INIT;
          if (overflow) begin
            state      <= P_END;
            full       <= 1'b1;
            event_full <= 1'b1;
          end else if (program_words == '0) begin
            state <= P_END;
          end else begin
            state <= P_BURN_FETCH;
          end
        end

        // Data words of both copies, then the headers
        P_BURN_FETCH: begin
          state <= P_BURN_ISSUE;
          buffer_read(BUF_ADDR_W'(word_count));
        end

        P_BURN_ISSUE: begin
          if (buf_fresh || burn_header) begin
            state <= P_BURN_WAIT;
            req_burn <= 1'b1;
            req_wdata <= burn_word;
            req_addr  <= burn_copy_b ? FUSE_ADDR_W'(HALF + 32'(verify_index)) :
                FUSE_ADDR_W'(verify_index);
            if (!burn_copy_b && !burn_header) crc <= crc_next;
          end
        end

        P_BURN_WAIT: begin
          if (req_burn && req_ready) begin
            if (burn_header) begin
              if (!burn_copy_b) begin
                burn_copy_b <= 1'b1;
                state       <= P_BURN_ISSUE;
              end else begin
                word_count <= '0;
                start_verify('0);
              end
            end else if (word_count + 1'b1 != program_words) begin
              word_count <= word_count + 1'b1;
              state      <= P_BURN_FETCH;
            end else if (!burn_copy_b) begin
              word_count  <= '0;
              burn_copy_b <= 1'b1;
              state       <= P_BURN_FETCH;
            end else begin
              word_count <= '0;
              start_verify('0);
            end
          end
        end

        // Read back both copies of every word just written
        P_VERIFY_A, P_VERIFY_B: begin
          if (word_valid) begin
            verify_corrected <= bump(verify_corrected, word_corrected);
            if (state == P_VERIFY_A) begin
              good_a <= !word_bad && word_data == burn_data;
              state  <= P_VERIFY_B;
              read_word(1'b1, verify_index);
            end else if (!good_a && (word_bad || word_data != burn_data)) begin
              // Neither copy holds this word, so the header is not written.
              state        <= P_END;
              program_fail <= 1'b1;
              event_fail   <= 1'b1;
            end else if (burn_header) begin
              state      <= P_MARK;
              mark_start <= 1'b1;
            end else if (word_count + 1'b1 != program_words) begin
              word_count <= word_count + 1'b1;
              start_verify(word_count + 1'b1);
            end else begin
              burn_header <= 1'b1;
              burn_copy_b <= 1'b0;
              state       <= P_BURN_ISSUE;
            end
          end
        end

        P_MARK: begin
          if (mark_done) state <= P_END;
        end

        P_END: begin
          state        <= P_IDLE;
          program_done <= 1'b1;
          event_done   <= 1'b1;
        end

        default: state <= P_IDLE;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) !(req_read && req_burn));
  a_burn_in_program :
  assert property (@(posedge clk) disable iff (!rst_n) req_burn |-> state == P_BURN_WAIT);
  a_burn_in_array :
  assert property (@(posedge clk) disable iff (!rst_n) req_burn |-> 32'(req_addr) < FUSE_WORDS);
  a_words_fit :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == P_BURN_FETCH |-> program_start_word + program_words < INDEX_W'(HALF));
`endif

endmodule
