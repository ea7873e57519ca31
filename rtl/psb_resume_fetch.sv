// Page reads of pass 2. The walk hands us each page it wants read in full,
// and we keep it in a slot until its verdict has been recorded or counted.
// Every decoder without an open page read gets the next waiting page whose
// channel has no page read open, so the decoders work side by side whatever
// the other is doing. One page is picked a cycle and shown to fq on the port
// of its decoder, and the read stays open until fq has taken its status.
module psb_resume_fetch
  import psb_pkg::*;
  import psb_resume_pkg::*;
#(
    parameter  int DECODERS   = 1,
    localparam int DECODER_IW = (DECODERS > 1) ? $clog2(DECODERS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_drain,
    input logic              i_walk_idle,
    input logic [CHAN_W-1:0] i_walk_chan,

    // page reads through fq, a port for each decoder
    output logic        [DECODERS-1:0] o_preq_valid,
    input  logic        [DECODERS-1:0] i_preq_ready,
    output flash_addr_t [DECODERS-1:0] o_preq_addr,
    output logic        [DECODERS-1:0] o_issue,
    input  logic        [DECODERS-1:0] i_page_done,
    output logic        [DECODERS-1:0] o_open,

    // pages the walk wants
    input  logic                    i_push,
    output logic                    o_push_ready,
    input  flash_addr_t             i_push_addr,
    input  logic        [SEQ_W-1:0] i_push_seq,
    input  logic        [      7:0] i_push_type,
    input  logic        [     31:0] i_push_crc,
    input  logic        [SEQ_W-1:0] i_pending_seq,
    output logic                    o_pending,
    output logic                    o_empty,

    // page verdicts
    input  logic     [DECODERS-1:0] i_res_valid,
    output logic     [DECODERS-1:0] o_res_ready,
    input  verdict_t [DECODERS-1:0] i_res,

    // page table and counters
    output logic                    o_record,
    output logic        [SEQ_W-1:0] o_record_seq,
    output logic        [      2:0] o_record_type,
    output logic                    o_record_earlier,
    output flash_addr_t             o_record_addr,
    output logic                    o_count,
    output logic                    o_conflict,
    output logic        [      4:0] o_chunk_fails
);

  localparam int LANE_READS = 2;

  // slots
  logic        [ FETCH_SLOTS-1:0]                   valid_r;
  logic        [ FETCH_SLOTS-1:0]                   valid_nxt;
  logic        [ FETCH_SLOTS-1:0]                   issued_r;
  logic        [ FETCH_SLOTS-1:0]                   issued_nxt;
  flash_addr_t [ FETCH_SLOTS-1:0]                   addr_r;
  logic        [ FETCH_SLOTS-1:0][       SEQ_W-1:0] seq_r;
  logic        [ FETCH_SLOTS-1:0][             7:0] type_r;
  logic        [ FETCH_SLOTS-1:0][            31:0] crc_r;
  logic        [ FETCH_SLOTS-1:0]                   chan_busy;
  logic        [ FETCH_SLOTS-1:0]                   walk_chan;
  logic        [ FETCH_SLOTS-1:0]                   eligible;
  logic        [ FETCH_SLOTS-1:0]                   pending;
  logic        [ FETCH_SLOTS-1:0]                   free;
  logic        [FETCH_SLOT_W-1:0]                   first;
  logic        [FETCH_SLOT_W-1:0]                   free_slot;

  // decoders and their offers
  logic        [    DECODERS-1:0]                   open_r;
  logic        [    DECODERS-1:0]                   open_nxt;
  logic        [    DECODERS-1:0][FETCH_SLOT_W-1:0] open_slot_r;
  logic        [    DECODERS-1:0][      CHAN_W-1:0] open_chan_r;
  logic        [    DECODERS-1:0]                   lane_push_ready;
  logic        [    DECODERS-1:0]                   can_take;
  logic        [  DECODER_IW-1:0]                   free_dec;
  logic                                             pick;
  logic        [    DECODERS-1:0]                   offer_r;
  logic        [    DECODERS-1:0]                   offer_nxt;
  logic        [    DECODERS-1:0]                   accept;

  // verdicts
  logic        [    DECODERS-1:0]                   lane_valid;
  logic        [    DECODERS-1:0][FETCH_SLOT_W-1:0] lane_slot;
  logic                                             res_take;
  logic        [  DECODER_IW-1:0]                   res_lane;
  logic        [FETCH_SLOT_W-1:0]                   done_slot;
  // only the page checks of a verdict are looked at
  /* verilator lint_off UNUSEDSIGNAL */
  verdict_t                                         res;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                             good;

  // Slot picks, from registered state only. A channel is busy while a
  // decoder's page read on it is open. That is tracked by decoder and not by
  // slot, because a verdict can free its slot before fq has taken the read's
  // status, and the slot can take a new page meanwhile.
  always_comb begin
    for (int slot = 0; slot < FETCH_SLOTS; slot++) begin
      chan_busy[slot] = 1'b0;
      for (int decoder = 0; decoder < DECODERS; decoder++) begin
        if (open_r[decoder] && open_chan_r[decoder] == addr_r[slot].chan) begin
          chan_busy[slot] = 1'b1;
        end
      end
      // the walk's own channel waits while the walk moves on
      walk_chan[slot] = !i_walk_idle && addr_r[slot].chan == i_walk_chan;
      eligible[slot]  = valid_r[slot] && !issued_r[slot] && !chan_busy[slot] && !walk_chan[slot];
      pending[slot]   = valid_r[slot] && seq_r[slot] == i_pending_seq;
      free[slot]      = !valid_r[slot];
    end
  end

  always_comb begin
    first     = '0;
    free_slot = '0;
    for (int slot = FETCH_SLOTS - 1; slot >= 0; slot--) begin
      if (eligible[slot]) first = FETCH_SLOT_W'(slot);
      if (free[slot]) free_slot = FETCH_SLOT_W'(slot);
    end
  end

  always_comb begin
    free_dec = '0;
    for (int decoder = DECODERS - 1; decoder >= 0; decoder--) begin
      if (can_take[decoder]) free_dec = DECODER_IW'(decoder);
    end
  end

  assign can_take = ~open_r & lane_push_ready;
  assign pick = !i_drain && eligible != '0 && can_take != '0;
  assign o_pending = pending != '0;
  assign o_empty = valid_r == '0;
  assign o_push_ready = (free != '0) && !i_drain;
  assign o_open = open_r;

  // Offers, held until fq takes them
  always_comb begin
    offer_nxt = offer_r & ~i_preq_ready;
    if (pick) offer_nxt[free_dec] = 1'b1;
  end

  for (genvar decoder = 0; decoder < DECODERS; decoder++) begin : g_offer
    assign o_preq_valid[decoder] = i_rst_n && offer_r[decoder];
    assign o_preq_addr[decoder]  = addr_r[open_slot_r[decoder]];
  end

  assign accept  = o_preq_valid & i_preq_ready;
  assign o_issue = accept;

  // Verdicts, one a cycle, lowest decoder first
  always_comb begin
    res_lane = '0;
    for (int lane = DECODERS - 1; lane >= 0; lane--) begin
      if (i_res_valid[lane]) res_lane = DECODER_IW'(lane);
    end
  end

  assign res_take = i_res_valid != '0;
  assign res = i_res[res_lane];
  assign done_slot = lane_slot[res_lane];

  always_comb begin
    o_res_ready = '0;
    o_res_ready[res_lane] = res_take;
  end

  assign good = (res.chunk_fails == '0) && res.header_ok && res.crc_match &&
      (res.crc == crc_r[done_slot]) && res.link_match && (res.seq == seq_r[done_slot]) &&
      (res.page_type == type_r[done_slot]);

  // Verdicts that come back after a stop are dropped.
  assign o_count = res_take && !i_drain;
  assign o_record = o_count && good;
  assign o_conflict = o_count && !good;
  assign o_chunk_fails = res.chunk_fails;
  assign o_record_seq = seq_r[done_slot];
  assign o_record_type = type_r[done_slot][2:0];
  assign o_record_earlier = res.link_earlier;
  assign o_record_addr = addr_r[done_slot];

  // Slots of each decoder's page reads, in offer order
  for (genvar lane = 0; lane < DECODERS; lane++) begin : g_lane
    psb_fifo #(
        .WIDTH(FETCH_SLOT_W),
        .DEPTH(LANE_READS)
    ) u_slots (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(pick && free_dec == DECODER_IW'(lane)),
        .o_push_ready(lane_push_ready[lane]),
        .i_push_data (first),
        .o_pop_valid (lane_valid[lane]),
        .i_pop_ready (o_res_ready[lane]),
        .o_pop_data  (lane_slot[lane]),
        /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
        .o_count     ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // Slot and decoder state. A picked page is open from the pick, so its
  // channel and decoder are taken before the offer is seen.
  always_comb begin
    valid_nxt  = valid_r;
    issued_nxt = issued_r;
    open_nxt   = open_r & ~i_page_done;
    if (pick) begin
      issued_nxt[first]  = 1'b1;
      open_nxt[free_dec] = 1'b1;
    end
    if (res_take) begin
      valid_nxt[done_slot]  = 1'b0;
      issued_nxt[done_slot] = 1'b0;
    end
    if (i_push && o_push_ready) begin
      valid_nxt[free_slot]  = 1'b1;
      issued_nxt[free_slot] = 1'b0;
    end
    // a stop drops the pages not yet offered
    if (i_drain) begin
      for (int slot = 0; slot < FETCH_SLOTS; slot++) begin
        if (!issued_nxt[slot]) valid_nxt[slot] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push && o_push_ready) begin
      addr_r[free_slot] <= i_push_addr;
      seq_r[free_slot]  <= i_push_seq;
      type_r[free_slot] <= i_push_type;
      crc_r[free_slot]  <= i_push_crc;
    end
    if (pick) begin
      open_slot_r[free_dec] <= first;
      open_chan_r[free_dec] <= addr_r[first].chan;
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      issued_r <= '0;
      open_r   <= '0;
      offer_r  <= '0;
    end else begin
      valid_r  <= valid_nxt;
      issued_r <= issued_nxt;
      open_r   <= open_nxt;
      offer_r  <= offer_nxt;
    end
  end

`ifndef SYNTHESIS
  property p_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |=> o_preq_valid == '0 && (o_res_ready == '0 || i_res_valid != '0);
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else $error("psb_resume_fetch read offered out of reset");

  for (genvar decoder = 0; decoder < DECODERS; decoder++) begin : g_sva_port
    a_preq_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_preq_valid[decoder] && !i_preq_ready[decoder] |=> o_preq_valid[decoder] &&
        $stable(
        o_preq_addr[decoder]
    ))
    else $error("psb_resume_fetch page read request dropped or changed while waiting");
  end

  // an offer only to a decoder whose last page read is closed
  property p_offer_sound;
    @(posedge i_clk) disable iff (!i_rst_n) (offer_r & ~open_r) == '0 && (o_preq_valid & ~$past(
        o_preq_valid
    ) & $past(
        open_r
    )) == '0;
  endproperty
  a_offer_sound :
  assert property (p_offer_sound)
  else $error("psb_resume_fetch page read offered to a decoder with one open");

  // A decoder without a page read never waits while a page could go to it
  property p_decoder_fed;
    @(posedge i_clk) disable iff (!i_rst_n) can_take != '0 && eligible != '0 && !i_drain |-> pick;
  endproperty
  a_decoder_fed :
  assert property (p_decoder_fed)
  else $error("psb_resume_fetch decoder left idle with a page read waiting");

  property p_verdict_known;
    @(posedge i_clk) disable iff (!i_rst_n) res_take |-> lane_valid[res_lane] &&
        issued_r[done_slot] && valid_r[done_slot];
  endproperty
  a_verdict_known :
  assert property (p_verdict_known)
  else $error("psb_resume_fetch page verdict with no page read on its decoder");

  property p_done_known;
    @(posedge i_clk) disable iff (!i_rst_n) (i_page_done & ~open_r) == '0 &&
        (i_page_done & offer_r) == '0;
  endproperty
  a_done_known :
  assert property (p_done_known)
  else $error("psb_resume_fetch page read done on a decoder with none taken by fq");

  // one copy of a sequence number at a time, so the first good copy wins
  property p_one_copy;
    @(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_push_ready &&
        i_pending_seq == i_push_seq && !o_pending;
  endproperty
  a_one_copy :
  assert property (p_one_copy)
  else $error("psb_resume_fetch page %0d pushed while a copy is pending", i_push_seq);

  // page reads open: one a channel
  for (genvar decoder = 1; decoder < DECODERS; decoder++) begin : g_sva_open
    for (genvar other = 0; other < decoder; other++) begin : g_other
      a_open_channels :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          open_r[decoder] && open_r[other] |-> open_chan_r[decoder] != open_chan_r[other])
      else $error("psb_resume_fetch two page reads open on channel %0d", open_chan_r[decoder]);
    end
  end

  property p_one_read_a_channel;
    @(posedge i_clk) disable iff (!i_rst_n) pick |-> !chan_busy[first];
  endproperty
  a_one_read_a_channel :
  assert property (p_one_read_a_channel)
  else $error("psb_resume_fetch page read on a channel that has one open");

  // nothing new once stopped
  property p_no_read_when_stopping;
    @(posedge i_clk) disable iff (!i_rst_n) i_drain |-> !pick;
  endproperty
  a_no_read_when_stopping :
  assert property (p_no_read_when_stopping)
  else $error("psb_resume_fetch page read picked while stopping");

  // a page held back as the walk's channel goes once the walk moves on
  c_walk_moved_on :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pick && !i_walk_idle && !$past(
      i_walk_idle
  ) && addr_r[first].chan == $past(
      i_walk_chan
  ) && i_walk_chan != $past(
      i_walk_chan
  ));

  // a page of the walk's own channel goes while the walk waits or has ended
  c_walk_lapsed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      pick && i_walk_idle && addr_r[first].chan == i_walk_chan);
`endif

endmodule
