// ============================================================================
// sw_crc32c_equiv.sv : CRC module against the bit-serial CRC-32C
// ============================================================================

module sw_crc32c_equiv #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    localparam int unsigned W = CFG.bus_width
) (
    input  logic [31:0] crc_in,
    input  logic [ W-1:0] beat,
    input  logic [31:0] word,
    output logic        beat_differs,
    output logic        word_differs
);

  import sw_pkg::*;

  logic [31:0] beat_crc;
  logic [31:0] word_crc;

  sw_crc32c #(
      .DATA_W(W)
  ) u_beat (
      .crc_in (crc_in),
      .data   (beat),
      .crc_out(beat_crc)
  );

  sw_crc32c #(
      .DATA_W(32)
  ) u_word (
      .crc_in (crc_in),
      .data   (word),
      .crc_out(word_crc)
  );

  assign beat_differs = |(beat_crc ^ sw_crc32c_step(crc_in, 32'(beat), W));
  assign word_differs = |(word_crc ^ sw_crc32c_step(crc_in, word, 32));

endmodule
