// Fixed GF(2^M) linear map, sum of input bits times constant powers of alpha
module psb_bchdec_gf_map #(
    parameter  int     M          = psb_pkg::BCH_M,
    parameter  int     FIELD_POLY = psb_pkg::BCH_FIELD_POLY,
    parameter  int     K          = 1,
    parameter  int     IN_W       = M,
    parameter  longint BASE       = 0,
    parameter  longint STEP       = 0,
    parameter  longint BIT_STEP   = 1,
    localparam int     IN_BITS    = K * IN_W
) (
    input  logic [IN_BITS-1:0] i_value,
    output logic [      M-1:0] o_value
);

  // Bit b of element k weighs alpha^(BASE + STEP*k + BIT_STEP*b). A plain
  // multiply by alpha^BASE is K = 1, and squaring a times is BIT_STEP = 2^a.
  typedef logic [M-1:0][IN_BITS-1:0] rows_t;

  function automatic rows_t row_masks();
    rows_t rows;
    psb_gf_pkg::gf_t column;
    rows = '0;
    for (int k = 0; k < K; k++) begin
      column = psb_gf_pkg::gf_alpha_pow(BASE + STEP * longint'(k), M, FIELD_POLY);
      for (int b = 0; b < IN_W; b++) begin
        for (int m = 0; m < M; m++) rows[m][k*IN_W+b] = column[m];
        if (BIT_STEP == 1) begin
          column = psb_gf_pkg::gf_mul_x(column, M, FIELD_POLY);
        end else begin
          column = psb_gf_pkg::gf_alpha_pow(
              BASE + STEP * longint'(k) + BIT_STEP * (longint'(b) + 1), M, FIELD_POLY);
        end
      end
    end
    return rows;
  endfunction

  localparam rows_t ROWS = row_masks();

  always_comb begin
    for (int m = 0; m < M; m++) o_value[m] = ^(i_value & ROWS[m]);
  end

`ifndef SYNTHESIS
  initial begin
    assert (M >= 2 && M <= psb_gf_pkg::MAX_M)
    else $fatal(1, "psb_bchdec_gf_map field degree out of range");
  end
`endif

endmodule
