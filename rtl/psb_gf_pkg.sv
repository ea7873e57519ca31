// Binary extension field arithmetic for the BCH encoder and decoder
package psb_gf_pkg;

  localparam int MAX_M = 16;
  localparam int MAX_PARITY = 256;

  typedef logic [MAX_M-1:0] gf_t;

  // Field elements are polynomial-basis vectors in the low m bits. The field
  // polynomial is given with its x^m term, for example 'h40A9 for
  // x^14 + x^7 + x^5 + x^3 + 1.

  function automatic gf_t gf_mul_x(gf_t a, int m, int poly);
    gf_t result;
    result = a << 1;
    if (result[m]) result = result ^ gf_t'(poly);
    return result;
  endfunction

  function automatic gf_t gf_mul(gf_t a, gf_t b, int m, int poly);
    gf_t result;
    gf_t shifted;
    result  = '0;
    shifted = a;
    for (int bit_index = 0; bit_index < m; bit_index++) begin
      if (b[bit_index]) result = result ^ shifted;
      shifted = gf_mul_x(shifted, m, poly);
    end
    return result;
  endfunction

  function automatic gf_t gf_sq(gf_t a, int m, int poly);
    return gf_mul(a, a, m, poly);
  endfunction

  // alpha^e with alpha = x, reduced modulo the group order
  function automatic gf_t gf_alpha_pow(longint e, int m, int poly);
    gf_t result;
    gf_t base;
    longint order;
    longint exponent;
    order    = (longint'(1) << m) - 1;
    exponent = e % order;
    if (exponent < 0) exponent = exponent + order;
    result = gf_t'(1);
    base   = gf_t'(2);
    while (exponent != 0) begin
      if (exponent[0]) result = gf_mul(result, base, m, poly);
      base     = gf_mul(base, base, m, poly);
      exponent = exponent >> 1;
    end
    return result;
  endfunction

  // Generator polynomial of the narrow-sense binary BCH code with designed
  // distance 2t+1. Bit i of the result is the coefficient of x^i. The
  // product of (x + alpha^j) runs over the union of the cyclotomic cosets of
  // 1, 3, ..., 2t-1, so every coefficient ends up in GF(2).
  function automatic logic [MAX_PARITY:0] bch_gen_poly(int m, int t, int poly);
    logic [MAX_PARITY:0] result;
    gf_t coeff[MAX_PARITY+1];
    int order;
    int degree;
    int conjugate;
    logic repeated;
    gf_t root;
    order = (1 << m) - 1;
    for (int index = 0; index <= MAX_PARITY; index++) coeff[index] = '0;
    coeff[0] = gf_t'(1);
    degree   = 0;
    for (int odd = 1; odd < 2 * t; odd += 2) begin
      // skip an exponent whose coset was already taken by a smaller odd one
      repeated  = 1'b0;
      conjugate = odd;
      for (int step = 1; step < m; step++) begin
        conjugate = (conjugate * 2) % order;
        if (conjugate < odd && conjugate[0]) repeated = 1'b1;
      end
      if (!repeated) begin
        conjugate = odd;
        for (int step = 0; step < m; step++) begin
          if (step == 0 || conjugate != odd) begin
            root = gf_alpha_pow(longint'(conjugate), m, poly);
            // multiply the running product by (x + root)
            for (int index = degree + 1; index > 0; index--) begin
              coeff[index] = coeff[index-1] ^ gf_mul(coeff[index], root, m, poly);
            end
            coeff[0] = gf_mul(coeff[0], root, m, poly);
            degree   = degree + 1;
          end
          conjugate = (conjugate * 2) % order;
          if (conjugate == odd) break;
        end
      end
    end
    result = '0;
    for (int index = 0; index <= degree; index++) result[index] = coeff[index][0];
    return result;
  endfunction

  // Degree of the generator polynomial, which is the parity length
  function automatic int bch_parity_bits(int m, int t, int poly);
    logic [MAX_PARITY:0] generator;
    int degree;
    generator = bch_gen_poly(m, t, poly);
    degree = 0;
    for (int index = 0; index <= MAX_PARITY; index++) begin
      if (generator[index]) degree = index;
    end
    return degree;
  endfunction

endpackage
