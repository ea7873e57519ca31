// Data page filler of the checkpoint unit. We hold one drained record at a
// time, write its status, and put dumped entries into the four slots of the
// page being filled. A full page, or the last partial one, is offered to the
// job register. When there is no room for it the page is dropped, its entries
// are handed back to be marked skipped, and every later dump entry is skipped.
module psb_ckpt_fill
  import psb_pkg::*;
#(
    localparam int FILL_W = $clog2(SLOTS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,
    input logic i_drain,
    input logic i_close,

    // records, whose class and last flag are not needed here
    input  logic       i_rec_valid,
    output logic       o_rec_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  entry_rec_t i_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       i_rec_inherited,
    output logic       o_rec_held,

    // status update of the record on hand
    input  logic                       i_update_free,
    output logic                       o_update_valid,
    output logic         [ENTRY_W-1:0] o_update_entry,
    output entry_state_e               o_update_state,

    // page on offer
    output logic                              o_page_ready,
    input  logic                              i_issue,
    input  logic                              i_drop,
    output logic [FILL_W-1:0]                 o_fill,
    output logic [ SLOTS-1:0]                 o_fill_mask,
    output logic [ SLOTS-1:0][   ENTRY_W-1:0] o_slot_entry,
    output logic [ SLOTS-1:0][HOST_TAG_W-1:0] o_slot_host_tag,
    output logic [ SLOTS-1:0][   STAMP_W-1:0] o_slot_stamp,

    // a dropped page waits until its entries are taken
    output logic o_drop_pending,
    input  logic i_drop_taken,

    output logic o_finished,
    output logic o_exhausted_event
);

  logic                                  rec_valid_r;
  logic [   ENTRY_W-1:0]                 rec_entry_r;
  logic [HOST_TAG_W-1:0]                 rec_host_tag_r;
  logic [   STAMP_W-1:0]                 rec_stamp_r;
  logic                                  rec_dump_r;
  logic                                  rec_inherited_r;
  logic                                  rec_skip;
  logic                                  rec_slot;
  logic                                  rec_go;
  logic [    FILL_W-1:0]                 fill_r;
  logic [     SLOTS-1:0]                 fill_mask;
  logic [     SLOTS-1:0][   ENTRY_W-1:0] slot_entry_r;
  logic [     SLOTS-1:0][HOST_TAG_W-1:0] slot_host_tag_r;
  logic [     SLOTS-1:0][   STAMP_W-1:0] slot_stamp_r;
  logic                                  closing_r;
  logic                                  exhausted_r;
  logic                                  drop_pending_r;
  logic                                  exhausted_event_r;

  // record on hand
  // An inherited entry keeps the code of the previous dump and takes no slot,
  // also after the dump has run out of space.
  assign rec_skip = !rec_inherited_r && (!rec_dump_r || exhausted_r);
  assign rec_slot = !rec_inherited_r && !rec_skip;
  assign rec_go = rec_valid_r && i_update_free && (!rec_slot || fill_r != FILL_W'(SLOTS));
  assign o_rec_ready = i_drain && !closing_r && (!rec_valid_r || rec_go);
  assign o_rec_held = rec_valid_r;

  assign o_update_valid = rec_go;
  assign o_update_entry = rec_entry_r;
  always_comb begin
    o_update_state = ES_PENDING;
    if (rec_inherited_r) o_update_state = ES_INHERITED;
    else if (rec_skip) o_update_state = ES_SKIPPED;
  end

  // page being filled
  always_comb begin
    fill_mask = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      fill_mask[slot] = (FILL_W'(slot) < fill_r);
    end
  end

  assign o_page_ready = i_drain && !drop_pending_r &&
      ((fill_r == FILL_W'(SLOTS)) || (closing_r && fill_r != '0));
  assign o_fill = fill_r;
  assign o_fill_mask = fill_mask;
  assign o_slot_entry = slot_entry_r;
  assign o_slot_host_tag = slot_host_tag_r;
  assign o_slot_stamp = slot_stamp_r;
  assign o_drop_pending = drop_pending_r;
  assign o_finished = closing_r && (fill_r == '0) && !drop_pending_r && !rec_valid_r;
  assign o_exhausted_event = exhausted_event_r;

  // control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      rec_valid_r       <= 1'b0;
      fill_r            <= '0;
      closing_r         <= 1'b0;
      exhausted_r       <= 1'b0;
      drop_pending_r    <= 1'b0;
      exhausted_event_r <= 1'b0;
    end else begin
      if (i_close && i_drain && !rec_valid_r) begin
        closing_r <= 1'b1;
      end

      if (o_rec_ready) begin
        rec_valid_r <= i_rec_valid;
      end else if (rec_go) begin
        rec_valid_r <= 1'b0;
      end

      if (rec_go && rec_slot) begin
        fill_r <= fill_r + 1'b1;
      end
      if (i_issue || i_drop_taken) begin
        fill_r <= '0;
      end

      if (i_drop) begin
        drop_pending_r <= 1'b1;
        exhausted_r    <= 1'b1;
      end else if (i_drop_taken) begin
        drop_pending_r <= 1'b0;
      end
      exhausted_event_r <= i_drop && !exhausted_r;
    end
  end

  // payload registers, qualified by the state above
  always_ff @(posedge i_clk) begin
    if (o_rec_ready && i_rec_valid) begin
      rec_entry_r     <= i_rec.entry;
      rec_host_tag_r  <= i_rec.host_tag;
      rec_stamp_r     <= i_rec.stamp;
      rec_dump_r      <= i_rec.dump;
      rec_inherited_r <= i_rec_inherited;
    end
    if (rec_go && rec_slot) begin
      slot_entry_r[fill_r[SLOT_W-1:0]]    <= rec_entry_r;
      slot_host_tag_r[fill_r[SLOT_W-1:0]] <= rec_host_tag_r;
      slot_stamp_r[fill_r[SLOT_W-1:0]]    <= rec_stamp_r;
    end
  end

`ifndef SYNTHESIS
  property p_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |=> !o_rec_ready && !o_page_ready && !o_drop_pending;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else $error("psb_ckpt_fill handshake output high in reset");

  property p_fill_bound;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(fill_r) <= SLOTS;
  endproperty
  a_fill_bound :
  assert property (p_fill_bound)
  else $error("psb_ckpt_fill more entries than slots");

  property p_issue_offered;
    @(posedge i_clk) disable iff (!i_rst_n) (i_issue || i_drop) |-> o_page_ready &&
        !(i_issue && i_drop);
  endproperty
  a_issue_offered :
  assert property (p_issue_offered)
  else $error("psb_ckpt_fill page issued or dropped without an offer");

  property p_inherited_no_slot;
    @(posedge i_clk) disable iff (!i_rst_n) rec_go && rec_inherited_r |=> fill_r == $past(
        fill_r
    ) || $past(
        i_issue || i_drop_taken || i_clear
    );
  endproperty
  a_inherited_no_slot :
  assert property (p_inherited_no_slot)
  else $error("psb_ckpt_fill inherited entry took a slot");

  property p_no_dump_after_drop;
    @(posedge i_clk) disable iff (!i_rst_n) rec_go && exhausted_r |-> o_update_state != ES_PENDING;
  endproperty
  a_no_dump_after_drop :
  assert property (p_no_dump_after_drop)
  else $error("psb_ckpt_fill entry dumped after the page space ran out");
`endif

endmodule
