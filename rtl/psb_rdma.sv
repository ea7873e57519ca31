// DRAM read engine. Each lane turns its read jobs into 1 KiB bursts and a
// 64-bit payload stream (psb_rdma_lane), and here we share the AR channel
// between the lanes, keep the count of reads outstanding, steer R beats to
// their lane by ID and hand the seal stream from ckpt to whichever lane is
// carrying the seal page. Tag pages are read from wcq's entry RAMs, which
// have one port, so one tag page streams at a time and a second lane with a
// tag page waits at its token until the first one ends.
module psb_rdma
  import psb_pkg::*;
#(
    parameter int LANES      = 1,
    parameter int AXI_DATA_W = 128,
    parameter int ENTRIES    = 2048
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // read jobs from fq
    input  logic      [LANES-1:0] i_job_valid,
    output logic      [LANES-1:0] o_job_ready,
    input  read_job_t [LANES-1:0] i_job,

    // DRAM, AXI4 read
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [ AXI_LEN_W-1:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,

    // payload to the lanes
    output logic [LANES-1:0]             o_pl_valid,
    input  logic [LANES-1:0]             i_pl_ready,
    output logic [LANES-1:0][BEAT_W-1:0] o_pl_data,
    output logic [LANES-1:0]             o_pl_poison,

    // seal payload from ckpt
    output logic              o_seal_start_valid,
    input  logic              i_seal_start_ready,
    input  logic              i_seal_valid,
    output logic              o_seal_ready,
    input  logic [BEAT_W-1:0] i_seal_data,
    input  logic              i_seal_last,

    // tag page reads from wcq, answered in the next cycle
    output logic                  o_tag_read,
    output logic [   ENTRY_W-1:0] o_tag_entry,
    input  logic                  i_tag_listed,
    input  logic [HOST_TAG_W-1:0] i_tag_host_tag,
    input  logic [   STAMP_W-1:0] i_tag_stamp,

    output logic [EVENTS-1:0] o_events
);

  localparam int WORD_BYTES = AXI_DATA_W / 8;
  localparam int UNIT_WORDS = BURST_BYTES / WORD_BYTES;
  localparam int READS_W = $clog2(MAX_READS + 1);
  localparam int LANE_IDX_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int SEAL_COUNT_W = $clog2(PAYLOAD_BEATS + 1);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;

  localparam int TAG_READS_W = $clog2(TAG_ENTRIES_PER_PAGE + 1);
  localparam int TAG_INDEX_W = ENTRY_W + 1;
  localparam int TAG_FIFO_DEPTH = 2;
  localparam int TAG_COUNT_W = $clog2(TAG_FIFO_DEPTH + 1);

  typedef enum logic [1:0] {
    SEAL_IDLE,
    SEAL_START,
    SEAL_STREAM
  } seal_state_e;

  typedef enum logic {
    TAG_IDLE,
    TAG_STREAM
  } tag_state_e;

  // one entry of a tag page, zero when it is not listed
  typedef struct packed {
    logic                  listed;
    logic [HOST_TAG_W-1:0] host_tag;
    logic [STAMP_W-1:0]    stamp;
  } tag_word_t;

  // AR stage
  // Round-robin pick, starting at the lane the turn names and wrapping. With
  // no request it gives lane 0, which no caller uses.
  function automatic logic [LANE_IDX_W-1:0] round_robin(logic [LANES-1:0] requests,
                                                        logic [LANE_IDX_W-1:0] turn);
    logic [LANE_IDX_W-1:0] pick;
    pick = '0;
    for (int step = LANES - 1; step >= 0; step--) begin
      int lane;
      lane = 32'(turn) + step;
      if (lane >= LANES) lane = lane - LANES;
      if (requests[lane]) pick = LANE_IDX_W'(lane);
    end
    return pick;
  endfunction

  logic [LANES-1:0] lane_ar_valid;
  logic [LANES-1:0][AXI_ADDR_W-1:0] lane_ar_addr;
  logic [LANES-1:0] lane_ar_take;
  logic ar_valid_r;
  logic [LANE_IDX_W-1:0] ar_lane_r;
  logic [AXI_ADDR_W-1:0] ar_addr_r;
  logic ar_load;
  logic [LANE_IDX_W-1:0] ar_pick;
  logic ar_found;
  logic [LANE_IDX_W-1:0] turn_r;
  logic [READS_W-1:0] reads_r;
  logic [READS_W-1:0] reads_nxt;
  logic [LANES-1:0][READS_W-1:0] lane_reads_r;

  // R intake
  logic [LANES-1:0] r_hit;
  logic r_take;
  logic r_poison;
  logic r_valid_r;
  logic [LANES-1:0] r_lane_r;
  logic [AXI_DATA_W-1:0] r_data_r;
  logic r_poison_r;
  logic [LANES-1:0] burst_error_r;
  logic error_event_r;
  logic error_event_nxt;

  // lanes
  logic [LANES-1:0] lane_pl_valid;
  logic [LANES-1:0] lane_pl_ready;
  logic [LANES-1:0][BEAT_W-1:0] lane_pl_data;
  logic [LANES-1:0] lane_pl_poison;
  logic [LANES-1:0] lane_seal_wait;
  logic [LANES-1:0] lane_seal_done;
  logic [LANES-1:0] lane_tag_wait;
  logic [LANES-1:0][ENTRY_W-1:0] lane_tag_base;
  logic [LANES-1:0] lane_tag_done;

  // seal hand-off
  seal_state_e seal_state_r;
  seal_state_e seal_state_nxt;
  logic [LANE_IDX_W-1:0] seal_lane_r;
  logic [LANE_IDX_W-1:0] seal_lane_nxt;
  logic seal_found;
  logic [LANE_IDX_W-1:0] seal_pick;
  logic [SEAL_COUNT_W-1:0] seal_in_r;
  logic [SEAL_COUNT_W-1:0] seal_out_r;
  logic seal_fifo_ready;
  logic seal_fifo_valid;
  logic [BEAT_W-1:0] seal_fifo_out;
  logic seal_push;
  logic seal_pop;
  logic seal_pop_ready;

  // tag stream
  tag_state_e tag_state_r;
  logic [LANE_IDX_W-1:0] tag_lane_r;
  logic [LANE_IDX_W-1:0] tag_turn_r;
  logic tag_found;
  logic [LANE_IDX_W-1:0] tag_pick;
  logic [TAG_INDEX_W-1:0] tag_index_r;
  logic [TAG_READS_W-1:0] tag_reads_r;
  logic tag_issue;
  logic tag_in_range;
  logic tag_pending_r;
  logic tag_pending_in_range_r;
  tag_word_t tag_push_data;
  logic tag_fifo_valid;
  tag_word_t tag_fifo_out;
  logic [TAG_COUNT_W-1:0] tag_fifo_count;
  logic tag_half_r;
  logic [SEAL_COUNT_W-1:0] tag_out_r;
  logic [BEAT_W-1:0] tag_beat;
  logic tag_take;
  logic tag_last;

  // R is never stalled, because every burst has its ring space reserved
  // before its request goes out. Tying it to the reset keeps it high from
  // the first cycle after reset.
  assign o_axi_rready = i_rst_n;

  // AR channel. ARVALID is gated with the reset because ar_valid_r clears
  // only at the reset edge and AXI wants it low in every reset cycle.
  assign o_axi_arvalid = i_rst_n && ar_valid_r;
  assign o_axi_arid = AXI_ID_W'(ar_lane_r);
  assign o_axi_araddr = ar_addr_r;
  assign o_axi_arlen = AXI_LEN_W'(UNIT_WORDS - 1);
  assign o_axi_arsize = 3'($clog2(WORD_BYTES));
  assign o_axi_arburst = BURST_INCR;

  // DRAM reads and tag pages share the lane turn rule
  assign ar_found = |lane_ar_valid;
  assign ar_pick = round_robin(lane_ar_valid, turn_r);

  assign ar_load = ar_found && (!ar_valid_r || i_axi_arready) && (reads_r != READS_W'(MAX_READS));

  always_comb begin
    lane_ar_take = '0;
    lane_ar_take[ar_pick] = ar_load;
  end

  // R beats go to their lane by ID. A beat for a lane with nothing
  // outstanding is dropped, which can only happen right after a reset.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      r_hit[lane] = (i_axi_rid == AXI_ID_W'(lane)) && (lane_reads_r[lane] != '0);
    end
  end

  assign r_take   = i_axi_rvalid && o_axi_rready && (r_hit != '0);
  assign r_poison = (i_axi_rresp != RESP_OKAY);

  always_comb begin
    reads_nxt = reads_r + READS_W'(ar_load) - READS_W'(r_take && i_axi_rlast);
    error_event_nxt = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (r_take && i_axi_rlast && r_hit[lane]) begin
        error_event_nxt = error_event_nxt || burst_error_r[lane] || r_poison;
      end
    end
  end

  // lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    psb_rdma_lane #(
        .AXI_DATA_W(AXI_DATA_W)
    ) u_lane (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_cfg      (i_cfg),
        .i_job_valid(i_job_valid[lane]),
        .o_job_ready(o_job_ready[lane]),
        .i_job      (i_job[lane]),
        .o_ar_valid (lane_ar_valid[lane]),
        .i_ar_take  (lane_ar_take[lane]),
        .o_ar_addr  (lane_ar_addr[lane]),
        .i_r_valid  (r_valid_r && r_lane_r[lane]),
        .i_r_data   (r_data_r),
        .i_r_poison (r_poison_r),
        .o_pl_valid (lane_pl_valid[lane]),
        .i_pl_ready (lane_pl_ready[lane]),
        .o_pl_data  (lane_pl_data[lane]),
        .o_pl_poison(lane_pl_poison[lane]),
        .o_seal_wait(lane_seal_wait[lane]),
        .i_seal_done(lane_seal_done[lane]),
        .o_tag_wait (lane_tag_wait[lane]),
        .o_tag_base (lane_tag_base[lane]),
        .i_tag_done (lane_tag_done[lane])
    );
  end

  // seal hand-off: one start handshake, then 2,048 beats to the waiting lane
  always_comb begin
    seal_found = 1'b0;
    seal_pick  = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (lane_seal_wait[lane]) begin
        seal_found = 1'b1;
        seal_pick  = LANE_IDX_W'(lane);
      end
    end
  end

  assign o_seal_start_valid = (seal_state_r == SEAL_START);
  assign o_seal_ready = (seal_state_r == SEAL_STREAM) && seal_fifo_ready &&
      (seal_in_r != SEAL_COUNT_W'(PAYLOAD_BEATS));
  assign seal_push = i_seal_valid && o_seal_ready;
  assign seal_pop_ready = (seal_state_r == SEAL_STREAM) && i_pl_ready[seal_lane_r];
  assign seal_pop = seal_fifo_valid && seal_pop_ready;

  psb_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(2)
  ) u_seal_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(seal_push),
      .o_push_ready(seal_fifo_ready),
      .i_push_data (i_seal_data),
      .o_pop_valid (seal_fifo_valid),
      .i_pop_ready (seal_pop_ready),
      .o_pop_data  (seal_fifo_out),
      // only the ready is needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_comb begin
    seal_state_nxt = seal_state_r;
    seal_lane_nxt  = seal_lane_r;
    lane_seal_done = '0;
    case (seal_state_r)
      SEAL_IDLE: begin
        if (seal_found) begin
          seal_state_nxt = SEAL_START;
          seal_lane_nxt  = seal_pick;
        end
      end
      SEAL_START: begin
        if (i_seal_start_ready) seal_state_nxt = SEAL_STREAM;
      end
      default: begin
        if (seal_pop && seal_out_r == SEAL_COUNT_W'(PAYLOAD_BEATS - 1)) begin
          seal_state_nxt = SEAL_IDLE;
          lane_seal_done[seal_lane_r] = 1'b1;
        end
      end
    endcase
  end

  // Tag stream: one wcq read per entry, two beats per entry. Reads run
  // ahead while the entry FIFO and the read in flight leave room, which
  // keeps the page free of bubbles.
  assign tag_found = |lane_tag_wait;
  assign tag_pick = round_robin(lane_tag_wait, tag_turn_r);

  assign tag_issue = tag_state_r == TAG_STREAM &&
      tag_reads_r != TAG_READS_W'(TAG_ENTRIES_PER_PAGE) &&
      (32'(tag_fifo_count) + 32'(tag_pending_r) < TAG_FIFO_DEPTH);
  assign tag_in_range = tag_index_r < TAG_INDEX_W'(ENTRIES);
  assign o_tag_read = tag_issue && tag_in_range;
  assign o_tag_entry = tag_index_r[ENTRY_W-1:0];

  always_comb begin
    tag_push_data = '0;
    if (tag_pending_in_range_r && i_tag_listed) begin
      tag_push_data = '{listed: 1'b1, host_tag: i_tag_host_tag, stamp: i_tag_stamp};
    end
  end

  psb_fifo #(
      .WIDTH($bits(tag_word_t)),
      .DEPTH(TAG_FIFO_DEPTH)
  ) u_tag_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(tag_pending_r),
      // the read credit above keeps room for every pending read
      /* verilator lint_off PINCONNECTEMPTY */
      .o_push_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_push_data (tag_push_data),
      .o_pop_valid (tag_fifo_valid),
      .i_pop_ready (tag_take && tag_half_r),
      .o_pop_data  (tag_fifo_out),
      .o_count     (tag_fifo_count)
  );

  // beat 2i is the host tag, beat 2i + 1 the listed bit over the stamp
  assign tag_beat = tag_half_r ?
      {{(BEAT_W - STAMP_W - 1) {1'b0}}, tag_fifo_out.listed, tag_fifo_out.stamp} :
      tag_fifo_out.host_tag;
  assign tag_take = tag_state_r == TAG_STREAM && tag_fifo_valid && i_pl_ready[tag_lane_r];
  assign tag_last = tag_take && tag_out_r == SEAL_COUNT_W'(PAYLOAD_BEATS - 1);

  always_comb begin
    lane_tag_done = '0;
    lane_tag_done[tag_lane_r] = tag_last;
  end

  // payload mux
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (seal_state_r == SEAL_STREAM && seal_lane_r == LANE_IDX_W'(lane)) begin
        o_pl_valid[lane]    = seal_fifo_valid;
        o_pl_data[lane]     = seal_fifo_out;
        o_pl_poison[lane]   = 1'b0;
        lane_pl_ready[lane] = 1'b0;
      end else if (tag_state_r == TAG_STREAM && tag_lane_r == LANE_IDX_W'(lane)) begin
        o_pl_valid[lane]    = tag_fifo_valid;
        o_pl_data[lane]     = tag_beat;
        o_pl_poison[lane]   = 1'b0;
        lane_pl_ready[lane] = 1'b0;
      end else begin
        o_pl_valid[lane]    = lane_pl_valid[lane];
        o_pl_data[lane]     = lane_pl_data[lane];
        o_pl_poison[lane]   = lane_pl_poison[lane];
        lane_pl_ready[lane] = i_pl_ready[lane];
      end
    end
  end

  always_comb begin
    o_events = '0;
    o_events[EV_DRAM_ERROR] = error_event_r;
  end

  // control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r    <= 1'b0;
      turn_r        <= '0;
      reads_r       <= '0;
      lane_reads_r  <= '0;
      r_valid_r     <= 1'b0;
      burst_error_r <= '0;
      error_event_r <= 1'b0;
      seal_state_r  <= SEAL_IDLE;
      seal_lane_r   <= '0;
      seal_in_r     <= '0;
      seal_out_r    <= '0;
      tag_state_r   <= TAG_IDLE;
      tag_lane_r    <= '0;
      tag_turn_r    <= '0;
      tag_reads_r   <= '0;
      tag_pending_r <= 1'b0;
      tag_half_r    <= 1'b0;
      tag_out_r     <= '0;
    end else begin
      ar_valid_r    <= ar_load || (ar_valid_r && !i_axi_arready);
      reads_r       <= reads_nxt;
      r_valid_r     <= r_take;
      error_event_r <= error_event_nxt;
      seal_state_r  <= seal_state_nxt;
      seal_lane_r   <= seal_lane_nxt;
      if (ar_load) begin
        turn_r <= (32'(ar_pick) == LANES - 1) ? '0 : ar_pick + 1'b1;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        lane_reads_r[lane] <= lane_reads_r[lane]
            + READS_W'(ar_load && ar_pick == LANE_IDX_W'(lane))
            - READS_W'(r_take && i_axi_rlast && r_hit[lane]);
        if (r_take && r_hit[lane]) begin
          burst_error_r[lane] <= !i_axi_rlast && (burst_error_r[lane] || r_poison);
        end
      end
      if (seal_state_r != SEAL_STREAM) begin
        seal_in_r  <= '0;
        seal_out_r <= '0;
      end else begin
        seal_in_r  <= seal_in_r + SEAL_COUNT_W'(seal_push);
        seal_out_r <= seal_out_r + SEAL_COUNT_W'(seal_pop);
      end

      // tag page, from its token to its last beat
      tag_pending_r <= tag_issue;
      if (tag_state_r == TAG_IDLE) begin
        tag_reads_r <= '0;
        tag_half_r  <= 1'b0;
        tag_out_r   <= '0;
        if (tag_found) begin
          tag_state_r <= TAG_STREAM;
          tag_lane_r  <= tag_pick;
          tag_turn_r  <= (32'(tag_pick) == LANES - 1) ? '0 : tag_pick + 1'b1;
        end
      end else begin
        tag_reads_r <= tag_reads_r + TAG_READS_W'(tag_issue);
        tag_half_r  <= tag_half_r ^ tag_take;
        tag_out_r   <= tag_out_r + SEAL_COUNT_W'(tag_take);
        if (tag_last) tag_state_r <= TAG_IDLE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (tag_state_r == TAG_IDLE) tag_index_r <= TAG_INDEX_W'(lane_tag_base[tag_pick]);
    else if (tag_issue) tag_index_r <= tag_index_r + 1'b1;
    if (tag_issue) tag_pending_in_range_r <= tag_in_range;
  end

  // request and beat registers, qualified by their valid bits
  always_ff @(posedge i_clk) begin
    if (ar_load) begin
      ar_lane_r <= ar_pick;
      ar_addr_r <= lane_ar_addr[ar_pick];
    end
    if (r_take) begin
      r_lane_r   <= r_hit;
      r_data_r   <= i_axi_rdata;
      r_poison_r <= r_poison;
    end
  end

`ifndef SYNTHESIS
  // independent beat count per lane, to check the burst length
  logic [LANES-1:0][$clog2(UNIT_WORDS)-1:0] sva_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_beat_r <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (r_take && r_hit[lane]) sva_beat_r[lane] <= sva_beat_r[lane] + 1'b1;
      end
    end
  end

  property p_axi_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_axi_arvalid && !o_axi_rready;
  endproperty
  a_axi_quiet_in_reset :
  assert property (p_axi_quiet_in_reset)
  else $error("psb_rdma ARVALID or RREADY high in reset");

  property p_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |=> !o_seal_start_valid && !o_seal_ready && (o_pl_valid == '0) &&
        (o_job_ready == '0) && !o_tag_read;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else $error("psb_rdma handshake output high in reset");

  property p_reads_bound;
    @(posedge i_clk) disable iff (!i_rst_n) reads_r <= READS_W'(MAX_READS);
  endproperty
  a_reads_bound :
  assert property (p_reads_bound)
  else $error("psb_rdma more than %0d reads outstanding", MAX_READS);

  property p_ar_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid &&
        $stable(
        {o_axi_arid, o_axi_araddr}
    );
  endproperty
  a_ar_stable :
  assert property (p_ar_stable)
  else $error("psb_rdma AR changed while waiting");

  property p_ar_aligned;
    @(posedge i_clk) disable iff (!i_rst_n) o_axi_arvalid |-> o_axi_araddr[9:0] == '0;
  endproperty
  a_ar_aligned :
  assert property (p_ar_aligned)
  else $error("psb_rdma burst address not 1 KiB aligned");

  property p_burst_length;
    @(posedge i_clk) disable iff (!i_rst_n)
        r_take |-> i_axi_rlast == (sva_beat_r[i_axi_rid[LANE_IDX_W-1:0]] ==
        $clog2(
        UNIT_WORDS
    )'(UNIT_WORDS - 1));
  endproperty
  a_burst_length :
  assert property (p_burst_length)
  else $error("psb_rdma R burst is not %0d beats", UNIT_WORDS);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_sva_lane
    property p_pl_stable;
      @(posedge i_clk) disable iff (!i_rst_n) o_pl_valid[lane] && !i_pl_ready[lane] |=>
          o_pl_valid[lane] && $stable(
          {o_pl_data[lane], o_pl_poison[lane]}
      );
    endproperty
    a_pl_stable :
    assert property (p_pl_stable)
    else $error("psb_rdma payload of lane %0d changed while stalled", lane);
  end

  property p_seal_last;
    @(posedge i_clk) disable iff (!i_rst_n)
        seal_push |-> i_seal_last == (seal_in_r == SEAL_COUNT_W'(PAYLOAD_BEATS - 1));
  endproperty
  a_seal_last :
  assert property (p_seal_last)
  else $error("psb_rdma seal stream last flag not on beat %0d", PAYLOAD_BEATS - 1);

  // Each tag page is exactly 2,048 beats of the tag stream, and the tag
  // FIFO has room for every read that was let go.
  logic [SEAL_COUNT_W:0] sva_tag_beats_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || tag_state_r == TAG_IDLE) sva_tag_beats_r <= '0;
    else if (o_pl_valid[tag_lane_r] && i_pl_ready[tag_lane_r])
      sva_tag_beats_r <= sva_tag_beats_r + 1'b1;
  end

  property p_tag_page_beats;
    @(posedge i_clk) disable iff (!i_rst_n)
        lane_tag_done != '0 |-> sva_tag_beats_r == (SEAL_COUNT_W + 1)'(PAYLOAD_BEATS - 1);
  endproperty
  a_tag_page_beats :
  assert property (p_tag_page_beats)
  else $error("psb_rdma tag page ended after %0d beats", sva_tag_beats_r + 1);

  property p_tag_reads_per_page;
    @(posedge i_clk) disable iff (!i_rst_n)
        tag_last |-> tag_reads_r == TAG_READS_W'(TAG_ENTRIES_PER_PAGE) && !tag_pending_r;
  endproperty
  a_tag_reads_per_page :
  assert property (p_tag_reads_per_page)
  else $error("psb_rdma tag page ended with %0d entries read", tag_reads_r);

  property p_tag_fifo_room;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(tag_fifo_count) + 32'(tag_pending_r) <= TAG_FIFO_DEPTH;
  endproperty
  a_tag_fifo_room :
  assert property (p_tag_fifo_room)
  else $error("psb_rdma tag FIFO overrun");

  // once its first beat is out, a tag page streams without a gap
  property p_tag_no_bubble;
    @(posedge i_clk) disable iff (!i_rst_n)
        tag_state_r == TAG_STREAM && tag_out_r != '0 |-> tag_fifo_valid;
  endproperty
  a_tag_no_bubble :
  assert property (p_tag_no_bubble)
  else $error("psb_rdma tag page stalled by its own reads");

  // the seal and a tag page never share a lane
  property p_tag_seal_apart;
    @(posedge i_clk) disable iff (!i_rst_n)
        tag_state_r == TAG_STREAM && seal_state_r == SEAL_STREAM |-> tag_lane_r != seal_lane_r;
  endproperty
  a_tag_seal_apart :
  assert property (p_tag_seal_apart)
  else $error("psb_rdma seal and tag stream on one lane");

  property p_tag_reads_only_streaming;
    @(posedge i_clk) disable iff (!i_rst_n) o_tag_read |-> tag_state_r == TAG_STREAM;
  endproperty
  a_tag_reads_only_streaming :
  assert property (p_tag_reads_only_streaming)
  else $error("psb_rdma tag read outside a tag page");

  property p_seal_start_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_seal_start_valid && !i_seal_start_ready |=>
        o_seal_start_valid;
  endproperty
  a_seal_start_held :
  assert property (p_seal_start_held)
  else $error("psb_rdma seal start dropped before it was taken");

  // When both lanes ask at a choice, the lane that did not get the previous
  // read wins, and lane 0 wins while no read has gone out since reset. The
  // AR outputs are registered, so the winner shows on ARID a cycle later.
  if (LANES == 2) begin : g_sva_turn
    logic sva_read_seen_r;
    logic sva_last_lane_r;
    logic sva_turn;
    logic sva_turn_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) sva_read_seen_r <= 1'b0;
      else if (o_axi_arvalid) sva_read_seen_r <= 1'b1;
      if (o_axi_arvalid) sva_last_lane_r <= o_axi_arid[0];
      sva_turn_r <= sva_turn;
    end

    assign sva_turn = o_axi_arvalid ? !o_axi_arid[0] : sva_read_seen_r && !sva_last_lane_r;

    property p_tie_turn;
      @(posedge i_clk) disable iff (!i_rst_n)
          (!o_axi_arvalid || i_axi_arready) && lane_ar_valid == '1 |=>
          !o_axi_arvalid || o_axi_arid == AXI_ID_W'(sva_turn_r);
    endproperty
    a_tie_turn :
    assert property (p_tie_turn)
    else $error("psb_rdma lane %0d won a tie that was lane %0d's", o_axi_arid, sva_turn_r);
  end
`endif

endmodule
