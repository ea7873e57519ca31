// Seal payload builder. We keep the page records that the seal lists (CRCs in
// two 32-bit banks, even and odd pages, read together as one payload word, and
// the not-placed bits in flops) and stream the 2,048 payload words from word 0
// on every seal start. The entry codes are read from the status RAM one word a
// cycle, so the stream runs at one beat a cycle. At a freeze we clear the
// not-placed bits from the dump's first page on, one word a cycle, and keep
// those of the pages that the chain inherits.
module psb_ckpt_seal
  import psb_pkg::*;
#(
    parameter  int ENTRIES      = 2048,
    // the build's page limit, which hides the package's widest-build value
    /* verilator lint_off VARHIDDEN */
    parameter  int MAX_PAGES    = ENTRIES / SLOTS + 256,
    /* verilator lint_on VARHIDDEN */
    localparam int HEAD_WORDS   = SEAL_WORD_CRC,
    localparam int STATUS_WORDS = ENTRIES * 2 / BEAT_W,
    localparam int STATUS_W     = $clog2(STATUS_WORDS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // page records
    input  logic                 i_clear,
    input  logic [SEQ_CNT_W-1:0] i_keep_below,
    output logic                 o_clearing,
    output logic                 o_kept_unplaced,
    input  logic                 i_page_valid,
    input  logic [    SEQ_W-1:0] i_page_seq,
    input  logic [         31:0] i_page_crc,
    input  logic                 i_page_unplaced,
    input  logic [SEQ_CNT_W-1:0] i_pages,

    // words 0 to 7 and the chain links, stable while the seal is streamed
    input logic [ HEAD_WORDS-1:0][BEAT_W-1:0] i_head,
    input logic [CHAIN_LINKS-1:0][BEAT_W-1:0] i_links,

    // seal stream
    input  logic              i_enable,
    input  logic              i_start_valid,
    output logic              o_start_ready,
    output logic              o_seal_valid,
    input  logic              i_seal_ready,
    output logic [BEAT_W-1:0] o_seal_data,
    output logic              o_seal_last,
    output logic              o_busy,

    // entry codes from the status RAM
    output logic                o_status_read,
    output logic [STATUS_W-1:0] o_status_word,
    input  logic [  BEAT_W-1:0] i_status_codes
);

  localparam int CRC_WORDS = MAX_PAGES / 2;
  localparam int CRC_W = $clog2(CRC_WORDS);
  localparam int UNPLACED_WORDS = (MAX_PAGES + BEAT_W - 1) / BEAT_W;
  localparam int UNPLACED_W = $clog2(UNPLACED_WORDS);
  localparam int BIT_W = $clog2(BEAT_W);
  localparam int LINK_W = $clog2(CHAIN_LINKS);
  localparam int WORD_W = $clog2(PAYLOAD_BEATS);
  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);

  typedef enum logic [2:0] {
    PART_HEAD,
    PART_CRC,
    PART_STATUS,
    PART_UNPLACED,
    PART_LINKS,
    PART_ZERO
  } part_e;

  typedef struct packed {
    logic              last;
    logic [BEAT_W-1:0] data;
  } seal_beat_t;

  // page records
  logic [UNPLACED_WORDS-1:0][BEAT_W-1:0] unplaced_r;
  logic clearing_r;
  logic [UNPLACED_W-1:0] clear_word_r;
  logic [BEAT_W-1:0] keep_mask;
  logic [BEAT_W-1:0] kept_bits;
  logic kept_unplaced_r;
  logic crc_even_we;
  logic crc_odd_we;
  logic [CRC_W-1:0] crc_waddr;
  logic [31:0] crc_even_rdata;
  logic [31:0] crc_odd_rdata;

  // word issue
  logic streaming_r;
  logic [WORD_W-1:0] word_r;
  logic issue;
  logic credit;
  part_e part;
  logic [WORD_W-1:0] crc_offset;
  logic crc_read;

  // RAM output stage
  logic stage_valid_r;
  part_e stage_part_r;
  logic stage_last_r;
  logic [BEAT_W-1:0] stage_head_r;
  logic stage_even_ok_r;
  logic stage_odd_ok_r;
  logic [UNPLACED_W-1:0] stage_unplaced_r;
  logic [LINK_W-1:0] stage_link_r;
  seal_beat_t stage_beat;

  // output FIFO
  logic fifo_ready;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  seal_beat_t out_beat;

  // records
  assign crc_waddr   = CRC_W'(i_page_seq >> 1);
  assign crc_even_we = i_page_valid && !i_page_seq[0];
  assign crc_odd_we  = i_page_valid && i_page_seq[0];

  psb_ram_1r1w #(
      .WIDTH(32),
      .DEPTH(CRC_WORDS)
  ) u_crc_even (
      .i_clk  (i_clk),
      .i_we   (crc_even_we),
      .i_waddr(crc_waddr),
      .i_wdata(i_page_crc),
      .i_re   (crc_read),
      .i_raddr(CRC_W'(crc_offset)),
      .o_rdata(crc_even_rdata)
  );

  psb_ram_1r1w #(
      .WIDTH(32),
      .DEPTH(CRC_WORDS)
  ) u_crc_odd (
      .i_clk  (i_clk),
      .i_we   (crc_odd_we),
      .i_waddr(crc_waddr),
      .i_wdata(i_page_crc),
      .i_re   (crc_read),
      .i_raddr(CRC_W'(crc_offset)),
      .o_rdata(crc_odd_rdata)
  );

  // word issue
  assign o_start_ready = i_enable && !streaming_r && !stage_valid_r && (fifo_count == '0);
  assign credit = (32'(fifo_count) + 32'(stage_valid_r)) < FIFO_DEPTH;
  assign issue = streaming_r && credit;
  assign crc_offset = word_r - WORD_W'(SEAL_WORD_CRC);

  always_comb begin
    part = PART_ZERO;
    if (word_r < WORD_W'(HEAD_WORDS)) begin
      part = PART_HEAD;
    end else if (word_r >= WORD_W'(SEAL_WORD_CRC) &&
                 word_r < WORD_W'(SEAL_WORD_CRC + CRC_WORDS)) begin
      part = PART_CRC;
    end else if (word_r >= WORD_W'(SEAL_WORD_STATUS) &&
                 word_r < WORD_W'(SEAL_WORD_STATUS + STATUS_WORDS)) begin
      part = PART_STATUS;
    end else if (word_r >= WORD_W'(SEAL_WORD_UNPLACED) &&
                 word_r < WORD_W'(SEAL_WORD_UNPLACED + UNPLACED_WORDS)) begin
      part = PART_UNPLACED;
    end else if (word_r >= WORD_W'(SEAL_WORD_LINKS) &&
                 word_r < WORD_W'(SEAL_WORD_LINKS + CHAIN_LINKS)) begin
      part = PART_LINKS;
    end
  end

  assign crc_read = issue && (part == PART_CRC);
  assign o_status_read = issue && (part == PART_STATUS);
  assign o_status_word = STATUS_W'(word_r - WORD_W'(SEAL_WORD_STATUS));

  // assemble
  always_comb begin
    stage_beat.last = stage_last_r;
    case (stage_part_r)
      PART_HEAD: stage_beat.data = stage_head_r;
      PART_CRC: begin
        stage_beat.data = {
          stage_odd_ok_r ? crc_odd_rdata : 32'd0, stage_even_ok_r ? crc_even_rdata : 32'd0
        };
      end
      PART_STATUS: stage_beat.data = i_status_codes;
      PART_UNPLACED: stage_beat.data = unplaced_r[stage_unplaced_r];
      PART_LINKS: stage_beat.data = i_links[stage_link_r];
      default: stage_beat.data = '0;
    endcase
  end

  psb_fifo #(
      .WIDTH($bits(seal_beat_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(stage_valid_r),
      .o_push_ready(fifo_ready),
      .i_push_data (stage_beat),
      .o_pop_valid (o_seal_valid),
      .i_pop_ready (i_seal_ready),
      .o_pop_data  (out_beat),
      .o_count     (fifo_count)
  );

  assign o_seal_data = out_beat.data;
  assign o_seal_last = out_beat.last;
  assign o_busy = streaming_r || stage_valid_r || (fifo_count != '0);

  // not-placed bits kept below the first page of the dump
  always_comb begin
    keep_mask = '0;
    if (clear_word_r < UNPLACED_W'(i_keep_below >> BIT_W)) begin
      keep_mask = '1;
    end else if (clear_word_r == UNPLACED_W'(i_keep_below >> BIT_W)) begin
      for (int bit_index = 0; bit_index < BEAT_W; bit_index++) begin
        keep_mask[bit_index] = (BIT_W'(bit_index) < i_keep_below[BIT_W-1:0]);
      end
    end
  end

  assign kept_bits = unplaced_r[clear_word_r] & keep_mask;
  assign o_clearing = clearing_r;
  assign o_kept_unplaced = kept_unplaced_r;

  // control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      streaming_r     <= 1'b0;
      word_r          <= '0;
      stage_valid_r   <= 1'b0;
      unplaced_r      <= '0;
      clearing_r      <= 1'b0;
      clear_word_r    <= '0;
      kept_unplaced_r <= 1'b0;
    end else begin
      stage_valid_r <= issue;
      if (i_start_valid && o_start_ready) begin
        streaming_r <= 1'b1;
        word_r      <= '0;
      end else if (issue) begin
        word_r <= word_r + 1'b1;
        if (word_r == WORD_W'(PAYLOAD_BEATS - 1)) streaming_r <= 1'b0;
      end
      if (i_clear) begin
        clearing_r      <= 1'b1;
        clear_word_r    <= '0;
        kept_unplaced_r <= 1'b0;
      end else if (clearing_r) begin
        unplaced_r[clear_word_r] <= kept_bits;
        if (kept_bits != '0) kept_unplaced_r <= 1'b1;
        clear_word_r <= clear_word_r + 1'b1;
        if (clear_word_r == UNPLACED_W'(UNPLACED_WORDS - 1)) clearing_r <= 1'b0;
      end else if (i_page_valid && i_page_unplaced) begin
        unplaced_r[UNPLACED_W'(i_page_seq>>BIT_W)][i_page_seq[BIT_W-1:0]] <= 1'b1;
      end
    end
  end

  // word fields, qualified by the stage valid bit
  always_ff @(posedge i_clk) begin
    if (issue) begin
      stage_part_r     <= part;
      stage_last_r     <= (word_r == WORD_W'(PAYLOAD_BEATS - 1));
      stage_head_r     <= i_head[word_r[$clog2(HEAD_WORDS)-1:0]];
      stage_even_ok_r  <= SEQ_CNT_W'({crc_offset, 1'b0}) < i_pages;
      stage_odd_ok_r   <= SEQ_CNT_W'({crc_offset, 1'b1}) < i_pages;
      stage_unplaced_r <= UNPLACED_W'(word_r - WORD_W'(SEAL_WORD_UNPLACED));
      stage_link_r     <= LINK_W'(word_r - WORD_W'(SEAL_WORD_LINKS));
    end
  end

`ifndef SYNTHESIS
  property p_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |=> !o_seal_valid && !o_start_ready && !o_status_read;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else $error("psb_ckpt_seal handshake output high in reset");

  property p_seal_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_seal_valid && !i_seal_ready |=> o_seal_valid &&
        $stable(
        {o_seal_data, o_seal_last}
    );
  endproperty
  a_seal_stable :
  assert property (p_seal_stable)
  else $error("psb_ckpt_seal stream changed while stalled");

  property p_fifo_room;
    @(posedge i_clk) disable iff (!i_rst_n) stage_valid_r |-> fifo_ready;
  endproperty
  a_fifo_room :
  assert property (p_fifo_room)
  else $error("psb_ckpt_seal FIFO credit lost");

  property p_no_record_while_streaming;
    @(posedge i_clk) disable iff (!i_rst_n) o_busy || clearing_r |-> !i_page_valid && !i_clear;
  endproperty
  a_no_record_while_streaming :
  assert property (p_no_record_while_streaming)
  else $error("psb_ckpt_seal page record changed while the seal streams");

  property p_page_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_page_valid |-> 32'(i_page_seq) < MAX_PAGES;
  endproperty
  a_page_in_range :
  assert property (p_page_in_range)
  else $error("psb_ckpt_seal page %0d beyond MAX_PAGES", i_page_seq);

  property p_kept_below_first;
    @(posedge i_clk) disable iff (!i_rst_n) clearing_r && kept_bits != '0 |->
        (32'(clear_word_r) << BIT_W) < 32'(i_keep_below);
  endproperty
  a_kept_below_first :
  assert property (p_kept_below_first)
  else $error("psb_ckpt_seal kept a not-placed bit at or above the dump's first page");

  property p_keep_stable;
    @(posedge i_clk) disable iff (!i_rst_n) clearing_r |=> $stable(
        i_keep_below
    );
  endproperty
  a_keep_stable :
  assert property (p_keep_stable)
  else $error("psb_ckpt_seal first page changed during the clear sweep");
`endif

endmodule
