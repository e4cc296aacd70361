// ============================================================================
// sw_frame_tracker.sv : framer tracker with its adopted record
// ============================================================================

module sw_frame_tracker #(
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
    input  logic                                   primary,
    input  logic                                   window_ok,
    input  sw_pkg::sw_header_t                     header,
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
    output logic               [       BODY_W-1:0] remain,
    output fdesc_t                                 record,
    output logic                                   record_gap
);

  import sw_pkg::*;

  // --------------------------------------------------------------------------
  // Delineation
  // --------------------------------------------------------------------------

  // The tracker in the second role checks each header against the HUNT
  // window as well as its own rule
  logic gated_header_ok;

  assign gated_header_ok = header_ok && (primary || window_ok);

  sw_delin #(
      .CFG          (CFG),
      .bank_t       (bank_t),
      .fdesc_t      (fdesc_t),
      .BODY_W       (BODY_W),
      .START_HUNTING(START_HUNTING)
  ) u_delin (
      .clk          (clk),
      .rst_n        (rst_n),
      .beat_valid   (beat_valid),
      .beat_data    (beat_data),
      .sync_match   (sync_match),
      .header_ok    (gated_header_ok),
      .header       (header),
      .header_crc   (header_crc),
      .body_beats   (body_beats),
      .bank         (bank),
      .seq_window   (seq_window),
      .ref_valid    (ref_valid),
      .seq_miss     (seq_miss),
      .seq_waived   (seq_waived),
      .pattern_open (pattern_open),
      .pattern_bank (pattern_bank),
      .cmd_idle     (cmd_idle),
      .cmd_shadow   (cmd_shadow),
      .cmd_boundary (cmd_boundary),
      .cmd_hunt     (cmd_hunt),
      .idle         (idle),
      .in_frame     (in_frame),
      .accept       (accept),
      .accept_hunt  (accept_hunt),
      .accept_desc  (accept_desc),
      .boundary_fail(boundary_fail),
      .header_reject(header_reject),
      .frame_desc   (frame_desc),
      .body_beat    (body_beat),
      .body_kind    (body_kind),
      .frame_end    (frame_end),
      .crc_ok       (crc_ok),
      .remain       (remain)
  );

  // --------------------------------------------------------------------------
  // Adopted record
  // --------------------------------------------------------------------------

  // The record is formed at the accept, which keeps it off the path through
  // the verdict. Its missing count runs from the reference frame, which does
  // not change before the adoption. The waiver is applied by the framer at
  // the adoption.
  fdesc_t record_d;
  fdesc_t record_q;

  always_comb begin
    record_d              = accept_desc;
    record_d.adopt        = 1'b1;
    record_d.miss         = ref_valid ? seq_miss : '0;
    record_d.miss_unknown = !ref_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_q <= '0;
    end else if (beat_valid && accept) begin
      record_q <= record_d;
    end
  end

  assign record     = record_q;
  assign record_gap = record_q.miss_unknown || (record_q.miss != '0);

endmodule
