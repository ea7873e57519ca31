// Resume engine. At power-up firmware starts a scan of the dump area, and we
// read trailers and pages through fq and the decoders, choose the newest
// generation whose seal and pages all check out (or the one below it) and
// leave its manifest in the scan window. Every read goes to fq on one request
// stream, and each decoder's checker returns verdicts tagged with the read's
// kind and die. Trailer and seal verdicts go to the scan, page verdicts to
// fetch, each stream shared fairly between the decoders. A read that does not
// decode is read again at the other levels of the retry table.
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

    // every read, through fq
    output logic      o_rreq_valid,
    input  logic      i_rreq_ready,
    output read_req_t o_rreq,
    input  logic      i_read_idle,
    output logic      o_read_drop,

    // owner of each codeword, in decoder order
    input  logic      [DECODERS-1:0] i_kind_valid,
    output logic      [DECODERS-1:0] o_kind_ready,
    input  read_tag_t [DECODERS-1:0] i_kind,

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
    output logic [ COUNTERS-1:0][15:0] o_counters,
    output logic [   EVENTS-1:0]       o_events,
    output logic [    GEN_W-1:0]       o_newest_gen,

    // read reported by RETRY_FAIL, held in its pulse cycle
    output flash_addr_t o_retry_fail_addr,
    output read_kind_e  o_retry_fail_kind
);

  localparam int CRC_ADDR_W = $clog2(MAX_PAGES / 2);
  localparam int UNPLACED_WORDS = (MAX_PAGES + BEAT_W - 1) / BEAT_W;
  localparam int UNPLACED_ADDR_W = (UNPLACED_WORDS > 1) ? $clog2(UNPLACED_WORDS) : 1;
  localparam int DECODER_IW = (DECODERS > 1) ? $clog2(DECODERS) : 1;

  // round robin: the lowest requester above the last winner, else the lowest
  function automatic logic [DECODER_IW-1:0] next_lane(logic [DECODERS-1:0] request,
                                                      logic [DECODER_IW-1:0] last);
    logic [DECODER_IW-1:0] pick;
    pick = last;
    for (int lane = DECODERS - 1; lane >= 0; lane--) begin
      if (request[lane]) pick = DECODER_IW'(lane);
    end
    for (int lane = DECODERS - 1; lane >= 0; lane--) begin
      if (request[lane] && DECODER_IW'(lane) > last) pick = DECODER_IW'(lane);
    end
    return pick;
  endfunction

  // scan control
  logic                                                       drain;
  logic            [          GEN_W-1:0]                      gen_min;
  logic            [          GEN_W-1:0]                      gen_max;
  logic            [          GEN_W-1:0]                      candidate;
  logic                                                       check_idle;

  // verdicts of each decoder's checker
  logic            [       DECODERS-1:0]                      lane_idle;
  logic            [       DECODERS-1:0]                      lane_valid;
  logic            [       DECODERS-1:0]                      lane_ready;
  verdict_t        [       DECODERS-1:0]                      lane_res;
  logic            [       DECODERS-1:0]                      scan_request;
  logic            [       DECODERS-1:0]                      page_request;
  logic            [       DECODERS-1:0]                      scan_grant;
  logic            [       DECODERS-1:0]                      page_grant;
  logic            [     DECODER_IW-1:0]                      scan_lane;
  logic            [     DECODER_IW-1:0]                      page_lane;
  logic            [     DECODER_IW-1:0]                      last_scan_lane_r;
  logic            [     DECODER_IW-1:0]                      last_page_lane_r;
  logic                                                       scan_res_valid;
  logic                                                       scan_res_ready;
  verdict_t                                                   scan_res;
  logic                                                       page_res_valid;
  logic                                                       page_res_ready;
  verdict_t                                                   page_res;

  // shared chain links, one set for each seal bank
  links_t          [                1:0]                      links_r;
  logic                                                       seal_bank;
  logic            [     RETRY_LEVELS:1][       OFFSET_W-1:0] retry_offset;
  logic            [       DECODERS-1:0]                      link_count_we;
  logic            [       DECODERS-1:0][   LINK_COUNT_W-1:0] link_count;
  logic            [       DECODERS-1:0]                      link_we;
  logic            [       DECODERS-1:0][        LINK_IW-1:0] link_index;
  logic            [       DECODERS-1:0][          SEQ_W-1:0] link_first;
  logic            [       DECODERS-1:0][          GEN_W-1:0] link_generation;

  // seal records
  logic            [       DECODERS-1:0]                      lane_crc_we;
  logic            [       DECODERS-1:0][     CRC_ADDR_W-1:0] lane_crc_addr;
  logic            [       DECODERS-1:0][         BEAT_W-1:0] lane_crc_data;
  logic            [       DECODERS-1:0]                      lane_unplaced_we;
  logic            [       DECODERS-1:0][UNPLACED_ADDR_W-1:0] lane_unplaced_addr;
  logic            [       DECODERS-1:0][         BEAT_W-1:0] lane_unplaced_data;
  logic                                                       crc_we;
  logic            [     CRC_ADDR_W-1:0]                      crc_addr;
  logic            [         BEAT_W-1:0]                      crc_data;
  logic                                                       unplaced_we;
  logic            [UNPLACED_ADDR_W-1:0]                      unplaced_addr;
  logic            [         BEAT_W-1:0]                      unplaced_data;

  // wants and page verdicts
  logic                                                       want;
  logic            [        PLACE_W-1:0]                      want_place;
  logic            [          SEQ_W-1:0]                      want_seq;
  logic            [                2:0]                      want_type;
  logic                                                       want_earlier;
  position_t                                                  want_position;
  flash_addr_t                                                want_addr;
  logic                                                       page_done;
  logic                                                       page_retry;
  logic            [        PLACE_W-1:0]                      page_done_place;
  logic                                                       page_retried;
  logic                                                       page_recovered;
  position_t                                                  page_position;
  flash_addr_t                                                page_addr;
  logic            [        PLACE_W-1:0]                      query_place;
  logic            [        LEVEL_W-1:0]                      query_level;
  logic                                                       query_first;
  logic                                                       query_last;
  logic                                                       fetch_empty;
  logic                                                       fetch_idle;
  logic                                                       page_found;
  logic                                                       page_conflict;
  logic            [                4:0]                      page_chunk_fails;
  logic                                                       fetch_clear;
  logic                                                       crc_read;
  logic            [          SEQ_W-1:0]                      crc_seq;
  logic            [               31:0]                      page_crc;
  logic                                                       page_read;
  logic                                                       page_write;
  logic            [          SEQ_W-1:0]                      page_seq;
  manifest_entry_t                                            page_entry_write;
  manifest_entry_t                                            page_entry_read;

  // scan list and page table
  logic                                                       list_read;
  logic            [   LIST_INDEX_W-1:0]                      list_index;
  logic                                                       list_grant;
  logic            [         CHAN_W-1:0]                      list_chan;
  logic            [          DIE_W-1:0]                      list_die;
  logic            [        BLOCK_W-1:0]                      list_block;
  logic                                                       clear;
  logic            [          SEQ_W-1:0]                      clear_count;
  logic                                                       clear_busy;
  logic                                                       lookup;
  logic            [          SEQ_W-1:0]                      lookup_seq;
  logic                                                       unplaced;
  logic                                                       record;
  logic            [          SEQ_W-1:0]                      record_seq;
  logic            [                2:0]                      record_type;
  logic                                                       record_earlier;
  flash_addr_t                                                record_addr;
  logic            [        LEVEL_W-1:0]                      record_level;

  // fq drops the reads it has not shown from the cycle of the stop pulse,
  // the cycle after the fault pulse, because the scan's drain starts a cycle
  // later and a command loaded meanwhile would be taken
  assign o_read_drop = drain || i_stop;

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
      .o_rreq_valid      (o_rreq_valid),
      .i_rreq_ready      (i_rreq_ready),
      .o_rreq            (o_rreq),
      .i_read_idle       (i_read_idle),
      .o_retry_offset    (retry_offset),
      .o_seal_bank       (seal_bank),
      .o_gen_min         (gen_min),
      .o_gen_max         (gen_max),
      .o_candidate       (candidate),
      .i_check_idle      (check_idle),
      .i_res_valid       (scan_res_valid),
      .o_res_ready       (scan_res_ready),
      .i_res             (scan_res),
      .o_want            (want),
      .o_want_place      (want_place),
      .o_want_seq        (want_seq),
      .o_want_type       (want_type),
      .o_want_earlier    (want_earlier),
      .o_want_position   (want_position),
      .o_want_addr       (want_addr),
      .i_page_done       (page_done),
      .i_page_retry      (page_retry),
      .i_page_done_place (page_done_place),
      .i_fetch_empty     (fetch_empty),
      .i_fetch_idle      (fetch_idle),
      .i_page_found      (page_found),
      .i_page_conflict   (page_conflict),
      .i_page_chunk_fails(page_chunk_fails),
      .i_page_retried    (page_retried),
      .i_page_recovered  (page_recovered),
      .i_page_position   (page_position),
      .i_page_addr       (page_addr),
      .o_fetch_clear     (fetch_clear),
      .i_query_place     (query_place),
      .o_query_level     (query_level),
      .o_query_first     (query_first),
      .o_query_last      (query_last),
      .o_list_read       (list_read),
      .o_list_index      (list_index),
      .i_list_grant      (list_grant),
      .i_list_chan       (list_chan),
      .i_list_die        (list_die),
      .i_list_block      (list_block),
      .o_clear           (clear),
      .o_clear_count     (clear_count),
      .i_clear_busy      (clear_busy),
      .o_record          (record),
      .o_record_seq      (record_seq),
      .o_record_type     (record_type),
      .o_record_earlier  (record_earlier),
      .o_record_addr     (record_addr),
      .o_record_level    (record_level),
      .o_lookup          (lookup),
      .o_lookup_seq      (lookup_seq),
      .i_unplaced        (unplaced),
      .o_status          (o_status),
      .o_generation      (o_generation),
      .o_pages           (o_pages),
      .o_counters        (o_counters),
      .o_events          (o_events),
      .o_newest_gen      (o_newest_gen),
      .o_retry_fail_addr (o_retry_fail_addr),
      .o_retry_fail_kind (o_retry_fail_kind)
  );

  psb_resume_fetch u_fetch (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_clear           (fetch_clear),
      .i_drain           (drain),
      .i_want            (want),
      .i_want_place      (want_place),
      .i_want_seq        (want_seq),
      .i_want_type       (want_type),
      .i_want_earlier    (want_earlier),
      .i_want_position   (want_position),
      .i_want_addr       (want_addr),
      .i_rreq_valid      (o_rreq_valid),
      .i_rreq_ready      (i_rreq_ready),
      .i_rreq            (o_rreq),
      .i_res_valid       (page_res_valid),
      .o_res_ready       (page_res_ready),
      .i_res             (page_res),
      .o_query_place     (query_place),
      .i_query_level     (query_level),
      .i_query_first     (query_first),
      .i_query_last      (query_last),
      .o_page_done       (page_done),
      .o_page_retry      (page_retry),
      .o_page_done_place (page_done_place),
      .o_empty           (fetch_empty),
      .o_idle            (fetch_idle),
      .o_page_found      (page_found),
      .o_page_conflict   (page_conflict),
      .o_page_chunk_fails(page_chunk_fails),
      .o_page_retried    (page_retried),
      .o_page_recovered  (page_recovered),
      .o_page_position   (page_position),
      .o_page_addr       (page_addr),
      .o_crc_read        (crc_read),
      .o_crc_seq         (crc_seq),
      .i_crc             (page_crc),
      .o_page_read       (page_read),
      .o_page_write      (page_write),
      .o_page_seq        (page_seq),
      .o_page_entry      (page_entry_write),
      .i_page_entry      (page_entry_read)
  );

  // One checker per decoder
  for (genvar lane = 0; lane < DECODERS; lane++) begin : g_lane
    psb_resume_check #(
        .MAX_PAGES(MAX_PAGES)
    ) u_check (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_kind_valid     (i_kind_valid[lane]),
        .o_kind_ready     (o_kind_ready[lane]),
        .i_kind           (i_kind[lane]),
        .i_gen_min        (gen_min),
        .i_gen_max        (gen_max),
        .i_candidate      (candidate),
        .i_links          (links_r[seal_bank]),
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

    assign scan_request[lane] = lane_valid[lane] && lane_res[lane].kind != RK_PAGE;
    assign page_request[lane] = lane_valid[lane] && lane_res[lane].kind == RK_PAGE;
    assign scan_grant[lane] = scan_request[lane] && scan_lane == DECODER_IW'(lane);
    assign page_grant[lane] = page_request[lane] && page_lane == DECODER_IW'(lane);
    assign lane_ready[lane] = (scan_grant[lane] && scan_res_ready) ||
        (page_grant[lane] && page_res_ready);
  end

  assign check_idle = &lane_idle;

  // Verdict streams. A lane that loses holds its verdict for the next cycle.
  assign scan_lane = next_lane(scan_request, last_scan_lane_r);
  assign page_lane = next_lane(page_request, last_page_lane_r);
  assign scan_res_valid = scan_request != '0;
  assign page_res_valid = page_request != '0;
  assign scan_res = lane_res[scan_lane];
  assign page_res = lane_res[page_lane];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_scan_lane_r <= '0;
      last_page_lane_r <= '0;
    end else begin
      if (scan_res_valid && scan_res_ready) last_scan_lane_r <= scan_lane;
      if (page_res_valid && page_res_ready) last_page_lane_r <= page_lane;
    end
  end

  // Seal writes, from the one checker reading a seal copy
  always_comb begin
    crc_we        = 1'b0;
    crc_addr      = lane_crc_addr[0];
    crc_data      = lane_crc_data[0];
    unplaced_we   = 1'b0;
    unplaced_addr = lane_unplaced_addr[0];
    unplaced_data = lane_unplaced_data[0];
    for (int lane = 0; lane < DECODERS; lane++) begin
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

  // Links of the last seal read into each bank
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < DECODERS; lane++) begin
      if (link_count_we[lane]) begin
        links_r[seal_bank].count <= link_count[lane];
      end
      if (link_we[lane]) begin
        links_r[seal_bank].first[link_index[lane]]      <= link_first[lane];
        links_r[seal_bank].generation[link_index[lane]] <= link_generation[lane];
      end
    end
  end

  psb_resume_table #(
      .MAX_PAGES(MAX_PAGES)
  ) u_table (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_busy          (o_busy),
      .i_pages         (o_pages),
      .i_retry_offset  (retry_offset),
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
      .i_seal_bank     (seal_bank),
      .i_crc_we        (crc_we),
      .i_crc_addr      (crc_addr),
      .i_crc_data      (crc_data),
      .i_unplaced_we   (unplaced_we),
      .i_unplaced_addr (unplaced_addr),
      .i_unplaced_data (unplaced_data),
      .i_clear         (clear),
      .i_clear_count   (clear_count),
      .o_clear_busy    (clear_busy),
      .i_record        (record),
      .i_record_seq    (record_seq),
      .i_record_type   (record_type),
      .i_record_earlier(record_earlier),
      .i_record_addr   (record_addr),
      .i_record_level  (record_level),
      .i_lookup        (lookup),
      .i_lookup_seq    (lookup_seq),
      .o_unplaced      (unplaced),
      .i_crc_read      (crc_read),
      .i_crc_seq       (crc_seq),
      .o_crc           (page_crc),
      .i_page_read     (page_read),
      .i_page_write    (page_write),
      .i_page_seq      (page_seq),
      .i_page_entry    (page_entry_write),
      .o_page_entry    (page_entry_read)
  );

`ifndef SYNTHESIS
  property p_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_rreq_valid && (o_msg_ready == '0) && !o_win_ready &&
        !o_win_rvalid;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else $error("psb_resume handshake output high in reset");

  // every read asked for is back and checked before the scan reports
  property p_done_when_empty;
    @(posedge i_clk) disable iff (!i_rst_n) o_done |-> check_idle && i_read_idle &&
        !o_rreq_valid && fetch_empty;
  endproperty
  a_done_when_empty :
  assert property (p_done_when_empty)
  else $error("psb_resume done with reads still in flight");

  property p_events_own;
    @(posedge i_clk) disable iff (!i_rst_n)
        (o_events & ~((EVENTS'(1) << EV_RESUME_DONE) | (EVENTS'(1) << EV_RESUME_STOPPED) |
        (EVENTS'(1) << EV_RETRY_FAIL))) == '0;
  endproperty
  a_events_own :
  assert property (p_events_own)
  else $error("psb_resume drove an event bit it does not own");

  // each verdict goes to exactly one of the scan and fetch, one a stream
  property p_verdict_routed;
    @(posedge i_clk) disable iff (!i_rst_n) (scan_grant & page_grant) == '0 &&
        (lane_valid & ~(scan_request ^ page_request)) == '0 && $onehot0(
        scan_grant
    ) && $onehot0(
        page_grant
    ) && (scan_res_valid -> scan_grant != '0) && (page_res_valid -> page_grant != '0) &&
        (lane_ready & ~(scan_grant | page_grant)) == '0;
  endproperty
  a_verdict_routed :
  assert property (p_verdict_routed)
  else $error("psb_resume verdict routed to neither or both of scan and fetch");

  // one seal copy in flight, so one writer of the seal records
  property p_one_seal_writer;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        lane_crc_we | lane_unplaced_we | link_we | link_count_we
    );
  endproperty
  a_one_seal_writer :
  assert property (p_one_seal_writer)
  else $error("psb_resume seal writes from two decoders at once");

  for (genvar lane = 0; lane < DECODERS; lane++) begin : g_sva_lane
    a_verdict_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        lane_valid[lane] && !lane_ready[lane] |=> lane_valid[lane] && $stable(
        lane_res[lane]
    ))
    else $error("psb_resume verdict of decoder %0d dropped while waiting", lane);
  end

  // two page verdicts of one sequence number waiting together
  c_page_verdicts_same_seq :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      page_request
  ) > 1 && lane_res[0].seq == lane_res[DECODERS-1].seq);

  c_scan_and_fetch_verdicts :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      scan_res_valid && scan_res_ready && page_res_valid && page_res_ready);

  c_scan_verdict_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $countones(scan_request) > 1);
`endif

endmodule
