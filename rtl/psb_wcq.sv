// Write-cache queue. Every listed entry sits in a doubly linked list of its
// class, oldest at the head, with next links, previous links, state words and
// host data in four single-port RAMs. Inserts and flush events go through a
// read, capture, decide and write pipeline that starts an operation at most
// every second cycle, and the capture stage takes the write stage's words
// where they meet. The drain walker follows one class from its head, and
// the tag port reads any entry's state and host data for the tag pages.
module psb_wcq
  import psb_pkg::*;
#(
    parameter int ENTRIES = 2048
) (
    input logic i_clk,
    input logic i_rst_n,

    // inserts from the fence
    input  logic                  i_ins_valid,
    output logic                  o_ins_ready,
    input  logic [   ENTRY_W-1:0] i_ins_entry,
    input  logic [   CLASS_W-1:0] i_ins_class,
    input  logic [HOST_TAG_W-1:0] i_ins_host_tag,
    output logic                  o_ins_rsp_valid,
    input  logic                  i_ins_rsp_ready,
    output logic                  o_ins_rsp_ok,

    // flush events from the front end
    input  logic                    i_fl_valid,
    output logic                    o_fl_ready,
    input  flush_op_e               i_fl_op,
    input  logic      [ENTRY_W-1:0] i_fl_entry,
    input  logic                    i_flush_hold,

    // drain walk
    input  logic                     i_walk_valid,
    output logic                     o_walk_ready,
    input  logic       [CLASS_W-1:0] i_walk_class,
    output logic                     o_rec_valid,
    input  logic                     i_rec_ready,
    output entry_rec_t               o_rec,

    // tag page reads, answered in the next cycle
    input  logic                  i_tag_read,
    // entries at or above ENTRIES are never read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [   ENTRY_W-1:0] i_tag_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  o_tag_listed,
    output logic [HOST_TAG_W-1:0] o_tag_host_tag,
    output logic [   STAMP_W-1:0] o_tag_stamp,

    output logic [CLASSES-1:0][ENTRY_CNT_W-1:0] o_class_count,
    output logic                                o_ready,
    output logic                                o_busy,
    output logic [ EVENTS-1:0]                  o_events
);

  localparam int INDEX_W = $clog2(ENTRIES);
  localparam int DATA_W = HOST_TAG_W + STAMP_W;
  localparam int RSP_DEPTH = 2;
  localparam int RSP_COUNT_W = $clog2(RSP_DEPTH + 1);

  typedef enum logic [1:0] {
    LS_FREE     = 2'd0,
    LS_LISTED   = 2'd1,
    LS_IN_FLUSH = 2'd2
  } list_state_e;

  typedef struct packed {
    list_state_e        state;
    logic [CLASS_W-1:0] class_id;
  } state_word_t;

  // one list operation as it moves through the pipeline
  typedef struct packed {
    logic                  insert;
    flush_op_e             flush_op;
    logic [INDEX_W-1:0]    index;
    logic                  in_range;
    logic [CLASS_W-1:0]    class_id;
    logic [HOST_TAG_W-1:0] host_tag;
  } list_op_t;

  localparam int STATE_W = $bits(state_word_t);
  localparam state_word_t FREE_WORD = '{state: LS_FREE, class_id: '0};

  // sweep
  logic                                           ready_r;
  logic        [    INDEX_W-1:0]                  sweep_index_r;

  // request buffers
  logic                                           ins_buf_valid_r;
  logic        [    ENTRY_W-1:0]                  ins_buf_entry_r;
  logic        [    CLASS_W-1:0]                  ins_buf_class_r;
  logic        [ HOST_TAG_W-1:0]                  ins_buf_host_tag_r;
  logic                                           fl_buf_valid_r;
  flush_op_e                                      fl_buf_op_r;
  logic        [    ENTRY_W-1:0]                  fl_buf_entry_r;
  logic                                           ins_first_r;

  // pipeline
  logic                                           s0_valid_r;
  list_op_t                                       s0_op_r;
  logic                                           s1_valid_r;
  list_op_t                                       s1_op_r;
  logic                                           s2_valid_r;
  list_op_t                                       s2_op_r;
  state_word_t                                    s2_word_r;
  logic        [    INDEX_W-1:0]                  s2_next_r;
  logic        [    INDEX_W-1:0]                  s2_prev_r;
  logic                                           s3_state_we_r;
  logic        [    INDEX_W-1:0]                  s3_state_index_r;
  state_word_t                                    s3_state_word_r;
  logic                                           s3_next_we_r;
  logic        [    INDEX_W-1:0]                  s3_next_index_r;
  logic        [    INDEX_W-1:0]                  s3_next_data_r;
  logic                                           s3_prev_we_r;
  logic        [    INDEX_W-1:0]                  s3_prev_index_r;
  logic        [    INDEX_W-1:0]                  s3_prev_data_r;
  logic                                           s3_data_we_r;
  logic        [     DATA_W-1:0]                  s3_data_r;

  // list registers
  logic        [    CLASSES-1:0][    INDEX_W-1:0] head_r;
  logic        [    CLASSES-1:0][    INDEX_W-1:0] head_nxt;
  logic        [    CLASSES-1:0][    INDEX_W-1:0] tail_r;
  logic        [    CLASSES-1:0][    INDEX_W-1:0] tail_nxt;
  logic        [    CLASSES-1:0][ENTRY_CNT_W-1:0] count_r;
  logic        [    CLASSES-1:0][ENTRY_CNT_W-1:0] count_nxt;
  logic        [    STAMP_W-1:0]                  stamp_r;
  logic        [    STAMP_W-1:0]                  stamp_nxt;
  logic                                           protocol_event_r;

  // issue
  logic                                           walk_busy;
  logic                                           walk_rec_valid;
  logic                                           rsp_valid;
  logic                                           ins_accept;
  logic                                           fl_accept;
  logic                                           ins_ready;
  logic                                           fl_ready;
  logic                                           walk_ready;
  logic                                           pipe_empty;
  logic                                           can_issue;
  logic        [  RSP_COUNT_W:0]                  inserts_in_flight;
  logic        [RSP_COUNT_W-1:0]                  rsp_count;
  logic                                           ins_eligible;
  logic                                           grant_ins;
  logic                                           grant_fl;
  logic                                           ins_in_range;
  logic                                           fl_in_range;
  list_op_t                                       ins_op;
  list_op_t                                       fl_op;

  // capture
  state_word_t                                    state_rdata;
  logic        [    INDEX_W-1:0]                  next_rdata;
  logic        [    INDEX_W-1:0]                  prev_rdata;
  logic        [     DATA_W-1:0]                  data_rdata;
  state_word_t                                    capture_word;
  logic        [    INDEX_W-1:0]                  capture_next;
  logic        [    INDEX_W-1:0]                  capture_prev;

  // decide
  logic        [    CLASS_W-1:0]                  decide_class;
  logic        [    INDEX_W-1:0]                  class_head;
  logic        [    INDEX_W-1:0]                  class_tail;
  logic        [ENTRY_CNT_W-1:0]                  class_count;
  logic                                           is_head;
  logic                                           is_tail;
  logic                                           decide_ok;
  logic                                           state_we_nxt;
  state_word_t                                    state_word_nxt;
  logic                                           next_we_nxt;
  logic        [    INDEX_W-1:0]                  next_index_nxt;
  logic        [    INDEX_W-1:0]                  next_data_nxt;
  logic                                           prev_we_nxt;
  logic        [    INDEX_W-1:0]                  prev_index_nxt;
  logic        [    INDEX_W-1:0]                  prev_data_nxt;
  logic                                           data_we_nxt;
  logic                                           rsp_push;
  logic                                           rsp_push_ready;

  // RAM ports
  logic                                           state_en;
  logic                                           state_we;
  logic        [    INDEX_W-1:0]                  state_index;
  state_word_t                                    state_wdata;
  logic                                           next_en;
  logic        [    INDEX_W-1:0]                  next_index;
  logic                                           prev_en;
  logic        [    INDEX_W-1:0]                  prev_index;
  logic                                           data_en;
  logic        [    INDEX_W-1:0]                  data_index;
  logic                                           walk_read;
  logic        [    INDEX_W-1:0]                  walk_index;
  logic        [    INDEX_W-1:0]                  tag_index;

  // Init sweep

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r       <= 1'b0;
      sweep_index_r <= '0;
    end else if (!ready_r) begin
      sweep_index_r <= sweep_index_r + 1'b1;
      if (32'(sweep_index_r) == ENTRIES - 1) begin
        ready_r <= 1'b1;
      end
    end
  end

  // Request buffers and issue

  assign pipe_empty = !ins_buf_valid_r && !fl_buf_valid_r && !s0_valid_r && !s1_valid_r &&
      !s2_valid_r && !s3_state_we_r && !s3_next_we_r && !s3_prev_we_r && !s3_data_we_r;

  // An operation enters stage 0 only when stages 1 and 3 will be empty, so
  // a read never meets a write and operations are at least two cycles apart.
  assign can_issue = ready_r && !s0_valid_r && !s2_valid_r && !walk_busy;

  // Inserts still ahead of the response FIFO reserve their slot at issue.
  assign inserts_in_flight = (RSP_COUNT_W + 1)'(s0_valid_r && s0_op_r.insert) +
      (RSP_COUNT_W + 1)'(s1_valid_r && s1_op_r.insert) +
      (RSP_COUNT_W + 1)'(s2_valid_r && s2_op_r.insert);
  assign ins_eligible = ins_buf_valid_r &&
      ((RSP_COUNT_W + 1)'(rsp_count) + inserts_in_flight < (RSP_COUNT_W + 1)'(RSP_DEPTH));

  // The older buffered request goes first, and a flush event wins a tie, so
  // an insert that reuses an entry never passes the flush done that freed
  // it. An insert waiting for response room lets flush events pass, which
  // is safe because no flush event can name an entry before its insert has
  // been answered.
  assign grant_ins = can_issue && ins_eligible && (!fl_buf_valid_r || ins_first_r);
  assign grant_fl = can_issue && fl_buf_valid_r && (!ins_eligible || !ins_first_r);

  // Readies and valids drop with the reset input itself, not one cycle later.
  assign ins_ready = i_rst_n && ready_r && !walk_busy && (!ins_buf_valid_r || grant_ins);
  assign fl_ready = i_rst_n && ready_r && !walk_busy && !i_flush_hold &&
      (!fl_buf_valid_r || grant_fl);
  assign walk_ready = i_rst_n && ready_r && !walk_busy && pipe_empty;
  assign ins_accept = i_ins_valid && ins_ready;
  assign fl_accept = i_fl_valid && fl_ready;

  assign o_ins_ready = ins_ready;
  assign o_fl_ready = fl_ready;
  assign o_walk_ready = walk_ready;

  // Entries past ENTRIES in the small build fail like an entry in the
  // wrong state and never reach a RAM write.
  if (ENTRIES < (1 << ENTRY_W)) begin : g_range
    assign ins_in_range = (ins_buf_entry_r[ENTRY_W-1:INDEX_W] == '0);
    assign fl_in_range  = (fl_buf_entry_r[ENTRY_W-1:INDEX_W] == '0);
  end else begin : g_full_range
    assign ins_in_range = 1'b1;
    assign fl_in_range  = 1'b1;
  end

  always_comb begin
    ins_op.insert   = 1'b1;
    ins_op.flush_op = FLUSH_START;
    ins_op.index    = ins_buf_entry_r[INDEX_W-1:0];
    ins_op.in_range = ins_in_range;
    ins_op.class_id = ins_buf_class_r;
    ins_op.host_tag = ins_buf_host_tag_r;
    fl_op.insert    = 1'b0;
    fl_op.flush_op  = fl_buf_op_r;
    fl_op.index     = fl_buf_entry_r[INDEX_W-1:0];
    fl_op.in_range  = fl_in_range;
    fl_op.class_id  = '0;
    fl_op.host_tag  = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ins_buf_valid_r <= 1'b0;
      fl_buf_valid_r  <= 1'b0;
      ins_first_r     <= 1'b0;
    end else begin
      if (ins_accept) begin
        ins_buf_valid_r <= 1'b1;
      end else if (grant_ins) begin
        ins_buf_valid_r <= 1'b0;
      end
      if (fl_accept) begin
        fl_buf_valid_r <= 1'b1;
      end else if (grant_fl) begin
        fl_buf_valid_r <= 1'b0;
      end

      // age order, only read while both buffers hold a request
      if (ins_accept && !fl_accept && fl_buf_valid_r && !grant_fl) begin
        ins_first_r <= 1'b0;
      end else if (fl_accept && !ins_accept && ins_buf_valid_r && !grant_ins) begin
        ins_first_r <= 1'b1;
      end else if (ins_accept && fl_accept) begin
        ins_first_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ins_accept) begin
      ins_buf_entry_r    <= i_ins_entry;
      ins_buf_class_r    <= i_ins_class;
      ins_buf_host_tag_r <= i_ins_host_tag;
    end
    if (fl_accept) begin
      fl_buf_op_r    <= i_fl_op;
      fl_buf_entry_r <= i_fl_entry;
    end
  end

  // Stage 1 capture with the stage 3 bypass

  // An operation issued two cycles after another reads its RAM words one
  // cycle before the older one writes them, so matching words are taken
  // from the write stage instead.
  always_comb begin
    capture_word = state_rdata;
    capture_next = next_rdata;
    capture_prev = prev_rdata;
    if (s3_state_we_r && s3_state_index_r == s1_op_r.index) begin
      capture_word = s3_state_word_r;
    end
    if (s3_next_we_r && s3_next_index_r == s1_op_r.index) begin
      capture_next = s3_next_data_r;
    end
    if (s3_prev_we_r && s3_prev_index_r == s1_op_r.index) begin
      capture_prev = s3_prev_data_r;
    end
  end

  // Stage 2 decide

  always_comb begin
    decide_class = s2_op_r.insert ? s2_op_r.class_id : s2_word_r.class_id;
    class_head   = head_r[decide_class];
    class_tail   = tail_r[decide_class];
    class_count  = count_r[decide_class];
    is_head      = (class_head == s2_op_r.index);
    is_tail      = (class_tail == s2_op_r.index);

    if (s2_op_r.insert) begin
      decide_ok = (s2_word_r.state == LS_FREE);
    end else begin
      case (s2_op_r.flush_op)
        FLUSH_START: decide_ok = (s2_word_r.state == LS_LISTED);
        FLUSH_DONE, FLUSH_ABORT: decide_ok = (s2_word_r.state == LS_IN_FLUSH);
        default: decide_ok = 1'b0;
      endcase
    end
    decide_ok = decide_ok && s2_op_r.in_range && s2_valid_r;

    head_nxt = head_r;
    tail_nxt = tail_r;
    count_nxt = count_r;
    stamp_nxt = stamp_r;
    state_we_nxt = 1'b0;
    state_word_nxt = '{state: LS_FREE, class_id: decide_class};
    next_we_nxt = 1'b0;
    next_index_nxt = s2_prev_r;
    next_data_nxt = s2_next_r;
    prev_we_nxt = 1'b0;
    prev_index_nxt = s2_next_r;
    prev_data_nxt = s2_prev_r;
    data_we_nxt = 1'b0;

    if (decide_ok) begin
      state_we_nxt = 1'b1;
      if (s2_op_r.insert) begin
        // append at the tail
        state_word_nxt.state = LS_LISTED;
        data_we_nxt = 1'b1;
        stamp_nxt = stamp_r + 1'b1;
        if (class_count == '0) begin
          head_nxt[decide_class] = s2_op_r.index;
        end else begin
          next_we_nxt    = 1'b1;
          next_index_nxt = class_tail;
          next_data_nxt  = s2_op_r.index;
          prev_we_nxt    = 1'b1;
          prev_index_nxt = s2_op_r.index;
          prev_data_nxt  = class_tail;
        end
        tail_nxt[decide_class]  = s2_op_r.index;
        count_nxt[decide_class] = class_count + 1'b1;
      end else begin
        case (s2_op_r.flush_op)
          FLUSH_START: state_word_nxt.state = LS_IN_FLUSH;
          FLUSH_ABORT: state_word_nxt.state = LS_LISTED;
          FLUSH_DONE: begin
            // unlink, the freed entry keeps its stale links
            state_word_nxt.state = LS_FREE;
            if (is_head) begin
              head_nxt[decide_class] = s2_next_r;
            end else begin
              next_we_nxt = 1'b1;
            end
            if (is_tail) begin
              tail_nxt[decide_class] = s2_prev_r;
            end else begin
              prev_we_nxt = 1'b1;
            end
            count_nxt[decide_class] = class_count - 1'b1;
          end
          default: state_we_nxt = 1'b0;
        endcase
      end
    end
  end

  assign rsp_push = s2_valid_r && s2_op_r.insert;

  // Pipeline registers

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r       <= 1'b0;
      s1_valid_r       <= 1'b0;
      s2_valid_r       <= 1'b0;
      s3_state_we_r    <= 1'b0;
      s3_next_we_r     <= 1'b0;
      s3_prev_we_r     <= 1'b0;
      s3_data_we_r     <= 1'b0;
      head_r           <= '0;
      tail_r           <= '0;
      count_r          <= '0;
      stamp_r          <= '0;
      protocol_event_r <= 1'b0;
    end else begin
      s0_valid_r       <= grant_ins || grant_fl;
      s1_valid_r       <= s0_valid_r;
      s2_valid_r       <= s1_valid_r;
      s3_state_we_r    <= state_we_nxt;
      s3_next_we_r     <= next_we_nxt;
      s3_prev_we_r     <= prev_we_nxt;
      s3_data_we_r     <= data_we_nxt;
      head_r           <= head_nxt;
      tail_r           <= tail_nxt;
      count_r          <= count_nxt;
      stamp_r          <= stamp_nxt;
      protocol_event_r <= s2_valid_r && !s2_op_r.insert && !decide_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    s0_op_r          <= grant_ins ? ins_op : fl_op;
    s1_op_r          <= s0_op_r;
    s2_op_r          <= s1_op_r;
    s2_word_r        <= capture_word;
    s2_next_r        <= capture_next;
    s2_prev_r        <= capture_prev;
    s3_state_index_r <= s2_op_r.index;
    s3_state_word_r  <= state_word_nxt;
    s3_next_index_r  <= next_index_nxt;
    s3_next_data_r   <= next_data_nxt;
    s3_prev_index_r  <= prev_index_nxt;
    s3_prev_data_r   <= prev_data_nxt;
    s3_data_r        <= {s2_op_r.host_tag, stamp_r};
  end

  // Insert responses

  psb_fifo #(
      .WIDTH(1),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(rsp_push),
      .o_push_ready(rsp_push_ready),
      .i_push_data (decide_ok),
      .o_pop_valid (rsp_valid),
      .i_pop_ready (i_ins_rsp_ready),
      .o_pop_data  (o_ins_rsp_ok),
      .o_count     (rsp_count)
  );

  // RAMs

  // Stage 0 reads and stage 3 writes never share a cycle, the sweep runs
  // before anything is accepted and the walker only runs on an empty pipe.
  // Tag reads take the ports last. They come while the lists are frozen for
  // a dump, so nothing else wants the ports then.
  assign tag_index = i_tag_entry[INDEX_W-1:0];
  assign state_en = !ready_r || s0_valid_r || s3_state_we_r || i_tag_read;
  assign state_we = !ready_r || s3_state_we_r;
  assign state_index = !ready_r ? sweep_index_r : s3_state_we_r ? s3_state_index_r :
      s0_valid_r ? s0_op_r.index : tag_index;
  assign state_wdata = !ready_r ? FREE_WORD : s3_state_word_r;

  assign next_en = s0_valid_r || s3_next_we_r || walk_read;
  assign next_index = s3_next_we_r ? s3_next_index_r : s0_valid_r ? s0_op_r.index : walk_index;

  assign prev_en = s0_valid_r || s3_prev_we_r;
  assign prev_index = s3_prev_we_r ? s3_prev_index_r : s0_op_r.index;

  assign data_en = s3_data_we_r || walk_read || i_tag_read;
  assign data_index = s3_data_we_r ? s3_state_index_r : walk_read ? walk_index : tag_index;

  psb_ram_sp #(
      .WIDTH(STATE_W),
      .DEPTH(ENTRIES)
  ) u_state_ram (
      .i_clk  (i_clk),
      .i_en   (state_en),
      .i_we   (state_we),
      .i_addr (state_index),
      .i_wdata(state_wdata),
      .o_rdata(state_rdata)
  );

  psb_ram_sp #(
      .WIDTH(INDEX_W),
      .DEPTH(ENTRIES)
  ) u_next_ram (
      .i_clk  (i_clk),
      .i_en   (next_en),
      .i_we   (s3_next_we_r),
      .i_addr (next_index),
      .i_wdata(s3_next_data_r),
      .o_rdata(next_rdata)
  );

  psb_ram_sp #(
      .WIDTH(INDEX_W),
      .DEPTH(ENTRIES)
  ) u_prev_ram (
      .i_clk  (i_clk),
      .i_en   (prev_en),
      .i_we   (s3_prev_we_r),
      .i_addr (prev_index),
      .i_wdata(s3_prev_data_r),
      .o_rdata(prev_rdata)
  );

  psb_ram_sp #(
      .WIDTH(DATA_W),
      .DEPTH(ENTRIES)
  ) u_data_ram (
      .i_clk  (i_clk),
      .i_en   (data_en),
      .i_we   (s3_data_we_r),
      .i_addr (data_index),
      .i_wdata(s3_data_r),
      .o_rdata(data_rdata)
  );

  // Drain walker

  psb_wcq_walk #(
      .ENTRIES(ENTRIES)
  ) u_walk (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_walk_valid && walk_ready),
      .i_class     (i_walk_class),
      .i_head      (head_r[i_walk_class]),
      .i_count     (count_r[i_walk_class]),
      .o_read      (walk_read),
      .o_read_index(walk_index),
      .i_next      (next_rdata),
      .i_data      (data_rdata),
      .o_rec_valid (walk_rec_valid),
      .i_rec_ready (i_rec_ready),
      .o_rec       (o_rec),
      .o_busy      (walk_busy)
  );

  // Outputs

  assign o_ins_rsp_valid = i_rst_n && rsp_valid;
  assign o_rec_valid = i_rst_n && walk_rec_valid;
  assign o_class_count = count_r;
  assign o_ready = i_rst_n && ready_r;
  assign o_tag_listed = state_rdata.state != LS_FREE;
  assign o_tag_host_tag = data_rdata[DATA_W-1-:HOST_TAG_W];
  assign o_tag_stamp = data_rdata[STAMP_W-1:0];
  assign o_busy = !pipe_empty || (rsp_count != '0);

  always_comb begin
    o_events = '0;
    o_events[EV_FLUSH_PROTOCOL] = protocol_event_r;
  end

`ifndef SYNTHESIS
  logic [ENTRY_CNT_W+1:0] listed_total;

  always_comb begin
    listed_total = '0;
    for (int c = 0; c < CLASSES; c++) begin
      listed_total = listed_total + (ENTRY_CNT_W + 2)'(count_r[c]);
    end
  end

  property p_reset_quiet;
    @(posedge i_clk) !i_rst_n |-> !o_ins_ready && !o_fl_ready && !o_walk_ready &&
        !o_ins_rsp_valid && !o_rec_valid && !o_ready;
  endproperty
  a_reset_quiet :
  assert property (p_reset_quiet)
  else $error("psb_wcq ready or valid high in reset");

  property p_older_first;
    @(posedge i_clk) disable iff (!i_rst_n) grant_ins && fl_buf_valid_r |-> ins_first_r;
  endproperty
  a_older_first :
  assert property (p_older_first)
  else $error("psb_wcq insert passed an older flush event");

  property p_sweep_quiet;
    @(posedge i_clk) disable iff (!i_rst_n) !ready_r |-> !o_ins_ready && !o_fl_ready &&
        !o_walk_ready && !o_ins_rsp_valid && !o_rec_valid;
  endproperty
  a_sweep_quiet :
  assert property (p_sweep_quiet)
  else $error("psb_wcq ready or valid high during the init sweep");

  property p_no_insert_in_sweep;
    @(posedge i_clk) disable iff (!i_rst_n) !ready_r |-> !(i_ins_valid && o_ins_ready);
  endproperty
  a_no_insert_in_sweep :
  assert property (p_no_insert_in_sweep)
  else $error("psb_wcq insert accepted during the init sweep");

  property p_hold_blocks_flush;
    @(posedge i_clk) disable iff (!i_rst_n) i_flush_hold |-> !o_fl_ready;
  endproperty
  a_hold_blocks_flush :
  assert property (p_hold_blocks_flush)
  else $error("psb_wcq flush ready while held");

  property p_rsp_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_ins_rsp_valid && !i_ins_rsp_ready |=>
        o_ins_rsp_valid && $stable(
        o_ins_rsp_ok
    );
  endproperty
  a_rsp_stable :
  assert property (p_rsp_stable)
  else $error("psb_wcq insert response changed while stalled");

  property p_rsp_room;
    @(posedge i_clk) disable iff (!i_rst_n) rsp_push |-> rsp_push_ready;
  endproperty
  a_rsp_room :
  assert property (p_rsp_room)
  else $error("psb_wcq response FIFO overflow");

  property p_count_bound;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(listed_total) <= ENTRIES;
  endproperty
  a_count_bound :
  assert property (p_count_bound)
  else $error("psb_wcq class counts above ENTRIES");

  property p_stage_spacing;
    @(posedge i_clk) disable iff (!i_rst_n)
        !(s0_valid_r && s1_valid_r) && !(s1_valid_r && s2_valid_r);
  endproperty
  a_stage_spacing :
  assert property (p_stage_spacing)
  else $error("psb_wcq operations in adjacent stages");

  property p_read_write_apart;
    @(posedge i_clk) disable iff (!i_rst_n) !(s0_valid_r && (s3_state_we_r || s3_next_we_r ||
        s3_prev_we_r || s3_data_we_r)) && !(walk_read && (s0_valid_r || s3_next_we_r ||
        s3_data_we_r));
  endproperty
  a_read_write_apart :
  assert property (p_read_write_apart)
  else $error("psb_wcq RAM port conflict");

  // The tag pages show the lists as they stood at the freeze, so no list
  // operation may be anywhere in the pipe while a tag read is in flight.
  logic sva_tag_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sva_tag_pending_r <= 1'b0;
    else sva_tag_pending_r <= i_tag_read;
  end

  property p_tag_read_frozen;
    @(posedge i_clk) disable iff (!i_rst_n) i_tag_read || sva_tag_pending_r |->
        ready_r && pipe_empty && !walk_busy && !grant_ins && !grant_fl;
  endproperty
  a_tag_read_frozen :
  assert property (p_tag_read_frozen)
  else $error("psb_wcq list operation while a tag read is in flight");

  property p_tag_entry_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_tag_read |-> 32'(i_tag_entry) < ENTRIES;
  endproperty
  a_tag_entry_range :
  assert property (p_tag_entry_range)
  else $error("psb_wcq tag read of entry %0d beyond ENTRIES", i_tag_entry);

  property p_no_list_op_in_walk;
    @(posedge i_clk) disable iff (!i_rst_n) walk_busy |-> !grant_ins && !grant_fl && !s0_valid_r &&
        !s1_valid_r && !s2_valid_r;
  endproperty
  a_no_list_op_in_walk :
  assert property (p_no_list_op_in_walk)
  else $error("psb_wcq list operation during a walk");
`endif

endmodule
