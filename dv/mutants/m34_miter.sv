// Miter of psb_resume_fetch and its m34 mutant on the same free inputs
module psb_resume_fetch_m34_miter
  import psb_pkg::*;
  import psb_resume_pkg::*;
#(
    parameter int DECODERS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_drain,
    input logic              i_walk_idle,
    input logic [CHAN_W-1:0] i_walk_chan,

    input logic [DECODERS-1:0] i_preq_ready,
    input logic [DECODERS-1:0] i_page_done,

    input logic                    i_push,
    input flash_addr_t             i_push_addr,
    input logic        [SEQ_W-1:0] i_push_seq,
    input logic        [      7:0] i_push_type,
    input logic        [     31:0] i_push_crc,
    input logic        [SEQ_W-1:0] i_pending_seq,

    input logic     [DECODERS-1:0] i_res_valid,
    input verdict_t [DECODERS-1:0] i_res
);

  typedef struct packed {
    logic [DECODERS-1:0]        preq_valid;
    flash_addr_t [DECODERS-1:0] preq_addr;
    logic [DECODERS-1:0]        issue;
    logic [DECODERS-1:0]        open;
    logic                       push_ready;
    logic                       pending;
    logic                       empty;
    logic [DECODERS-1:0]        res_ready;
    logic                       record;
    logic [SEQ_W-1:0]           record_seq;
    logic [2:0]                 record_type;
    logic                       record_earlier;
    flash_addr_t                record_addr;
    logic                       count;
    logic                       conflict;
    logic [4:0]                 chunk_fails;
  } ports_t;

  typedef struct packed {
    logic [FETCH_SLOTS-1:0]                     valid;
    logic [FETCH_SLOTS-1:0]                     issued;
    flash_addr_t [FETCH_SLOTS-1:0]              addr;
    logic [FETCH_SLOTS-1:0][SEQ_W-1:0]          seq;
    logic [FETCH_SLOTS-1:0][7:0]                page_type;
    logic [FETCH_SLOTS-1:0][31:0]               crc;
    logic [DECODERS-1:0]                        open;
    logic [DECODERS-1:0][FETCH_SLOT_W-1:0]      open_slot;
    logic [DECODERS-1:0][CHAN_W-1:0]            open_chan;
    logic [DECODERS-1:0]                        offer;
    logic [DECODERS-1:0][1:0][FETCH_SLOT_W-1:0] lane_slots;
    logic [DECODERS-1:0]                        lane_head;
    logic [DECODERS-1:0]                        lane_tail;
    logic [DECODERS-1:0][1:0]                   lane_count;
  } state_t;

  ports_t design_out;
  ports_t mutant_out;
  state_t design_state;
  state_t mutant_state;
  state_t renumbered;

  // design
  psb_resume_fetch #(
      .DECODERS(DECODERS)
  ) u_design (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_drain           (i_drain),
      .i_walk_idle       (i_walk_idle),
      .i_walk_chan       (i_walk_chan),
      .o_preq_valid      (design_out.preq_valid),
      .i_preq_ready      (i_preq_ready),
      .o_preq_addr       (design_out.preq_addr),
      .o_issue           (design_out.issue),
      .i_page_done       (i_page_done),
      .o_open            (design_out.open),
      .i_push            (i_push),
      .o_push_ready      (design_out.push_ready),
      .i_push_addr       (i_push_addr),
      .i_push_seq        (i_push_seq),
      .i_push_type       (i_push_type),
      .i_push_crc        (i_push_crc),
      .i_pending_seq     (i_pending_seq),
      .o_pending         (design_out.pending),
      .o_empty           (design_out.empty),
      .i_res_valid       (i_res_valid),
      .o_res_ready       (design_out.res_ready),
      .i_res             (i_res),
      .o_record          (design_out.record),
      .o_record_seq      (design_out.record_seq),
      .o_record_type     (design_out.record_type),
      .o_record_earlier  (design_out.record_earlier),
      .o_record_addr     (design_out.record_addr),
      .o_count           (design_out.count),
      .o_conflict        (design_out.conflict),
      .o_chunk_fails     (design_out.chunk_fails),
      .o_state_valid     (design_state.valid),
      .o_state_issued    (design_state.issued),
      .o_state_addr      (design_state.addr),
      .o_state_seq       (design_state.seq),
      .o_state_type      (design_state.page_type),
      .o_state_crc       (design_state.crc),
      .o_state_open      (design_state.open),
      .o_state_open_slot (design_state.open_slot),
      .o_state_open_chan (design_state.open_chan),
      .o_state_offer     (design_state.offer),
      .o_state_lane_slots(design_state.lane_slots),
      .o_state_lane_head (design_state.lane_head),
      .o_state_lane_tail (design_state.lane_tail),
      .o_state_lane_count(design_state.lane_count)
  );

  // mutant
  psb_resume_fetch_m34 #(
      .DECODERS(DECODERS)
  ) u_mutant (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_drain           (i_drain),
      .i_walk_idle       (i_walk_idle),
      .i_walk_chan       (i_walk_chan),
      .o_preq_valid      (mutant_out.preq_valid),
      .i_preq_ready      (i_preq_ready),
      .o_preq_addr       (mutant_out.preq_addr),
      .o_issue           (mutant_out.issue),
      .i_page_done       (i_page_done),
      .o_open            (mutant_out.open),
      .i_push            (i_push),
      .o_push_ready      (mutant_out.push_ready),
      .i_push_addr       (i_push_addr),
      .i_push_seq        (i_push_seq),
      .i_push_type       (i_push_type),
      .i_push_crc        (i_push_crc),
      .i_pending_seq     (i_pending_seq),
      .o_pending         (mutant_out.pending),
      .o_empty           (mutant_out.empty),
      .i_res_valid       (i_res_valid),
      .o_res_ready       (mutant_out.res_ready),
      .i_res             (i_res),
      .o_record          (mutant_out.record),
      .o_record_seq      (mutant_out.record_seq),
      .o_record_type     (mutant_out.record_type),
      .o_record_earlier  (mutant_out.record_earlier),
      .o_record_addr     (mutant_out.record_addr),
      .o_count           (mutant_out.count),
      .o_conflict        (mutant_out.conflict),
      .o_chunk_fails     (mutant_out.chunk_fails),
      .o_state_valid     (mutant_state.valid),
      .o_state_issued    (mutant_state.issued),
      .o_state_addr      (mutant_state.addr),
      .o_state_seq       (mutant_state.seq),
      .o_state_type      (mutant_state.page_type),
      .o_state_crc       (mutant_state.crc),
      .o_state_open      (mutant_state.open),
      .o_state_open_slot (mutant_state.open_slot),
      .o_state_open_chan (mutant_state.open_chan),
      .o_state_offer     (mutant_state.offer),
      .o_state_lane_slots(mutant_state.lane_slots),
      .o_state_lane_head (mutant_state.lane_head),
      .o_state_lane_tail (mutant_state.lane_tail),
      .o_state_lane_count(mutant_state.lane_count)
  );

  // Design state seen through the renumbering: what the design keeps in
  // slot s the mutant keeps in slot s + 1, and slot 7 moves to slot 0.
  always_comb begin
    renumbered = design_state;
    for (int slot = 0; slot < FETCH_SLOTS; slot++) begin
      renumbered.valid[(slot+1)%FETCH_SLOTS]     = design_state.valid[slot];
      renumbered.issued[(slot+1)%FETCH_SLOTS]    = design_state.issued[slot];
      renumbered.addr[(slot+1)%FETCH_SLOTS]      = design_state.addr[slot];
      renumbered.seq[(slot+1)%FETCH_SLOTS]       = design_state.seq[slot];
      renumbered.page_type[(slot+1)%FETCH_SLOTS] = design_state.page_type[slot];
      renumbered.crc[(slot+1)%FETCH_SLOTS]       = design_state.crc[slot];
    end
    for (int decoder = 0; decoder < DECODERS; decoder++) begin
      renumbered.open_slot[decoder] = design_state.open_slot[decoder] + 1'b1;
      for (int entry = 0; entry < 2; entry++) begin
        renumbered.lane_slots[decoder][entry] = design_state.lane_slots[decoder][entry] + 1'b1;
      end
    end
  end

  // Start from any pair of related states. The registers without a reset
  // (slot contents, open_slot_r, open_chan_r, FIFO storage) are left free in both copies,
  // and every design start has exactly one related mutant start.
  logic started = 1'b0;

  always_ff @(posedge i_clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (mutant_state == renumbered);
  end

  // checks
  always_comb begin
    a_renumbered : assert (mutant_state == renumbered);
    a_ports : assert (mutant_out == design_out);
  end

endmodule
