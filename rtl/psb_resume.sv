// Resume engine. At power-up firmware starts a scan of the dump area, and we
// read trailers and pages through fq and the decoders, choose the newest
// generation whose seal and pages all check out (or the one below it) and
// leave its manifest in the scan window. The scan's own reads and the pass 2
// page reads go to fq on two ports, each naming its decoder. The sequencer,
// the page reads, one receive-side checker per decoder and the memories sit
// in their own modules.
module psb_resume
  import psb_pkg::*;
  import psb_resume_pkg::*;
#(
    parameter int CHANNELS  = 8,
    parameter int DIES      = 4,
    parameter int DECODERS  = 1,
    // the build's page limit, which hides the package's widest-build value
    /* verilator lint_off VARHIDDEN */
    parameter int MAX_PAGES = 768
    /* verilator lint_on VARHIDDEN */
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // commands from seq
    input  logic i_start,
    input  logic i_stop,
    output logic o_done,
    output logic o_busy,

    // scan reads and page reads through fq
    output logic                       o_rreq_valid,
    input  logic                       i_rreq_ready,
    output read_req_t                  o_rreq,
    output logic        [DECODERS-1:0] o_preq_valid,
    input  logic        [DECODERS-1:0] i_preq_ready,
    output flash_addr_t [DECODERS-1:0] o_preq_addr,
    input  logic        [DECODERS-1:0] i_page_done,
    input  logic                       i_read_idle,

    // kind of each codeword, in decoder order
    input  logic [DECODERS-1:0] i_kind_valid,
    output logic [DECODERS-1:0] o_kind_ready,
    input  logic [DECODERS-1:0] i_kind_trailer,

    // decoder outputs
    input  logic [DECODERS-1:0]             i_msg_valid,
    output logic [DECODERS-1:0]             o_msg_ready,
    input  logic [DECODERS-1:0][BEAT_W-1:0] i_msg_data,
    input  logic [DECODERS-1:0]             i_msg_last,
    input  logic [DECODERS-1:0]             i_msg_fail,
    input  logic [DECODERS-1:0][       7:0] i_msg_nerr,

    // scan window
    input  logic                  i_win_valid,
    output logic                  o_win_ready,
    input  logic                  i_win_write,
    input  logic [APB_ADDR_W-1:0] i_win_addr,
    input  logic [APB_DATA_W-1:0] i_win_wdata,
    output logic                  o_win_rvalid,
    output logic [APB_DATA_W-1:0] o_win_rdata,

    // results
    output logic [         31:0]       o_status,
    output logic [    GEN_W-1:0]       o_generation,
    output logic [SEQ_CNT_W-1:0]       o_pages,
    output logic [          7:0][15:0] o_counters,
    output logic [   EVENTS-1:0]       o_events,
    output logic [    GEN_W-1:0]       o_newest_gen
);

  localparam int CRC_ADDR_W = $clog2(MAX_PAGES / 2);
  localparam int UNPLACED_WORDS = (MAX_PAGES + BEAT_W - 1) / BEAT_W;
  localparam int UNPLACED_ADDR_W = (UNPLACED_WORDS > 1) ? $clog2(UNPLACED_WORDS) : 1;
  localparam int DECODER_IW = (DECODERS > 1) ? $clog2(DECODERS) : 1;

  // scan reads and page reads
  logic                                                   drain;
  logic                                                   scan_valid;
  logic                                                   scan_ready;
  read_req_t                                              scan_rreq;
  logic                                                   scan_seal;
  logic                                                   scan_accept;
  logic        [     DECODER_IW-1:0]                      scan_dec;
  logic        [     DECODER_IW-1:0]                      scan_dec_r;
  logic        [     DECODER_IW-1:0]                      last_scan_dec_r;
  logic        [       DECODERS-1:0]                      page_issue;
  logic        [       DECODERS-1:0]                      open;
  logic        [       DECODERS-1:0]                      issue_full;
  logic        [       DECODERS-1:0]                      issue_seal;
  logic        [       DECODERS-1:0]                      issue_trailer;
  logic        [         CHAN_W-1:0]                      walk_chan;
  logic        [          GEN_W-1:0]                      gen_min;
  logic        [          GEN_W-1:0]                      gen_max;
  logic        [          GEN_W-1:0]                      candidate;
  logic                                                   check_idle;
  logic                                                   push;
  logic                                                   push_ready;
  logic        [                7:0]                      push_type;
  logic                                                   pending;
  logic                                                   fetch_empty;
  logic                                                   walk_idle;

  // verdicts of each decoder's checker
  logic        [       DECODERS-1:0]                      lane_idle;
  logic        [       DECODERS-1:0]                      lane_valid;
  logic        [       DECODERS-1:0]                      lane_ready;
  verdict_t    [       DECODERS-1:0]                      lane_res;
  logic        [       DECODERS-1:0]                      scan_res_valid;
  logic        [       DECODERS-1:0]                      page_res_valid;
  logic        [       DECODERS-1:0]                      page_res_ready;
  logic                                                   res_valid;
  // the scan reads no page, so a page's CRC and link fields go unused
  /* verilator lint_off UNUSEDSIGNAL */
  verdict_t                                               res;
  /* verilator lint_on UNUSEDSIGNAL */

  // shared chain links
  links_t                                                 links_r;
  logic        [       DECODERS-1:0]                      link_count_we;
  logic        [       DECODERS-1:0][   LINK_COUNT_W-1:0] link_count;
  logic        [       DECODERS-1:0]                      link_we;
  logic        [       DECODERS-1:0][        LINK_IW-1:0] link_index;
  logic        [       DECODERS-1:0][          SEQ_W-1:0] link_first;
  logic        [       DECODERS-1:0][          GEN_W-1:0] link_generation;

  // seal records
  logic        [       DECODERS-1:0]                      lane_crc_we;
  logic        [       DECODERS-1:0][     CRC_ADDR_W-1:0] lane_crc_addr;
  logic        [       DECODERS-1:0][         BEAT_W-1:0] lane_crc_data;
  logic        [       DECODERS-1:0]                      lane_unplaced_we;
  logic        [       DECODERS-1:0][UNPLACED_ADDR_W-1:0] lane_unplaced_addr;
  logic        [       DECODERS-1:0][         BEAT_W-1:0] lane_unplaced_data;
  logic                                                   crc_we;
  logic        [     CRC_ADDR_W-1:0]                      crc_addr;
  logic        [         BEAT_W-1:0]                      crc_data;
  logic                                                   unplaced_we;
  logic        [UNPLACED_ADDR_W-1:0]                      unplaced_addr;
  logic        [         BEAT_W-1:0]                      unplaced_data;

  // scan list and page table
  logic                                                   list_read;
  logic        [   LIST_INDEX_W-1:0]                      list_index;
  logic                                                   list_grant;
  logic        [         CHAN_W-1:0]                      list_chan;
  logic        [          DIE_W-1:0]                      list_die;
  logic        [        BLOCK_W-1:0]                      list_block;
  logic                                                   clear;
  logic        [          SEQ_W-1:0]                      clear_count;
  logic                                                   clear_busy;
  logic                                                   lookup;
  logic        [          SEQ_W-1:0]                      lookup_seq;
  logic                                                   found;
  logic                                                   unplaced;
  logic        [               31:0]                      expected_crc;
  logic                                                   seal_record;
  logic        [          SEQ_W-1:0]                      seal_record_seq;
  logic        [                2:0]                      seal_record_type;
  logic                                                   seal_record_earlier;
  flash_addr_t                                            seal_record_addr;
  logic                                                   page_record;
  logic        [          SEQ_W-1:0]                      page_record_seq;
  logic        [                2:0]                      page_record_type;
  logic                                                   page_record_earlier;
  flash_addr_t                                            page_record_addr;
  logic                                                   page_count;
  logic                                                   page_conflict;
  logic        [                4:0]                      page_chunk_fails;
  logic                                                   record;
  logic        [          SEQ_W-1:0]                      record_seq;
  logic        [                2:0]                      record_type;
  logic                                                   record_earlier;
  flash_addr_t                                            record_addr;

  psb_resume_scan #(
      .CHANNELS(CHANNELS),
      .DIES    (DIES)
  ) u_scan (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_start           (i_start),
      .i_stop            (i_stop),
      .o_done            (o_done),
      .o_busy            (o_busy),
      .o_drain           (drain),
      .o_rreq_valid      (scan_valid),
      .i_rreq_ready      (scan_ready),
      .o_rreq            (scan_rreq),
      .i_read_idle       (i_read_idle),
      .o_rreq_seal       (scan_seal),
      .o_gen_min         (gen_min),
      .o_gen_max         (gen_max),
      .o_candidate       (candidate),
      .i_check_idle      (check_idle),
      .i_res_valid       (res_valid),
      .i_res_erased      (res.erased),
      .i_res_trailer_fail(res.trailer_fail),
      .i_res_header_ok   (res.header_ok),
      .i_res_range_ok    (res.range_ok),
      .i_res_generation  (res.generation),
      .i_res_seq         (res.seq),
      .i_res_type        (res.page_type),
      .i_res_chunk_fails (res.chunk_fails),
      .i_res_crc_match   (res.crc_match),
      .i_res_seal_ok     (res.seal_ok),
      .i_res_pages       (res.pages),
      .i_res_unplaced    (res.unplaced),
      .i_res_link_match  (res.link_match),
      .o_push            (push),
      .i_push_ready      (push_ready),
      .o_push_type       (push_type),
      .i_pending         (pending),
      .i_fetch_empty     (fetch_empty),
      .o_walk_idle       (walk_idle),
      .o_walk_chan       (walk_chan),
      .i_page_record     (page_record),
      .i_page_count      (page_count),
      .i_page_conflict   (page_conflict),
      .i_page_chunk_fails(page_chunk_fails),
      .o_list_read       (list_read),
      .o_list_index      (list_index),
      .i_list_grant      (list_grant),
      .i_list_chan       (list_chan),
      .i_list_die        (list_die),
      .i_list_block      (list_block),
      .o_clear           (clear),
      .o_clear_count     (clear_count),
      .i_clear_busy      (clear_busy),
      .o_lookup          (lookup),
      .o_lookup_seq      (lookup_seq),
      .i_found           (found),
      .i_unplaced        (unplaced),
      .o_record          (seal_record),
      .o_record_seq      (seal_record_seq),
      .o_record_type     (seal_record_type),
      .o_record_earlier  (seal_record_earlier),
      .o_record_addr     (seal_record_addr),
      .o_status          (o_status),
      .o_generation      (o_generation),
      .o_pages           (o_pages),
      .o_counters        (o_counters),
      .o_events          (o_events),
      .o_newest_gen      (o_newest_gen)
  );

  psb_resume_fetch #(
      .DECODERS(DECODERS)
  ) u_fetch (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_drain         (drain),
      .i_walk_idle     (walk_idle),
      .i_walk_chan     (walk_chan),
      .o_preq_valid    (o_preq_valid),
      .i_preq_ready    (i_preq_ready),
      .o_preq_addr     (o_preq_addr),
      .o_issue         (page_issue),
      .i_page_done     (i_page_done),
      .o_open          (open),
      .i_push          (push),
      .o_push_ready    (push_ready),
      .i_push_addr     (scan_rreq.addr),
      .i_push_seq      (lookup_seq),
      .i_push_type     (push_type),
      .i_push_crc      (expected_crc),
      .i_pending_seq   (lookup_seq),
      .o_pending       (pending),
      .o_empty         (fetch_empty),
      .i_res_valid     (page_res_valid),
      .o_res_ready     (page_res_ready),
      .i_res           (lane_res),
      .o_record        (page_record),
      .o_record_seq    (page_record_seq),
      .o_record_type   (page_record_type),
      .o_record_earlier(page_record_earlier),
      .o_record_addr   (page_record_addr),
      .o_count         (page_count),
      .o_conflict      (page_conflict),
      .o_chunk_fails   (page_chunk_fails)
  );

  // Scan reads go to the lowest decoder with no page read open, or else to
  // the decoder after the last one used. The choice is frozen while the
  // request waits, so the request stays stable.
  always_comb begin
    scan_dec = (32'(last_scan_dec_r) == DECODERS - 1) ? '0 : last_scan_dec_r + 1'b1;
    for (int decoder = DECODERS - 1; decoder >= 0; decoder--) begin
      if (!open[decoder]) scan_dec = DECODER_IW'(decoder);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_dec_r      <= '0;
      last_scan_dec_r <= '0;
    end else begin
      if (!scan_valid) scan_dec_r <= scan_dec;
      if (scan_accept) last_scan_dec_r <= scan_dec_r;
    end
  end

  assign o_rreq_valid = scan_valid;
  assign scan_ready   = i_rreq_ready;
  assign scan_accept  = scan_valid && i_rreq_ready;

  always_comb begin
    o_rreq = scan_rreq;
    o_rreq.decoder = DECODER_W'(scan_dec_r);
  end

  // Reads handed to each decoder
  always_comb begin
    issue_full    = page_issue;
    issue_seal    = '0;
    issue_trailer = '0;
    if (scan_accept) begin
      issue_full[scan_dec_r]    = issue_full[scan_dec_r] || !scan_rreq.trailer_only;
      issue_seal[scan_dec_r]    = scan_seal;
      issue_trailer[scan_dec_r] = scan_rreq.trailer_only;
    end
  end

  // One checker per decoder
  for (genvar lane = 0; lane < DECODERS; lane++) begin : g_lane
    psb_resume_check #(
        .MAX_PAGES(MAX_PAGES)
    ) u_check (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_issue_full     (issue_full[lane]),
        .i_issue_seal     (issue_seal[lane]),
        .i_issue_page     (page_issue[lane]),
        .i_issue_trailer  (issue_trailer[lane]),
        .i_kind_valid     (i_kind_valid[lane]),
        .o_kind_ready     (o_kind_ready[lane]),
        .i_kind_trailer   (i_kind_trailer[lane]),
        .i_gen_min        (gen_min),
        .i_gen_max        (gen_max),
        .i_candidate      (candidate),
        .i_links          (links_r),
        .o_link_count_we  (link_count_we[lane]),
        .o_link_count     (link_count[lane]),
        .o_link_we        (link_we[lane]),
        .o_link_index     (link_index[lane]),
        .o_link_first     (link_first[lane]),
        .o_link_generation(link_generation[lane]),
        .i_msg_valid      (i_msg_valid[lane]),
        .o_msg_ready      (o_msg_ready[lane]),
        .i_msg_data       (i_msg_data[lane]),
        .i_msg_last       (i_msg_last[lane]),
        .i_msg_fail       (i_msg_fail[lane]),
        .i_msg_nerr       (i_msg_nerr[lane]),
        .o_idle           (lane_idle[lane]),
        .o_res_valid      (lane_valid[lane]),
        .i_res_ready      (lane_ready[lane]),
        .o_res            (lane_res[lane]),
        .o_crc_we         (lane_crc_we[lane]),
        .o_crc_addr       (lane_crc_addr[lane]),
        .o_crc_data       (lane_crc_data[lane]),
        .o_unplaced_we    (lane_unplaced_we[lane]),
        .o_unplaced_addr  (lane_unplaced_addr[lane]),
        .o_unplaced_data  (lane_unplaced_data[lane])
    );

    // Page verdicts go to fetch, one a cycle, so that every slot is freed
    // even while draining. The scan's own are always taken.
    assign scan_res_valid[lane] = lane_valid[lane] && !lane_res[lane].page;
    assign page_res_valid[lane] = lane_valid[lane] && lane_res[lane].page;
    assign lane_ready[lane] = !lane_res[lane].page || page_res_ready[lane];
  end

  assign check_idle = &lane_idle;

  // Scan verdicts and seal writes come from one read at a time
  always_comb begin
    res_valid     = 1'b0;
    res           = lane_res[0];
    crc_we        = 1'b0;
    crc_addr      = lane_crc_addr[0];
    crc_data      = lane_crc_data[0];
    unplaced_we   = 1'b0;
    unplaced_addr = lane_unplaced_addr[0];
    unplaced_data = lane_unplaced_data[0];
    for (int lane = 0; lane < DECODERS; lane++) begin
      if (scan_res_valid[lane]) begin
        res_valid = 1'b1;
        res       = lane_res[lane];
      end
      if (lane_crc_we[lane]) begin
        crc_we   = 1'b1;
        crc_addr = lane_crc_addr[lane];
        crc_data = lane_crc_data[lane];
      end
      if (lane_unplaced_we[lane]) begin
        unplaced_we   = 1'b1;
        unplaced_addr = lane_unplaced_addr[lane];
        unplaced_data = lane_unplaced_data[lane];
      end
    end
  end

  // Links of the last seal read
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < DECODERS; lane++) begin
      if (link_count_we[lane]) begin
        links_r.count <= link_count[lane];
      end
      if (link_we[lane]) begin
        links_r.first[link_index[lane]]      <= link_first[lane];
        links_r.generation[link_index[lane]] <= link_generation[lane];
      end
    end
  end

  // Page table port, a page verdict or the seal entry
  assign record         = page_record || seal_record;
  assign record_seq     = page_record ? page_record_seq : seal_record_seq;
  assign record_type    = page_record ? page_record_type : seal_record_type;
  assign record_earlier = page_record ? page_record_earlier : seal_record_earlier;
  assign record_addr    = page_record ? page_record_addr : seal_record_addr;

  psb_resume_table #(
      .MAX_PAGES(MAX_PAGES)
  ) u_table (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_busy          (o_busy),
      .i_pages         (o_pages),
      .i_win_valid     (i_win_valid),
      .o_win_ready     (o_win_ready),
      .i_win_write     (i_win_write),
      .i_win_addr      (i_win_addr),
      .i_win_wdata     (i_win_wdata),
      .o_win_rvalid    (o_win_rvalid),
      .o_win_rdata     (o_win_rdata),
      .i_list_read     (list_read),
      .i_list_index    (list_index),
      .o_list_grant    (list_grant),
      .o_list_chan     (list_chan),
      .o_list_die      (list_die),
      .o_list_block    (list_block),
      .i_crc_we        (crc_we),
      .i_crc_addr      (crc_addr),
      .i_crc_data      (crc_data),
      .i_unplaced_we   (unplaced_we),
      .i_unplaced_addr (unplaced_addr),
      .i_unplaced_data (unplaced_data),
      .i_clear         (clear),
      .i_clear_count   (clear_count),
      .o_clear_busy    (clear_busy),
      .i_lookup        (lookup),
      .i_lookup_seq    (lookup_seq),
      .o_found         (found),
      .o_unplaced      (unplaced),
      .o_expected_crc  (expected_crc),
      .i_record        (record),
      .i_record_seq    (record_seq),
      .i_record_type   (record_type),
      .i_record_earlier(record_earlier),
      .i_record_addr   (record_addr)
  );

`ifndef SYNTHESIS
  property p_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_rreq_valid && o_preq_valid == '0 && (o_msg_ready == '0) &&
        !o_win_ready && !o_win_rvalid;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else $error("psb_resume handshake output high in reset");

  // every codeword asked for is back before the scan reports
  property p_done_when_empty;
    @(posedge i_clk) disable iff (!i_rst_n) o_done |-> check_idle && !o_rreq_valid && o_preq_valid == '0;
  endproperty
  a_done_when_empty :
  assert property (p_done_when_empty)
  else $error("psb_resume done with reads still in flight");

  property p_events_own;
    @(posedge i_clk) disable iff (!i_rst_n)
        (o_events & ~((EVENTS'(1) << EV_RESUME_DONE) | (EVENTS'(1) << EV_RESUME_STOPPED))) == '0;
  endproperty
  a_events_own :
  assert property (p_events_own)
  else $error("psb_resume drove an event bit it does not own");

  // one scan read at a time, so one scan verdict and one seal stream
  property p_one_scan_verdict;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        scan_res_valid
    ) && $onehot0(
        lane_crc_we
    ) && $onehot0(
        lane_unplaced_we
    ) && $onehot0(
        link_we
    ) && $onehot0(
        link_count_we
    );
  endproperty
  a_one_scan_verdict :
  assert property (p_one_scan_verdict)
  else $error("psb_resume scan verdicts or seal writes from two decoders at once");

  // A seal copy never meets a page read that still has its verdict to come.
  // After a fall-back, page reads of G can still wait for their status.
  property p_seal_alone;
    @(posedge i_clk) disable iff (!i_rst_n) scan_accept && !scan_rreq.trailer_only |->
        page_issue == '0 && (open == '0 || fetch_empty);
  endproperty
  a_seal_alone :
  assert property (p_seal_alone)
  else $error("psb_resume seal copy read beside a page read");

  property p_scan_decoder_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_rreq_valid && !i_rreq_ready |=> $stable(
        o_rreq.decoder
    );
  endproperty
  a_scan_decoder_held :
  assert property (p_scan_decoder_held)
  else $error("psb_resume scan read changed decoder while waiting");

  property p_record_alone;
    @(posedge i_clk) disable iff (!i_rst_n) !(page_record && seal_record);
  endproperty
  a_record_alone :
  assert property (p_record_alone)
  else $error("psb_resume page record and seal entry in the same cycle");

  // Decoder of each scan read, checked in the first cycle it is offered
  // against the page reads open in the cycle before. The last decoder to
  // take a scan read is cleared only by a reset.
  logic [DECODER_IW-1:0] sva_scan_last_r;
  logic [  DECODERS-1:0] sva_open_r;
  logic                  sva_offered_r;
  logic                  sva_scan_new;
  logic [DECODER_IW-1:0] sva_scan_dec;
  logic [DECODER_IW-1:0] sva_scan_next;
  logic [  DECODERS-1:0] sva_below;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_scan_last_r <= '0;
      sva_open_r      <= '0;
      sva_offered_r   <= 1'b0;
    end else begin
      sva_open_r    <= open;
      sva_offered_r <= o_rreq_valid && !i_rreq_ready;
      if (o_rreq_valid && i_rreq_ready) sva_scan_last_r <= DECODER_IW'(o_rreq.decoder);
    end
  end

  assign sva_scan_new = o_rreq_valid && !sva_offered_r;
  assign sva_scan_dec = DECODER_IW'(o_rreq.decoder);
  assign sva_scan_next = (32'(sva_scan_last_r) == DECODERS - 1) ? '0 : sva_scan_last_r + 1'b1;
  assign sva_below = (DECODERS'(1) << sva_scan_dec) - DECODERS'(1);

  property p_scan_decoder;
    @(posedge i_clk) disable iff (!i_rst_n) sva_scan_new |-> (sva_open_r == '1) ?
        sva_scan_dec == sva_scan_next :
        !sva_open_r[sva_scan_dec] && (~sva_open_r & sva_below) == '0;
  endproperty
  a_scan_decoder :
  assert property (p_scan_decoder)
  else
    $error(
        "psb_resume scan read sent to decoder %0d, open page reads %b", sva_scan_dec, sva_open_r
    );

  // a scan read that passes decoder 0 because of its page read
  c_scan_beside_page :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      sva_scan_new && sva_open_r[0] && sva_open_r != '1);

  // every decoder has a page read open, so the last scan read decides
  c_scan_all_open :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sva_scan_new && sva_open_r == '1);

  c_scan_wraps :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      sva_scan_new && sva_open_r == '1 && 32'(sva_scan_last_r) == DECODERS - 1);
`endif

endmodule
