// Fence property wrapper: admission after the fault, one acknowledgment per completion
module psb_fence_formal
  import psb_pkg::*;
#(
    parameter  int TAG_SPACE   = 4,
    parameter  int ENTRY_BITS  = 3,
    parameter  int HOST_BITS   = 3,
    parameter  int STALL_LIMIT = 2,
    parameter  int QUIET_LIMIT = 10,
    localparam int SPACE_W     = $clog2(TAG_SPACE)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_fault,
    input logic i_unfence,

    input  logic                  i_adm_valid,
    output logic                  o_adm_ready,
    input  logic [   SPACE_W-1:0] i_adm_tag,
    input  logic                  i_cmp_valid,
    output logic                  o_cmp_ready,
    input  logic [   SPACE_W-1:0] i_cmp_tag,
    input  logic [ENTRY_BITS-1:0] i_cmp_entry,
    input  logic [   CLASS_W-1:0] i_cmp_class,
    input  logic [ HOST_BITS-1:0] i_cmp_host_tag,
    output logic                  o_ack_valid,
    input  logic                  i_ack_ready,
    input  logic                  i_abn_valid,
    output logic                  o_abn_ready,
    input  logic [   SPACE_W-1:0] i_abn_tag,

    output logic o_ins_valid,
    input  logic i_ins_ready,
    input  logic i_ins_rsp_valid,
    output logic o_ins_rsp_ready,
    input  logic i_ins_rsp_ok,

    // picks the completion that the watcher follows
    input logic i_watch
);

  localparam int COUNT_W = 4;
  localparam int WAIT_W = $clog2(QUIET_LIMIT + 1);
  localparam int PAYLOAD_W = ENTRY_BITS + CLASS_W + HOST_BITS;

  logic [     TAG_W-1:0] ack_tag;
  logic                  ack_granted;
  logic [   ENTRY_W-1:0] ins_entry;
  logic [   CLASS_W-1:0] ins_class;
  logic [HOST_TAG_W-1:0] ins_host_tag;
  // status outputs that no property here reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  closed;
  logic                  busy;
  logic [     TAG_W : 0] tags;
  logic [    EVENTS-1:0] events;
  /* verilator lint_on UNUSEDSIGNAL */

  psb_fence u_fence (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_fault        (i_fault),
      .i_unfence      (i_unfence),
      .o_closed       (closed),
      .o_busy         (busy),
      .o_tags         (tags),
      .i_adm_valid    (i_adm_valid),
      .o_adm_ready    (o_adm_ready),
      .i_adm_tag      (TAG_W'(i_adm_tag)),
      .i_cmp_valid    (i_cmp_valid),
      .o_cmp_ready    (o_cmp_ready),
      .i_cmp_tag      (TAG_W'(i_cmp_tag)),
      .i_cmp_entry    (ENTRY_W'(i_cmp_entry)),
      .i_cmp_class    (i_cmp_class),
      .i_cmp_host_tag (HOST_TAG_W'(i_cmp_host_tag)),
      .o_ack_valid    (o_ack_valid),
      .i_ack_ready    (i_ack_ready),
      .o_ack_tag      (ack_tag),
      .o_ack_granted  (ack_granted),
      .i_abn_valid    (i_abn_valid),
      .o_abn_ready    (o_abn_ready),
      .i_abn_tag      (TAG_W'(i_abn_tag)),
      .o_ins_valid    (o_ins_valid),
      .i_ins_ready    (i_ins_ready),
      .o_ins_entry    (ins_entry),
      .o_ins_class    (ins_class),
      .o_ins_host_tag (ins_host_tag),
      .i_ins_rsp_valid(i_ins_rsp_valid),
      .o_ins_rsp_ready(o_ins_rsp_ready),
      .i_ins_rsp_ok   (i_ins_rsp_ok),
      .o_events       (events)
  );

  // Handshakes
  logic                 adm_take;
  logic                 cmp_take;
  logic                 abn_take;
  logic                 ack_take;
  logic                 ins_take;
  logic                 rsp_take;
  logic [PAYLOAD_W-1:0] cmp_payload;

  assign adm_take    = i_rst_n && i_adm_valid && o_adm_ready;
  assign cmp_take    = i_rst_n && i_cmp_valid && o_cmp_ready;
  assign abn_take    = i_rst_n && i_abn_valid && o_abn_ready;
  assign ack_take    = i_rst_n && o_ack_valid && i_ack_ready;
  assign ins_take    = i_rst_n && o_ins_valid && i_ins_ready;
  assign rsp_take    = i_rst_n && i_ins_rsp_valid && o_ins_rsp_ready;
  assign cmp_payload = {i_cmp_entry, i_cmp_class, i_cmp_host_tag};

  // Stimulus history
  logic                 started_r = 1'b0;
  logic                 adm_stall_r;
  logic [  SPACE_W-1:0] adm_tag_r;
  logic                 cmp_stall_r;
  logic [  SPACE_W-1:0] cmp_tag_r;
  logic [PAYLOAD_W-1:0] cmp_payload_r;
  logic                 abn_stall_r;
  logic [  SPACE_W-1:0] abn_tag_r;
  logic                 rsp_stall_r;
  logic                 rsp_ok_r;
  logic [  COUNT_W-1:0] rsp_due_r;
  logic [   WAIT_W-1:0] ack_wait_r;
  logic [   WAIT_W-1:0] ins_wait_r;
  logic [   WAIT_W-1:0] rsp_wait_r;

  always_ff @(posedge i_clk) begin
    started_r     <= 1'b1;
    adm_tag_r     <= i_adm_tag;
    cmp_tag_r     <= i_cmp_tag;
    cmp_payload_r <= cmp_payload;
    abn_tag_r     <= i_abn_tag;
    rsp_ok_r      <= i_ins_rsp_ok;
    if (!i_rst_n) begin
      adm_stall_r <= 1'b0;
      cmp_stall_r <= 1'b0;
      abn_stall_r <= 1'b0;
      rsp_stall_r <= 1'b0;
      rsp_due_r   <= '0;
      ack_wait_r  <= '0;
      ins_wait_r  <= '0;
      rsp_wait_r  <= '0;
    end else begin
      adm_stall_r <= i_adm_valid && !o_adm_ready;
      cmp_stall_r <= i_cmp_valid && !o_cmp_ready;
      abn_stall_r <= i_abn_valid && !o_abn_ready;
      rsp_stall_r <= i_ins_rsp_valid && !o_ins_rsp_ready;
      rsp_due_r   <= rsp_due_r + COUNT_W'(ins_take) - COUNT_W'(rsp_take);
      ack_wait_r  <= (o_ack_valid && !i_ack_ready) ? ack_wait_r + 1'b1 : '0;
      ins_wait_r  <= (o_ins_valid && !i_ins_ready) ? ins_wait_r + 1'b1 : '0;
      rsp_wait_r  <= (rsp_due_r != '0 && !i_ins_rsp_valid) ? rsp_wait_r + 1'b1 : '0;
    end
  end

  // Legal stimulus
  logic legal_reset;
  logic legal_adm;
  logic legal_cmp;
  logic legal_abn;
  logic legal_rsp;

  // The front end and wcq hold a stalled request, and wcq answers only
  // inserts it has taken, in order.
  assign legal_reset = started_r || !i_rst_n;
  assign legal_adm = !(i_rst_n && adm_stall_r) || (i_adm_valid && i_adm_tag == adm_tag_r);
  assign legal_cmp = !(i_rst_n && cmp_stall_r) ||
      (i_cmp_valid && i_cmp_tag == cmp_tag_r && cmp_payload == cmp_payload_r);
  assign legal_abn = !(i_rst_n && abn_stall_r) || (i_abn_valid && i_abn_tag == abn_tag_r);
  assign legal_rsp = !i_rst_n || ((!i_ins_rsp_valid || rsp_due_r != '0) &&
      (!rsp_stall_r || (i_ins_rsp_valid && i_ins_rsp_ok == rsp_ok_r)));

  // Progress needs the host and wcq to answer within STALL_LIMIT cycles.
  logic legal_fair;

  assign legal_fair = !i_rst_n ||
      (!(o_ack_valid && !i_ack_ready && 32'(ack_wait_r) >= STALL_LIMIT) &&
       !(o_ins_valid && !i_ins_ready && 32'(ins_wait_r) >= STALL_LIMIT) &&
       !(rsp_due_r != '0 && !i_ins_rsp_valid && 32'(rsp_wait_r) >= STALL_LIMIT));

  // Reference of the admission gate and the in-flight set
  logic                 ref_open_r;
  logic [TAG_SPACE-1:0] ref_inflight_r;
  logic [TAG_SPACE-1:0] ref_inflight_nxt;
  logic                 cmp_eligible;

  assign cmp_eligible = ref_open_r && ref_inflight_r[i_cmp_tag];

  // completion, then abandon, then admission
  always_comb begin
    ref_inflight_nxt = ref_inflight_r;
    if (cmp_take) ref_inflight_nxt[i_cmp_tag] = 1'b0;
    if (abn_take) ref_inflight_nxt[i_abn_tag] = 1'b0;
    if (adm_take) ref_inflight_nxt[i_adm_tag] = 1'b1;
  end

  // A fault and an unfence in one cycle leave admission closed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_open_r     <= 1'b0;
      ref_inflight_r <= '0;
    end else begin
      if (i_fault) ref_open_r <= 1'b0;
      else if (i_unfence) ref_open_r <= 1'b1;
      ref_inflight_r <= ref_inflight_nxt;
    end
  end

  // Fence window
  logic       fenced_r;
  logic [1:0] fence_age_r;
  logic       window;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fenced_r    <= 1'b0;
      fence_age_r <= '0;
    end else if (!fenced_r) begin
      if (i_fault && ref_open_r) begin
        fenced_r    <= 1'b1;
        fence_age_r <= 2'd1;
      end
    end else if (i_unfence && !i_fault) begin
      fenced_r <= 1'b0;
    end else if (fence_age_r != 2'd3) begin
      fence_age_r <= fence_age_r + 1'b1;
    end
  end

  assign window = fenced_r && fence_age_r == 2'd3;

  // Completion counts
  logic [COUNT_W-1:0] unacked_r;
  logic [COUNT_W-1:0] uninserted_r;
  logic [COUNT_W-1:0] unanswered_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unacked_r    <= '0;
      uninserted_r <= '0;
      unanswered_r <= '0;
    end else begin
      unacked_r    <= unacked_r + COUNT_W'(cmp_take) - COUNT_W'(ack_take);
      uninserted_r <= uninserted_r + COUNT_W'(cmp_take && cmp_eligible) - COUNT_W'(ins_take);
      unanswered_r <= unanswered_r + COUNT_W'(cmp_take && cmp_eligible) - COUNT_W'(rsp_take);
    end
  end

  // Watched completion. We follow one completion, picked by i_watch, and
  // count the acknowledgments, inserts and answers still due ahead of it.
  logic                 watch_r;
  logic [  SPACE_W-1:0] watch_tag_r;
  logic [PAYLOAD_W-1:0] watch_payload_r;
  logic                 watch_eligible_r;
  logic [  COUNT_W-1:0] acks_ahead_r;
  logic [  COUNT_W-1:0] inserts_ahead_r;
  logic [  COUNT_W-1:0] answers_ahead_r;
  logic                 watch_inserted_r;
  logic                 watch_answered_r;
  logic                 watch_ok_r;
  logic                 watch_ack;
  logic                 watch_insert;

  assign watch_ack = watch_r && o_ack_valid && acks_ahead_r == '0;
  assign watch_insert = watch_r && watch_eligible_r && !watch_inserted_r && o_ins_valid &&
      inserts_ahead_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r <= 1'b0;
    end else if (!watch_r) begin
      if (cmp_take && i_watch) begin
        watch_r          <= 1'b1;
        watch_tag_r      <= i_cmp_tag;
        watch_payload_r  <= cmp_payload;
        watch_eligible_r <= cmp_eligible;
        acks_ahead_r     <= unacked_r - COUNT_W'(ack_take);
        inserts_ahead_r  <= uninserted_r - COUNT_W'(ins_take);
        answers_ahead_r  <= unanswered_r - COUNT_W'(rsp_take);
        watch_inserted_r <= 1'b0;
        watch_answered_r <= 1'b0;
        watch_ok_r       <= 1'b0;
      end
    end else begin
      if (ack_take) begin
        if (acks_ahead_r == '0) watch_r <= 1'b0;
        else acks_ahead_r <= acks_ahead_r - 1'b1;
      end
      if (ins_take && watch_eligible_r && !watch_inserted_r) begin
        if (inserts_ahead_r == '0) watch_inserted_r <= 1'b1;
        else inserts_ahead_r <= inserts_ahead_r - 1'b1;
      end
      if (rsp_take && watch_eligible_r && !watch_answered_r) begin
        if (answers_ahead_r == '0) begin
          watch_answered_r <= 1'b1;
          watch_ok_r       <= i_ins_rsp_ok;
        end else begin
          answers_ahead_r <= answers_ahead_r - 1'b1;
        end
      end
    end
  end

  // The watched completion as the fence forwards it to wcq
  logic [ENTRY_W+CLASS_W+HOST_TAG_W-1:0] watch_insert_word;

  assign watch_insert_word = {
    ENTRY_W'(watch_payload_r[PAYLOAD_W-1-:ENTRY_BITS]),
    watch_payload_r[HOST_BITS+:CLASS_W],
    HOST_TAG_W'(watch_payload_r[HOST_BITS-1:0])
  };

  // Proof lemmas that tie the reference to the fence's own queues
  localparam int ORDER_DEPTH = 4;
  localparam int ACK_DEPTH = 2;
  localparam int INSERT_W = ENTRY_W + CLASS_W + HOST_TAG_W;

  logic [TAG_W:0] order_slot[ORDER_DEPTH];
  logic [TAG_W:0] ack_slot[ACK_DEPTH];
  logic [INSERT_W-1:0] insert_slot[ORDER_DEPTH];
  logic [COUNT_W-1:0] order_count;
  logic [COUNT_W-1:0] ack_count;
  logic [COUNT_W-1:0] insert_count;
  logic [1:0] order_head;
  logic ack_head;
  logic [1:0] insert_head;
  logic [COUNT_W-1:0] order_eligible_total;
  logic [COUNT_W-1:0] order_eligible_ahead;
  logic [COUNT_W-1:0] order_place;
  logic [COUNT_W-1:0] port_place;
  logic fence_eligible;
  logic lemma_gate;
  logic lemma_queues;
  logic lemma_place;
  logic lemma_insert;

  assign order_count = COUNT_W'(u_fence.u_order_fifo.count_r);
  assign ack_count = COUNT_W'(u_fence.u_ack_fifo.count_r);
  assign insert_count = COUNT_W'(u_fence.u_insert_fifo.count_r);
  assign order_head = u_fence.u_order_fifo.head_r;
  assign ack_head = u_fence.u_ack_fifo.head_r;
  assign insert_head = u_fence.u_insert_fifo.head_r;
  assign fence_eligible = u_fence.cmp_valid_r && u_fence.cmp_open_r && u_fence.cmp_in_flight;
  assign order_place = acks_ahead_r - ack_count;
  assign port_place = ack_count + order_count;

  always_comb begin
    for (int slot = 0; slot < ORDER_DEPTH; slot++) begin
      order_slot[slot]  = u_fence.u_order_fifo.slot_r[2'(order_head+2'(slot))];
      insert_slot[slot] = u_fence.u_insert_fifo.slot_r[2'(insert_head+2'(slot))];
    end
    for (int slot = 0; slot < ACK_DEPTH; slot++) begin
      ack_slot[slot] = u_fence.u_ack_fifo.slot_r[1'(ack_head+1'(slot))];
    end
    order_eligible_total = '0;
    order_eligible_ahead = '0;
    for (int slot = 0; slot < ORDER_DEPTH; slot++) begin
      if (COUNT_W'(slot) < order_count) begin
        order_eligible_total = order_eligible_total + COUNT_W'(order_slot[slot][0]);
      end
      if (COUNT_W'(slot) < order_count && COUNT_W'(slot) < order_place) begin
        order_eligible_ahead = order_eligible_ahead + COUNT_W'(order_slot[slot][0]);
      end
    end
  end

  assign lemma_gate = ref_open_r == u_fence.open_r && !(fenced_r && ref_open_r) &&
      ref_inflight_r == u_fence.inflight_nxt[TAG_SPACE-1:0] &&
      u_fence.inflight_r[TAGS-1:TAG_SPACE] == '0 &&
      (!u_fence.adm_valid_r || 32'(u_fence.adm_tag_r) < TAG_SPACE) &&
      (!u_fence.abn_valid_r || 32'(u_fence.abn_tag_r) < TAG_SPACE) &&
      (!u_fence.cmp_valid_r || 32'(u_fence.cmp_tag_r) < TAG_SPACE);

  assign lemma_queues = unacked_r == COUNT_W'(u_fence.cmp_valid_r) + order_count + ack_count &&
      uninserted_r == COUNT_W'(fence_eligible) + insert_count &&
      unanswered_r == COUNT_W'(fence_eligible) + order_eligible_total &&
      COUNT_W'(u_fence.waiting_r) == order_eligible_total &&
      COUNT_W'(u_fence.waiting_r) == insert_count + rsp_due_r &&
      COUNT_W'(u_fence.pending_r) == COUNT_W'(u_fence.cmp_valid_r) + order_count &&
      order_count <= COUNT_W'(ORDER_DEPTH) && ack_count <= COUNT_W'(ACK_DEPTH) &&
      insert_count <= COUNT_W'(ORDER_DEPTH) && rsp_due_r <= COUNT_W'(ORDER_DEPTH) &&
      u_fence.u_order_fifo.tail_r == 2'(order_head + 2'(order_count)) &&
      u_fence.u_insert_fifo.tail_r == 2'(insert_head + 2'(insert_count)) &&
      u_fence.u_ack_fifo.tail_r == 1'(ack_head + 1'(ack_count));

  // The watched completion sits in the acknowledgment queue, the order
  // queue or the completion port register, at the place its counts give.
  assign lemma_place = !watch_r || (acks_ahead_r < unacked_r &&
      (!watch_answered_r || watch_inserted_r) &&
      (acks_ahead_r >= ack_count || (ack_slot[acks_ahead_r[0]] ==
      {TAG_W'(watch_tag_r), watch_answered_r && watch_ok_r} &&
      (!watch_eligible_r || watch_answered_r))) &&
      (acks_ahead_r < ack_count || acks_ahead_r >= port_place ||
      (order_slot[order_place[1:0]] == {TAG_W'(watch_tag_r), watch_eligible_r} &&
      !watch_answered_r && (!watch_eligible_r || answers_ahead_r == order_eligible_ahead))) &&
      (acks_ahead_r < port_place || (u_fence.cmp_valid_r && u_fence.cmp_tag_r ==
      TAG_W'(watch_tag_r) && fence_eligible == watch_eligible_r && !watch_inserted_r &&
      {u_fence.cmp_entry_r, u_fence.cmp_class_r, u_fence.cmp_host_tag_r} ==
      watch_insert_word && (!watch_eligible_r || (answers_ahead_r == order_eligible_total &&
      inserts_ahead_r == insert_count)))));

  assign lemma_insert = !(watch_r && watch_eligible_r) || ((watch_inserted_r ||
      answers_ahead_r == inserts_ahead_r + rsp_due_r) &&
      (!watch_inserted_r || watch_answered_r || answers_ahead_r < rsp_due_r) &&
      (watch_inserted_r || acks_ahead_r >= port_place || (inserts_ahead_r < insert_count &&
      insert_slot[inserts_ahead_r[1:0]] == watch_insert_word)));

  // Stimulus rules
  m_reset :
  assume property (@(posedge i_clk) legal_reset);
  m_adm :
  assume property (@(posedge i_clk) legal_adm);
  m_cmp :
  assume property (@(posedge i_clk) legal_cmp);
  m_abn :
  assume property (@(posedge i_clk) legal_abn);
  m_rsp :
  assume property (@(posedge i_clk) legal_rsp);
  m_fair :
  assume property (@(posedge i_clk) legal_fair);

`ifdef FORMAL
  // cycles with completions waiting and no acknowledgment taken
  logic [WAIT_W-1:0] quiet_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) quiet_r <= '0;
    else quiet_r <= (unacked_r != '0 && !ack_take) ? quiet_r + 1'b1 : '0;
  end

  // Checks, one expression each
  logic check_closed;
  logic check_no_admission;
  logic check_ack_owed;
  logic check_ack_tag;
  logic check_ack_answer;
  logic check_grant;
  logic check_insert_owed;
  logic check_insert_payload;
  logic check_flow;
  logic check_bounded;
  logic check_reset_quiet;

  assign check_closed = !(window && o_adm_ready);
  assign check_no_admission = !(window && adm_take);
  assign check_ack_owed = !o_ack_valid || unacked_r != '0;
  assign check_ack_tag = !watch_ack || ack_tag == TAG_W'(watch_tag_r);
  assign check_ack_answer = !(watch_ack && watch_eligible_r) || watch_answered_r;
  assign check_grant = !watch_ack || ack_granted == (watch_answered_r && watch_ok_r);
  assign check_insert_owed = !o_ins_valid || uninserted_r != '0;
  assign check_insert_payload = !watch_insert ||
      {ins_entry, ins_class, ins_host_tag} == watch_insert_word;
  assign check_flow = 32'(quiet_r) < QUIET_LIMIT;
  assign check_bounded = unacked_r <= COUNT_W'(6);

  // Every host-side ready and valid is low while reset is held.
  assign check_reset_quiet = !(started_r && !i_rst_n) || !(o_adm_ready || o_cmp_ready ||
      o_abn_ready || o_ack_valid || o_ins_valid || o_ins_rsp_ready);

  a_closed :
  assert property (@(posedge i_clk) !i_rst_n || check_closed);
  a_no_admission :
  assert property (@(posedge i_clk) !i_rst_n || check_no_admission);
  a_ack_owed :
  assert property (@(posedge i_clk) !i_rst_n || check_ack_owed);
  a_ack_tag :
  assert property (@(posedge i_clk) !i_rst_n || check_ack_tag);
  a_ack_answer :
  assert property (@(posedge i_clk) !i_rst_n || check_ack_answer);
  a_grant :
  assert property (@(posedge i_clk) !i_rst_n || check_grant);
  a_insert_owed :
  assert property (@(posedge i_clk) !i_rst_n || check_insert_owed);
  a_insert_payload :
  assert property (@(posedge i_clk) !i_rst_n || check_insert_payload);
  a_flow :
  assert property (@(posedge i_clk) !i_rst_n || check_flow);
  a_bounded :
  assert property (@(posedge i_clk) !i_rst_n || check_bounded);
  l_gate :
  assert property (@(posedge i_clk) !i_rst_n || lemma_gate);
  l_queues :
  assert property (@(posedge i_clk) !i_rst_n || lemma_queues);
  l_place :
  assert property (@(posedge i_clk) !i_rst_n || lemma_place);
  l_insert :
  assert property (@(posedge i_clk) !i_rst_n || lemma_insert);
  a_reset_quiet :
  assert property (@(posedge i_clk) check_reset_quiet);

  c_granted :
  cover property (@(posedge i_clk) i_rst_n && watch_ack && ack_granted);
  c_refused_by_wcq :
  cover property (@(posedge i_clk) i_rst_n && watch_ack && watch_eligible_r && !ack_granted);
  c_fenced_request :
  cover property (@(posedge i_clk) i_rst_n && window && i_adm_valid);
  c_full :
  cover property (@(posedge i_clk) i_rst_n && unacked_r == COUNT_W'(6));
`else
  a_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window |-> !o_adm_ready)
  else $error("admission ready three cycles after the fault");
  a_no_admission :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window |-> !adm_take)
  else $error("admission taken after the fence closed");
  a_ack_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ack_valid |-> unacked_r != '0)
  else $error("acknowledgment with no completion waiting");
  a_ack_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watch_ack |-> ack_tag == TAG_W'(watch_tag_r))
  else $error("acknowledgment tag %0d, completion tag %0d", ack_tag, watch_tag_r);
  a_ack_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watch_ack && watch_eligible_r |-> watch_answered_r)
  else $error("acknowledgment before the insert response");
  a_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watch_ack |-> ack_granted == (watch_answered_r && watch_ok_r))
  else $error("acknowledgment of tag %0d granted %0d", ack_tag, ack_granted);
  a_insert_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ins_valid |-> uninserted_r != '0)
  else $error("insert with no eligible completion");
  a_insert_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) watch_insert |->
      {ins_entry, ins_class, ins_host_tag} == watch_insert_word)
  else $error("insert payload differs from its completion");
  a_flow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      unacked_r != '0 |-> ##[0:QUIET_LIMIT-1] ack_take)
  else $error("no acknowledgment for %0d cycles with completions waiting", QUIET_LIMIT);
  a_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unacked_r <= COUNT_W'(6))
  else $error("more completions waiting than the fence can hold");
  l_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_gate)
  else $error("reference gate or in-flight set differs from the fence");
  l_queues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_queues)
  else $error("completion counts differ from the fence queues");
  l_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_place)
  else $error("watched completion is not where its counts place it");
  l_insert :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_insert)
  else $error("watched insert is not where its counts place it");
  a_reset_quiet :
  assert property (@(posedge i_clk) started_r && !i_rst_n |-> !(o_adm_ready || o_cmp_ready ||
      o_abn_ready || o_ack_valid || o_ins_valid || o_ins_rsp_ready))
  else $error("fence ready or valid high while reset is held");

  c_granted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) watch_ack && ack_granted);
  c_refused_by_wcq :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      watch_ack && watch_eligible_r && !ack_granted);
  c_fenced_request :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) window && i_adm_valid);
  c_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) unacked_r == COUNT_W'(6));
`endif

endmodule
