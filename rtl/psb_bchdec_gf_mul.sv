// General GF(2^M) multiplier, polynomial product then constant reduction
module psb_bchdec_gf_mul #(
    parameter int M          = psb_pkg::BCH_M,
    parameter int FIELD_POLY = psb_pkg::BCH_FIELD_POLY
) (
    input  logic [M-1:0] i_a,
    input  logic [M-1:0] i_b,
    output logic [M-1:0] o_product
);

  localparam int PRODUCT_W = 2 * M - 1;

  typedef logic [M-1:0][PRODUCT_W-1:0] rows_t;

  // Row m marks the powers x^k whose reduction has bit m set
  function automatic rows_t reduction_rows();
    rows_t rows;
    psb_gf_pkg::gf_t power;
    rows  = '0;
    power = psb_gf_pkg::gf_t'(1);
    for (int k = 0; k < PRODUCT_W; k++) begin
      for (int m = 0; m < M; m++) rows[m][k] = power[m];
      power = psb_gf_pkg::gf_mul_x(power, M, FIELD_POLY);
    end
    return rows;
  endfunction

  localparam rows_t ROWS = reduction_rows();

  logic [PRODUCT_W-1:0] product_poly;
  logic [        M-1:0] terms;

  // Carry-less product
  always_comb begin
    for (int k = 0; k < PRODUCT_W; k++) begin
      terms = '0;
      for (int i = 0; i < M; i++) begin
        if (k - i >= 0 && k - i < M) terms[i] = i_a[i] & i_b[k-i];
      end
      product_poly[k] = ^terms;
    end
  end

  // Reduction
  always_comb begin
    for (int m = 0; m < M; m++) o_product[m] = ^(product_poly & ROWS[m]);
  end

`ifndef SYNTHESIS
  initial begin
    assert (M >= 2 && M <= psb_gf_pkg::MAX_M)
    else $fatal(1, "psb_bchdec_gf_mul field degree out of range");
  end
`endif

endmodule
