// Inversionless Berlekamp-Massey for the binary code (A Hardware Analysis of
// the Fundamental Iterative Algorithm for Decoding a (17,9) Binary BCH Code,
// Chapter II, The Berlekamp-Massey Algorithm). Instead of dividing by the
// stored discrepancy we scale Lambda(x) by it, and since S_2i = S_i^2 makes
// every even discrepancy zero we run only the t odd steps, two cycles each. A
// locator whose degree differs from the register length L is a failure.
module psb_bchdec_bm #(
    parameter  int M          = psb_pkg::BCH_M,
    parameter  int T          = psb_pkg::BCH_T,
    parameter  int FIELD_POLY = psb_pkg::BCH_FIELD_POLY,
    localparam int DEG_W      = $clog2(T + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_syn_valid,
    output logic               o_syn_ready,
    input  logic [    T*M-1:0] i_syn,
    input  logic               i_syn_short,
    output logic               o_lam_valid,
    input  logic               i_lam_ready,
    output logic [(T+1)*M-1:0] o_lam,
    output logic [  DEG_W-1:0] o_lam_deg,
    output logic               o_lam_fail,
    output logic               o_lam_zero,
    output logic               o_lam_short
);

  localparam int LEN_W = $clog2(2 * T);
  localparam int ITER_W = (T > 1) ? $clog2(T) : 1;
  localparam int QUEUE = 2 * T - 2;

  typedef enum logic [2:0] {
    ST_IDLE    = 3'd0,
    ST_DISCREP = 3'd1,
    ST_UPDATE  = 3'd2,
    ST_FINISH  = 3'd3,
    ST_DONE    = 3'd4
  } state_e;

  state_e              state_r;
  state_e              state_nxt;

  logic   [ITER_W-1:0] iter_r;
  logic   [ITER_W-1:0] iter_nxt;
  logic   [ LEN_W-1:0] len_r;
  logic   [ LEN_W-1:0] len_nxt;
  logic                load;
  logic                grow;

  // Lambda(x), the shifted correction term, and their scale factor
  logic   [     M-1:0] lam_r     [  T+1];
  logic   [     M-1:0] aux_r     [  T+1];
  logic   [     M-1:0] gamma_r;
  logic   [     M-1:0] delta_r;
  logic   [     M-1:0] delta_nxt;

  // Syndrome window S_(2r+1-i) and the syndromes still to come
  logic   [     M-1:0] syndrome  [  2*T];
  logic   [     M-1:0] window_r  [  T+1];
  logic   [     M-1:0] queue_r   [QUEUE];
  logic                syn_zero;

  // Multipliers, shared between the two cycles of an iteration
  logic   [     M-1:0] mul_lam_b [  T+1];
  logic   [     M-1:0] mul_lam   [  T+1];
  logic   [     M-1:0] mul_aux   [  T+1];

  logic   [ DEG_W-1:0] deg_r;
  logic   [ DEG_W-1:0] deg_nxt;
  logic                fail_r;
  logic                zero_r;
  logic                short_r;

  assign o_syn_ready = (state_r == ST_IDLE);
  assign load = i_syn_valid && o_syn_ready;

  // Full syndrome list S_1 .. S_(2t-1)
  for (genvar e = 1; e < 2 * T; e++) begin : g_syndrome
    if (e % 2 == 1) begin : g_odd
      assign syndrome[e] = i_syn[(e-1)/2*M+:M];
    end else begin : g_even
      localparam int SQUARINGS = $clog2(e & -e);
      localparam int ODD = e >> SQUARINGS;

      psb_bchdec_gf_map #(
          .M         (M),
          .FIELD_POLY(FIELD_POLY),
          .K         (1),
          .IN_W      (M),
          .BASE      (0),
          .STEP      (0),
          .BIT_STEP  (longint'(1) << SQUARINGS)
      ) u_square (
          .i_value(i_syn[(ODD-1)/2*M+:M]),
          .o_value(syndrome[e])
      );
    end
  end
  assign syndrome[0] = '0;

  assign syn_zero = (i_syn == '0);

  // Multipliers
  for (genvar i = 0; i <= T; i++) begin : g_coeff
    assign mul_lam_b[i] = (state_r == ST_DISCREP) ? window_r[i] : gamma_r;

    psb_bchdec_gf_mul #(
        .M         (M),
        .FIELD_POLY(FIELD_POLY)
    ) u_mul_lam (
        .i_a      (lam_r[i]),
        .i_b      (mul_lam_b[i]),
        .o_product(mul_lam[i])
    );

    psb_bchdec_gf_mul #(
        .M         (M),
        .FIELD_POLY(FIELD_POLY)
    ) u_mul_aux (
        .i_a      (delta_r),
        .i_b      (aux_r[i]),
        .o_product(mul_aux[i])
    );
  end

  // Discrepancy over the t+1 products
  always_comb begin
    logic [T:0] column;
    for (int m = 0; m < M; m++) begin
      for (int i = 0; i <= T; i++) column[i] = mul_lam[i][m];
      delta_nxt[m] = ^column;
    end
  end

  assign grow = (delta_r != '0) && (32'(len_r) <= 32'(iter_r));

  // Sequencing
  always_comb begin
    state_nxt = state_r;
    iter_nxt  = iter_r;
    len_nxt   = len_r;
    case (state_r)
      ST_IDLE: begin
        if (load) begin
          iter_nxt  = '0;
          len_nxt   = '0;
          state_nxt = syn_zero ? ST_FINISH : ST_DISCREP;
        end
      end
      ST_DISCREP: state_nxt = ST_UPDATE;
      ST_UPDATE: begin
        if (grow) len_nxt = LEN_W'(2 * 32'(iter_r) + 1 - 32'(len_r));
        iter_nxt  = iter_r + 1'b1;
        state_nxt = (iter_r == ITER_W'(T - 1)) ? ST_FINISH : ST_DISCREP;
      end
      ST_FINISH: state_nxt = ST_DONE;
      ST_DONE: begin
        if (i_lam_ready) state_nxt = ST_IDLE;
      end
      default: state_nxt = ST_IDLE;
    endcase
  end

  // Lambda(x) and the correction term. At a length change the correction
  // term becomes x^2 Lambda(x), otherwise it moves up by x^2, one x for the
  // odd step and one for the even step we skip.
  always_ff @(posedge i_clk) begin
    if (load) begin
      for (int i = 0; i <= T; i++) begin
        lam_r[i] <= (i == 0) ? M'(1) : '0;
        aux_r[i] <= (i == 1) ? M'(1) : '0;
      end
      gamma_r <= M'(1);
    end else if (state_r == ST_UPDATE) begin
      for (int i = 0; i <= T; i++) begin
        lam_r[i] <= mul_lam[i] ^ mul_aux[i];
        if (i < 2) aux_r[i] <= '0;
        else aux_r[i] <= grow ? lam_r[i-2] : aux_r[i-2];
      end
      if (grow) gamma_r <= delta_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_DISCREP) delta_r <= delta_nxt;
  end

  // Syndrome window moves two places an iteration
  always_ff @(posedge i_clk) begin
    if (load) begin
      for (int i = 0; i <= T; i++) window_r[i] <= (i == 0) ? syndrome[1] : '0;
      for (int k = 0; k < QUEUE; k++) queue_r[k] <= syndrome[k+2];
    end else if (state_r == ST_UPDATE) begin
      window_r[0] <= queue_r[1];
      window_r[1] <= queue_r[0];
      for (int i = 2; i <= T; i++) window_r[i] <= window_r[i-2];
      for (int k = 0; k < QUEUE; k++) queue_r[k] <= (k + 2 < QUEUE) ? queue_r[k+2] : '0;
    end
  end

  // Degree check
  always_comb begin
    deg_nxt = '0;
    for (int i = 1; i <= T; i++) begin
      if (lam_r[i] != '0) deg_nxt = DEG_W'(i);
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      zero_r  <= syn_zero;
      short_r <= i_syn_short;
    end
    if (state_r == ST_FINISH) begin
      deg_r  <= deg_nxt;
      fail_r <= (32'(deg_nxt) != 32'(len_r));
    end
  end

  always_comb begin
    for (int i = 0; i <= T; i++) o_lam[i*M+:M] = lam_r[i];
  end

  assign o_lam_valid = (state_r == ST_DONE);
  assign o_lam_deg   = deg_r;
  assign o_lam_fail  = fail_r;
  assign o_lam_zero  = zero_r;
  assign o_lam_short = short_r;

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      iter_r  <= '0;
      len_r   <= '0;
    end else begin
      state_r <= state_nxt;
      iter_r  <= iter_nxt;
      len_r   <= len_nxt;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (T >= 2)
    else $fatal(1, "psb_bchdec_bm needs t of at least 2");
  end

  property p_lam_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_lam_valid && !i_lam_ready |=> o_lam_valid && $stable(
        {o_lam, o_lam_deg, o_lam_fail, o_lam_zero, o_lam_short}
    );
  endproperty
  a_lam_held :
  assert property (p_lam_held)
  else $error("psb_bchdec_bm locator changed while stalled");

  // Lambda_0 only ever picks up nonzero factors
  property p_lam0_nonzero;
    @(posedge i_clk) disable iff (!i_rst_n) o_lam_valid |-> (lam_r[0] != '0);
  endproperty
  a_lam0_nonzero :
  assert property (p_lam0_nonzero)
  else $error("psb_bchdec_bm Lambda_0 is zero");

  property p_len_bound;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(len_r) < 2 * T;
  endproperty
  a_len_bound :
  assert property (p_len_bound)
  else $error("psb_bchdec_bm register length out of range");

  property p_zero_clean;
    @(posedge i_clk) disable iff (!i_rst_n) o_lam_valid && o_lam_zero |-> !o_lam_fail && (o_lam_deg == '0);
  endproperty
  a_zero_clean :
  assert property (p_zero_clean)
  else $error("psb_bchdec_bm zero syndromes gave a nontrivial locator");
`endif

endmodule
