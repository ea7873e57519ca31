// Write-cache queue property wrapper: class counts and list membership
module psb_wcq_formal
  import psb_pkg::*;
#(
    parameter  int ENTRIES = 4,
    localparam int INDEX_W = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic               i_ins_valid,
    output logic               o_ins_ready,
    input  logic [  INDEX_W:0] i_ins_entry,
    input  logic [CLASS_W-1:0] i_ins_class,
    input  logic               i_ins_host_tag,
    output logic               o_ins_rsp_valid,
    input  logic               i_ins_rsp_ready,

    input  logic                  i_fl_valid,
    output logic                  o_fl_ready,
    input  flush_op_e             i_fl_op,
    input  logic      [INDEX_W:0] i_fl_entry,
    input  logic                  i_flush_hold,

    input  logic               i_walk_valid,
    output logic               o_walk_ready,
    input  logic [CLASS_W-1:0] i_walk_class,
    output logic               o_rec_valid,
    input  logic               i_rec_ready,

    output logic [CLASSES-1:0][ENTRY_CNT_W-1:0] o_class_count,
    output logic                                o_busy,

    // freeze and release of the lists, as seq does around the drain
    input logic i_freeze,
    input logic i_release
);

  localparam int QUEUE = 4;
  localparam int QUEUE_W = $clog2(QUEUE + 1);

  typedef enum logic [1:0] {
    REF_FREE     = 2'd0,
    REF_LISTED   = 2'd1,
    REF_IN_FLUSH = 2'd2
  } ref_state_e;

  // only the record's entry, class and last flag are checked here
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        ins_rsp_ok;
  entry_rec_t                  rec;
  logic                        ready;
  logic       [    EVENTS-1:0] events;
  logic                        tag_listed;
  logic       [HOST_TAG_W-1:0] tag_host_tag;
  logic       [   STAMP_W-1:0] tag_stamp;
  /* verilator lint_on UNUSEDSIGNAL */

  psb_wcq #(
      .ENTRIES(ENTRIES)
  ) u_wcq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ins_valid    (i_ins_valid),
      .o_ins_ready    (o_ins_ready),
      .i_ins_entry    (ENTRY_W'(i_ins_entry)),
      .i_ins_class    (i_ins_class),
      .i_ins_host_tag (HOST_TAG_W'(i_ins_host_tag)),
      .o_ins_rsp_valid(o_ins_rsp_valid),
      .i_ins_rsp_ready(i_ins_rsp_ready),
      .o_ins_rsp_ok   (ins_rsp_ok),
      .i_fl_valid     (i_fl_valid),
      .o_fl_ready     (o_fl_ready),
      .i_fl_op        (i_fl_op),
      .i_fl_entry     (ENTRY_W'(i_fl_entry)),
      .i_flush_hold   (i_flush_hold),
      .i_walk_valid   (i_walk_valid),
      .o_walk_ready   (o_walk_ready),
      .i_walk_class   (i_walk_class),
      .o_rec_valid    (o_rec_valid),
      .i_rec_ready    (i_rec_ready),
      .o_rec          (rec),
      .i_tag_read     (1'b0),
      .i_tag_entry    ('0),
      .o_tag_listed   (tag_listed),
      .o_tag_host_tag (tag_host_tag),
      .o_tag_stamp    (tag_stamp),
      .o_class_count  (o_class_count),
      .o_ready        (ready),
      .o_busy         (o_busy),
      .o_events       (events)
  );

  // Handshakes
  logic ins_take;
  logic fl_take;
  logic rsp_take;
  logic walk_take;
  logic rec_take;

  assign ins_take  = i_rst_n && i_ins_valid && o_ins_ready;
  assign fl_take   = i_rst_n && i_fl_valid && o_fl_ready;
  assign rsp_take  = i_rst_n && o_ins_rsp_valid && i_ins_rsp_ready;
  assign walk_take = i_rst_n && i_walk_valid && o_walk_ready;
  assign rec_take  = i_rst_n && o_rec_valid && i_rec_ready;

  // Reference lists, updated as each request is taken, flush events first
  ref_state_e [ENTRIES-1:0]              ref_state_r;
  ref_state_e [ENTRIES-1:0]              ref_state_nxt;
  logic       [ENTRIES-1:0][CLASS_W-1:0] ref_class_r;
  logic       [ENTRIES-1:0][CLASS_W-1:0] ref_class_nxt;
  logic                                  fl_in_range;
  logic                                  ins_in_range;
  logic                                  ins_ok;
  logic       [INDEX_W-1:0]              fl_index;
  logic       [INDEX_W-1:0]              ins_index;

  assign fl_in_range = 32'(i_fl_entry) < ENTRIES;
  assign ins_in_range = 32'(i_ins_entry) < ENTRIES;
  assign fl_index = i_fl_entry[INDEX_W-1:0];
  assign ins_index = i_ins_entry[INDEX_W-1:0];

  always_comb begin
    ref_state_nxt = ref_state_r;
    ref_class_nxt = ref_class_r;
    if (fl_take && fl_in_range) begin
      case (i_fl_op)
        FLUSH_START: begin
          if (ref_state_r[fl_index] == REF_LISTED) ref_state_nxt[fl_index] = REF_IN_FLUSH;
        end
        FLUSH_DONE: begin
          if (ref_state_r[fl_index] == REF_IN_FLUSH) ref_state_nxt[fl_index] = REF_FREE;
        end
        FLUSH_ABORT: begin
          if (ref_state_r[fl_index] == REF_IN_FLUSH) ref_state_nxt[fl_index] = REF_LISTED;
        end
        default: ;
      endcase
    end
    ins_ok = ins_in_range && ref_state_nxt[ins_index] == REF_FREE;
    if (ins_take && ins_ok) begin
      ref_state_nxt[ins_index] = REF_LISTED;
      ref_class_nxt[ins_index] = i_ins_class;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_state_r <= '{default: REF_FREE};
      ref_class_r <= '0;
    end else begin
      ref_state_r <= ref_state_nxt;
      ref_class_r <= ref_class_nxt;
    end
  end

  // Listed entries per class
  logic [CLASSES-1:0][ENTRY_CNT_W-1:0] ref_count;

  always_comb begin
    ref_count = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (ref_state_r[entry] != REF_FREE) begin
        ref_count[ref_class_r[entry]] = ref_count[ref_class_r[entry]] + 1'b1;
      end
    end
  end

  // Insert responses still owed, oldest first
  logic [  QUEUE-1:0]            owed_ok_r;
  logic [  QUEUE-1:0][INDEX_W:0] owed_entry_r;
  logic [QUEUE_W-1:0]            owed_count_r;
  logic [  QUEUE-1:0]            owed_ok_nxt;
  logic [  QUEUE-1:0][INDEX_W:0] owed_entry_nxt;
  logic [QUEUE_W-1:0]            owed_count_nxt;
  logic [ENTRIES-1:0]            owed_entry;

  always_comb begin
    owed_ok_nxt    = owed_ok_r;
    owed_entry_nxt = owed_entry_r;
    owed_count_nxt = owed_count_r;
    if (rsp_take) begin
      for (int slot = 0; slot < QUEUE - 1; slot++) begin
        owed_ok_nxt[slot]    = owed_ok_r[slot+1];
        owed_entry_nxt[slot] = owed_entry_r[slot+1];
      end
      owed_count_nxt = owed_count_nxt - 1'b1;
    end
    if (ins_take) begin
      owed_ok_nxt[owed_count_nxt[QUEUE_W-2:0]]    = ins_ok;
      owed_entry_nxt[owed_count_nxt[QUEUE_W-2:0]] = ins_in_range ? {1'b0, ins_index} : '1;
      owed_count_nxt = owed_count_nxt + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_ok_r    <= '0;
      owed_entry_r <= '0;
      owed_count_r <= '0;
    end else begin
      owed_ok_r    <= owed_ok_nxt;
      owed_entry_r <= owed_entry_nxt;
      owed_count_r <= owed_count_nxt;
    end
  end

  always_comb begin
    owed_entry = '0;
    for (int slot = 0; slot < QUEUE; slot++) begin
      if (QUEUE_W'(slot) < owed_count_r && !owed_entry_r[slot][INDEX_W]) begin
        owed_entry[owed_entry_r[slot][INDEX_W-1:0]] = 1'b1;
      end
    end
  end

  // Freeze, walks and release
  logic                                    started_r = 1'b0;
  logic                                    frozen_r;
  logic [    CLASSES-1:0][ENTRY_CNT_W-1:0] latched_r;
  logic [    CLASSES-1:0]                  walked_r;
  logic                                    walking_r;
  logic [    CLASS_W-1:0]                  walk_class_r;
  logic [ENTRY_CNT_W-1:0]                  walk_left_r;
  logic [    ENTRIES-1:0]                  emitted_r;
  logic                                    freeze;
  logic                                    release_lists;

  // The lists freeze once both pipelines are empty with flush events held,
  // and they are released with no walk under way.
  assign freeze = i_rst_n && ready && !frozen_r && i_freeze && i_flush_hold && !o_busy &&
      !i_ins_valid &&
      owed_count_r == '0;
  assign release_lists = i_rst_n && frozen_r && i_release && !walking_r && !i_walk_valid;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_rst_n) begin
      frozen_r  <= 1'b0;
      walked_r  <= '0;
      walking_r <= 1'b0;
      emitted_r <= '0;
    end else begin
      if (freeze) begin
        frozen_r  <= 1'b1;
        latched_r <= o_class_count;
        walked_r  <= '0;
        emitted_r <= '0;
      end else if (release_lists) begin
        frozen_r <= 1'b0;
      end
      if (walk_take) begin
        walking_r              <= 1'b1;
        walk_class_r           <= i_walk_class;
        walk_left_r            <= latched_r[i_walk_class];
        walked_r[i_walk_class] <= 1'b1;
      end else if (rec_take) begin
        walk_left_r <= walk_left_r - 1'b1;
        if (walk_left_r == ENTRY_CNT_W'(1)) walking_r <= 1'b0;
      end
      if (rec_take && 32'(rec.entry) < ENTRIES) begin
        emitted_r[rec.entry[INDEX_W-1:0]] <= 1'b1;
      end
    end
  end

  // Stimulus history
  logic                    ins_stall_r;
  logic      [  INDEX_W:0] ins_entry_r;
  logic      [CLASS_W-1:0] ins_class_r;
  logic                    ins_host_tag_r;
  logic                    fl_stall_r;
  flush_op_e               fl_op_r;
  logic      [  INDEX_W:0] fl_entry_r;
  logic                    walk_stall_r;
  logic      [CLASS_W-1:0] walk_class_hold_r;

  always_ff @(posedge i_clk) begin
    ins_entry_r       <= i_ins_entry;
    ins_class_r       <= i_ins_class;
    ins_host_tag_r    <= i_ins_host_tag;
    fl_op_r           <= i_fl_op;
    fl_entry_r        <= i_fl_entry;
    walk_class_hold_r <= i_walk_class;
    if (!i_rst_n) begin
      ins_stall_r  <= 1'b0;
      fl_stall_r   <= 1'b0;
      walk_stall_r <= 1'b0;
    end else begin
      ins_stall_r  <= i_ins_valid && !o_ins_ready;
      fl_stall_r   <= i_fl_valid && !o_fl_ready;
      walk_stall_r <= i_walk_valid && !o_walk_ready;
    end
  end

  // Legal stimulus
  logic legal_reset;
  logic legal_ins;
  logic legal_fl;
  logic legal_walk;
  logic legal_frozen;

  assign legal_reset = started_r || !i_rst_n;
  assign legal_ins = !(i_rst_n && ins_stall_r) || (i_ins_valid && i_ins_entry == ins_entry_r &&
      i_ins_class == ins_class_r && i_ins_host_tag == ins_host_tag_r);

  // A flush event never names an entry whose insert is still unanswered.
  assign legal_fl = (!(i_rst_n && fl_stall_r) || (i_fl_valid && i_fl_op == fl_op_r &&
      i_fl_entry == fl_entry_r)) && !(i_fl_valid && fl_in_range && owed_entry[fl_index]);

  // seq walks each class of nonzero latched count at most once a freeze.
  assign legal_walk = !i_rst_n || ((!walk_stall_r || (i_walk_valid &&
      i_walk_class == walk_class_hold_r)) && (!i_walk_valid || (frozen_r && !walking_r &&
      !walked_r[i_walk_class] && latched_r[i_walk_class] != '0)));
  assign legal_frozen = !(i_rst_n && frozen_r) || (i_flush_hold && !i_ins_valid);

  function automatic logic [ENTRY_CNT_W-1:0] ref_count_of(logic [ENTRIES-1:0][3:0] words,
                                                          logic [CLASS_W-1:0] class_id);
    logic [ENTRY_CNT_W-1:0] total;
    total = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (words[entry][3:2] != REF_FREE && words[entry][1:0] == class_id) total = total + 1'b1;
    end
    return total;
  endfunction

  // Proof lemmas that tie the reference lists to the queue's own RAMs,
  // pipeline and walker. A word is {state, class} as in the state RAM.
  localparam int OPS = 5;

  typedef struct packed {
    logic               valid;
    logic               insert;
    flush_op_e          flush_op;
    logic [INDEX_W-1:0] index;
    logic               in_range;
    logic [CLASS_W-1:0] class_id;
  } pending_op_t;

  // The caller has already matched the operation to the entry.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [3:0] apply_op(logic [3:0] word, pending_op_t op);
    logic [3:0] result;
    result = word;
    if (op.insert) begin
      if (word[3:2] == REF_FREE) result = {REF_LISTED, op.class_id};
    end else begin
      case (op.flush_op)
        FLUSH_START: if (word[3:2] == REF_LISTED) result[3:2] = REF_IN_FLUSH;
        FLUSH_DONE: if (word[3:2] == REF_IN_FLUSH) result[3:2] = REF_FREE;
        FLUSH_ABORT: if (word[3:2] == REF_IN_FLUSH) result[3:2] = REF_LISTED;
        default: ;
      endcase
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic        [ENTRIES-1:0][        3:0]              eff_word;
  logic        [ENTRIES-1:0][INDEX_W-1:0]              eff_next;
  logic        [ENTRIES-1:0][INDEX_W-1:0]              eff_prev;
  logic        [ENTRIES-1:0][        3:0]              mem_word;
  logic        [ENTRIES-1:0][INDEX_W-1:0]              mem_next;
  logic        [ENTRIES-1:0][INDEX_W-1:0]              mem_prev;
  pending_op_t [    OPS-1:0]                           pending;
  pending_op_t                                         ins_buffer_op;
  pending_op_t                                         fl_buffer_op;
  logic        [CLASSES-1:0][ENTRIES-1:0][INDEX_W-1:0] node;
  logic        [ENTRIES-1:0][        3:0]              final_word;
  logic        [    OPS-1:0]                           pending_ok;
  logic        [QUEUE_W-1:0]                           pending_inserts;
  logic        [QUEUE_W-1:0]                           rsp_count;
  logic                                                pipe_idle;
  logic                                                lemma_pipe;
  logic                                                lemma_lists;
  logic                                                lemma_reference;
  logic                                                lemma_owed;
  logic                                                lemma_walk;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      mem_word[entry] = u_wcq.u_state_ram.mem[entry];
      mem_next[entry] = u_wcq.u_next_ram.mem[entry];
      mem_prev[entry] = u_wcq.u_prev_ram.mem[entry];
      eff_word[entry] = mem_word[entry];
      eff_next[entry] = mem_next[entry];
      eff_prev[entry] = mem_prev[entry];
      if (u_wcq.s3_state_we_r && u_wcq.s3_state_index_r == INDEX_W'(entry)) begin
        eff_word[entry] = u_wcq.s3_state_word_r;
      end
      if (u_wcq.s3_next_we_r && u_wcq.s3_next_index_r == INDEX_W'(entry)) begin
        eff_next[entry] = u_wcq.s3_next_data_r;
      end
      if (u_wcq.s3_prev_we_r && u_wcq.s3_prev_index_r == INDEX_W'(entry)) begin
        eff_prev[entry] = u_wcq.s3_prev_data_r;
      end
    end
  end

  // Operations not yet decided, oldest first
  always_comb begin
    ins_buffer_op = '{
        valid: u_wcq.ins_buf_valid_r,
        insert: 1'b1,
        flush_op: FLUSH_START,
        index: u_wcq.ins_buf_entry_r[INDEX_W-1:0],
        in_range: u_wcq.ins_buf_entry_r[ENTRY_W-1:INDEX_W] == '0,
        class_id: u_wcq.ins_buf_class_r
    };
    fl_buffer_op = '{
        valid: u_wcq.fl_buf_valid_r,
        insert: 1'b0,
        flush_op: u_wcq.fl_buf_op_r,
        index: u_wcq.fl_buf_entry_r[INDEX_W-1:0],
        in_range: u_wcq.fl_buf_entry_r[ENTRY_W-1:INDEX_W] == '0,
        class_id: '0
    };
    pending[0] = '{
        valid: u_wcq.s2_valid_r,
        insert: u_wcq.s2_op_r.insert,
        flush_op: u_wcq.s2_op_r.flush_op,
        index: u_wcq.s2_op_r.index,
        in_range: u_wcq.s2_op_r.in_range,
        class_id: u_wcq.s2_op_r.class_id
    };
    pending[1] = '{
        valid: u_wcq.s1_valid_r,
        insert: u_wcq.s1_op_r.insert,
        flush_op: u_wcq.s1_op_r.flush_op,
        index: u_wcq.s1_op_r.index,
        in_range: u_wcq.s1_op_r.in_range,
        class_id: u_wcq.s1_op_r.class_id
    };
    pending[2] = '{
        valid: u_wcq.s0_valid_r,
        insert: u_wcq.s0_op_r.insert,
        flush_op: u_wcq.s0_op_r.flush_op,
        index: u_wcq.s0_op_r.index,
        in_range: u_wcq.s0_op_r.in_range,
        class_id: u_wcq.s0_op_r.class_id
    };
    if (u_wcq.ins_first_r) begin
      pending[3] = ins_buffer_op;
      pending[4] = fl_buffer_op;
    end else begin
      pending[3] = fl_buffer_op;
      pending[4] = ins_buffer_op;
    end
  end

  // Each entry's word after every pending operation, and the answer each
  // pending insert will get
  always_comb begin
    final_word = eff_word;
    pending_ok = '0;
    for (int op = 0; op < OPS; op++) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (pending[op].valid && pending[op].in_range && pending[op].index == INDEX_W'(entry)) begin
          pending_ok[op] = final_word[entry][3:2] == REF_FREE;
          final_word[entry] = apply_op(final_word[entry], pending[op]);
        end
      end
    end
  end

  // Each class list as the next links give it, from its head
  always_comb begin
    for (int class_id = 0; class_id < CLASSES; class_id++) begin
      node[class_id][0] = u_wcq.head_r[class_id];
      for (int place = 1; place < ENTRIES; place++) begin
        node[class_id][place] = eff_next[node[class_id][place-1]];
      end
    end
  end

  assign pipe_idle = !u_wcq.ins_buf_valid_r && !u_wcq.fl_buf_valid_r && !u_wcq.s0_valid_r &&
      !u_wcq.s1_valid_r && !u_wcq.s2_valid_r && !u_wcq.s3_state_we_r && !u_wcq.s3_next_we_r &&
      !u_wcq.s3_prev_we_r;
  assign rsp_count = QUEUE_W'(u_wcq.u_rsp_fifo.count_r);

  // stages two apart, captured words current, sweep clean
  always_comb begin
    lemma_pipe = !(u_wcq.s0_valid_r && u_wcq.s1_valid_r) && !(u_wcq.s1_valid_r && u_wcq.s2_valid_r);
    if ((u_wcq.s0_valid_r || u_wcq.s2_valid_r) && (u_wcq.s3_state_we_r || u_wcq.s3_next_we_r ||
        u_wcq.s3_prev_we_r || u_wcq.s3_data_we_r)) begin
      lemma_pipe = 1'b0;
    end
    if (u_wcq.s2_valid_r && (u_wcq.s2_word_r != eff_word[u_wcq.s2_op_r.index] ||
        u_wcq.s2_next_r != eff_next[u_wcq.s2_op_r.index] ||
        u_wcq.s2_prev_r != eff_prev[u_wcq.s2_op_r.index])) begin
      lemma_pipe = 1'b0;
    end
    if (u_wcq.s1_valid_r && (u_wcq.u_state_ram.rdata_r != mem_word[u_wcq.s1_op_r.index] ||
        u_wcq.u_next_ram.rdata_r != mem_next[u_wcq.s1_op_r.index] ||
        u_wcq.u_prev_ram.rdata_r != mem_prev[u_wcq.s1_op_r.index])) begin
      lemma_pipe = 1'b0;
    end
    for (int op = 0; op < 3; op++) begin
      if (pending[op].valid && pending[op].insert != (pending[op].flush_op == FLUSH_START &&
          pending[op].insert)) begin
        lemma_pipe = 1'b0;
      end
    end
    if (!u_wcq.ready_r) begin
      if (!pipe_idle || u_wcq.count_r != '0 || rsp_count != '0 || owed_count_r != '0 ||
          ref_state_r != '0 || frozen_r) begin
        lemma_pipe = 1'b0;
      end
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (INDEX_W'(entry) < u_wcq.sweep_index_r && mem_word[entry][3:2] != REF_FREE) begin
          lemma_pipe = 1'b0;
        end
      end
    end
    if (32'(rsp_count) + 32'(pending[0].valid && pending[0].insert) +
        32'(pending[1].valid && pending[1].insert) + 32'(pending[2].valid && pending[2].insert) > 2) begin
      lemma_pipe = 1'b0;
    end
  end

  // Every class list runs from head to tail through exactly the entries
  // listed in that class, with matching back links.
  always_comb begin
    lemma_lists = 1'b1;
    if (u_wcq.ready_r) begin
      for (int class_id = 0; class_id < CLASSES; class_id++) begin
        if (32'(u_wcq.count_r[class_id]) > ENTRIES) lemma_lists = 1'b0;
        if (u_wcq.count_r[class_id] != ref_count_of(eff_word, CLASS_W'(class_id))) begin
          lemma_lists = 1'b0;
        end
        for (int place = 0; place < ENTRIES; place++) begin
          if (32'(place) < 32'(u_wcq.count_r[class_id])) begin
            if (eff_word[node[class_id][place]][3:2] == REF_FREE ||
                eff_word[node[class_id][place]][1:0] != CLASS_W'(class_id)) begin
              lemma_lists = 1'b0;
            end
            if (place > 0 && eff_prev[node[class_id][place]] != node[class_id][place-1]) begin
              lemma_lists = 1'b0;
            end
            if (32'(place) + 1 == 32'(u_wcq.count_r[class_id]) &&
                node[class_id][place] != u_wcq.tail_r[class_id]) begin
              lemma_lists = 1'b0;
            end
            for (int other = 0; other < place; other++) begin
              if (node[class_id][other] == node[class_id][place]) lemma_lists = 1'b0;
            end
          end
        end
      end
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (eff_word[entry][3:2] == 2'd3) lemma_lists = 1'b0;
      end
    end
  end

  // The reference is the queue with its pending operations applied.
  always_comb begin
    lemma_reference = 1'b1;
    if (u_wcq.ready_r) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (final_word[entry][3:2] != ref_state_r[entry] ||
            (ref_state_r[entry] != REF_FREE && final_word[entry][1:0] != ref_class_r[entry])) begin
          lemma_reference = 1'b0;
        end
      end
    end
    if (u_wcq.ins_buf_valid_r && u_wcq.fl_buf_valid_r && u_wcq.ins_first_r &&
        ins_buffer_op.in_range && fl_buffer_op.in_range &&
        ins_buffer_op.index == fl_buffer_op.index) begin
      lemma_reference = 1'b0;
    end
  end

  // Owed answers: first those in wcq's response FIFO, then the pending
  // inserts in order.
  always_comb begin
    logic [QUEUE_W-1:0] place;
    lemma_owed = 1'b1;
    pending_inserts = '0;
    for (int op = 0; op < OPS; op++) begin
      if (pending[op].valid && pending[op].insert) pending_inserts = pending_inserts + 1'b1;
    end
    if (owed_count_r != rsp_count + pending_inserts) lemma_owed = 1'b0;
    for (int slot = 0; slot < 2; slot++) begin
      if (QUEUE_W'(slot) < rsp_count && owed_ok_r[slot] !=
          u_wcq.u_rsp_fifo.slot_r[1'(u_wcq.u_rsp_fifo.head_r+1'(slot))]) begin
        lemma_owed = 1'b0;
      end
    end
    if (32'(u_wcq.u_rsp_fifo.count_r) <= 2 && u_wcq.u_rsp_fifo.tail_r !=
        1'(u_wcq.u_rsp_fifo.head_r + 1'(u_wcq.u_rsp_fifo.count_r))) begin
      lemma_owed = 1'b0;
    end
    place = rsp_count;
    for (int op = 0; op < OPS; op++) begin
      if (pending[op].valid && pending[op].insert) begin
        if (owed_ok_r[place[1:0]] != (pending[op].in_range && pending_ok[op]) ||
            owed_entry_r[place[1:0]] != (pending[op].in_range ? {1'b0, pending[op].index} : '1)) begin
          lemma_owed = 1'b0;
        end
        place = place + 1'b1;
      end
    end
  end

  // Frozen lists are idle, and the walker sits at the place its records give.
  always_comb begin
    logic [ENTRY_CNT_W-1:0] taken;
    logic [ENTRY_CNT_W-1:0] length;
    logic                   listed;
    logic                   current;
    logic                   early;
    listed = 1'b0;
    current = 1'b0;
    early = 1'b0;
    lemma_walk = walking_r == u_wcq.walk_busy;
    if (frozen_r && (!pipe_idle || latched_r != u_wcq.count_r || owed_count_r != rsp_count)) begin
      lemma_walk = 1'b0;
    end
    length = u_wcq.count_r[walk_class_r];
    taken  = length - walk_left_r;
    if (walking_r) begin
      if (!frozen_r || !walked_r[walk_class_r] || walk_class_r != u_wcq.u_walk.class_r ||
          walk_left_r == '0 || walk_left_r > length ||
          walk_left_r != u_wcq.u_walk.left_r + ENTRY_CNT_W'(u_wcq.u_walk.rec_valid_r) ||
          u_wcq.u_walk.active_r != (u_wcq.u_walk.left_r != '0)) begin
        lemma_walk = 1'b0;
      end
      if (u_wcq.u_walk.rec_valid_r && (u_wcq.u_walk.rec_r.entry !=
          ENTRY_W'(node[walk_class_r][taken[INDEX_W-1:0]]) ||
          u_wcq.u_walk.rec_r.class_id != walk_class_r ||
          u_wcq.u_walk.rec_r.last != (u_wcq.u_walk.left_r == '0))) begin
        lemma_walk = 1'b0;
      end
      if (u_wcq.u_walk.active_r && u_wcq.u_walk.current_r !=
          node[walk_class_r][INDEX_W'(length - u_wcq.u_walk.left_r)]) begin
        lemma_walk = 1'b0;
      end
      if (u_wcq.u_walk.capture_r && (u_wcq.u_walk.rec_valid_r || !u_wcq.u_walk.active_r ||
          u_wcq.u_next_ram.rdata_r != eff_next[u_wcq.u_walk.current_r])) begin
        lemma_walk = 1'b0;
      end
    end
    if (frozen_r) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        listed  = eff_word[entry][3:2] != REF_FREE;
        current = walking_r && eff_word[entry][1:0] == walk_class_r;
        early   = 1'b0;
        for (int place = 0; place < ENTRIES; place++) begin
          if (32'(place) < 32'(taken) && node[walk_class_r][place] == INDEX_W'(entry)) early = 1'b1;
        end
        if (emitted_r[entry] != (listed && walked_r[eff_word[entry][1:0]] && (!current || early))) begin
          lemma_walk = 1'b0;
        end
      end
    end
  end

  // What the record and release checks compare against
  logic record_listed;
  logic all_emitted;

  assign record_listed = 32'(rec.entry) < ENTRIES &&
      ref_state_r[rec.entry[INDEX_W-1:0]] != REF_FREE &&
      ref_class_r[rec.entry[INDEX_W-1:0]] == walk_class_r;

  always_comb begin
    all_emitted = 1'b1;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (ref_state_r[entry] != REF_FREE && walked_r[ref_class_r[entry]] && !emitted_r[entry]) begin
        all_emitted = 1'b0;
      end
    end
  end

  // Stimulus rules
  m_reset :
  assume property (@(posedge i_clk) legal_reset);
  m_ins :
  assume property (@(posedge i_clk) legal_ins);
  m_fl :
  assume property (@(posedge i_clk) legal_fl);
  m_walk :
  assume property (@(posedge i_clk) legal_walk);
  m_frozen :
  assume property (@(posedge i_clk) legal_frozen);

`ifdef FORMAL
  // Checks, one expression each
  logic check_counts;
  logic check_answer;
  logic check_record_owed;
  logic check_record_class;
  logic check_record_listed;
  logic check_record_once;
  logic check_record_last;
  logic check_all_walked;

  assign check_counts = o_busy || o_class_count == ref_count;
  assign check_answer = !o_ins_rsp_valid || (owed_count_r != '0 && ins_rsp_ok == owed_ok_r[0]);
  assign check_record_owed = !o_rec_valid || (walking_r && walk_left_r != '0);
  assign check_record_class = !o_rec_valid || rec.class_id == walk_class_r;
  assign check_record_listed = !o_rec_valid || record_listed;
  assign check_record_once = !o_rec_valid || !emitted_r[rec.entry[INDEX_W-1:0]];
  assign check_record_last = !o_rec_valid || rec.last == (walk_left_r == ENTRY_CNT_W'(1));

  assign check_all_walked = !release_lists || all_emitted;

  a_counts :
  assert property (@(posedge i_clk) !i_rst_n || check_counts);
  a_answer :
  assert property (@(posedge i_clk) !i_rst_n || check_answer);
  a_record_owed :
  assert property (@(posedge i_clk) !i_rst_n || check_record_owed);
  a_record_class :
  assert property (@(posedge i_clk) !i_rst_n || check_record_class);
  a_record_listed :
  assert property (@(posedge i_clk) !i_rst_n || check_record_listed);
  a_record_once :
  assert property (@(posedge i_clk) !i_rst_n || check_record_once);
  a_record_last :
  assert property (@(posedge i_clk) !i_rst_n || check_record_last);
  a_all_walked :
  assert property (@(posedge i_clk) !i_rst_n || check_all_walked);
  l_pipe :
  assert property (@(posedge i_clk) !i_rst_n || lemma_pipe);
  l_lists :
  assert property (@(posedge i_clk) !i_rst_n || lemma_lists);
  l_reference :
  assert property (@(posedge i_clk) !i_rst_n || lemma_reference);
  l_owed :
  assert property (@(posedge i_clk) !i_rst_n || lemma_owed);
  l_walk :
  assert property (@(posedge i_clk) !i_rst_n || lemma_walk);

  c_refused :
  cover property (@(posedge i_clk) i_rst_n && o_ins_rsp_valid && !ins_rsp_ok);
  c_middle_unlink :
  cover property (@(posedge i_clk) i_rst_n && u_wcq.decide_ok &&
      !u_wcq.s2_op_r.insert && u_wcq.s2_op_r.flush_op == FLUSH_DONE && !u_wcq.is_head &&
      !u_wcq.is_tail);
  c_long_walk :
  cover property (@(posedge i_clk) i_rst_n && rec_take && rec.last &&
      latched_r[walk_class_r] == ENTRY_CNT_W'(3));
  c_release :
  cover property (@(posedge i_clk) i_rst_n && release_lists && walked_r != '0);
`else
  a_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_busy |-> o_class_count == ref_count)
  else $error("class counts differ from the listed entries");
  a_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ins_rsp_valid |->
      owed_count_r != '0 && ins_rsp_ok == owed_ok_r[0])
  else $error("insert response ok %0d, expected %0d", ins_rsp_ok, owed_ok_r[0]);
  a_record_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rec_valid |->
      walking_r && walk_left_r != '0)
  else $error("record outside a walk");
  a_record_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rec_valid |->
      rec.class_id == walk_class_r)
  else $error("record of class %0d in the walk of class %0d", rec.class_id, walk_class_r);
  a_record_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rec_valid |-> record_listed)
  else $error("record of entry %0d, which is not listed in this class", rec.entry);
  a_record_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rec_valid |->
      !emitted_r[rec.entry[INDEX_W-1:0]])
  else $error("entry %0d walked twice", rec.entry);
  a_record_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rec_valid |->
      rec.last == (walk_left_r == ENTRY_CNT_W'(1)))
  else $error("last flag out of step with the class count");
  a_all_walked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_lists |-> all_emitted)
  else $error("listed entry missing from the walk of its class");
  l_pipe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_pipe)
  else $error("pipeline stages or captured words out of step");
  l_lists :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_lists)
  else $error("class lists broken");
  l_reference :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_reference)
  else $error("reference lists differ from the queue and its pending operations");
  l_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_owed)
  else $error("owed answers differ from the response FIFO and pending inserts");
  l_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_walk)
  else $error("walker out of step with the frozen lists");
`endif

endmodule
