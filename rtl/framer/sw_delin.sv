// ============================================================================
// sw_delin.sv : one frame delineation tracker
// ============================================================================

module sw_delin #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    parameter type bank_t = sw_build_pkg::bank_t,
    parameter type fdesc_t = sw_build_pkg::fdesc_t,
    parameter int unsigned BODY_W = 25,
    parameter bit START_HUNTING = 1'b0
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   beat_valid,
    input  logic               [CFG.bus_width-1:0] beat_data,
    input  logic                                   sync_match,
    input  logic                                   header_ok,
    // RSVD and HCRC are checked ahead of the trackers, in header_ok
    /* verilator lint_off UNUSEDSIGNAL */
    input  sw_pkg::sw_header_t                     header,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               [             31:0] header_crc,
    input  logic               [       BODY_W-1:0] body_beats,
    input  bank_t              [              1:0] bank,
    input  logic               [              7:0] seq_window,
    input  logic                                   ref_valid,
    input  logic               [              7:0] seq_miss,
    input  logic                                   seq_waived,
    input  logic                                   pattern_open,
    input  logic                                   pattern_bank,
    input  logic                                   cmd_idle,
    input  logic                                   cmd_shadow,
    input  logic                                   cmd_boundary,
    input  logic                                   cmd_hunt,
    output logic                                   idle,
    output logic                                   in_frame,
    output logic                                   accept,
    output logic                                   accept_hunt,
    output fdesc_t                                 accept_desc,
    output logic                                   boundary_fail,
    output logic                                   header_reject,
    output fdesc_t                                 frame_desc,
    output logic                                   body_beat,
    output sw_pkg::sw_kind_e                       body_kind,
    output logic                                   frame_end,
    output logic                                   crc_ok,
    output logic               [       BODY_W-1:0] remain
);

  import sw_pkg::*;

  localparam int unsigned W = CFG.bus_width;
  localparam int unsigned WORD_BEATS = 32 / W;
  localparam int unsigned WINDOW_BEATS = 2 * WORD_BEATS;
  localparam int unsigned FRESH_W = $clog2(WINDOW_BEATS);
  localparam logic [FRESH_W-1:0] FRESH_FULL = FRESH_W'(WINDOW_BEATS - 1);

  typedef enum logic [1:0] {
    ST_IDLE     = 2'd0,
    ST_HUNT     = 2'd1,
    ST_BOUNDARY = 2'd2,
    ST_BODY     = 2'd3
  } state_e;

  state_e                state_q;
  state_e                state_d;
  logic   [ FRESH_W-1:0] fresh_q;
  logic   [ FRESH_W-1:0] fresh_d;
  logic   [  BODY_W-1:0] remain_q;
  logic   [        31:0] crc_q;
  logic   [SW_SEQ_W-1:0] next_seq_q;
  fdesc_t                frame_q;

  // --------------------------------------------------------------------------
  // Header check
  // --------------------------------------------------------------------------

  logic                  common_ok;
  logic                  pattern_conflict;
  logic                  ref_known;
  logic                  hunt_seq_ok;
  logic                  hunt_miss_zero;
  logic                  hunt_pass;
  logic                  lock_pass;
  logic                  eligible;

  // The count limit is checked a stage earlier, in header_ok
  assign common_ok = sync_match && header_ok && bank[header.bank].valid;
  assign pattern_conflict = pattern_open && !header.first && (header.bank != pattern_bank);

  // seq_miss is SEQ - REF_SEQ - 1, so a SEQ in the window after the
  // reference gives a count below SEQ_WINDOW
  assign ref_known = ref_valid && !seq_waived;
  assign hunt_seq_ok = !ref_known || (seq_miss < seq_window);
  assign hunt_miss_zero = ref_known && (seq_miss == '0);
  assign hunt_pass = common_ok && hunt_seq_ok && !(pattern_conflict && hunt_miss_zero);
  assign lock_pass = common_ok && (header.seq == next_seq_q) && !pattern_conflict;

  // A candidate may start only after the last beat this tracker claimed
  assign eligible = (fresh_q == FRESH_FULL);

  // --------------------------------------------------------------------------
  // Frame body
  // --------------------------------------------------------------------------

  logic        in_crc;
  logic        last_beat;
  logic [31:0] field_word;
  logic [31:0] crc_next;

  assign in_crc = (remain_q <= BODY_W'(WORD_BEATS));
  assign last_beat = (remain_q == BODY_W'(1'b1));
  sw_crc32c #(
      .DATA_W(W)
  ) u_crc (
      .crc_in (crc_q),
      .data   (beat_data),
      .crc_out(crc_next)
  );

  // Earlier beats of the CRC field
  if (WORD_BEATS == 1) begin : g_field_word
    assign field_word = 32'(beat_data);
  end else begin : g_field_shift
    logic [31-W:0] field_q;

    assign field_word = {beat_data, field_q};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) field_q <= '0;
      else if (beat_valid && (state_q == ST_BODY) && in_crc) field_q <= field_word[31:W];
    end
  end

  // --------------------------------------------------------------------------
  // Beat processing
  // --------------------------------------------------------------------------

  always_comb begin
    state_d       = state_q;
    fresh_d       = fresh_q;
    accept        = 1'b0;
    accept_hunt   = 1'b0;
    boundary_fail = 1'b0;
    header_reject = 1'b0;
    body_beat     = 1'b0;
    frame_end     = 1'b0;

    if (beat_valid) begin
      if (fresh_q != FRESH_FULL) fresh_d = fresh_q + FRESH_W'(1'b1);

      unique case (state_q)
        ST_HUNT: begin
          if (eligible && hunt_pass) begin
            accept      = 1'b1;
            accept_hunt = 1'b1;
          end
        end

        // Lock is dropped here, and the same candidate is tried under the HUNT rules
        ST_BOUNDARY: begin
          if (eligible) begin
            if (lock_pass) begin
              accept = 1'b1;
            end else begin
              boundary_fail = 1'b1;
              header_reject = sync_match;
              state_d       = ST_HUNT;
              if (hunt_pass) begin
                accept      = 1'b1;
                accept_hunt = 1'b1;
              end
            end
          end
        end

        ST_BODY: begin
          body_beat = 1'b1;
          if (last_beat) begin
            frame_end = 1'b1;
            state_d   = ST_HUNT;
            fresh_d   = '0;
          end
        end

        ST_IDLE: ;
      endcase

      if (accept) state_d = ST_BODY;
    end

    // Framer commands
    if (cmd_idle) begin
      state_d = ST_IDLE;
      fresh_d = '0;
    end else if (cmd_shadow) begin
      state_d = ST_HUNT;
      fresh_d = FRESH_FULL;
    end else if (cmd_boundary) begin
      state_d = ST_BOUNDARY;
      fresh_d = '0;
    end else if (cmd_hunt) begin
      state_d = ST_HUNT;
    end
  end

  assign body_kind = in_crc ? SW_KIND_CRC : SW_KIND_PAYLOAD;
  assign crc_ok    = (field_word == ~crc_q);
  assign idle      = (state_q == ST_IDLE);
  assign in_frame  = (state_q == ST_BODY);
  assign remain    = remain_q;

  // Descriptor of the candidate accepted now
  always_comb begin
    accept_desc              = '0;
    accept_desc.seq          = header.seq;
    accept_desc.first        = header.first;
    accept_desc.last         = header.last;
    accept_desc.bank         = header.bank;
    accept_desc.count        = header.count;
    accept_desc.miss         = (accept_hunt && ref_known) ? seq_miss : '0;
    accept_desc.miss_unknown = accept_hunt && !ref_known;
  end

  assign frame_desc = frame_q;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= START_HUNTING ? ST_HUNT : ST_IDLE;
      fresh_q <= '0;
    end else begin
      state_q <= state_d;
      fresh_q <= fresh_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remain_q   <= '0;
      crc_q      <= '0;
      next_seq_q <= '0;
      frame_q    <= '0;
    end else if (beat_valid) begin
      if (accept) begin
        remain_q   <= body_beats;
        crc_q      <= header_crc;
        next_seq_q <= header.seq + SW_SEQ_W'(1'b1);
        frame_q    <= accept_desc;
      end else if (state_q == ST_BODY) begin
        remain_q <= remain_q - BODY_W'(1'b1);
        if (!in_crc) crc_q <= crc_next;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_cmd_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {cmd_idle, cmd_shadow, cmd_boundary, cmd_hunt}
  ));
  a_body_has_beats :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == ST_BODY |-> remain_q != '0);
  a_body_covers_crc :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_valid && accept |-> body_beats >= BODY_W'(WORD_BEATS));
  a_accept_from_search :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept |-> beat_valid && state_q inside {ST_HUNT, ST_BOUNDARY});
  a_hunt_from_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_hunt |-> state_q == ST_BOUNDARY && !accept);
  a_end_in_body :
  assert property (@(posedge clk) disable iff (!rst_n) frame_end |-> state_q == ST_BODY);
`endif

endmodule
