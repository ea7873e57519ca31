// Resume engine. At power-up firmware starts a scan of the dump area, and we
// read trailers and pages through fq and the decoders, choose the newest
// generation whose seal and pages all check out (or the one below it) and
// leave its manifest in the scan window. The sequencer, the receive-side
// checker and the memories sit in their own modules.
module psb_resume
  import psb_pkg::*;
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

    // reads through fq
    output logic      o_rreq_valid,
    input  logic      i_rreq_ready,
    output read_req_t o_rreq,
    input  logic      i_read_idle,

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
  localparam int LIST_INDEX_W = 8;

  // sequencer to checker
  logic                              drain;
  logic                              issue;
  logic                              issue_full;
  logic                              issue_seal;
  logic        [          GEN_W-1:0] gen_min;
  logic        [          GEN_W-1:0] gen_max;
  logic        [          GEN_W-1:0] candidate;
  logic                              check_idle;

  // verdicts
  logic                              res_valid;
  logic                              res_erased;
  logic                              res_trailer_fail;
  logic                              res_header_ok;
  logic                              res_range_ok;
  logic        [          GEN_W-1:0] res_generation;
  logic        [          SEQ_W-1:0] res_seq;
  logic        [                7:0] res_type;
  logic        [                4:0] res_chunk_fails;
  logic                              res_crc_match;
  logic        [               31:0] res_crc;
  logic                              res_seal_ok;
  logic        [          SEQ_W-1:0] res_pages;
  logic        [      SEQ_CNT_W-1:0] res_unplaced;
  logic                              res_link_match;
  logic                              res_link_earlier;

  // seal records
  logic                              crc_we;
  logic        [     CRC_ADDR_W-1:0] crc_addr;
  logic        [         BEAT_W-1:0] crc_data;
  logic                              unplaced_we;
  logic        [UNPLACED_ADDR_W-1:0] unplaced_addr;
  logic        [         BEAT_W-1:0] unplaced_data;

  // scan list and page table
  logic                              list_read;
  logic        [   LIST_INDEX_W-1:0] list_index;
  logic                              list_grant;
  logic        [         CHAN_W-1:0] list_chan;
  logic        [          DIE_W-1:0] list_die;
  logic        [        BLOCK_W-1:0] list_block;
  logic                              clear;
  logic        [          SEQ_W-1:0] clear_count;
  logic                              clear_busy;
  logic                              lookup;
  logic        [          SEQ_W-1:0] lookup_seq;
  logic                              found;
  logic                              unplaced;
  logic        [               31:0] expected_crc;
  logic                              record;
  logic        [          SEQ_W-1:0] record_seq;
  logic        [                2:0] record_type;
  logic                              record_earlier;
  flash_addr_t                       record_addr;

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
      .o_issue           (issue),
      .o_issue_full      (issue_full),
      .o_issue_seal      (issue_seal),
      .o_gen_min         (gen_min),
      .o_gen_max         (gen_max),
      .o_candidate       (candidate),
      .i_check_idle      (check_idle),
      .i_res_valid       (res_valid),
      .i_res_erased      (res_erased),
      .i_res_trailer_fail(res_trailer_fail),
      .i_res_header_ok   (res_header_ok),
      .i_res_range_ok    (res_range_ok),
      .i_res_generation  (res_generation),
      .i_res_seq         (res_seq),
      .i_res_type        (res_type),
      .i_res_chunk_fails (res_chunk_fails),
      .i_res_crc_match   (res_crc_match),
      .i_res_crc         (res_crc),
      .i_res_seal_ok     (res_seal_ok),
      .i_res_pages       (res_pages),
      .i_res_unplaced    (res_unplaced),
      .i_res_link_match  (res_link_match),
      .i_res_link_earlier(res_link_earlier),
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
      .i_expected_crc    (expected_crc),
      .o_record          (record),
      .o_record_seq      (record_seq),
      .o_record_type     (record_type),
      .o_record_earlier  (record_earlier),
      .o_record_addr     (record_addr),
      .o_status          (o_status),
      .o_generation      (o_generation),
      .o_pages           (o_pages),
      .o_counters        (o_counters),
      .o_events          (o_events),
      .o_newest_gen      (o_newest_gen)
  );

  psb_resume_check #(
      .DECODERS (DECODERS),
      .MAX_PAGES(MAX_PAGES)
  ) u_check (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_issue           (issue),
      .i_issue_full      (issue_full),
      .i_issue_seal      (issue_seal),
      .i_drain           (drain),
      .i_gen_min         (gen_min),
      .i_gen_max         (gen_max),
      .i_candidate       (candidate),
      .i_msg_valid       (i_msg_valid),
      .o_msg_ready       (o_msg_ready),
      .i_msg_data        (i_msg_data),
      .i_msg_last        (i_msg_last),
      .i_msg_fail        (i_msg_fail),
      .i_msg_nerr        (i_msg_nerr),
      .o_idle            (check_idle),
      .o_res_valid       (res_valid),
      .o_res_erased      (res_erased),
      .o_res_trailer_fail(res_trailer_fail),
      .o_res_header_ok   (res_header_ok),
      .o_res_range_ok    (res_range_ok),
      .o_res_generation  (res_generation),
      .o_res_seq         (res_seq),
      .o_res_type        (res_type),
      .o_res_chunk_fails (res_chunk_fails),
      .o_res_crc_match   (res_crc_match),
      .o_res_crc         (res_crc),
      .o_res_seal_ok     (res_seal_ok),
      .o_res_pages       (res_pages),
      .o_res_unplaced    (res_unplaced),
      .o_res_link_match  (res_link_match),
      .o_res_link_earlier(res_link_earlier),
      .o_crc_we          (crc_we),
      .o_crc_addr        (crc_addr),
      .o_crc_data        (crc_data),
      .o_unplaced_we     (unplaced_we),
      .o_unplaced_addr   (unplaced_addr),
      .o_unplaced_data   (unplaced_data)
  );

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
    @(posedge i_clk) !i_rst_n |-> !o_rreq_valid && (o_msg_ready == '0) && !o_win_ready &&
        !o_win_rvalid;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else $error("psb_resume handshake output high in reset");

  // every codeword asked for is back before the scan reports
  property p_done_when_empty;
    @(posedge i_clk) disable iff (!i_rst_n) o_done |-> check_idle && !o_rreq_valid;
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
`endif

endmodule
