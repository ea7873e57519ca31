// Receive side of the resume engine, one per decoder. The decoder carries one
// full read and one trailer read at a time, a codeword at a time, and fq tags
// each codeword with its read's kind and die. We run the payload and header
// CRCs as the beats stream past, count the zero bits of a trailer for the
// erased test and pick the page CRC list, not-placed bits and chain links out
// of a seal payload. The links of the last seal read, kept outside and shared
// by every checker, tell each later trailer which generation its sequence
// number must carry. Each read ends in one verdict, three cycles after its
// last beat, held until it is taken.
module psb_resume_check
  import psb_pkg::*;
  import psb_crc_pkg::*;
  import psb_resume_pkg::*;
#(
    // the build's page limit, which hides the package's widest-build value
    /* verilator lint_off VARHIDDEN */
    parameter  int MAX_PAGES       = 768,
    /* verilator lint_on VARHIDDEN */
    localparam int CRC_WORDS       = MAX_PAGES / 2,
    localparam int CRC_ADDR_W      = $clog2(CRC_WORDS),
    localparam int UNPLACED_WORDS  = (MAX_PAGES + BEAT_W - 1) / BEAT_W,
    localparam int UNPLACED_ADDR_W = (UNPLACED_WORDS > 1) ? $clog2(UNPLACED_WORDS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // owner of each codeword, in decoder order
    input  logic      i_kind_valid,
    output logic      o_kind_ready,
    input  read_tag_t i_kind,

    // header and seal checks
    input logic [GEN_W-1:0] i_gen_min,
    input logic [GEN_W-1:0] i_gen_max,
    input logic [GEN_W-1:0] i_candidate,

    // shared chain links and the writes of a seal read here
    input  links_t                    i_links,
    output logic                      o_link_count_we,
    output logic   [LINK_COUNT_W-1:0] o_link_count,
    output logic                      o_link_we,
    output logic   [     LINK_IW-1:0] o_link_index,
    output logic   [       SEQ_W-1:0] o_link_first,
    output logic   [       GEN_W-1:0] o_link_generation,

    // decoder output; the corrected bit count is not used
    input  logic              i_msg_valid,
    output logic              o_msg_ready,
    input  logic [BEAT_W-1:0] i_msg_data,
    input  logic              i_msg_last,
    input  logic              i_msg_fail,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [       7:0] i_msg_nerr,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic o_idle,

    // verdict of one read
    output logic     o_res_valid,
    input  logic     i_res_ready,
    output verdict_t o_res,

    // seal records for the tables
    output logic                       o_crc_we,
    output logic [     CRC_ADDR_W-1:0] o_crc_addr,
    output logic [         BEAT_W-1:0] o_crc_data,
    output logic                       o_unplaced_we,
    output logic [UNPLACED_ADDR_W-1:0] o_unplaced_addr,
    output logic [         BEAT_W-1:0] o_unplaced_data
);

  localparam int WORD_W = $clog2(PAYLOAD_BEATS);
  localparam int KINDS = 2;
  localparam int TRAILER_WORD_W = 4;
  localparam int ERASED_ZEROS = 16;
  localparam int ZERO_COUNT_W = $clog2(TRAILER_MSG_BITS + 1);
  localparam int HEADER_CRC_WORD = TRAILER_MSG_BEATS - 1;
  localparam int LINK_COUNT_LSB = 35;

  function automatic logic [6:0] count_ones(logic [BEAT_W-1:0] word);
    logic [7:0][3:0] byte_count;
    logic [6:0] total;
    for (int byte_index = 0; byte_index < 8; byte_index++) begin
      byte_count[byte_index] = '0;
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        byte_count[byte_index] = byte_count[byte_index] + 4'(word[8*byte_index+bit_index]);
      end
    end
    total = '0;
    for (int byte_index = 0; byte_index < 8; byte_index++) begin
      total = total + 7'(byte_count[byte_index]);
    end
    return total;
  endfunction

  // bits of not-placed word j that stand for pages below N
  function automatic logic [BEAT_W-1:0] pages_below(logic [31:0] pages,
                                                    logic [UNPLACED_ADDR_W-1:0] word);
    logic [32:0] first;
    logic [32:0] left;
    first = 33'(word) << 6;
    left  = {1'b0, pages} - first;
    if ({1'b0, pages} <= first) return '0;
    if (left >= 33'(BEAT_W)) return '1;
    return (BEAT_W'(1) << left[5:0]) - BEAT_W'(1);
  endfunction

  // owner of the codeword at the decoder output
  logic kind_valid;
  read_tag_t cw_tag;
  logic cw_trailer;
  read_tag_t s1_tag_r;
  read_tag_t finish_tag_r;

  // receive position
  logic [4:0] codeword_r;
  logic [4:0] codeword_nxt;
  logic [PAGE_BEAT_W-1:0] beat_r;
  logic [PAGE_BEAT_W-1:0] beat_nxt;
  logic [TRAILER_WORD_W-1:0] trailer_beat_r;
  logic [TRAILER_WORD_W-1:0] trailer_beat_nxt;
  logic held;
  logic take;
  logic take_last;
  logic take_final_full;
  logic take_final;

  // registered beat
  logic s1_valid_r;
  logic [BEAT_W-1:0] s1_data_r;
  logic s1_first_r;
  logic s1_short_first_r;
  logic s1_last_r;
  logic s1_fail_r;
  logic s1_final_r;
  logic s1_payload_r;
  logic s1_seal_r;
  logic [WORD_W-1:0] s1_word_r;
  logic s1_start;
  logic s1_short_start;

  // running checks
  logic [31:0] payload_crc_r;
  logic [31:0] payload_crc_base;
  logic [31:0] header_crc_r;
  logic [31:0] header_crc_base;
  logic [ZERO_COUNT_W-1:0] zeros_r;
  logic [ZERO_COUNT_W-1:0] zeros_base;
  logic [4:0] chunk_fails_r;
  logic trailer_fail_r;
  logic [BEAT_W-1:0] word0_r;
  logic [SEQ_W-1:0] seq_r;
  logic [7:0] type_r;
  logic header_crc_ok_r;
  logic payload_crc_ok_r;
  logic seal_head_ok_r;
  logic [31:0] seal_pages_r;
  logic count_pending_r;
  logic [BEAT_W-1:0] count_word_r;
  logic [SEQ_CNT_W-1:0] unplaced_r;
  logic finish_r;
  logic links_ok_r;
  logic [LINK_IW-1:0] link_pick;
  logic [LINK_IW-1:0] link_pick_r;

  // verdict fields
  logic [GEN_W-1:0] generation;
  logic [SEQ_W-1:0] seq;
  logic [7:0] page_type;
  logic magic_ok;
  logic range_ok;
  logic seal_ok;

  logic [WORD_W-1:0] s1_header_word;
  logic s1_in_crc_list;
  logic s1_in_unplaced;
  logic [WORD_W-1:0] crc_word;
  logic [WORD_W-1:0] unplaced_word;
  logic [WORD_W-1:0] link_word;
  logic s1_in_links;
  logic [LINK_IW-1:0] s1_link;
  logic [LINK_COUNT_W-1:0] s1_link_count;
  logic link_ok;

  // Codeword tags, taken into a queue of our own. Its ready comes from the
  // fill level alone, so neither fq's kind valid nor the decoder's message
  // valid reaches a ready of either unit in the same cycle. A tag is sent
  // when its codeword enters the decoder, far ahead of the message, so two
  // entries keep up with back-to-back codewords.
  psb_fifo #(
      .WIDTH($bits(read_tag_t)),
      .DEPTH(KINDS)
  ) u_kinds (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_kind_valid),
      .o_push_ready(o_kind_ready),
      .i_push_data (i_kind),
      .o_pop_valid (kind_valid),
      .i_pop_ready (take_last),
      .o_pop_data  (cw_tag),
      /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
      .o_count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign cw_trailer = cw_tag.kind == RK_TRAILER;

  // Beats stop while a verdict waits to be taken. A read is at least 16
  // beats long, so the next verdict never catches up with a held one.
  assign held = o_res_valid && !i_res_ready;
  assign o_msg_ready = i_rst_n && kind_valid && !held;
  assign take = i_msg_valid && o_msg_ready;
  assign take_last = take && i_msg_last;
  assign take_final_full = take_last && !cw_trailer && (codeword_r == 5'(CHUNKS));
  assign take_final = take_final_full || (take_last && cw_trailer);

  always_comb begin
    codeword_nxt     = codeword_r;
    beat_nxt         = beat_r;
    trailer_beat_nxt = trailer_beat_r;

    // a trailer read's codeword leaves the full read's position alone
    if (take && cw_trailer) begin
      trailer_beat_nxt = i_msg_last ? '0 : trailer_beat_r + 1'b1;
    end
    if (take && !cw_trailer) begin
      beat_nxt = beat_r + 1'b1;
      if (i_msg_last) codeword_nxt = codeword_r + 1'b1;
    end
    if (take_final_full) begin
      beat_nxt     = '0;
      codeword_nxt = '0;
    end
  end

  // Idle once the last verdict is taken, so a stop never leaves one behind.
  // Codewords still before the decoder are fq's to report.
  assign o_idle = !kind_valid && !s1_valid_r && !finish_r && !o_res_valid && !o_crc_we &&
      !o_unplaced_we;

  // Beat register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      s1_data_r <= i_msg_data;
      s1_first_r <= !cw_trailer && (beat_r == '0) && (codeword_r == '0);
      s1_short_first_r <= cw_trailer ? (trailer_beat_r == '0) :
          (beat_r == PAGE_BEAT_W'(PAYLOAD_BEATS));
      s1_last_r <= i_msg_last;
      s1_fail_r <= i_msg_fail;
      s1_final_r <= take_final;
      s1_payload_r <= !cw_trailer && !beat_r[PAGE_BEAT_W-1];
      s1_seal_r <= cw_tag.kind == RK_SEAL;
      s1_word_r <= cw_trailer ? WORD_W'(trailer_beat_r) : beat_r[WORD_W-1:0];
    end
  end

  // The first beat of a full read starts its payload checks afresh, and the
  // first beat of every trailer codeword its header checks, because a
  // trailer read can sit between two chunks of a page with no gap.
  assign s1_start = s1_valid_r && s1_first_r;
  assign s1_short_start = s1_valid_r && s1_short_first_r;
  assign payload_crc_base = s1_start ? CRC32C_INIT : payload_crc_r;
  assign header_crc_base = s1_short_start ? CRC32C_INIT : header_crc_r;
  assign zeros_base = s1_short_start ? '0 : zeros_r;

  // Seal payload positions
  assign s1_header_word = s1_word_r & WORD_W'(TRAILER_MSG_BEATS - 1);
  assign crc_word = s1_word_r - WORD_W'(SEAL_WORD_CRC);
  assign unplaced_word = s1_word_r - WORD_W'(SEAL_WORD_UNPLACED);
  assign s1_in_crc_list = s1_payload_r && s1_seal_r && (s1_word_r >= WORD_W'(SEAL_WORD_CRC)) &&
      (32'(crc_word) < CRC_WORDS);
  assign s1_in_unplaced = s1_payload_r && s1_seal_r && (s1_word_r >= WORD_W'(SEAL_WORD_UNPLACED)) &&
      (32'(unplaced_word) < UNPLACED_WORDS);
  assign link_word = s1_word_r - WORD_W'(SEAL_WORD_LINKS);
  assign s1_in_links = s1_payload_r && s1_seal_r && (s1_word_r >= WORD_W'(SEAL_WORD_LINKS)) &&
      (32'(link_word) < CHAIN_LINKS);
  assign s1_link = link_word[LINK_IW-1:0];
  assign s1_link_count = s1_data_r[LINK_COUNT_LSB+:LINK_COUNT_W];

  // Link k of L: link 0 starts at 0, the first sequence numbers and the
  // generations rise strictly, no link starts past N and the last link is
  // the candidate's own. Links from L on are not looked at.
  always_comb begin
    link_ok = {1'b0, s1_data_r[31:0]} <= {1'b0, seal_pages_r};
    if (s1_link == '0) begin
      link_ok = link_ok && (s1_data_r[31:0] == '0);
    end else begin
      link_ok = link_ok && (s1_data_r[31:0] > 32'(i_links.first[s1_link-1'b1])) &&
          (s1_data_r[63:32] > i_links.generation[s1_link-1'b1]);
    end
    if (LINK_COUNT_W'(s1_link) + 1'b1 == i_links.count) begin
      link_ok = link_ok && (s1_data_r[63:32] == i_candidate);
    end
  end

  // Link writes of a seal, taken into the shared links a cycle later
  assign o_link_count_we = s1_valid_r && s1_payload_r && s1_seal_r &&
      (s1_word_r == WORD_W'(SEAL_WORD_HEADER + 1));
  assign o_link_count = s1_link_count;
  assign o_link_we = s1_valid_r && s1_in_links;
  assign o_link_index = s1_link;
  assign o_link_first = s1_data_r[SEQ_W-1:0];
  assign o_link_generation = s1_data_r[63:32];

  // link of a trailer's sequence number, the last one starting at or below it
  always_comb begin
    link_pick = '0;
    for (int link = 1; link < CHAIN_LINKS; link++) begin
      if (LINK_COUNT_W'(link) < i_links.count && i_links.first[link] <= seq_r) begin
        link_pick = LINK_IW'(link);
      end
    end
  end

  // Running checks
  always_ff @(posedge i_clk) begin
    if (s1_start) begin
      chunk_fails_r  <= '0;
      seal_head_ok_r <= 1'b0;
      seal_pages_r   <= '1;
      unplaced_r     <= '0;
      links_ok_r     <= 1'b1;
    end

    if (s1_valid_r && s1_payload_r) begin
      payload_crc_r <= crc32c_beat(payload_crc_base, s1_data_r);
      if (s1_last_r && s1_fail_r) begin
        chunk_fails_r <= chunk_fails_r + 1'b1;
      end
      if (s1_seal_r && s1_word_r == WORD_W'(SEAL_WORD_HEADER)) begin
        seal_head_ok_r <= (s1_data_r[31:0] == SEAL_MAGIC) && (s1_data_r[63:32] == i_candidate);
      end
      if (s1_seal_r && s1_word_r == WORD_W'(SEAL_WORD_HEADER + 1)) begin
        seal_pages_r <= s1_data_r[31:0];
        if (s1_link_count == '0 || 32'(s1_link_count) > CHAIN_LINKS) links_ok_r <= 1'b0;
      end
      if (s1_in_links) begin
        if (LINK_COUNT_W'(s1_link) < i_links.count && !link_ok) links_ok_r <= 1'b0;
      end
    end

    if (s1_valid_r && !s1_payload_r) begin
      zeros_r <= zeros_base + ZERO_COUNT_W'(7'(BEAT_W) - count_ones(s1_data_r));
      if (s1_header_word != WORD_W'(HEADER_CRC_WORD)) begin
        header_crc_r <= crc32c_beat(header_crc_base, s1_data_r);
      end
      if (s1_last_r) begin
        trailer_fail_r <= s1_fail_r;
      end
    end

    if (count_pending_r) begin
      unplaced_r <= unplaced_r + SEQ_CNT_W'(count_ones(count_word_r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r && !s1_payload_r) begin
      if (s1_header_word == '0) word0_r <= s1_data_r;
      if (s1_header_word == WORD_W'(1)) begin
        seq_r  <= s1_data_r[SEQ_W-1:0];
        type_r <= s1_data_r[23:16];
      end
      if (s1_header_word == WORD_W'(HEADER_CRC_WORD)) begin
        header_crc_ok_r  <= (crc32c_final(header_crc_r) == s1_data_r[31:0]);
        payload_crc_ok_r <= (crc32c_final(payload_crc_r) == s1_data_r[63:32]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    link_pick_r <= link_pick;
  end

  // Not-placed bits below N, counted a cycle later
  always_ff @(posedge i_clk) begin
    count_word_r <= s1_data_r & pages_below(seal_pages_r, UNPLACED_ADDR_W'(unplaced_word));
  end

  // Seal record writes
  always_ff @(posedge i_clk) begin
    o_crc_addr      <= CRC_ADDR_W'(crc_word);
    o_crc_data      <= s1_data_r;
    o_unplaced_addr <= UNPLACED_ADDR_W'(unplaced_word);
    o_unplaced_data <= s1_data_r;
  end

  // Verdict
  assign generation = word0_r[63:32];
  assign seq = seq_r;
  assign page_type = type_r;
  assign magic_ok = (word0_r[31:0] == PAGE_MAGIC);
  assign range_ok = (32'(seq) < MAX_PAGES) && (page_type >= PT_DATA) && (page_type <= PT_TAG) &&
      (generation >= i_gen_min) && (generation <= i_gen_max);
  assign seal_ok = seal_head_ok_r && links_ok_r && (seal_pages_r < 32'(MAX_PAGES)) &&
      (seal_pages_r[SEQ_W-1:0] == seq);

  // The read's tag leaves the queue with its final beat, so it is carried
  // along to the verdict.
  always_ff @(posedge i_clk) begin
    if (take_final) s1_tag_r <= cw_tag;
    if (s1_valid_r && s1_final_r) finish_tag_r <= s1_tag_r;
  end

  always_ff @(posedge i_clk) begin
    if (finish_r) begin
      o_res.kind         <= finish_tag_r.kind;
      o_res.place        <= {finish_tag_r.chan, finish_tag_r.die};
      o_res.erased       <= trailer_fail_r && (zeros_r <= ZERO_COUNT_W'(ERASED_ZEROS));
      o_res.trailer_fail <= trailer_fail_r;
      o_res.header_ok    <= !trailer_fail_r && magic_ok && header_crc_ok_r;
      o_res.range_ok     <= range_ok;
      o_res.generation   <= generation;
      o_res.seq          <= seq;
      o_res.page_type    <= page_type;
      o_res.chunk_fails  <= chunk_fails_r;
      o_res.crc_match    <= payload_crc_ok_r;
      o_res.crc          <= crc32c_final(payload_crc_r);
      o_res.seal_ok      <= seal_ok;
      o_res.pages        <= seal_pages_r[SEQ_W-1:0];
      o_res.unplaced     <= unplaced_r;
      o_res.link_match   <= generation == i_links.generation[link_pick_r];
      o_res.link_earlier <= LINK_COUNT_W'(link_pick_r) + 1'b1 != i_links.count;
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      codeword_r      <= '0;
      beat_r          <= '0;
      trailer_beat_r  <= '0;
      count_pending_r <= 1'b0;
      finish_r        <= 1'b0;
      o_res_valid     <= 1'b0;
      o_crc_we        <= 1'b0;
      o_unplaced_we   <= 1'b0;
    end else begin
      codeword_r      <= codeword_nxt;
      beat_r          <= beat_nxt;
      trailer_beat_r  <= trailer_beat_nxt;
      count_pending_r <= s1_valid_r && s1_in_unplaced;
      finish_r        <= s1_valid_r && s1_final_r;
      o_res_valid     <= finish_r || held;
      o_crc_we        <= s1_valid_r && s1_in_crc_list;
      o_unplaced_we   <= s1_valid_r && s1_in_unplaced;
    end
  end

`ifndef SYNTHESIS
  property p_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_msg_ready;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else $error("psb_resume_check ready high in reset");

  property p_beats_tagged;
    @(posedge i_clk) disable iff (!i_rst_n) i_msg_valid |-> kind_valid;
  endproperty
  a_beats_tagged :
  assert property (p_beats_tagged)
  else $error("psb_resume_check message beat with no codeword tag");

  // every codeword of a full read carries the tag of its first one
  read_tag_t sva_full_tag_r;

  always_ff @(posedge i_clk) begin
    if (take && !cw_trailer && beat_r == '0 && codeword_r == '0) sva_full_tag_r <= cw_tag;
  end

  property p_full_tag_steady;
    @(posedge i_clk) disable iff (!i_rst_n) take && !cw_trailer && (beat_r != '0 || codeword_r != '0)
        |-> cw_tag == sva_full_tag_r;
  endproperty
  a_full_tag_steady :
  assert property (p_full_tag_steady)
  else $error("psb_resume_check full read changed its tag midway");

  // a held verdict is never overwritten
  property p_verdict_held;
    @(posedge i_clk) disable iff (!i_rst_n) held |-> !finish_r ##1 o_res_valid && $stable(
        o_res
    );
  endproperty
  a_verdict_held :
  assert property (p_verdict_held)
  else $error("psb_resume_check verdict replaced before it was taken");

  // codeword ends fall where the page format puts them
  property p_last_placed;
    @(posedge i_clk) disable iff (!i_rst_n) take |-> i_msg_last == (cw_trailer ?
        (trailer_beat_r == 4'(TRAILER_MSG_BEATS - 1)) : !beat_r[PAGE_BEAT_W-1] ?
        (beat_r[6:0] == 7'(CHUNK_BEATS - 1)) : (beat_r[3:0] == 4'(TRAILER_MSG_BEATS - 1)));
  endproperty
  a_last_placed :
  assert property (p_last_placed)
  else $error("psb_resume_check codeword end at beat %0d", beat_r);

  // The trailer's link is picked from a sequence number taken at least a
  // dozen beats before the verdict.
  property p_link_pick_settled;
    @(posedge i_clk) disable iff (!i_rst_n) finish_r |-> link_pick_r == link_pick;
  endproperty
  a_link_pick_settled :
  assert property (p_link_pick_settled)
  else $error("psb_resume_check trailer link picked from a stale sequence number");

  // a seal that passes carries one to four links
  property p_seal_links;
    @(posedge i_clk) disable iff (!i_rst_n) finish_r && finish_tag_r.kind == RK_SEAL && seal_ok |->
        i_links.count != '0 && 32'(i_links.count) <= CHAIN_LINKS;
  endproperty
  a_seal_links :
  assert property (p_seal_links)
  else $error("psb_resume_check seal with %0d links passed", i_links.count);

  a_known_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_kind_valid |-> i_kind.kind inside {RK_TRAILER, RK_SEAL, RK_PAGE})
  else $error("psb_resume_check codeword tag of unknown kind");

  // a trailer read between two chunks of a page
  c_trailer_inside_page :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      take && cw_trailer && (beat_r != '0 || codeword_r != '0));
`endif

endmodule
