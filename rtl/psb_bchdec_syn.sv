// Decoder front end. It takes codeword beats, writes the message beats to a
// chunk slot and folds P bits a cycle into the odd syndromes by Horner's rule
// (A Hardware Analysis of the Fundamental Iterative Algorithm for Decoding a
// (17,9) Binary BCH Code, Chapter II, The Berlekamp-Massey Algorithm). Pad
// bits are zeroed but kept in the polynomial, so stream bit s is the
// coefficient of x^(B-1-s) for a codeword of B bits in whole beats, and the
// Chien search numbers positions the same way.
module psb_bchdec_syn #(
    parameter  int M              = psb_pkg::BCH_M,
    parameter  int T              = psb_pkg::BCH_T,
    parameter  int FIELD_POLY     = psb_pkg::BCH_FIELD_POLY,
    parameter  int BEAT_W         = 64,
    parameter  int P              = 32,
    parameter  int LONG_MSG_BITS  = psb_pkg::CHUNK_MSG_BITS,
    parameter  int SHORT_MSG_BITS = psb_pkg::TRAILER_MSG_BITS,
    parameter  int PARITY_BITS    = psb_pkg::BCH_PARITY_BITS,
    parameter  int SLOTS          = 3,
    localparam int SLOT_W         = $clog2(SLOTS),
    localparam int LONG_MSG_BEATS = LONG_MSG_BITS / BEAT_W,
    localparam int MSG_IDX_W      = (LONG_MSG_BEATS > 1) ? $clog2(LONG_MSG_BEATS) : 1,
    localparam int ADDR_W         = SLOT_W + MSG_IDX_W
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_cw_valid,
    output logic              o_cw_ready,
    input  logic [BEAT_W-1:0] i_cw_data,
    input  logic              i_cw_last,
    input  logic              i_cw_short,
    input  logic              i_slot_free,
    output logic              o_slot_take,
    output logic              o_buf_we,
    output logic [ADDR_W-1:0] o_buf_waddr,
    output logic [BEAT_W-1:0] o_buf_wdata,
    output logic              o_syn_valid,
    input  logic              i_syn_ready,
    output logic [   T*M-1:0] o_syn,
    output logic              o_syn_short
);

  localparam int SUBS = BEAT_W / P;
  localparam int SUB_W = (SUBS > 1) ? $clog2(SUBS) : 1;
  localparam int LONG_BITS = LONG_MSG_BITS + PARITY_BITS;
  localparam int SHORT_BITS = SHORT_MSG_BITS + PARITY_BITS;
  localparam int LONG_BEATS = (LONG_BITS + BEAT_W - 1) / BEAT_W;
  localparam int SHORT_BEATS = (SHORT_BITS + BEAT_W - 1) / BEAT_W;
  localparam int SHORT_MSG_BEATS = SHORT_MSG_BITS / BEAT_W;
  localparam int BEAT_IDX_W = $clog2(LONG_BEATS);

  function automatic logic [BEAT_W-1:0] low_mask(int width);
    logic [BEAT_W-1:0] mask;
    for (int i = 0; i < BEAT_W; i++) mask[i] = (i < width);
    return mask;
  endfunction

  localparam logic [BEAT_W-1:0] LONG_TAIL_MASK = low_mask(LONG_BITS - (LONG_BEATS - 1) * BEAT_W);
  localparam logic [BEAT_W-1:0] SHORT_TAIL_MASK = low_mask(SHORT_BITS - (SHORT_BEATS - 1) * BEAT_W);

  // Codeword position of the next beat in
  logic [BEAT_IDX_W-1:0] in_beat_r;
  logic [BEAT_IDX_W-1:0] in_beat_nxt;
  logic                  in_short_r;
  logic [    SLOT_W-1:0] slot_r;
  logic [    SLOT_W-1:0] slot_nxt;
  logic                  cur_short;
  logic                  cur_last;
  logic                  cur_msg;
  logic                  accept;

  // Beat being folded in
  logic                  beat_valid_r;
  logic                  beat_valid_nxt;
  logic [    BEAT_W-1:0] beat_r;
  logic                  beat_first_r;
  logic                  beat_last_r;
  logic                  beat_short_r;
  logic [     SUB_W-1:0] sub_r;
  logic [     SUB_W-1:0] sub_nxt;
  logic                  final_step;
  logic                  step;
  logic                  consume;
  logic [         P-1:0] bits;

  // Syndromes
  logic [         M-1:0] acc_r          [T];
  logic [         M-1:0] acc_in         [T];
  logic [         M-1:0] acc_shift      [T];
  logic [         M-1:0] acc_bits       [T];
  logic [         M-1:0] acc_nxt        [T];
  logic                  syn_valid_r;
  logic                  syn_valid_nxt;
  logic [       T*M-1:0] syn_r;
  logic                  syn_short_r;

  // Input side
  assign cur_short = (in_beat_r == '0) ? i_cw_short : in_short_r;
  assign cur_last = (in_beat_r == BEAT_IDX_W'(cur_short ? SHORT_BEATS - 1 : LONG_BEATS - 1));
  assign cur_msg = (in_beat_r < BEAT_IDX_W'(cur_short ? SHORT_MSG_BEATS : LONG_MSG_BEATS));

  assign final_step = (sub_r == SUB_W'(SUBS - 1)) && beat_last_r;
  assign step = beat_valid_r && !(final_step && syn_valid_r && !i_syn_ready);
  assign consume = step && (sub_r == SUB_W'(SUBS - 1));

  // Ready is gated with i_rst_n so that no beat is taken in a reset cycle
  assign o_cw_ready = i_rst_n && (!beat_valid_r || consume) && (in_beat_r != '0 || i_slot_free);
  assign accept = i_cw_valid && o_cw_ready;

  assign o_slot_take = accept && (in_beat_r == '0);
  assign o_buf_we = accept && cur_msg;
  assign o_buf_waddr = {slot_r, in_beat_r[MSG_IDX_W-1:0]};
  assign o_buf_wdata = i_cw_data;

  always_comb begin
    in_beat_nxt = in_beat_r;
    slot_nxt = slot_r;
    if (accept) begin
      in_beat_nxt = cur_last ? '0 : in_beat_r + 1'b1;
      if (cur_last) slot_nxt = (slot_r == SLOT_W'(SLOTS - 1)) ? '0 : slot_r + 1'b1;
    end
  end

  // Beat register
  always_comb begin
    beat_valid_nxt = beat_valid_r;
    sub_nxt = sub_r;
    if (step) sub_nxt = consume ? '0 : sub_r + 1'b1;
    if (consume) beat_valid_nxt = 1'b0;
    if (accept) beat_valid_nxt = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      beat_r <= i_cw_data & (cur_last ? (cur_short ? SHORT_TAIL_MASK : LONG_TAIL_MASK) : '1);
      beat_first_r <= (in_beat_r == '0);
      beat_last_r <= cur_last;
      beat_short_r <= cur_short;
      in_short_r <= cur_short;
    end
  end

  // Horner step, S_j = S_j alpha^(jP) + sum of bit i times alpha^(j(P-1-i))
  always_comb begin
    bits = '0;
    for (int q = 0; q < SUBS; q++) begin
      if (sub_r == SUB_W'(q)) bits = beat_r[q*P+:P];
    end
  end

  for (genvar j = 0; j < T; j++) begin : g_odd
    localparam longint POWER = 2 * j + 1;

    assign acc_in[j] = (beat_first_r && sub_r == '0) ? '0 : acc_r[j];

    psb_bchdec_gf_map #(
        .M         (M),
        .FIELD_POLY(FIELD_POLY),
        .K         (1),
        .IN_W      (M),
        .BASE      (POWER * P),
        .STEP      (0),
        .BIT_STEP  (1)
    ) u_shift (
        .i_value(acc_in[j]),
        .o_value(acc_shift[j])
    );

    psb_bchdec_gf_map #(
        .M         (M),
        .FIELD_POLY(FIELD_POLY),
        .K         (P),
        .IN_W      (1),
        .BASE      (POWER * (longint'(P) - 1)),
        .STEP      (-POWER),
        .BIT_STEP  (1)
    ) u_bits (
        .i_value(bits),
        .o_value(acc_bits[j])
    );

    assign acc_nxt[j] = acc_shift[j] ^ acc_bits[j];

    always_ff @(posedge i_clk) begin
      if (step) acc_r[j] <= acc_nxt[j];
      if (step && final_step) syn_r[j*M+:M] <= acc_nxt[j];
    end
  end

  // Hand-off to Berlekamp-Massey
  always_comb begin
    syn_valid_nxt = syn_valid_r;
    if (o_syn_valid && i_syn_ready) syn_valid_nxt = 1'b0;
    if (step && final_step) syn_valid_nxt = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (step && final_step) syn_short_r <= beat_short_r;
  end

  assign o_syn_valid = syn_valid_r;
  assign o_syn = syn_r;
  assign o_syn_short = syn_short_r;

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_beat_r    <= '0;
      slot_r       <= '0;
      beat_valid_r <= 1'b0;
      sub_r        <= '0;
      syn_valid_r  <= 1'b0;
    end else begin
      in_beat_r    <= in_beat_nxt;
      slot_r       <= slot_nxt;
      beat_valid_r <= beat_valid_nxt;
      sub_r        <= sub_nxt;
      syn_valid_r  <= syn_valid_nxt;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (BEAT_W % P == 0 && LONG_MSG_BITS % BEAT_W == 0 && SHORT_MSG_BITS % BEAT_W == 0)
    else $fatal(1, "psb_bchdec_syn needs whole beats and whole sub-beats");
    assert (SHORT_MSG_BITS <= LONG_MSG_BITS && LONG_BITS < (1 << M))
    else $fatal(1, "psb_bchdec_syn codeword lengths out of range");
  end

  // Framing follows the length that i_cw_short selects
  property p_last_matches_length;
    @(posedge i_clk) disable iff (!i_rst_n) accept |-> (i_cw_last == cur_last);
  endproperty
  a_last_matches_length :
  assert property (p_last_matches_length)
  else $error("psb_bchdec_syn i_cw_last disagrees with the codeword length");

  property p_short_held;
    @(posedge i_clk) disable iff (!i_rst_n) accept && (in_beat_r != '0) |-> (i_cw_short == in_short_r);
  endproperty
  a_short_held :
  assert property (p_short_held)
  else $error("psb_bchdec_syn i_cw_short changed inside a codeword");

  property p_input_held;
    @(posedge i_clk) disable iff (!i_rst_n) i_cw_valid && !o_cw_ready |=> i_cw_valid && $stable(
        {i_cw_data, i_cw_last, i_cw_short}
    );
  endproperty
  a_input_held :
  assert property (p_input_held)
  else $error("psb_bchdec_syn input beat dropped or changed while stalled");

  property p_syn_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_syn_valid && !i_syn_ready |=> o_syn_valid && $stable(
        {o_syn, o_syn_short}
    );
  endproperty
  a_syn_held :
  assert property (p_syn_held)
  else $error("psb_bchdec_syn syndromes changed while stalled");

  property p_no_beat_overrun;
    @(posedge i_clk) disable iff (!i_rst_n) accept |-> (!beat_valid_r || consume);
  endproperty
  a_no_beat_overrun :
  assert property (p_no_beat_overrun)
  else $error("psb_bchdec_syn beat register overwritten");

  property p_slot_on_first_beat;
    @(posedge i_clk) disable iff (!i_rst_n) o_slot_take |-> i_slot_free;
  endproperty
  a_slot_on_first_beat :
  assert property (p_slot_on_first_beat)
  else $error("psb_bchdec_syn codeword started without a free chunk buffer");
`endif

endmodule
