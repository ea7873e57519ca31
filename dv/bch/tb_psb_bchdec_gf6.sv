// Exhaustive decoder check at GF(2^6), t = 2
`timescale 1ns / 1ps

module tb_psb_bchdec_gf6;

  tb_psb_bchdec #(
      .M(6),
      .T(2),
      .FIELD_POLY('h43),
      .BEAT_W(16),
      .P(8),
      .LONG_MSG_BITS(48),
      .SHORT_MSG_BITS(16),
      .PARITY_BITS(12),
      .CHUNK_CYCLES(0),
      .NAME("bchdec_gf6"),
      .VECTOR_FILE("dec_gf6.txt"),
      .GENERATOR_FILE("gen_poly_gf6.txt")
  ) bench ();

endmodule
