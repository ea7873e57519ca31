// Page reads of pass 2. The walk hands us each page it wants read in full,
// and we keep it in a slot until its verdict has been recorded or counted.
// Reads go out in groups of one per decoder, each on a channel of its own, so
// the decoders work on pages side by side. fq hands read k to decoder
// k % DECODERS, so we follow that rotation to know which checker answers.
module psb_resume_fetch
  import psb_pkg::*;
  import psb_resume_pkg::*;
#(
    parameter  int DECODERS  = 1,
    localparam int DECODER_W = (DECODERS > 1) ? $clog2(DECODERS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_drain,
    input logic i_walk_idle,

    // reads of the scan itself
    input  logic      i_scan_valid,
    output logic      o_scan_ready,
    input  read_req_t i_scan_rreq,
    input  logic      i_scan_seal,

    // reads through fq
    output logic      o_rreq_valid,
    input  logic      i_rreq_ready,
    output read_req_t o_rreq,

    // checker of each read's decoder
    output logic [DECODERS-1:0] o_issue,
    output logic                o_issue_full,
    output logic                o_issue_seal,
    output logic                o_issue_page,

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

  localparam int GROUP_W = DECODER_W + 1;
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
  logic        [ FETCH_SLOTS-1:0]                   eligible;
  logic        [ FETCH_SLOTS-1:0]                   other_chan;
  logic        [ FETCH_SLOTS-1:0]                   pending;
  logic        [ FETCH_SLOTS-1:0]                   in_flight;
  logic        [ FETCH_SLOTS-1:0]                   free;
  logic        [FETCH_SLOT_W-1:0]                   first;
  logic        [FETCH_SLOT_W-1:0]                   free_slot;
  logic                                             any_eligible;
  logic                                             second;

  // groups and the port
  logic        [     GROUP_W-1:0]                   group_left_r;
  logic        [     GROUP_W-1:0]                   group_left_nxt;
  logic                                             start;
  logic                                             fetch_valid;
  logic                                             lock_fetch_r;
  logic                                             lock_scan_r;
  logic        [FETCH_SLOT_W-1:0]                   shown_r;
  logic        [FETCH_SLOT_W-1:0]                   fetch_slot;
  logic                                             sel_fetch;
  logic                                             accept;
  logic                                             fetch_accept;
  logic        [   DECODER_W-1:0]                   lane_r;

  // verdicts
  logic        [    DECODERS-1:0]                   lane_push_ready;
  logic        [    DECODERS-1:0]                   lane_valid;
  logic        [    DECODERS-1:0][FETCH_SLOT_W-1:0] lane_slot;
  logic                                             res_take;
  logic        [   DECODER_W-1:0]                   res_lane;
  logic        [FETCH_SLOT_W-1:0]                   done_slot;
  // only the page checks of a verdict are looked at
  /* verilator lint_off UNUSEDSIGNAL */
  verdict_t                                         res;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                             good;

  // Slot picks
  always_comb begin
    for (int slot = 0; slot < FETCH_SLOTS; slot++) begin
      chan_busy[slot] = 1'b0;
      for (int other = 0; other < FETCH_SLOTS; other++) begin
        if (valid_r[other] && issued_r[other] && addr_r[other].chan == addr_r[slot].chan) begin
          chan_busy[slot] = 1'b1;
        end
      end
      eligible[slot]  = valid_r[slot] && !issued_r[slot] && !chan_busy[slot];
      in_flight[slot] = valid_r[slot] && issued_r[slot];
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
    for (int slot = 0; slot < FETCH_SLOTS; slot++) begin
      other_chan[slot] = eligible[slot] && addr_r[slot].chan != addr_r[first].chan;
    end
  end

  assign any_eligible = eligible != '0;
  assign second = other_chan != '0;
  assign o_pending = pending != '0;
  assign o_empty = valid_r == '0;
  assign o_push_ready = (free != '0) && !i_drain;

  // A group starts once the last one is done, with a page for every decoder
  // on channels of their own. A lone page goes out only when the walk waits.
  assign start = (in_flight == '0) && (group_left_r == '0) && !i_drain && any_eligible &&
      (DECODERS == 1 || second || i_walk_idle);
  assign fetch_valid = lock_fetch_r || (!i_drain && any_eligible && (group_left_r != '0 || start));
  assign fetch_slot = lock_fetch_r ? shown_r : first;

  // Port to fq. Whichever side is shown keeps the port until taken, and a
  // group keeps it from the scan between its reads.
  assign sel_fetch = lock_fetch_r || (!lock_scan_r && fetch_valid);
  assign o_rreq_valid = i_rst_n && (sel_fetch || i_scan_valid);
  assign o_rreq = sel_fetch ? '{addr: addr_r[fetch_slot], trailer_only: 1'b0} : i_scan_rreq;
  assign o_scan_ready = !sel_fetch && i_rreq_ready;
  assign accept = o_rreq_valid && i_rreq_ready;
  assign fetch_accept = sel_fetch && i_rreq_ready;

  always_comb begin
    o_issue = '0;
    o_issue[lane_r] = accept;
  end

  assign o_issue_full = sel_fetch || !i_scan_rreq.trailer_only;
  assign o_issue_seal = !sel_fetch && i_scan_seal;
  assign o_issue_page = sel_fetch;

  always_comb begin
    group_left_nxt = group_left_r;
    if (fetch_accept) begin
      group_left_nxt = (group_left_r == '0) ? GROUP_W'(DECODERS - 1) : group_left_r - 1'b1;
    end else if (!lock_fetch_r && !any_eligible) begin
      group_left_nxt = '0;
    end
    if (i_drain) begin
      group_left_nxt = '0;
    end
  end

  // Verdicts, one a cycle, lowest decoder first
  always_comb begin
    res_lane = '0;
    for (int lane = DECODERS - 1; lane >= 0; lane--) begin
      if (i_res_valid[lane]) res_lane = DECODER_W'(lane);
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

  // Slots of each decoder's page reads, in issue order
  for (genvar lane = 0; lane < DECODERS; lane++) begin : g_lane
    psb_fifo #(
        .WIDTH(FETCH_SLOT_W),
        .DEPTH(LANE_READS)
    ) u_slots (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(fetch_accept && lane_r == DECODER_W'(lane)),
        .o_push_ready(lane_push_ready[lane]),
        .i_push_data (fetch_slot),
        .o_pop_valid (lane_valid[lane]),
        .i_pop_ready (o_res_ready[lane]),
        .o_pop_data  (lane_slot[lane]),
        /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
        .o_count     ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // Slot state
  always_comb begin
    valid_nxt  = valid_r;
    issued_nxt = issued_r;
    if (fetch_accept) begin
      issued_nxt[fetch_slot] = 1'b1;
    end
    if (res_take) begin
      valid_nxt[done_slot]  = 1'b0;
      issued_nxt[done_slot] = 1'b0;
    end
    if (i_push && o_push_ready) begin
      valid_nxt[free_slot]  = 1'b1;
      issued_nxt[free_slot] = 1'b0;
    end
    // a stop drops the pages not yet read, except one already shown to fq
    if (i_drain) begin
      for (int slot = 0; slot < FETCH_SLOTS; slot++) begin
        if (!issued_nxt[slot] && !(lock_fetch_r && FETCH_SLOT_W'(slot) == shown_r)) begin
          valid_nxt[slot] = 1'b0;
        end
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
    if (sel_fetch) begin
      shown_r <= fetch_slot;
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r      <= '0;
      issued_r     <= '0;
      group_left_r <= '0;
      lock_fetch_r <= 1'b0;
      lock_scan_r  <= 1'b0;
      lane_r       <= '0;
    end else begin
      valid_r      <= valid_nxt;
      issued_r     <= issued_nxt;
      group_left_r <= group_left_nxt;
      lock_fetch_r <= sel_fetch && !i_rreq_ready;
      lock_scan_r  <= !sel_fetch && i_scan_valid && !i_rreq_ready;
      if (accept) begin
        lane_r <= (32'(lane_r) == DECODERS - 1) ? '0 : lane_r + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  property p_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |=> !sel_fetch && (o_res_ready == '0 || i_res_valid != '0);
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else $error("psb_resume_fetch read offered out of reset");

  property p_rreq_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_rreq_valid && !i_rreq_ready |=> o_rreq_valid &&
        $stable(
        o_rreq
    );
  endproperty
  a_rreq_held :
  assert property (p_rreq_held)
  else $error("psb_resume_fetch read request dropped or changed while waiting");

  property p_lane_room;
    @(posedge i_clk) disable iff (!i_rst_n) fetch_accept |-> lane_push_ready[lane_r];
  endproperty
  a_lane_room :
  assert property (p_lane_room)
  else $error("psb_resume_fetch more page reads on a decoder than its queue holds");

  property p_verdict_known;
    @(posedge i_clk) disable iff (!i_rst_n) res_take |-> lane_valid[res_lane] &&
        in_flight[done_slot];
  endproperty
  a_verdict_known :
  assert property (p_verdict_known)
  else $error("psb_resume_fetch page verdict with no page read on its decoder");

  // one copy of a sequence number at a time, so the first good copy wins
  property p_one_copy;
    @(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_push_ready &&
        i_pending_seq == i_push_seq && !o_pending;
  endproperty
  a_one_copy :
  assert property (p_one_copy)
  else $error("psb_resume_fetch page %0d pushed while a copy is pending", i_push_seq);

  property p_one_read_a_channel;
    @(posedge i_clk) disable iff (!i_rst_n) fetch_accept && !lock_fetch_r |-> eligible[fetch_slot];
  endproperty
  a_one_read_a_channel :
  assert property (p_one_read_a_channel)
  else $error("psb_resume_fetch page read on a channel that has one in flight");

  property p_decoders_bound;
    @(posedge i_clk) disable iff (!i_rst_n) $countones(
        in_flight
    ) <= DECODERS;
  endproperty
  a_decoders_bound :
  assert property (p_decoders_bound)
  else $error("psb_resume_fetch more page reads in flight than decoders");

  // nothing new leaves once stopped
  property p_no_read_when_stopping;
    @(posedge i_clk) disable iff (!i_rst_n) i_drain && fetch_accept |-> lock_fetch_r;
  endproperty
  a_no_read_when_stopping :
  assert property (p_no_read_when_stopping)
  else $error("psb_resume_fetch page read issued while stopping");
`endif

endmodule
