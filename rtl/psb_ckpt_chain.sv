// Freeze check and repeat-dump chain of the checkpoint unit. At a freeze we
// count the journal, bitmap and tag pages and the seal still to come, and a
// repeat dump goes on only when they fit in the pool and below MAX_PAGES. We
// keep the links of the chain as the last sealed dump left them, and a working
// copy for the dump in progress: a repeat dump numbers its pages on from the
// previous dump's data pages and adds its own link, or replaces a previous
// link that has no pages. The working copy becomes the chain when the dump's
// seal ends, placed or not.
module psb_ckpt_chain
  import psb_pkg::*;
#(
    parameter  int TAG_PAGES = 2,
    // the build's page limit, which hides the package's widest-build value
    /* verilator lint_off VARHIDDEN */
    parameter  int MAX_PAGES = 768,
    /* verilator lint_on VARHIDDEN */
    localparam int PLAN_W    = 8,
    localparam int NEED_W    = PLAN_W + 1,
    localparam int COUNT_W   = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [GEN_W-1:0] i_generation,

    // freeze
    input  logic                        i_repeat,
    input  logic                        i_start,
    input  logic                        i_prep,
    input  logic                        i_snap_busy,
    input  logic        [   PLAN_W-1:0] i_journal_pages,
    input  logic        [   PLAN_W-1:0] i_bitmap_pages,
    input  logic        [SEQ_CNT_W-1:0] i_free_pages,
    output logic                        o_commit,
    output logic                        o_refuse,
    output sweep_mode_e                 o_sweep_mode,
    output logic        [SEQ_CNT_W-1:0] o_start_seq,

    // space still to come
    output logic [   NEED_W-1:0] o_need,
    output logic [   NEED_W-1:0] o_after_journal,
    output logic [SEQ_CNT_W-1:0] o_seq_limit,

    // progress of the dump
    input logic                 i_data_end,
    input logic [SEQ_CNT_W-1:0] i_next_seq,
    input logic                 i_seal_end,

    // the dump in progress
    output logic [      GEN_W-1:0]             o_generation,
    output logic [    COUNT_W-1:0]             o_link_count,
    output logic [CHAIN_LINKS-1:0][BEAT_W-1:0] o_links,
    output logic [ APB_DATA_W-1:0]             o_dump_links,

    // a further repeat dump would need a fifth link
    output logic o_chain_full
);

  localparam int LINK_W = $clog2(CHAIN_LINKS);

  typedef struct packed {
    logic [GEN_W-1:0]     generation;
    logic [SEQ_CNT_W-1:0] first;
  } link_t;

  // freeze
  logic                    prep_ready_r;
  logic                    room_ok;
  logic                    codes_final_r;
  logic  [     NEED_W-1:0] need_r;
  logic  [     NEED_W-1:0] after_journal_r;
  logic  [  SEQ_CNT_W-1:0] seq_limit_r;

  // chain as sealed
  link_t [CHAIN_LINKS-1:0] chain_links_r;
  logic  [    COUNT_W-1:0] chain_count_r;
  logic  [  SEQ_CNT_W-1:0] chain_next_r;
  logic  [      GEN_W-1:0] chain_generation_r;
  logic                    chain_full_r;

  // dump in progress
  link_t [CHAIN_LINKS-1:0] links_r;
  link_t [CHAIN_LINKS-1:0] links_nxt;
  logic  [    COUNT_W-1:0] count_r;
  logic  [    COUNT_W-1:0] count_nxt;
  logic  [  SEQ_CNT_W-1:0] first_r;
  logic  [      GEN_W-1:0] generation_r;
  logic  [      GEN_W-1:0] generation_nxt;
  logic  [  SEQ_CNT_W-1:0] data_end_r;
  logic  [  SEQ_CNT_W-1:0] last_first;
  logic                    replace_last;

  // freeze decision
  // A repeat dump changes nothing before this check passes, so a refused
  // dump leaves the chain as sealed.
  assign room_ok = (i_free_pages >= SEQ_CNT_W'(need_r)) &&
      ((32'(chain_next_r) + 32'(need_r)) <= MAX_PAGES);
  assign o_commit = i_prep && prep_ready_r && (!i_repeat || room_ok);
  assign o_refuse = i_prep && prep_ready_r && i_repeat && !room_ok;
  assign o_start_seq = i_repeat ? chain_next_r : '0;

  // After a freeze that never reached DRAIN the codes are already moved to
  // the inherited codes, so the sweep keeps those.
  always_comb begin
    o_sweep_mode = SWEEP_FRESH;
    if (i_repeat) o_sweep_mode = codes_final_r ? SWEEP_INHERIT : SWEEP_KEEP;
  end

  // links of a new dump
  assign last_first   = chain_links_r[LINK_W'(chain_count_r-1'b1)].first;
  assign replace_last = (last_first == chain_next_r);

  always_comb begin
    links_nxt      = chain_links_r;
    count_nxt      = chain_count_r;
    generation_nxt = chain_generation_r + 1'b1;
    if (!i_repeat) begin
      generation_nxt = i_generation;
      links_nxt      = '0;
      links_nxt[0]   = '{generation: i_generation, first: '0};
      count_nxt      = COUNT_W'(1);
    end else if (replace_last) begin
      links_nxt[LINK_W'(chain_count_r-1'b1)] = '{generation: generation_nxt, first: chain_next_r};
    end else begin
      links_nxt[LINK_W'(chain_count_r)] = '{generation: generation_nxt, first: chain_next_r};
      count_nxt = chain_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prep_ready_r       <= 1'b0;
      codes_final_r      <= 1'b0;
      need_r             <= '0;
      after_journal_r    <= '0;
      seq_limit_r        <= '0;
      chain_links_r      <= '0;
      chain_count_r      <= '0;
      chain_next_r       <= '0;
      chain_generation_r <= '0;
      chain_full_r       <= 1'b0;
      links_r            <= '0;
      count_r            <= '0;
      first_r            <= '0;
      generation_r       <= '0;
      data_end_r         <= '0;
    end else begin
      // pages still to come after the data pages, and after the journal pages
      prep_ready_r <= i_prep && !i_snap_busy && !i_start;
      if (i_prep && !prep_ready_r) begin
        need_r <= NEED_W'(i_journal_pages) + NEED_W'(i_bitmap_pages) + NEED_W'(TAG_PAGES + 1);
        after_journal_r <= NEED_W'(i_bitmap_pages) + NEED_W'(TAG_PAGES + 1);
      end

      if (o_commit) begin
        seq_limit_r   <= SEQ_CNT_W'(MAX_PAGES) - SEQ_CNT_W'(need_r);
        codes_final_r <= 1'b0;
        links_r       <= links_nxt;
        count_r       <= count_nxt;
        first_r       <= o_start_seq;
        generation_r  <= generation_nxt;
        data_end_r    <= o_start_seq;
      end
      if (i_data_end) begin
        data_end_r <= i_next_seq;
      end
      if (i_seal_end) begin
        codes_final_r <= 1'b1;
        chain_links_r <= links_r;
        chain_count_r <= count_r;
        chain_next_r <= data_end_r;
        chain_generation_r <= generation_r;
        chain_full_r       <= (32'(count_r) == CHAIN_LINKS) &&
            (links_r[CHAIN_LINKS-1].first != data_end_r);
      end
    end
  end

  always_comb begin
    o_links = '0;
    for (int link = 0; link < CHAIN_LINKS; link++) begin
      if (COUNT_W'(link) < count_r) begin
        o_links[link] = {links_r[link].generation, 32'(links_r[link].first)};
      end
    end
  end

  assign o_need          = need_r;
  assign o_after_journal = after_journal_r;
  assign o_seq_limit     = seq_limit_r;
  assign o_generation    = generation_r;
  assign o_link_count    = count_r;
  assign o_dump_links    = {3'd0, first_r, 13'd0, count_r};
  assign o_chain_full    = chain_full_r;

`ifndef SYNTHESIS
  logic links_ordered;

  always_comb begin
    links_ordered = 1'b1;
    for (int link = 1; link < CHAIN_LINKS; link++) begin
      if (COUNT_W'(link) < count_r && (links_r[link].first <= links_r[link-1].first ||
          links_r[link].generation <= links_r[link-1].generation)) begin
        links_ordered = 1'b0;
      end
    end
  end

  property p_links_ordered;
    @(posedge i_clk) disable iff (!i_rst_n) links_ordered;
  endproperty
  a_links_ordered :
  assert property (p_links_ordered)
  else $error("psb_ckpt_chain link first pages or generations do not increase");

  property p_link_count;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= CHAIN_LINKS &&
        (count_r == '0 || (links_r[0].first == '0 &&
        links_r[LINK_W'(count_r-1'b1)].first == first_r &&
        links_r[LINK_W'(count_r-1'b1)].generation == generation_r));
  endproperty
  a_link_count :
  assert property (p_link_count)
  else $error("psb_ckpt_chain link table does not end with the dump in progress");

  property p_no_fifth_link;
    @(posedge i_clk) disable iff (!i_rst_n) o_commit && i_repeat |-> !chain_full_r &&
        chain_count_r != '0;
  endproperty
  a_no_fifth_link :
  assert property (p_no_fifth_link)
  else $error("psb_ckpt_chain repeat dump started on a full chain");

  property p_room_at_commit;
    @(posedge i_clk) disable iff (!i_rst_n) o_commit |-> 32'(o_start_seq) + 32'(need_r) <=
        MAX_PAGES;
  endproperty
  a_room_at_commit :
  assert property (p_room_at_commit)
  else $error("psb_ckpt_chain dump started without sequence numbers for its last pages");

  property p_first_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(first_r) < MAX_PAGES && data_end_r >= first_r;
  endproperty
  a_first_in_range :
  assert property (p_first_in_range)
  else $error("psb_ckpt_chain first page %0d out of range", first_r);
`endif

endmodule
