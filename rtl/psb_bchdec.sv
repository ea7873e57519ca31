// BCH decoder for chunk and trailer codewords. The syndromes, Berlekamp-Massey,
// the Chien search and the readout each work on a different codeword while
// the messages wait in three chunk slots of one 1R1W buffer. The readout
// streams a slot out a beat a cycle and XORs in the correction masks that the
// Chien search left, or sends the beats untouched with o_msg_fail set when
// decoding failed.
module psb_bchdec #(
    parameter int M = psb_pkg::BCH_M,
    parameter int T = psb_pkg::BCH_T,
    parameter int FIELD_POLY = psb_pkg::BCH_FIELD_POLY,
    parameter int BEAT_W = 64,  // stream width
    parameter int P = 32,  // bits per cycle in syndromes and Chien search
    parameter int LONG_MSG_BITS = psb_pkg::CHUNK_MSG_BITS,  // 8192
    parameter int SHORT_MSG_BITS = psb_pkg::TRAILER_MSG_BITS  // 1024
) (
    input logic i_clk,
    input logic i_rst_n,
    // codeword in: message, parity, zero pad to whole beats
    input logic i_cw_valid,
    output logic o_cw_ready,
    input logic [BEAT_W-1:0] i_cw_data,
    input logic i_cw_last,
    input logic i_cw_short,  // held for the whole codeword: 1 = SHORT_MSG_BITS message
    // corrected message out
    output logic o_msg_valid,
    input logic i_msg_ready,
    output logic [BEAT_W-1:0] o_msg_data,
    output logic o_msg_last,
    output logic o_msg_fail,  // valid with o_msg_last
    output logic [7:0] o_msg_nerr  // bits corrected, valid with o_msg_last
);

  // Parity length is the sum of the cyclotomic coset sizes of 1, 3 .. 2t-1,
  // which is the degree of g(x). We count it here rather than call
  // psb_gf_pkg::bch_parity_bits, because building g(x) at elaboration takes
  // several seconds and about 3 GB in the Verilator front end.
  function automatic int parity_length();
    int   order;
    int   total;
    int   conjugate;
    int   size;
    logic repeated;
    order = (1 << M) - 1;
    total = 0;
    for (int odd = 1; odd < 2 * T; odd += 2) begin
      conjugate = odd;
      size = 0;
      repeated = 1'b0;
      for (int step = 0; step < M; step++) begin
        if (conjugate < odd) repeated = 1'b1;
        conjugate = (conjugate * 2) % order;
        size = size + 1;
        if (conjugate == odd) break;
      end
      if (!repeated) total = total + size;
    end
    return total;
  endfunction

  localparam int PARITY_BITS = parity_length();
  localparam int SLOTS = 3;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int LONG_MSG_BEATS = LONG_MSG_BITS / BEAT_W;
  localparam int SHORT_MSG_BEATS = SHORT_MSG_BITS / BEAT_W;
  localparam int MSG_IDX_W = (LONG_MSG_BEATS > 1) ? $clog2(LONG_MSG_BEATS) : 1;
  localparam int ADDR_W = SLOT_W + MSG_IDX_W;
  localparam int BUF_DEPTH = SLOTS << MSG_IDX_W;
  localparam int DEG_W = $clog2(T + 1);
  localparam int ENTRY_W = $clog2(T + 1);
  localparam int INDEX_W = (T > 1) ? $clog2(T) : 1;
  localparam int OUT_DEPTH = 3;
  localparam int OUT_W = BEAT_W + 10;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // Chunk slots
  logic [       SLOT_W:0] used_r;
  logic [       SLOT_W:0] used_nxt;
  logic                   slot_take;
  logic                   slot_free;
  logic                   buf_we;
  logic [     ADDR_W-1:0] buf_waddr;
  logic [     BEAT_W-1:0] buf_wdata;
  logic                   buf_re;
  logic [     ADDR_W-1:0] buf_raddr;
  logic [     BEAT_W-1:0] buf_rdata;

  // Syndromes to Berlekamp-Massey
  logic                   syn_valid;
  logic                   syn_ready;
  logic [        T*M-1:0] syn;
  logic                   syn_short;

  // Berlekamp-Massey to Chien search
  logic                   lam_valid;
  logic                   lam_ready;
  logic [    (T+1)*M-1:0] lam;
  logic [      DEG_W-1:0] lam_deg;
  logic                   lam_fail;
  logic                   lam_zero;
  logic                   lam_short;

  // Chien search results
  logic                   res_valid;
  logic                   res_fail;
  logic [            7:0] res_nerr;
  logic                   res_short;
  logic [    ENTRY_W-1:0] res_entries;
  logic [  MSG_IDX_W-1:0] res_beat;
  logic [     BEAT_W-1:0] res_mask;
  logic                   res_pop;

  // Readout
  logic [  MSG_IDX_W-1:0] read_beat_r;
  logic [  MSG_IDX_W-1:0] read_beat_nxt;
  logic [    ENTRY_W-1:0] read_entry_r;
  logic [    ENTRY_W-1:0] read_entry_nxt;
  logic [     SLOT_W-1:0] read_slot_r;
  logic [     SLOT_W-1:0] read_slot_nxt;
  logic                   read_last;
  logic                   read_match;
  logic                   issue;
  logic                   pending_r;
  logic [     BEAT_W-1:0] correction_r;
  logic                   pending_last_r;
  logic                   pending_fail_r;
  logic [            7:0] pending_nerr_r;

  // Output queue
  logic                   out_push;
  logic                   out_push_ready;
  logic [      OUT_W-1:0] out_push_data;
  logic                   out_valid;
  logic [      OUT_W-1:0] out_pop_data;
  logic [OUT_COUNT_W-1:0] out_count;

  assign slot_free = (used_r != (SLOT_W + 1)'(SLOTS));

  psb_bchdec_syn #(
      .M             (M),
      .T             (T),
      .FIELD_POLY    (FIELD_POLY),
      .BEAT_W        (BEAT_W),
      .P             (P),
      .LONG_MSG_BITS (LONG_MSG_BITS),
      .SHORT_MSG_BITS(SHORT_MSG_BITS),
      .PARITY_BITS   (PARITY_BITS),
      .SLOTS         (SLOTS)
  ) u_syn (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cw_valid (i_cw_valid),
      .o_cw_ready (o_cw_ready),
      .i_cw_data  (i_cw_data),
      .i_cw_last  (i_cw_last),
      .i_cw_short (i_cw_short),
      .i_slot_free(slot_free),
      .o_slot_take(slot_take),
      .o_buf_we   (buf_we),
      .o_buf_waddr(buf_waddr),
      .o_buf_wdata(buf_wdata),
      .o_syn_valid(syn_valid),
      .i_syn_ready(syn_ready),
      .o_syn      (syn),
      .o_syn_short(syn_short)
  );

  psb_ram_1r1w #(
      .WIDTH(BEAT_W),
      .DEPTH(BUF_DEPTH)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_we   (buf_we),
      .i_waddr(buf_waddr),
      .i_wdata(buf_wdata),
      .i_re   (buf_re),
      .i_raddr(buf_raddr),
      .o_rdata(buf_rdata)
  );

  psb_bchdec_bm #(
      .M         (M),
      .T         (T),
      .FIELD_POLY(FIELD_POLY)
  ) u_bm (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_syn_valid(syn_valid),
      .o_syn_ready(syn_ready),
      .i_syn      (syn),
      .i_syn_short(syn_short),
      .o_lam_valid(lam_valid),
      .i_lam_ready(lam_ready),
      .o_lam      (lam),
      .o_lam_deg  (lam_deg),
      .o_lam_fail (lam_fail),
      .o_lam_zero (lam_zero),
      .o_lam_short(lam_short)
  );

  psb_bchdec_chien #(
      .M             (M),
      .T             (T),
      .FIELD_POLY    (FIELD_POLY),
      .BEAT_W        (BEAT_W),
      .P             (P),
      .LONG_MSG_BITS (LONG_MSG_BITS),
      .SHORT_MSG_BITS(SHORT_MSG_BITS),
      .PARITY_BITS   (PARITY_BITS)
  ) u_chien (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_lam_valid     (lam_valid),
      .o_lam_ready     (lam_ready),
      .i_lam           (lam),
      .i_lam_deg       (lam_deg),
      .i_lam_fail      (lam_fail),
      .i_lam_zero      (lam_zero),
      .i_lam_short     (lam_short),
      .o_res_valid     (res_valid),
      .o_res_fail      (res_fail),
      .o_res_nerr      (res_nerr),
      .o_res_short     (res_short),
      .o_res_entries   (res_entries),
      .i_res_next_index(read_entry_nxt[INDEX_W-1:0]),
      .o_res_beat      (res_beat),
      .o_res_mask      (res_mask),
      .i_res_pop       (res_pop)
  );

  // Readout. A read is issued only when the queue has room for it, counting
  // the one still coming out of the RAM.
  assign issue = res_valid && (32'(out_count) + 32'(pending_r) < OUT_DEPTH);
  assign read_last = (read_beat_r == MSG_IDX_W'(res_short ? SHORT_MSG_BEATS - 1 : LONG_MSG_BEATS - 1));
  assign read_match = !res_fail && (read_entry_r < res_entries) && (res_beat == read_beat_r);
  assign res_pop = issue && read_last;

  assign buf_re = issue;
  assign buf_raddr = {read_slot_r, read_beat_r};

  always_comb begin
    read_beat_nxt  = read_beat_r;
    read_entry_nxt = read_entry_r;
    read_slot_nxt  = read_slot_r;
    if (issue) begin
      read_beat_nxt = read_beat_r + 1'b1;
      if (read_match) read_entry_nxt = read_entry_r + 1'b1;
      if (read_last) begin
        read_beat_nxt  = '0;
        read_entry_nxt = '0;
        read_slot_nxt  = (read_slot_r == SLOT_W'(SLOTS - 1)) ? '0 : read_slot_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      correction_r   <= read_match ? res_mask : '0;
      pending_last_r <= read_last;
      pending_fail_r <= read_last && res_fail;
      pending_nerr_r <= read_last ? res_nerr : 8'd0;
    end
  end

  assign out_push = pending_r;
  assign out_push_data = {pending_nerr_r, pending_fail_r, pending_last_r, buf_rdata ^ correction_r};

  psb_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(out_push),
      .o_push_ready(out_push_ready),
      .i_push_data (out_push_data),
      .o_pop_valid (out_valid),
      .i_pop_ready (i_msg_ready),
      .o_pop_data  (out_pop_data),
      .o_count     (out_count)
  );

  assign o_msg_valid = i_rst_n && out_valid;
  assign {o_msg_nerr, o_msg_fail, o_msg_last, o_msg_data} = out_pop_data;

  // Slot count, a slot is taken by a first beat and freed by its last read
  always_comb begin
    used_nxt = used_r + (SLOT_W + 1)'(slot_take) - (SLOT_W + 1)'(res_pop);
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r       <= '0;
      read_beat_r  <= '0;
      read_entry_r <= '0;
      read_slot_r  <= '0;
      pending_r    <= 1'b0;
    end else begin
      used_r       <= used_nxt;
      read_beat_r  <= read_beat_nxt;
      read_entry_r <= read_entry_nxt;
      read_slot_r  <= read_slot_nxt;
      pending_r    <= issue;
    end
  end

`ifndef SYNTHESIS
  property p_out_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_msg_valid && !i_msg_ready |=> o_msg_valid && $stable(
        {o_msg_data, o_msg_last, o_msg_fail, o_msg_nerr}
    );
  endproperty
  a_out_held :
  assert property (p_out_held)
  else $error("psb_bchdec output beat changed while stalled");

  property p_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_cw_ready && !o_msg_valid;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else $error("psb_bchdec handshake active during reset");

  property p_status_on_last;
    @(posedge i_clk) disable iff (!i_rst_n) o_msg_valid && !o_msg_last |-> !o_msg_fail && (o_msg_nerr == '0);
  endproperty
  a_status_on_last :
  assert property (p_status_on_last)
  else $error("psb_bchdec status set on a beat other than the last");

  property p_fail_no_count;
    @(posedge i_clk) disable iff (!i_rst_n) o_msg_valid && o_msg_fail |-> (o_msg_nerr == '0);
  endproperty
  a_fail_no_count :
  assert property (p_fail_no_count)
  else $error("psb_bchdec failed codeword reports corrected bits");

  property p_nerr_bound;
    @(posedge i_clk) disable iff (!i_rst_n) o_msg_valid |-> (32'(o_msg_nerr) <= T);
  endproperty
  a_nerr_bound :
  assert property (p_nerr_bound)
  else $error("psb_bchdec more than t corrected bits");

  property p_no_queue_overrun;
    @(posedge i_clk) disable iff (!i_rst_n) out_push |-> out_push_ready;
  endproperty
  a_no_queue_overrun :
  assert property (p_no_queue_overrun)
  else $error("psb_bchdec output queue overrun");

  property p_slot_bound;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(used_r) <= SLOTS;
  endproperty
  a_slot_bound :
  assert property (p_slot_bound)
  else $error("psb_bchdec chunk slot count out of range");

  // A readout never runs ahead of the codewords in the buffer
  property p_read_owned;
    @(posedge i_clk) disable iff (!i_rst_n) issue |-> (used_r != '0);
  endproperty
  a_read_owned :
  assert property (p_read_owned)
  else $error("psb_bchdec readout from an empty chunk slot");

  property p_write_not_reading;
    @(posedge i_clk) disable iff (!i_rst_n) buf_we && issue |->
        (buf_waddr[ADDR_W-1-:SLOT_W] != read_slot_r);
  endproperty
  a_write_not_reading :
  assert property (p_write_not_reading)
  else $error("psb_bchdec write into the slot being read");
`endif

endmodule
