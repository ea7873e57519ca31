// Host admission fence and write tag tracker. Admissions, completions and
// abandons are registered at the ports and applied to the in-flight set one
// cycle later, in the order completion, abandon, admission. A completion that
// may be granted is sent to wcq as an insert, and acknowledgments leave in
// completion order once the insert response, if any, is back.
module psb_fence
  import psb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic             i_fault,
    input  logic             i_unfence,
    output logic             o_closed,
    output logic             o_busy,
    output logic [TAG_W : 0] o_tags,

    // admission
    input  logic             i_adm_valid,
    output logic             o_adm_ready,
    input  logic [TAG_W-1:0] i_adm_tag,

    // completion and acknowledgment
    input  logic                  i_cmp_valid,
    output logic                  o_cmp_ready,
    input  logic [     TAG_W-1:0] i_cmp_tag,
    input  logic [   ENTRY_W-1:0] i_cmp_entry,
    input  logic [   CLASS_W-1:0] i_cmp_class,
    input  logic [HOST_TAG_W-1:0] i_cmp_host_tag,
    output logic                  o_ack_valid,
    input  logic                  i_ack_ready,
    output logic [     TAG_W-1:0] o_ack_tag,
    output logic                  o_ack_granted,

    // abandon
    input  logic             i_abn_valid,
    output logic             o_abn_ready,
    input  logic [TAG_W-1:0] i_abn_tag,

    // wcq insert and response
    output logic                  o_ins_valid,
    input  logic                  i_ins_ready,
    output logic [   ENTRY_W-1:0] o_ins_entry,
    output logic [   CLASS_W-1:0] o_ins_class,
    output logic [HOST_TAG_W-1:0] o_ins_host_tag,
    input  logic                  i_ins_rsp_valid,
    output logic                  o_ins_rsp_ready,
    input  logic                  i_ins_rsp_ok,

    output logic [EVENTS-1:0] o_events
);

  localparam int ORDER_DEPTH = 4;
  localparam int ACK_DEPTH = 2;
  localparam int PENDING_W = $clog2(ORDER_DEPTH + 1);
  localparam int INSERT_W = ENTRY_W + CLASS_W + HOST_TAG_W;
  localparam int ORDER_W = TAG_W + 1;
  localparam int ACK_W = TAG_W + 1;

  // -------------------------------------------------------------------------
  // Gate
  // -------------------------------------------------------------------------

  // Host readies stay low until the first unfence, because seq sends it only
  // after wcq has finished its sweep and the fence cannot see that itself.
  logic                 open_r;
  logic                 swept_r;
  logic                 cmp_ready_r;
  logic [PENDING_W-1:0] pending_r;
  logic [PENDING_W-1:0] pending_nxt;
  logic                 adm_take;
  logic                 cmp_take;
  logic                 abn_take;
  logic                 order_pop;

  assign adm_take    = i_adm_valid && o_adm_ready;
  assign cmp_take    = i_cmp_valid && o_cmp_ready;
  assign abn_take    = i_abn_valid && o_abn_ready;
  assign pending_nxt = pending_r + PENDING_W'(cmp_take) - PENDING_W'(order_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r      <= 1'b0;
      swept_r     <= 1'b0;
      cmp_ready_r <= 1'b0;
      pending_r   <= '0;
    end else begin
      if (i_fault) begin
        open_r <= 1'b0;
      end else if (i_unfence) begin
        open_r <= 1'b1;
      end
      if (i_unfence) begin
        swept_r <= 1'b1;
      end
      cmp_ready_r <= (swept_r || i_unfence) && (pending_nxt < PENDING_W'(ORDER_DEPTH));
      pending_r   <= pending_nxt;
    end
  end

  // The host readies are registers that clear only at the reset edge, so
  // they are gated to stay low in the first cycle of reset too.
  assign o_adm_ready = i_rst_n && open_r;
  assign o_cmp_ready = i_rst_n && cmp_ready_r;
  assign o_abn_ready = i_rst_n && swept_r;
  assign o_closed    = !open_r;

  // -------------------------------------------------------------------------
  // Port registers
  // -------------------------------------------------------------------------

  logic                  adm_valid_r;
  logic [     TAG_W-1:0] adm_tag_r;
  logic                  abn_valid_r;
  logic [     TAG_W-1:0] abn_tag_r;
  logic                  cmp_valid_r;
  logic                  cmp_open_r;
  logic [     TAG_W-1:0] cmp_tag_r;
  logic [   ENTRY_W-1:0] cmp_entry_r;
  logic [   CLASS_W-1:0] cmp_class_r;
  logic [HOST_TAG_W-1:0] cmp_host_tag_r;

  // The fault pulse clears open_r at the end of its cycle, so a completion
  // taken in that cycle still counts as taken while open.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adm_valid_r <= 1'b0;
      abn_valid_r <= 1'b0;
      cmp_valid_r <= 1'b0;
      cmp_open_r  <= 1'b0;
    end else begin
      adm_valid_r <= adm_take;
      abn_valid_r <= abn_take;
      cmp_valid_r <= cmp_take;
      cmp_open_r  <= cmp_take && open_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (adm_take) begin
      adm_tag_r <= i_adm_tag;
    end
    if (abn_take) begin
      abn_tag_r <= i_abn_tag;
    end
    if (cmp_take) begin
      cmp_tag_r      <= i_cmp_tag;
      cmp_entry_r    <= i_cmp_entry;
      cmp_class_r    <= i_cmp_class;
      cmp_host_tag_r <= i_cmp_host_tag;
    end
  end

  // -------------------------------------------------------------------------
  // In-flight tags
  // -------------------------------------------------------------------------

  logic [ TAGS-1:0] inflight_r;
  logic [ TAGS-1:0] inflight_nxt;
  logic [TAG_W : 0] tags_r;
  logic             cmp_in_flight;
  logic             abn_in_flight;
  logic             adm_duplicate;
  logic             cmp_eligible;

  always_comb begin
    cmp_in_flight = inflight_r[cmp_tag_r];
    abn_in_flight = inflight_r[abn_tag_r] && !(cmp_valid_r && (cmp_tag_r == abn_tag_r));
    adm_duplicate = inflight_r[adm_tag_r] && !(cmp_valid_r && (cmp_tag_r == adm_tag_r)) &&
        !(abn_valid_r && (abn_tag_r == adm_tag_r));
    cmp_eligible = cmp_valid_r && cmp_open_r && cmp_in_flight;

    inflight_nxt = inflight_r;
    if (cmp_valid_r) begin
      inflight_nxt[cmp_tag_r] = 1'b0;
    end
    if (abn_valid_r) begin
      inflight_nxt[abn_tag_r] = 1'b0;
    end
    if (adm_valid_r) begin
      inflight_nxt[adm_tag_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= '0;
      tags_r     <= '0;
    end else begin
      inflight_r <= inflight_nxt;
      tags_r <= tags_r + (TAG_W + 1)'(adm_valid_r && !adm_duplicate) -
          (TAG_W + 1)'(cmp_valid_r && cmp_in_flight) - (TAG_W + 1)'(abn_valid_r && abn_in_flight);
    end
  end

  assign o_tags = tags_r;

  // -------------------------------------------------------------------------
  // Inserts and completion order
  // -------------------------------------------------------------------------

  logic                           insert_push_ready;
  logic [           INSERT_W-1:0] insert_pop_data;
  logic                           order_push_ready;
  logic                           order_valid;
  logic [            ORDER_W-1:0] order_data;
  logic [              TAG_W-1:0] order_tag;
  logic                           order_eligible;
  logic                           ack_push;
  logic                           ack_push_ready;
  logic [              ACK_W-1:0] ack_pop_data;
  logic                           rsp_take;
  logic [          PENDING_W-1:0] waiting_r;
  logic [          PENDING_W-1:0] insert_count;
  logic [          PENDING_W-1:0] order_count;
  logic [$clog2(ACK_DEPTH+1)-1:0] ack_count;

  // Both queues have the depth of the completion credit, so neither push can
  // find them full.
  psb_fifo #(
      .WIDTH(INSERT_W),
      .DEPTH(ORDER_DEPTH)
  ) u_insert_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(cmp_eligible),
      .o_push_ready(insert_push_ready),
      .i_push_data ({cmp_entry_r, cmp_class_r, cmp_host_tag_r}),
      .o_pop_valid (o_ins_valid),
      .i_pop_ready (i_ins_ready),
      .o_pop_data  (insert_pop_data),
      .o_count     (insert_count)
  );

  assign {o_ins_entry, o_ins_class, o_ins_host_tag} = insert_pop_data;

  psb_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(cmp_valid_r),
      .o_push_ready(order_push_ready),
      .i_push_data ({cmp_tag_r, cmp_eligible}),
      .o_pop_valid (order_valid),
      .i_pop_ready (order_pop),
      .o_pop_data  (order_data),
      .o_count     (order_count)
  );

  assign {order_tag, order_eligible} = order_data;

  // Responses come back in insert order, so the oldest eligible completion
  // owns the next response.
  assign o_ins_rsp_ready = order_valid && order_eligible && ack_push_ready;
  assign rsp_take = i_ins_rsp_valid && o_ins_rsp_ready;
  assign ack_push = order_valid && ack_push_ready && (!order_eligible || i_ins_rsp_valid);
  assign order_pop = ack_push;

  psb_fifo #(
      .WIDTH(ACK_W),
      .DEPTH(ACK_DEPTH)
  ) u_ack_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(ack_push),
      .o_push_ready(ack_push_ready),
      .i_push_data ({order_tag, order_eligible && i_ins_rsp_ok}),
      .o_pop_valid (o_ack_valid),
      .i_pop_ready (i_ack_ready),
      .o_pop_data  (ack_pop_data),
      .o_count     (ack_count)
  );

  assign {o_ack_tag, o_ack_granted} = ack_pop_data;

  // Busy covers every completion whose insert may still change wcq. Granted
  // acknowledgments waiting for the host are not counted, so a stalled
  // front end cannot hold up the freeze.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= '0;
    end else begin
      waiting_r <= waiting_r + PENDING_W'(cmp_eligible) - PENDING_W'(rsp_take);
    end
  end

  assign o_busy = (cmp_valid_r && cmp_open_r) || (waiting_r != '0);

  // -------------------------------------------------------------------------
  // Events
  // -------------------------------------------------------------------------

  logic [EVENTS-1:0] events_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r <= '0;
    end else begin
      events_r <= '0;
      events_r[EV_HOST_PROTOCOL] <= (cmp_valid_r && !cmp_in_flight) ||
          (abn_valid_r && !abn_in_flight) || (adm_valid_r && adm_duplicate) ||
          (rsp_take && !i_ins_rsp_ok);
    end
  end

  assign o_events = events_r;

`ifndef SYNTHESIS
  // fenced_r: a fault has reached the fence and no unfence has come since
  logic                 sva_fenced_r;
  logic [PENDING_W+1:0] sva_unanswered_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_fenced_r     <= 1'b0;
      sva_unanswered_r <= '0;
    end else begin
      if (i_fault) begin
        sva_fenced_r <= 1'b1;
      end else if (i_unfence) begin
        sva_fenced_r <= 1'b0;
      end
      sva_unanswered_r <= sva_unanswered_r + (PENDING_W + 2)'(cmp_take) -
          (PENDING_W + 2)'(o_ack_valid && i_ack_ready);
    end
  end

  property p_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_adm_ready && !o_cmp_ready && !o_abn_ready && !o_ack_valid &&
        !o_ins_valid && !o_ins_rsp_ready;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else $error("psb_fence handshake output high in reset");

  property p_no_admission_fenced;
    @(posedge i_clk) disable iff (!i_rst_n) sva_fenced_r |-> !o_adm_ready;
  endproperty
  a_no_admission_fenced :
  assert property (p_no_admission_fenced)
  else $error("psb_fence admission ready after the fault");

  property p_admission_only_open;
    @(posedge i_clk) disable iff (!i_rst_n) adm_take |-> open_r && !sva_fenced_r;
  endproperty
  a_admission_only_open :
  assert property (p_admission_only_open)
  else $error("psb_fence admission taken while closed");

  property p_ack_follows_completion;
    @(posedge i_clk) disable iff (!i_rst_n) o_ack_valid |-> sva_unanswered_r != '0;
  endproperty
  a_ack_follows_completion :
  assert property (p_ack_follows_completion)
  else $error("psb_fence acknowledgment without a completion");

  property p_ack_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_ack_valid && !i_ack_ready |=> o_ack_valid && $stable(
        {o_ack_tag, o_ack_granted}
    );
  endproperty
  a_ack_stable :
  assert property (p_ack_stable)
  else $error("psb_fence acknowledgment changed while stalled");

  property p_ins_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_ins_valid && !i_ins_ready |=> o_ins_valid && $stable(
        {o_ins_entry, o_ins_class, o_ins_host_tag}
    );
  endproperty
  a_ins_stable :
  assert property (p_ins_stable)
  else $error("psb_fence insert changed while stalled");

  // Two separate properties: Verilator drops the disable condition of a
  // property built with "and".
  property p_order_never_full;
    @(posedge i_clk) disable iff (!i_rst_n) cmp_valid_r |-> order_push_ready;
  endproperty
  a_order_never_full :
  assert property (p_order_never_full)
  else $error("psb_fence completion queue overflow");

  property p_insert_never_full;
    @(posedge i_clk) disable iff (!i_rst_n) cmp_eligible |-> insert_push_ready;
  endproperty
  a_insert_never_full :
  assert property (p_insert_never_full)
  else $error("psb_fence insert queue overflow");

  property p_credit_matches;
    @(posedge i_clk) disable iff (!i_rst_n) pending_r == order_count + PENDING_W'(cmp_valid_r) &&
        insert_count <= waiting_r && 32'(ack_count) <= ACK_DEPTH;
  endproperty
  a_credit_matches :
  assert property (p_credit_matches)
  else $error("psb_fence completion credit out of step with its queues");

  property p_grant_needs_response;
    @(posedge i_clk) disable iff (!i_rst_n) ack_push && order_eligible |-> rsp_take;
  endproperty
  a_grant_needs_response :
  assert property (p_grant_needs_response)
  else $error("psb_fence eligible completion answered without a response");

  property p_no_stray_response;
    @(posedge i_clk) disable iff (!i_rst_n) i_ins_rsp_valid |-> waiting_r != '0;
  endproperty
  a_no_stray_response :
  assert property (p_no_stray_response)
  else $error("psb_fence insert response with no insert waiting");

  property p_tags_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(tags_r) <= TAGS && 32'(tags_r) == $countones(
        inflight_r
    );
  endproperty
  a_tags_bounded :
  assert property (p_tags_bounded)
  else $error("psb_fence tag count does not match the in-flight set");
`endif

endmodule
