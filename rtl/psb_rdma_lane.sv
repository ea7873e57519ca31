// One rdma lane with its burst requests, read buffer ring and payload stream.
// The request side walks each job in 1 KiB units and asks for a burst only when a
// ring slot is free for it, and the read side walks the same units in the same
// order, taking DRAM units from the ring as their beats arrive and making zero
// units on the spot. A seal or tag page job passes through as one token that
// the parent replaces with the seal stream or the tag stream from wcq.
module psb_rdma_lane
  import psb_pkg::*;
#(
    parameter  int AXI_DATA_W = 128,
    localparam int WORD_BYTES = AXI_DATA_W / 8,
    localparam int RATIO      = AXI_DATA_W / BEAT_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // only the DRAM ranges are read
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // read jobs
    input  logic      i_job_valid,
    output logic      o_job_ready,
    input  read_job_t i_job,

    // burst requests to the shared AR stage
    output logic                  o_ar_valid,
    input  logic                  i_ar_take,
    output logic [AXI_ADDR_W-1:0] o_ar_addr,

    // read data of this lane, registered by the parent
    input logic                  i_r_valid,
    input logic [AXI_DATA_W-1:0] i_r_data,
    input logic                  i_r_poison,

    // payload
    output logic              o_pl_valid,
    input  logic              i_pl_ready,
    output logic [BEAT_W-1:0] o_pl_data,
    output logic              o_pl_poison,

    // seal and tag page tokens at the head, and their ends
    output logic               o_seal_wait,
    input  logic               i_seal_done,
    output logic               o_tag_wait,
    output logic [ENTRY_W-1:0] o_tag_base,
    input  logic               i_tag_done
);

  localparam int UNITS = PAYLOAD_BYTES / BURST_BYTES;
  localparam int UNIT_W = $clog2(UNITS);
  localparam int UNIT_WORDS = BURST_BYTES / WORD_BYTES;
  localparam int WORD_W = $clog2(UNIT_WORDS);
  localparam int RING_UNITS = 8;
  localparam int RING_UNIT_W = $clog2(RING_UNITS + 1);
  localparam int RING_WORDS = RING_UNITS * UNIT_WORDS;
  localparam int RING_W = $clog2(RING_WORDS);
  localparam int BYTE_POS_W = $clog2(PAYLOAD_BYTES) + 2;
  localparam int NVALID_W = $clog2(WORD_BYTES + 1);
  localparam int SUB_W = $clog2(RATIO);
  localparam int WORD_FIFO_DEPTH = 3;
  localparam int WORD_COUNT_W = $clog2(WORD_FIFO_DEPTH + 1);
  localparam int LIMIT_W = $clog2(PAYLOAD_BYTES) + 1;
  localparam int TAG_ENTRY_BYTES = PAYLOAD_BYTES / TAG_ENTRIES_PER_PAGE;

  // job as the read side needs it
  typedef struct packed {
    payload_src_e       src;
    logic [SLOTS-1:0]   slot_valid;
    logic [UNIT_W:0]    bursts;
    logic [LIMIT_W-1:0] limit;
    logic [ENTRY_W-1:0] tag_base;
  } lane_job_t;

  // one buffered AXI word, already masked, or a token
  typedef struct packed {
    logic                  seal;
    logic                  tags;
    logic [ENTRY_W-1:0]    tag_base;
    logic [RATIO-1:0]      poison;
    logic [AXI_DATA_W-1:0] data;
  } lane_word_t;

  logic live_r;

  // request side
  logic req_busy_r;
  logic req_busy_nxt;
  payload_src_e req_src_r;
  logic [SLOTS-1:0] req_slot_valid_r;
  logic [SLOTS-1:0][ENTRY_W-1:0] req_entry_r;
  logic [UNIT_W:0] req_bursts_r;
  logic [UNIT_W-1:0] req_unit_r;
  logic [UNIT_W-1:0] req_unit_nxt;
  logic [31:0] req_offset_r;
  logic [31:0] req_offset_nxt;
  logic [31:0] ring_limit_r;
  logic req_dram;
  logic req_step;
  logic req_issue;
  logic [AXI_ADDR_W-1:0] req_base;
  logic [AXI_ADDR_W-1:0] req_rel;
  logic ar_valid_r;
  logic ar_valid_nxt;
  logic [AXI_ADDR_W-1:0] ar_addr_r;
  logic [RING_UNIT_W-1:0] slots_used_r;
  logic [RING_UNIT_W-1:0] slots_used_nxt;
  logic job_take;
  logic [UNIT_W:0] job_bursts;
  logic [LIMIT_W-1:0] job_limit;

  // job queue between the two sides
  lane_job_t job_push_data;
  logic job_push_ready;
  logic head_valid;
  lane_job_t head;
  logic head_pop;

  // ring
  logic [RING_W:0] wr_count_r;
  logic [RING_W:0] rd_count_r;
  logic [RING_W:0] rd_count_nxt;
  logic [AXI_DATA_W:0] ring_rdata;

  // read side, word issue
  logic [UNIT_W-1:0] word_unit_r;
  logic [UNIT_W-1:0] word_unit_nxt;
  logic [WORD_W-1:0] word_index_r;
  logic [WORD_W-1:0] word_index_nxt;
  logic word_dram;
  logic word_ready;
  logic word_credit;
  logic word_issue;
  logic word_read;
  logic word_last_in_unit;
  logic word_last_in_job;
  logic head_seal;
  logic head_tags;
  logic head_token;
  logic [BYTE_POS_W-1:0] word_start;
  logic [BYTE_POS_W-1:0] word_left;
  logic [NVALID_W-1:0] word_nvalid;
  logic release_slot;

  // read side, RAM output stage
  logic stage_valid_r;
  logic stage_seal_r;
  logic stage_tags_r;
  logic [ENTRY_W-1:0] stage_tag_base_r;
  logic [NVALID_W-1:0] stage_nvalid_r;
  lane_word_t stage_word;

  // word FIFO and output
  logic word_fifo_ready;
  logic out_valid;
  lane_word_t out_word;
  logic [WORD_COUNT_W-1:0] word_count;
  logic out_pop;
  logic [SUB_W-1:0] sub_r;
  logic [SUB_W-1:0] sub_nxt;
  logic pl_take;

  // job intake
  always_comb begin
    job_bursts = (UNIT_W + 1)'(i_job.valid_len[31:10]) + (UNIT_W + 1)'(|i_job.valid_len[9:0]);
    job_limit  = i_job.valid_len[LIMIT_W-1:0];
    if (i_job.valid_len >= 32'(PAYLOAD_BYTES) || i_job.src == SRC_ENTRIES) begin
      job_bursts = (UNIT_W + 1)'(UNITS);
      job_limit  = LIMIT_W'(PAYLOAD_BYTES);
    end
  end

  assign o_job_ready = live_r && !req_busy_r && job_push_ready;
  assign job_take = i_job_valid && o_job_ready;

  always_comb begin
    job_push_data.src        = i_job.src;
    job_push_data.slot_valid = i_job.slot_valid;
    job_push_data.bursts     = job_bursts;
    job_push_data.limit      = job_limit;
    job_push_data.tag_base   = i_job.src_offset[$clog2(TAG_ENTRY_BYTES)+:ENTRY_W];
  end

  // burst requests
  assign req_dram = (req_src_r == SRC_ENTRIES) ?
      req_slot_valid_r[req_unit_r[UNIT_W-1:2]] : ({1'b0, req_unit_r} < req_bursts_r);
  assign req_step = req_busy_r && (!req_dram ||
      ((!ar_valid_r || i_ar_take) && (slots_used_r != RING_UNIT_W'(RING_UNITS))));
  assign req_issue = req_step && req_dram;

  always_comb begin
    req_base = i_cfg.bitmap_base;
    req_rel  = AXI_ADDR_W'(req_offset_r);
    if (req_src_r == SRC_ENTRIES) begin
      req_base = i_cfg.cache_base;
      req_rel = AXI_ADDR_W'({
        req_entry_r[req_unit_r[UNIT_W-1:2]], req_unit_r[1:0], $clog2(BURST_BYTES)'(0)
      });
    end else if (req_src_r == SRC_JOURNAL) begin
      req_base = i_cfg.journal_base;
    end
  end

  // The journal ring offset wraps by comparing against size - 1 KiB, so no
  // burst address needs a modulo.
  always_comb begin
    req_offset_nxt = req_offset_r;
    if (job_take) begin
      req_offset_nxt = i_job.src_offset;
    end else if (req_issue) begin
      if (req_src_r == SRC_JOURNAL && req_offset_r >= ring_limit_r) begin
        req_offset_nxt = req_offset_r - ring_limit_r;
      end else begin
        req_offset_nxt = req_offset_r + 32'(BURST_BYTES);
      end
    end
  end

  always_comb begin
    req_busy_nxt = req_busy_r;
    req_unit_nxt = req_unit_r;
    if (job_take) begin
      req_busy_nxt = (i_job.src != SRC_SEAL) && (i_job.src != SRC_TAGS);
      req_unit_nxt = '0;
    end else if (req_step) begin
      req_unit_nxt = req_unit_r + 1'b1;
      if (req_unit_r == UNIT_W'(UNITS - 1)) begin
        req_busy_nxt = 1'b0;
      end
    end
  end

  assign ar_valid_nxt = req_issue || (ar_valid_r && !i_ar_take);
  assign slots_used_nxt = slots_used_r + RING_UNIT_W'(req_issue) - RING_UNIT_W'(release_slot);
  assign o_ar_valid = ar_valid_r;
  assign o_ar_addr = ar_addr_r;

  // job queue
  psb_fifo #(
      .WIDTH($bits(lane_job_t)),
      .DEPTH(2)
  ) u_job_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(job_take),
      .o_push_ready(job_push_ready),
      .i_push_data (job_push_data),
      .o_pop_valid (head_valid),
      .i_pop_ready (head_pop),
      .o_pop_data  (head),
      // only the ready is needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // read buffer ring, poison kept in the top bit
  psb_ram_1r1w #(
      .WIDTH(AXI_DATA_W + 1),
      .DEPTH(RING_WORDS)
  ) u_ring (
      .i_clk  (i_clk),
      .i_we   (i_r_valid),
      .i_waddr(wr_count_r[RING_W-1:0]),
      .i_wdata({i_r_poison, i_r_data}),
      .i_re   (word_read),
      .i_raddr(rd_count_r[RING_W-1:0]),
      .o_rdata(ring_rdata)
  );

  // word issue
  assign head_seal = (head.src == SRC_SEAL);
  assign head_tags = (head.src == SRC_TAGS);
  assign head_token = head_seal || head_tags;
  assign word_dram = (head.src == SRC_ENTRIES) ?
      head.slot_valid[word_unit_r[UNIT_W-1:2]] : ({1'b0, word_unit_r} < head.bursts);
  assign word_ready = !word_dram || (rd_count_r != wr_count_r);
  assign word_credit = (32'(word_count) + 32'(stage_valid_r)) < WORD_FIFO_DEPTH;
  assign word_issue = head_valid && word_credit && (head_token || word_ready);
  assign word_read = word_issue && !head_token && word_dram;
  assign word_last_in_unit = (word_index_r == WORD_W'(UNIT_WORDS - 1));
  assign word_last_in_job = word_last_in_unit && (word_unit_r == UNIT_W'(UNITS - 1));
  assign release_slot = word_read && word_last_in_unit;
  assign head_pop = word_issue && (head_token || word_last_in_job);

  // bytes of this word below the job's valid length
  assign word_start = BYTE_POS_W'({word_unit_r, word_index_r, $clog2(WORD_BYTES)'(0)});
  assign word_left = BYTE_POS_W'(head.limit) - word_start;

  always_comb begin
    if (!word_dram || word_left[BYTE_POS_W-1] || word_left == '0) begin
      word_nvalid = '0;
    end else if (word_left >= BYTE_POS_W'(WORD_BYTES)) begin
      word_nvalid = NVALID_W'(WORD_BYTES);
    end else begin
      word_nvalid = NVALID_W'(word_left);
    end
  end

  always_comb begin
    word_unit_nxt  = word_unit_r;
    word_index_nxt = word_index_r;
    rd_count_nxt   = rd_count_r + (RING_W + 1)'(word_read);
    if (word_issue && !head_token) begin
      word_index_nxt = word_index_r + 1'b1;
      if (word_last_in_unit) begin
        word_unit_nxt = word_unit_r + 1'b1;
      end
    end
  end

  // RAM output stage: mask bytes past the valid length and spread poison
  always_comb begin
    stage_word.seal = stage_seal_r;
    stage_word.tags = stage_tags_r;
    stage_word.tag_base = stage_tag_base_r;
    for (int index = 0; index < WORD_BYTES; index++) begin
      stage_word.data[8*index+:8] = (NVALID_W'(index) < stage_nvalid_r) ?
          ring_rdata[8*index+:8] : 8'd0;
    end
    for (int sub = 0; sub < RATIO; sub++) begin
      stage_word.poison[sub] = ring_rdata[AXI_DATA_W] &&
          (stage_nvalid_r > NVALID_W'(sub * BEAT_BYTES));
    end
  end

  psb_fifo #(
      .WIDTH($bits(lane_word_t)),
      .DEPTH(WORD_FIFO_DEPTH)
  ) u_word_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(stage_valid_r),
      .o_push_ready(word_fifo_ready),
      .i_push_data (stage_word),
      .o_pop_valid (out_valid),
      .i_pop_ready (out_pop),
      .o_pop_data  (out_word),
      .o_count     (word_count)
  );

  // payload beats
  assign o_pl_valid = out_valid && !out_word.seal && !out_word.tags;
  assign o_pl_data = out_word.data[BEAT_W*sub_r+:BEAT_W];
  assign o_pl_poison = out_word.poison[sub_r];
  assign o_seal_wait = out_valid && out_word.seal;
  assign o_tag_wait = out_valid && out_word.tags;
  assign o_tag_base = out_word.tag_base;
  assign pl_take = o_pl_valid && i_pl_ready;
  assign out_pop = (pl_take && sub_r == SUB_W'(RATIO - 1)) || (o_seal_wait && i_seal_done) ||
      (o_tag_wait && i_tag_done);
  assign sub_nxt = pl_take ? sub_r + 1'b1 : sub_r;

  // control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r        <= 1'b0;
      req_busy_r    <= 1'b0;
      req_unit_r    <= '0;
      ar_valid_r    <= 1'b0;
      slots_used_r  <= '0;
      wr_count_r    <= '0;
      rd_count_r    <= '0;
      word_unit_r   <= '0;
      word_index_r  <= '0;
      stage_valid_r <= 1'b0;
      sub_r         <= '0;
    end else begin
      live_r        <= 1'b1;
      req_busy_r    <= req_busy_nxt;
      req_unit_r    <= req_unit_nxt;
      ar_valid_r    <= ar_valid_nxt;
      slots_used_r  <= slots_used_nxt;
      wr_count_r    <= wr_count_r + (RING_W + 1)'(i_r_valid);
      rd_count_r    <= rd_count_nxt;
      word_unit_r   <= word_unit_nxt;
      word_index_r  <= word_index_nxt;
      stage_valid_r <= word_issue;
      sub_r         <= sub_nxt;
    end
  end

  // job fields and addresses, qualified by the state above
  always_ff @(posedge i_clk) begin
    ring_limit_r <= i_cfg.journal_size - 32'(BURST_BYTES);
    req_offset_r <= req_offset_nxt;
    if (job_take) begin
      req_src_r        <= i_job.src;
      req_slot_valid_r <= i_job.slot_valid;
      req_entry_r      <= i_job.entry;
      req_bursts_r     <= job_bursts;
    end
    if (req_issue) begin
      ar_addr_r <= req_base + req_rel;
    end
    if (word_issue) begin
      stage_seal_r     <= head_seal;
      stage_tags_r     <= head_tags;
      stage_tag_base_r <= head.tag_base;
      stage_nvalid_r   <= word_nvalid;
    end
  end

`ifndef SYNTHESIS
  property p_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |=> !o_job_ready && !o_ar_valid && !o_pl_valid && !o_seal_wait &&
        !o_tag_wait;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else $error("psb_rdma_lane handshake output high in reset");

  property p_ar_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_ar_valid && !i_ar_take |=> o_ar_valid && $stable(
        o_ar_addr
    );
  endproperty
  a_ar_stable :
  assert property (p_ar_stable)
  else $error("psb_rdma_lane burst request changed while waiting");

  property p_pl_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_pl_valid && !i_pl_ready |=> o_pl_valid && $stable(
        {o_pl_data, o_pl_poison}
    );
  endproperty
  a_pl_stable :
  assert property (p_pl_stable)
  else $error("psb_rdma_lane payload changed while stalled");

  property p_slots_bound;
    @(posedge i_clk) disable iff (!i_rst_n) slots_used_r <= RING_UNIT_W'(RING_UNITS);
  endproperty
  a_slots_bound :
  assert property (p_slots_bound)
  else $error("psb_rdma_lane ring over-reserved");

  // The ring never holds more words than were reserved for it.
  property p_ring_bound;
    @(posedge i_clk) disable iff (!i_rst_n) (wr_count_r - rd_count_r) <= (RING_W + 1)'(RING_WORDS);
  endproperty
  a_ring_bound :
  assert property (p_ring_bound)
  else $error("psb_rdma_lane ring overrun");

  property p_word_fifo_room;
    @(posedge i_clk) disable iff (!i_rst_n) stage_valid_r |-> word_fifo_ready;
  endproperty
  a_word_fifo_room :
  assert property (p_word_fifo_room)
  else $error("psb_rdma_lane word FIFO credit lost");

  property p_seal_done_on_token;
    @(posedge i_clk) disable iff (!i_rst_n) i_seal_done |-> o_seal_wait;
  endproperty
  a_seal_done_on_token :
  assert property (p_seal_done_on_token)
  else $error("psb_rdma_lane seal end without a seal token");

  property p_tag_done_on_token;
    @(posedge i_clk) disable iff (!i_rst_n) i_tag_done |-> o_tag_wait;
  endproperty
  a_tag_done_on_token :
  assert property (p_tag_done_on_token)
  else $error("psb_rdma_lane tag page end without a tag token");

  // a tag page job names 1,024 entries from a multiple of 1,024
  property p_tag_offset;
    @(posedge i_clk) disable iff (!i_rst_n) job_take && i_job.src == SRC_TAGS |->
        i_job.src_offset[$clog2(
        PAYLOAD_BYTES
    )-1:0] == '0 && i_job.src_offset < 32'(MAX_ENTRIES * TAG_ENTRY_BYTES);
  endproperty
  a_tag_offset :
  assert property (p_tag_offset)
  else $error("psb_rdma_lane tag page offset %0h out of the tag table", i_job.src_offset);

  property p_journal_offset_in_ring;
    @(posedge i_clk) disable iff (!i_rst_n)
        job_take && i_job.src == SRC_JOURNAL |-> i_job.src_offset < i_cfg.journal_size;
  endproperty
  a_journal_offset_in_ring :
  assert property (p_journal_offset_in_ring)
  else $error("psb_rdma_lane journal offset outside the ring");
`endif

endmodule
