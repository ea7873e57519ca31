// Systematic BCH encoder that divides the message by g(x), W bits a cycle,
// taking beat bit 0 first as the highest-degree coefficient. After the last
// message beat the register holds the parity, and each parity shift moves the
// next W parity bits, in stream order, onto o_par_data. Shifting all parity
// beats out leaves the register at zero for the next codeword.
module psb_bch_enc #(
    parameter int M          = psb_pkg::BCH_M,
    parameter int T          = psb_pkg::BCH_T,
    parameter int FIELD_POLY = psb_pkg::BCH_FIELD_POLY,
    parameter int W          = psb_pkg::BEAT_W
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_msg_valid,
    input  logic [W-1:0] i_msg_data,
    input  logic         i_par_shift,
    output logic [W-1:0] o_par_data
);

  localparam int GEN_W = psb_gf_pkg::MAX_PARITY + 1;

  function automatic int poly_degree(logic [GEN_W-1:0] poly);
    int degree;
    degree = 0;
    for (int index = 0; index < GEN_W; index++) begin
      if (poly[index]) degree = index;
    end
    return degree;
  endfunction

  // Evaluate the generator once here because it is slow to elaborate.
  localparam logic [GEN_W-1:0] GENERATOR = psb_gf_pkg::bch_gen_poly(M, T, FIELD_POLY);
  localparam int PARITY_BITS = poly_degree(GENERATOR);
  localparam logic [PARITY_BITS-1:0] TAPS = GENERATOR[PARITY_BITS-1:0];

  // Column i is the remainder left by a single message bit at beat bit i on
  // a zero register. We store the transpose, one W-bit mask per remainder
  // bit, so every next-state bit is a plain XOR tree rather than W chained
  // LFSR steps, which synthesis does not rebalance well.
  function automatic logic [PARITY_BITS-1:0][W-1:0] feedback_masks();
    logic [PARITY_BITS-1:0][W-1:0] masks;
    logic [PARITY_BITS-1:0] state;
    for (int column = 0; column < W; column++) begin
      state = '0;
      for (int bit_index = 0; bit_index < W; bit_index++) begin
        state = (state << 1) ^ (TAPS & {PARITY_BITS{state[PARITY_BITS-1] ^ (bit_index == column)}});
      end
      for (int row = 0; row < PARITY_BITS; row++) begin
        masks[row][column] = state[row];
      end
    end
    return masks;
  endfunction

  localparam logic [PARITY_BITS-1:0][W-1:0] FEEDBACK_MASKS = feedback_masks();

  logic [PARITY_BITS-1:0] remainder_r;
  logic [PARITY_BITS-1:0] remainder_nxt;
  logic [PARITY_BITS-1:0] remainder_step;
  logic [PARITY_BITS-1:0] remainder_shift;
  logic [W-1:0] feedback;

  // one beat of the division
  // The register bits that leave the top during the beat line up with the
  // message bits as they appear on o_par_data, so they mix in one XOR.
  assign feedback = o_par_data ^ i_msg_data;
  assign remainder_shift = remainder_r << W;

  always_comb begin
    for (int row = 0; row < PARITY_BITS; row++) begin
      remainder_step[row] = remainder_shift[row] ^ (^(FEEDBACK_MASKS[row] & feedback));
    end
  end

  always_comb begin
    remainder_nxt = remainder_r;
    if (i_msg_valid) begin
      remainder_nxt = remainder_step;
    end else if (i_par_shift) begin
      remainder_nxt = remainder_shift;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      remainder_r <= '0;
    end else begin
      remainder_r <= remainder_nxt;
    end
  end

  // highest degree first
  always_comb begin
    o_par_data = '0;
    for (int bit_index = 0; bit_index < W && bit_index < PARITY_BITS; bit_index++) begin
      o_par_data[bit_index] = remainder_r[PARITY_BITS-1-bit_index];
    end
  end

`ifndef SYNTHESIS
  initial
    assert (PARITY_BITS > 1 && PARITY_BITS <= psb_gf_pkg::MAX_PARITY)
    else $fatal(1, "psb_bch_enc parity length %0d out of range", PARITY_BITS);

  property p_msg_or_shift;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_msg_valid && i_par_shift);
  endproperty
  a_msg_or_shift :
  assert property (p_msg_or_shift)
  else $error("psb_bch_enc message beat and parity shift together");
`endif

endmodule
