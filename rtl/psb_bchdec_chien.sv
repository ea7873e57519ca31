// P-parallel Chien search over the shortened positions of one codeword. We
// scan every stream bit, parity included, count the roots for the failure
// check, and keep one correction mask for each message beat that holds a
// root. The masks go into one of two result banks, so the readout can apply
// them to a codeword while the next one is searched, and a wrong root count
// is known before any beat leaves.
module psb_bchdec_chien #(
    parameter  int M              = psb_pkg::BCH_M,
    parameter  int T              = psb_pkg::BCH_T,
    parameter  int FIELD_POLY     = psb_pkg::BCH_FIELD_POLY,
    parameter  int BEAT_W         = 64,
    parameter  int P              = 32,
    parameter  int LONG_MSG_BITS  = psb_pkg::CHUNK_MSG_BITS,
    parameter  int SHORT_MSG_BITS = psb_pkg::TRAILER_MSG_BITS,
    parameter  int PARITY_BITS    = psb_pkg::BCH_PARITY_BITS,
    localparam int DEG_W          = $clog2(T + 1),
    localparam int ENTRY_W        = $clog2(T + 1),
    localparam int INDEX_W        = (T > 1) ? $clog2(T) : 1,
    localparam int LONG_MSG_BEATS = LONG_MSG_BITS / BEAT_W,
    localparam int MSG_IDX_W      = (LONG_MSG_BEATS > 1) ? $clog2(LONG_MSG_BEATS) : 1
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_lam_valid,
    output logic                 o_lam_ready,
    input  logic [  (T+1)*M-1:0] i_lam,
    input  logic [    DEG_W-1:0] i_lam_deg,
    input  logic                 i_lam_fail,
    input  logic                 i_lam_zero,
    input  logic                 i_lam_short,
    output logic                 o_res_valid,
    output logic                 o_res_fail,
    output logic [          7:0] o_res_nerr,
    output logic                 o_res_short,
    output logic [  ENTRY_W-1:0] o_res_entries,
    input  logic [  INDEX_W-1:0] i_res_next_index,
    output logic [MSG_IDX_W-1:0] o_res_beat,
    output logic [   BEAT_W-1:0] o_res_mask,
    input  logic                 i_res_pop
);

  localparam int SUBS = BEAT_W / P;
  localparam int SUB_W = (SUBS > 1) ? $clog2(SUBS) : 1;
  localparam int LONG_BITS = LONG_MSG_BITS + PARITY_BITS;
  localparam int SHORT_BITS = SHORT_MSG_BITS + PARITY_BITS;
  localparam int LONG_TOTAL = (LONG_BITS + BEAT_W - 1) / BEAT_W * BEAT_W;
  localparam int SHORT_TOTAL = (SHORT_BITS + BEAT_W - 1) / BEAT_W * BEAT_W;
  localparam int LONG_CYCLES = (LONG_BITS + P - 1) / P;
  localparam int SHORT_CYCLES = (SHORT_BITS + P - 1) / P;
  localparam int LONG_LAST_LANES = LONG_BITS - (LONG_CYCLES - 1) * P;
  localparam int SHORT_LAST_LANES = SHORT_BITS - (SHORT_CYCLES - 1) * P;
  localparam int SHORT_MSG_BEATS = SHORT_MSG_BITS / BEAT_W;
  localparam int CYCLE_W = $clog2(LONG_CYCLES);
  localparam int BEAT_IDX_W = $clog2((LONG_CYCLES + SUBS - 1) / SUBS);
  localparam int COUNT_W = $clog2(T + 2);
  localparam int POP_W = $clog2(P + 1);

  // Search stage
  logic                  run_r;
  logic                  run_nxt;
  logic                  skip_r;
  logic                  short_r;
  logic [     DEG_W-1:0] deg_r;
  logic                  fail_r;
  logic [   CYCLE_W-1:0] cycle_r;
  logic [   CYCLE_W-1:0] cycle_nxt;
  logic [     SUB_W-1:0] sub_r;
  logic [     SUB_W-1:0] sub_nxt;
  logic [BEAT_IDX_W-1:0] beat_r;
  logic [BEAT_IDX_W-1:0] beat_nxt;
  logic                  last_cycle;
  logic                  load;
  logic [         M-1:0] lam0_r;
  logic [         M-1:0] term_r         [1:T];
  logic [         M-1:0] term_step      [1:T];
  logic [         M-1:0] term_long      [1:T];
  logic [         M-1:0] term_short     [1:T];
  logic [       T*M-1:0] terms;
  logic [         M-1:0] lane_sum       [  P];
  logic [         P-1:0] lane_ok;
  logic [         P-1:0] roots;

  // Tally stage
  logic                  tally_valid_r;
  logic [         P-1:0] tally_roots_r;
  logic [     SUB_W-1:0] tally_sub_r;
  logic [ MSG_IDX_W-1:0] tally_beat_r;
  logic                  tally_msg_r;
  logic                  tally_last_r;
  logic [     DEG_W-1:0] tally_deg_r;
  logic                  tally_fail_r;
  logic                  tally_short_r;
  logic [    BEAT_W-1:0] mask_r;
  logic [    BEAT_W-1:0] mask_nxt;
  logic [   COUNT_W-1:0] count_r;
  logic [   COUNT_W-1:0] count_nxt;
  logic [   ENTRY_W-1:0] entries_r;
  logic [   ENTRY_W-1:0] entries_nxt;
  logic [     POP_W-1:0] found;
  logic                  beat_end;
  logic                  write_entry;
  logic                  finish;
  logic                  finish_fail;

  // Result banks
  logic [ MSG_IDX_W-1:0] bank_beat_r    [  2] [T];
  logic [    BEAT_W-1:0] bank_mask_r    [  2] [T];
  logic [           1:0] bank_valid_r;
  logic [           1:0] bank_valid_nxt;
  logic                  bank_fail_r    [  2];
  logic [           7:0] bank_nerr_r    [  2];
  logic                  bank_short_r   [  2];
  logic [   ENTRY_W-1:0] bank_entries_r [  2];
  logic                  write_bank_r;
  logic                  read_bank_r;
  logic                  read_bank_nxt;
  logic [ MSG_IDX_W-1:0] res_beat_r;
  logic [    BEAT_W-1:0] res_mask_r;
  logic [           1:0] reserved_r;
  logic [           1:0] reserved_nxt;

  // Search sequencing. The next locator loads in the last cycle of the
  // current one, so back-to-back codewords cost no idle cycle.
  assign last_cycle = skip_r || (cycle_r == CYCLE_W'(short_r ? SHORT_CYCLES - 1 : LONG_CYCLES - 1));
  assign o_lam_ready = (reserved_r != 2'd2) && (!run_r || last_cycle);
  assign load = i_lam_valid && o_lam_ready;

  always_comb begin
    run_nxt   = run_r;
    cycle_nxt = cycle_r;
    sub_nxt   = sub_r;
    beat_nxt  = beat_r;
    if (run_r) begin
      if (last_cycle) run_nxt = 1'b0;
      cycle_nxt = cycle_r + 1'b1;
      if (sub_r == SUB_W'(SUBS - 1)) begin
        sub_nxt  = '0;
        beat_nxt = beat_r + 1'b1;
      end else begin
        sub_nxt = sub_r + 1'b1;
      end
    end
    if (load) begin
      run_nxt   = 1'b1;
      cycle_nxt = '0;
      sub_nxt   = '0;
      beat_nxt  = '0;
    end
  end

  // Locator terms Lambda_i alpha^(i k), with alpha^k the point of lane 0 in
  // this cycle. Stream bit s is in error when Lambda(alpha^(s + 1 - B)) is
  // zero, B being the codeword bits in whole beats, because the syndromes
  // keep the pad.
  for (genvar i = 1; i <= T; i++) begin : g_term
    psb_bchdec_gf_map #(
        .M         (M),
        .FIELD_POLY(FIELD_POLY),
        .BASE      (longint'(i) * (1 - longint'(LONG_TOTAL)))
    ) u_load_long (
        .i_value(i_lam[i*M+:M]),
        .o_value(term_long[i])
    );

    psb_bchdec_gf_map #(
        .M         (M),
        .FIELD_POLY(FIELD_POLY),
        .BASE      (longint'(i) * (1 - longint'(SHORT_TOTAL)))
    ) u_load_short (
        .i_value(i_lam[i*M+:M]),
        .o_value(term_short[i])
    );

    psb_bchdec_gf_map #(
        .M         (M),
        .FIELD_POLY(FIELD_POLY),
        .BASE      (longint'(i) * P)
    ) u_step (
        .i_value(term_r[i]),
        .o_value(term_step[i])
    );

    assign terms[(i-1)*M+:M] = term_r[i];

    always_ff @(posedge i_clk) begin
      if (load) term_r[i] <= i_lam_short ? term_short[i] : term_long[i];
      else if (run_r) term_r[i] <= term_step[i];
    end
  end

  // Lanes, Lambda(alpha^(k+p)) = Lambda_0 + sum of term_i alpha^(i p)
  for (genvar p = 0; p < P; p++) begin : g_lane
    psb_bchdec_gf_map #(
        .M         (M),
        .FIELD_POLY(FIELD_POLY),
        .K         (T),
        .IN_W      (M),
        .BASE      (p),
        .STEP      (p)
    ) u_lane (
        .i_value(terms),
        .o_value(lane_sum[p])
    );

    assign lane_ok[p] = !last_cycle || !run_r ||
        (p < (short_r ? SHORT_LAST_LANES : LONG_LAST_LANES));
    assign roots[p] = run_r && !skip_r && lane_ok[p] && (lane_sum[p] == lam0_r);
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      lam0_r  <= i_lam[0+:M];
      skip_r  <= i_lam_zero || i_lam_fail;
      short_r <= i_lam_short;
      deg_r   <= i_lam_deg;
      fail_r  <= i_lam_fail;
    end
  end

  // Tally pipeline register
  always_ff @(posedge i_clk) begin
    tally_roots_r <= roots;
    tally_sub_r   <= sub_r;
    tally_beat_r  <= beat_r[MSG_IDX_W-1:0];
    tally_msg_r   <= !skip_r && (beat_r < BEAT_IDX_W'(short_r ? SHORT_MSG_BEATS : LONG_MSG_BEATS));
    tally_last_r  <= last_cycle;
    tally_deg_r   <= deg_r;
    tally_fail_r  <= fail_r;
    tally_short_r <= short_r;
  end

  // Root count
  always_comb begin
    logic [POP_W-1:0] group;
    found = '0;
    for (int base = 0; base < P; base += 8) begin
      group = '0;
      for (int p = base; p < base + 8 && p < P; p++) group = group + POP_W'(tally_roots_r[p]);
      found = found + group;
    end
  end

  // Beat masks, one list entry per message beat that holds a root
  assign beat_end = (tally_sub_r == SUB_W'(SUBS - 1));

  always_comb begin
    mask_nxt = mask_r;
    if (tally_msg_r) begin
      for (int q = 0; q < SUBS; q++) begin
        if (tally_sub_r == SUB_W'(q)) mask_nxt[q*P+:P] = mask_r[q*P+:P] | tally_roots_r;
      end
    end
  end

  assign write_entry = tally_valid_r && tally_msg_r && beat_end && (mask_nxt != '0);
  assign finish = tally_valid_r && tally_last_r;

  always_comb begin
    count_nxt   = count_r;
    entries_nxt = entries_r;
    if (tally_valid_r) begin
      // A locator of degree d has at most d roots, so the count stays within
      // t. It saturates anyway so that a fault can never wrap it to a match.
      if (32'(count_r) + 32'(found) > T) count_nxt = COUNT_W'(T + 1);
      else count_nxt = count_r + COUNT_W'(found);
      if (write_entry && 32'(entries_r) < T) entries_nxt = entries_r + 1'b1;
    end
  end

  assign finish_fail = tally_fail_r || (32'(count_nxt) != 32'(tally_deg_r));

  always_ff @(posedge i_clk) begin
    if (write_entry && 32'(entries_r) < T) begin
      bank_beat_r[write_bank_r][entries_r[INDEX_W-1:0]] <= tally_beat_r;
      bank_mask_r[write_bank_r][entries_r[INDEX_W-1:0]] <= mask_nxt;
    end
    if (finish) begin
      bank_fail_r[write_bank_r]    <= finish_fail;
      bank_nerr_r[write_bank_r]    <= finish_fail ? 8'd0 : 8'(count_nxt);
      bank_short_r[write_bank_r]   <= tally_short_r;
      bank_entries_r[write_bank_r] <= entries_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r    <= '0;
      count_r   <= '0;
      entries_r <= '0;
    end else if (tally_valid_r) begin
      mask_r    <= (beat_end || tally_last_r) ? '0 : mask_nxt;
      count_r   <= tally_last_r ? '0 : count_nxt;
      entries_r <= tally_last_r ? '0 : entries_nxt;
    end
  end

  // Bank hand-off to the readout
  always_comb begin
    bank_valid_nxt = bank_valid_r;
    if (i_res_pop) bank_valid_nxt[read_bank_r] = 1'b0;
    if (finish) bank_valid_nxt[write_bank_r] = 1'b1;
    reserved_nxt = reserved_r + 2'(load) - 2'(i_res_pop);
  end

  assign read_bank_nxt = read_bank_r ^ i_res_pop;

  assign o_res_valid = bank_valid_r[read_bank_r];
  assign o_res_fail = bank_fail_r[read_bank_r];
  assign o_res_nerr = bank_nerr_r[read_bank_r];
  assign o_res_short = bank_short_r[read_bank_r];
  assign o_res_entries = bank_entries_r[read_bank_r];

  // Current list entry. We fetch it a cycle ahead from the bank and index
  // that the readout will hold next, so the entry mux sits between the
  // ports and a flop instead of between two ports. The copy is reloaded every
  // cycle, which also picks up entries that the search wrote into a bank
  // before the bank turned valid.
  always_ff @(posedge i_clk) begin
    res_beat_r <= bank_beat_r[read_bank_nxt][i_res_next_index];
    res_mask_r <= bank_mask_r[read_bank_nxt][i_res_next_index];
  end

  assign o_res_beat = res_beat_r;
  assign o_res_mask = res_mask_r;

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r         <= 1'b0;
      cycle_r       <= '0;
      sub_r         <= '0;
      beat_r        <= '0;
      tally_valid_r <= 1'b0;
      bank_valid_r  <= '0;
      write_bank_r  <= 1'b0;
      read_bank_r   <= 1'b0;
      reserved_r    <= '0;
    end else begin
      run_r         <= run_nxt;
      cycle_r       <= cycle_nxt;
      sub_r         <= sub_nxt;
      beat_r        <= beat_nxt;
      tally_valid_r <= run_r;
      bank_valid_r  <= bank_valid_nxt;
      write_bank_r  <= write_bank_r ^ finish;
      read_bank_r   <= read_bank_nxt;
      reserved_r    <= reserved_nxt;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (BEAT_W % P == 0 && LONG_BITS < (1 << M))
    else $fatal(1, "psb_bchdec_chien parameters out of range");
  end

  property p_reserved_bound;
    @(posedge i_clk) disable iff (!i_rst_n) reserved_r <= 2'd2;
  endproperty
  a_reserved_bound :
  assert property (p_reserved_bound)
  else $error("psb_bchdec_chien more codewords than result banks");

  property p_no_bank_overwrite;
    @(posedge i_clk) disable iff (!i_rst_n) finish |-> !bank_valid_r[write_bank_r];
  endproperty
  a_no_bank_overwrite :
  assert property (p_no_bank_overwrite)
  else $error("psb_bchdec_chien result bank overwritten before readout");

  property p_pop_valid;
    @(posedge i_clk) disable iff (!i_rst_n) i_res_pop |-> o_res_valid;
  endproperty
  a_pop_valid :
  assert property (p_pop_valid)
  else $error("psb_bchdec_chien result popped while empty");

  // A polynomial of degree d has at most d roots, so neither can overflow
  property p_count_bound;
    @(posedge i_clk) disable iff (!i_rst_n) finish |-> (32'(count_nxt) <= 32'(tally_deg_r)) || tally_fail_r;
  endproperty
  a_count_bound :
  assert property (p_count_bound)
  else $error("psb_bchdec_chien more roots than the locator degree");

  // A bank only takes entries while it is not valid and never in the cycle
  // of its finish, so the copy fetched a cycle ahead is never older than the
  // bank it is read from.
  property p_write_before_valid;
    @(posedge i_clk) disable iff (!i_rst_n) write_entry |-> !bank_valid_r[write_bank_r] && !finish;
  endproperty
  a_write_before_valid :
  assert property (p_write_before_valid)
  else $error("psb_bchdec_chien entry written into a bank that is valid or finishing");

  // The copy must equal a direct read at the index the readout holds now
  logic [INDEX_W-1:0] held_index_r;

  always_ff @(posedge i_clk) held_index_r <= i_res_next_index;

  property p_entry_current;
    @(posedge i_clk) disable iff (!i_rst_n) o_res_valid |->
        (o_res_beat == bank_beat_r[read_bank_r][held_index_r]) &&
        (o_res_mask == bank_mask_r[read_bank_r][held_index_r]);
  endproperty
  a_entry_current :
  assert property (p_entry_current)
  else $error("psb_bchdec_chien registered list entry differs from its bank");

  property p_entry_room;
    @(posedge i_clk) disable iff (!i_rst_n) write_entry |-> (32'(entries_r) < T);
  endproperty
  a_entry_room :
  assert property (p_entry_room)
  else $error("psb_bchdec_chien correction list overflow");
`endif

endmodule
