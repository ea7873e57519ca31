// Encoder lane. We stream one page job at a time: 16 chunks of 128 payload
// beats, each closed by its parity beats, then the trailer codeword built
// from the job header, whose last word carries the header and payload CRCs.
// Both CRCs and the BCH remainder are updated as beats are sent, and a skid
// register on the output keeps i_pg_ready off every internal enable.
module psb_bchenc #(
    parameter int M          = psb_pkg::BCH_M,
    parameter int T          = psb_pkg::BCH_T,
    parameter int FIELD_POLY = psb_pkg::BCH_FIELD_POLY
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // page job, taken before the page's first payload beat
    input  logic                      i_job_valid,
    output logic                      o_job_ready,
    input  psb_pkg::page_hdr_t        i_job_hdr,
    // payload, 2,048 beats a page
    input  logic                      i_pl_valid,
    output logic                      o_pl_ready,
    input  logic               [63:0] i_pl_data,
    input  logic                      i_pl_poison,
    // encoded page, 2,132 beats
    output logic                      o_pg_valid,
    input  logic                      i_pg_ready,
    output logic               [63:0] o_pg_data,
    output logic                      o_pg_last,
    output logic               [31:0] o_pg_crc,     // payload CRC, valid with o_pg_last
    output logic               [ 3:0] o_pg_poison   // slot poison, valid with o_pg_last
);

  import psb_pkg::*;
  import psb_crc_pkg::*;

  // Count the parity bits from the cyclotomic cosets of 1, 3, ..., 2T-1.
  // This matches the generator degree and avoids a second slow evaluation
  // of the generator next to the one in the encoder core.
  function automatic int parity_length(int m, int t);
    int   order;
    int   total;
    int   conjugate;
    int   size;
    logic repeated;
    order = (1 << m) - 1;
    total = 0;
    for (int odd = 1; odd < 2 * t; odd += 2) begin
      conjugate = odd;
      size      = 0;
      repeated  = 1'b0;
      for (int step = 1; step <= m; step++) begin
        conjugate = (conjugate * 2) % order;
        if (conjugate < odd) repeated = 1'b1;
        if (conjugate == odd && size == 0) size = step;
      end
      if (!repeated) total = total + size;
    end
    return total;
  endfunction

  // page layout
  localparam int PARITY_BITS = parity_length(M, T);
  localparam int CW_PARITY_BEATS = (PARITY_BITS + BEAT_W - 1) / BEAT_W;
  localparam int CHUNK_CW_BEATS = CHUNK_BEATS + CW_PARITY_BEATS;
  localparam int TRAILER_CW_BEATS = TRAILER_MSG_BEATS + CW_PARITY_BEATS;
  localparam int LANE_PAGE_BEATS = CHUNKS * CHUNK_CW_BEATS + TRAILER_CW_BEATS;
  localparam int CW_BEAT_W = $clog2(CHUNK_CW_BEATS);
  localparam int CHUNK_W = $clog2(CHUNKS + 1);
  localparam int CHUNK_SLOT_SHIFT = $clog2(CHUNKS / SLOTS);

  // trailer words
  localparam int WORD_MAGIC = 0;
  localparam int WORD_SEQ = 1;
  localparam int WORD_RANGE = 2;
  localparam int WORD_SLOT = 3;
  localparam int WORD_LAST_HDR = TRAILER_MSG_BEATS - 2;
  localparam int WORD_CRC = TRAILER_MSG_BEATS - 1;

  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic              last;
    logic [31:0]       crc;
    logic [SLOTS-1:0]  poison;
  } out_beat_t;

  // page position
  logic [CW_BEAT_W-1:0] beat_r;
  logic [CW_BEAT_W-1:0] beat_nxt;
  logic [CHUNK_W-1:0] chunk_r;
  logic [CHUNK_W-1:0] chunk_nxt;
  logic in_trailer;
  logic payload_pos;
  logic header_pos;
  logic parity_pos;
  logic codeword_end;
  logic page_end;
  logic payload_pos_nxt;

  // job and header
  page_hdr_t job_hdr;
  page_hdr_t hdr_r;
  logic hdr_valid_r;
  logic hdr_valid_nxt;
  logic job_ready_r;
  logic job_take;
  logic pl_ready_r;
  logic pl_take;

  // beat assembly
  logic push;
  logic [BEAT_W-1:0] trailer_word;
  logic [BEAT_W-1:0] msg_word;
  logic [BEAT_W-1:0] par_data;
  out_beat_t in_beat;

  // running checks
  logic [31:0] payload_crc_r;
  logic [31:0] payload_crc_nxt;
  logic [31:0] header_crc_r;
  logic [31:0] header_crc_nxt;
  logic [31:0] crc_step;
  logic [SLOTS-1:0] poison_r;
  logic [SLOTS-1:0] poison_nxt;
  logic [SLOT_W-1:0] slot_index;

  // output and skid registers
  out_beat_t out_r;
  out_beat_t out_nxt;
  logic out_valid_r;
  logic out_valid_nxt;
  out_beat_t skid_r;
  out_beat_t skid_nxt;
  logic skid_valid_r;
  logic skid_valid_nxt;
  logic pop;

  assign in_trailer = (chunk_r == CHUNK_W'(CHUNKS));
  assign payload_pos = !in_trailer && (beat_r < CW_BEAT_W'(CHUNK_BEATS));
  assign header_pos = in_trailer && (beat_r < CW_BEAT_W'(WORD_CRC));
  assign parity_pos = in_trailer ? (beat_r >= CW_BEAT_W'(TRAILER_MSG_BEATS)) :
      (beat_r >= CW_BEAT_W'(CHUNK_BEATS));
  assign codeword_end = in_trailer ? (beat_r == CW_BEAT_W'(TRAILER_CW_BEATS - 1)) :
      (beat_r == CW_BEAT_W'(CHUNK_CW_BEATS - 1));
  assign page_end = in_trailer && codeword_end;

  // handshakes
  assign job_take = i_job_valid && job_ready_r;
  assign pl_take = i_pl_valid && pl_ready_r;
  assign push = payload_pos ? pl_take : !skid_valid_r;
  assign o_job_ready = job_ready_r;
  assign o_pl_ready = pl_ready_r;

  // position update
  always_comb begin
    beat_nxt  = beat_r;
    chunk_nxt = chunk_r;
    if (push) begin
      if (codeword_end) begin
        beat_nxt  = '0;
        chunk_nxt = in_trailer ? '0 : chunk_r + 1'b1;
      end else begin
        beat_nxt = beat_r + 1'b1;
      end
    end
  end

  assign payload_pos_nxt = (chunk_nxt != CHUNK_W'(CHUNKS)) && (beat_nxt < CW_BEAT_W'(CHUNK_BEATS));

  // The header is free once its last word has gone into the trailer, so the
  // next job can be taken during the CRC word and the trailer parity.
  assign hdr_valid_nxt = job_take ||
      (hdr_valid_r && !(push && in_trailer && beat_r == CW_BEAT_W'(WORD_LAST_HDR)));

  // Zero the fields of slots that are not valid as the job is taken, so the
  // trailer never carries stale slot data and the word mux stays plain.
  always_comb begin
    job_hdr = i_job_hdr;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!i_job_hdr.slot_valid[slot]) begin
        job_hdr.host_tag[slot] = '0;
        job_hdr.entry[slot]    = '0;
        job_hdr.stamp[slot]    = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_take) begin
      hdr_r <= job_hdr;
    end
  end

  // trailer message
  always_comb begin
    trailer_word = '0;
    if (beat_r == CW_BEAT_W'(WORD_MAGIC)) begin
      trailer_word = {hdr_r.generation, PAGE_MAGIC};
    end
    if (beat_r == CW_BEAT_W'(WORD_SEQ)) begin
      trailer_word = {32'd0, poison_r, hdr_r.slot_valid, hdr_r.ptype, 4'd0, hdr_r.seq};
    end
    if (beat_r == CW_BEAT_W'(WORD_RANGE)) begin
      trailer_word = {hdr_r.valid_len, hdr_r.offset};
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (beat_r == CW_BEAT_W'(WORD_SLOT + 2 * slot)) begin
        trailer_word = hdr_r.host_tag[slot];
      end
      if (beat_r == CW_BEAT_W'(WORD_SLOT + 2 * slot + 1)) begin
        trailer_word = {hdr_r.stamp[slot], 32'(hdr_r.entry[slot])};
      end
    end
    if (beat_r == CW_BEAT_W'(WORD_CRC)) begin
      trailer_word = {crc32c_final(payload_crc_r), crc32c_final(header_crc_r)};
    end
  end

  assign msg_word = payload_pos ? i_pl_data : trailer_word;

  psb_bch_enc #(
      .M         (M),
      .T         (T),
      .FIELD_POLY(FIELD_POLY),
      .W         (BEAT_W)
  ) u_bch_enc (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_msg_valid(push && !parity_pos),
      .i_msg_data (msg_word),
      .i_par_shift(push && parity_pos),
      .o_par_data (par_data)
  );

  always_comb begin
    in_beat.data   = parity_pos ? par_data : msg_word;
    in_beat.last   = page_end;
    in_beat.crc    = page_end ? crc32c_final(payload_crc_r) : '0;
    in_beat.poison = page_end ? poison_r : '0;
  end

  // CRCs and poison
  // Payload and header words never arrive in the same cycle, so one CRC
  // network serves both.
  assign slot_index = chunk_r[CHUNK_SLOT_SHIFT+:SLOT_W];
  assign crc_step   = crc32c_beat(payload_pos ? payload_crc_r : header_crc_r, msg_word);

  always_comb begin
    payload_crc_nxt = payload_crc_r;
    header_crc_nxt  = header_crc_r;
    poison_nxt      = poison_r;
    if (push && payload_pos) begin
      payload_crc_nxt = crc_step;
      poison_nxt[slot_index] = poison_r[slot_index] || i_pl_poison;
    end
    if (push && header_pos) begin
      header_crc_nxt = crc_step;
    end
    if (push && page_end) begin
      payload_crc_nxt = CRC32C_INIT;
      header_crc_nxt  = CRC32C_INIT;
      poison_nxt      = '0;
    end
  end

  // output skid
  assign pop = out_valid_r && i_pg_ready;

  always_comb begin
    out_nxt        = out_r;
    out_valid_nxt  = out_valid_r;
    skid_nxt       = skid_r;
    skid_valid_nxt = skid_valid_r;
    if (!out_valid_r || pop) begin
      if (skid_valid_r) begin
        out_nxt        = skid_r;
        out_valid_nxt  = 1'b1;
        skid_valid_nxt = 1'b0;
      end else begin
        out_nxt       = in_beat;
        out_valid_nxt = push;
      end
    end else if (push) begin
      skid_nxt       = in_beat;
      skid_valid_nxt = 1'b1;
    end
  end

  assign o_pg_valid  = out_valid_r;
  assign o_pg_data   = out_r.data;
  assign o_pg_last   = out_r.last;
  assign o_pg_crc    = out_r.crc;
  assign o_pg_poison = out_r.poison;

  // control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r        <= '0;
      chunk_r       <= '0;
      hdr_valid_r   <= 1'b0;
      job_ready_r   <= 1'b0;
      pl_ready_r    <= 1'b0;
      payload_crc_r <= CRC32C_INIT;
      header_crc_r  <= CRC32C_INIT;
      poison_r      <= '0;
      out_valid_r   <= 1'b0;
      skid_valid_r  <= 1'b0;
    end else begin
      beat_r        <= beat_nxt;
      chunk_r       <= chunk_nxt;
      hdr_valid_r   <= hdr_valid_nxt;
      job_ready_r   <= !hdr_valid_nxt;
      pl_ready_r    <= hdr_valid_nxt && payload_pos_nxt && !skid_valid_nxt;
      payload_crc_r <= payload_crc_nxt;
      header_crc_r  <= header_crc_nxt;
      poison_r      <= poison_nxt;
      out_valid_r   <= out_valid_nxt;
      skid_valid_r  <= skid_valid_nxt;
    end
  end

  // beat registers, qualified by their valid bits
  always_ff @(posedge i_clk) begin
    out_r  <= out_nxt;
    skid_r <= skid_nxt;
  end

`ifndef SYNTHESIS
  localparam int SVA_PAGE_W = $clog2(LANE_PAGE_BEATS);
  localparam int SVA_PAYLOAD_W = $clog2(PAYLOAD_BEATS);

  initial
    assert (PARITY_BITS == u_bch_enc.PARITY_BITS)
    else $fatal(1, "psb_bchenc parity length %0d differs from the generator", PARITY_BITS);

  // independent page bookkeeping at the ports
  logic [SVA_PAGE_W-1:0] sva_sent_r;
  logic [SVA_PAYLOAD_W-1:0] sva_taken_r;
  logic sva_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_sent_r  <= '0;
      sva_taken_r <= '0;
      sva_open_r  <= 1'b0;
    end else begin
      if (o_pg_valid && i_pg_ready) begin
        sva_sent_r <= o_pg_last ? '0 : sva_sent_r + 1'b1;
      end
      if (i_job_valid && o_job_ready) begin
        sva_open_r <= 1'b1;
      end
      if (i_pl_valid && o_pl_ready) begin
        sva_taken_r <= sva_taken_r + 1'b1;
        if (sva_taken_r == SVA_PAYLOAD_W'(PAYLOAD_BEATS - 1)) begin
          sva_open_r <= 1'b0;
        end
      end
    end
  end

  property p_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |=> !o_job_ready && !o_pl_ready && !o_pg_valid;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else $error("psb_bchenc handshake output high in reset");

  property p_pg_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_pg_valid && !i_pg_ready |=> o_pg_valid && $stable(
        {o_pg_data, o_pg_last, o_pg_crc, o_pg_poison}
    );
  endproperty
  a_pg_stable :
  assert property (p_pg_stable)
  else $error("psb_bchenc output changed while stalled");

  property p_page_length;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_pg_valid && i_pg_ready |-> o_pg_last == (sva_sent_r == SVA_PAGE_W'(LANE_PAGE_BEATS - 1));
  endproperty
  a_page_length :
  assert property (p_page_length)
  else $error("psb_bchenc page is not %0d beats", LANE_PAGE_BEATS);

  property p_payload_in_page;
    @(posedge i_clk) disable iff (!i_rst_n) i_pl_valid && o_pl_ready |-> sva_open_r;
  endproperty
  a_payload_in_page :
  assert property (p_payload_in_page)
  else $error("psb_bchenc took payload with no open page");

  property p_job_between_pages;
    @(posedge i_clk) disable iff (!i_rst_n) i_job_valid && o_job_ready |-> !sva_open_r;
  endproperty
  a_job_between_pages :
  assert property (p_job_between_pages)
  else $error("psb_bchenc took a job while a page was taking payload");

  property p_pl_ready_decode;
    @(posedge i_clk) disable iff (!i_rst_n)
    pl_ready_r == (hdr_valid_r && payload_pos && !skid_valid_r);
  endproperty
  a_pl_ready_decode :
  assert property (p_pl_ready_decode)
  else $error("psb_bchenc payload ready out of step with the page position");

  property p_header_held;
    @(posedge i_clk) disable iff (!i_rst_n) push && header_pos |-> hdr_valid_r;
  endproperty
  a_header_held :
  assert property (p_header_held)
  else $error("psb_bchenc trailer word sent without a header");

  property p_skid_only_when_full;
    @(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> out_valid_r;
  endproperty
  a_skid_only_when_full :
  assert property (p_skid_only_when_full)
  else $error("psb_bchenc skid register holds a beat ahead of an empty output");
`endif

endmodule
