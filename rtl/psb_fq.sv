// Flash queue. Page jobs from ckpt are placed on idle dies from the block
// pool, streamed through an encoder lane to their channel and retargeted on
// a program failure. Each channel has one command slot shared by programs
// and the resume read path, and one status port that a rotating pointer
// samples. The pool lists sit behind the register window.
module psb_fq #(
    parameter int CHANNELS  = 16,
    parameter int DIES      = 4,
    parameter int LANES     = 2,
    parameter int DECODERS  = 2,
    parameter int MAX_PAGES = 2304,
    parameter int ENTRIES   = 8192
) (
    input logic i_clk,
    input logic i_rst_n,
    input psb_pkg::cfg_t i_cfg,
    input psb_pkg::mode_e i_mode,

    // ckpt
    input  logic                                         i_job_valid,
    output logic                                         o_job_ready,
    input  psb_pkg::page_job_t                           i_job,
    output logic                                         o_done_valid,
    input  logic                                         i_done_ready,
    output psb_pkg::page_done_t                          o_done,
    output logic                [psb_pkg::SEQ_CNT_W-1:0] o_free_pages,
    output logic                                         o_idle,
    output logic                                         o_pool_ok,
    output logic                                         o_pool_settled,

    // lanes and rdma
    output logic               [LANES-1:0]                      o_lane_job_valid,
    input  logic               [LANES-1:0]                      i_lane_job_ready,
    output psb_pkg::page_hdr_t [LANES-1:0]                      o_lane_job_hdr,
    output logic               [LANES-1:0]                      o_rd_job_valid,
    input  logic               [LANES-1:0]                      i_rd_job_ready,
    output psb_pkg::read_job_t [LANES-1:0]                      o_rd_job,
    input  logic               [LANES-1:0]                      i_lane_pg_valid,
    output logic               [LANES-1:0]                      o_lane_pg_ready,
    input  logic               [LANES-1:0][psb_pkg::BEAT_W-1:0] i_lane_pg_data,
    input  logic               [LANES-1:0]                      i_lane_pg_last,
    input  logic               [LANES-1:0][               31:0] i_lane_pg_crc,
    input  logic               [LANES-1:0][ psb_pkg::SLOTS-1:0] i_lane_pg_poison,

    // flash channels
    output logic                [CHANNELS-1:0]                      o_fc_cmd_valid,
    input  logic                [CHANNELS-1:0]                      i_fc_cmd_ready,
    output psb_pkg::flash_cmd_t [CHANNELS-1:0]                      o_fc_cmd,
    input  logic                [CHANNELS-1:0]                      i_fc_sts_valid,
    output logic                [CHANNELS-1:0]                      o_fc_sts_ready,
    input  psb_pkg::flash_sts_t [CHANNELS-1:0]                      i_fc_sts,
    output logic                [CHANNELS-1:0]                      o_fw_tvalid,
    input  logic                [CHANNELS-1:0]                      i_fw_tready,
    output logic                [CHANNELS-1:0][psb_pkg::BEAT_W-1:0] o_fw_tdata,
    output logic                [CHANNELS-1:0]                      o_fw_tlast,
    input  logic                [CHANNELS-1:0]                      i_fr_tvalid,
    output logic                [CHANNELS-1:0]                      o_fr_tready,
    input  logic                [CHANNELS-1:0][psb_pkg::BEAT_W-1:0] i_fr_tdata,
    input  logic                [CHANNELS-1:0]                      i_fr_tlast,

    // resume reads and decoders
    input  logic                                                   i_rreq_valid,
    output logic                                                   o_rreq_ready,
    input  psb_pkg::read_req_t                                     i_rreq,
    input  logic                                                   i_read_drop,
    output logic                                                   o_read_idle,
    output logic               [DECODERS-1:0]                      o_dec_cw_valid,
    input  logic               [DECODERS-1:0]                      i_dec_cw_ready,
    output logic               [DECODERS-1:0][psb_pkg::BEAT_W-1:0] o_dec_cw_data,
    output logic               [DECODERS-1:0]                      o_dec_cw_last,
    output logic               [DECODERS-1:0]                      o_dec_cw_short,
    output logic               [DECODERS-1:0]                      o_dec_kind_valid,
    input  logic               [DECODERS-1:0]                      i_dec_kind_ready,
    output psb_pkg::read_tag_t [DECODERS-1:0]                      o_dec_kind,

    // pool window
    input  logic                           i_win_valid,
    output logic                           o_win_ready,
    input  logic                           i_win_write,
    input  logic [psb_pkg::APB_ADDR_W-1:0] i_win_addr,
    input  logic [psb_pkg::APB_DATA_W-1:0] i_win_wdata,
    output logic                           o_win_rvalid,
    output logic [psb_pkg::APB_DATA_W-1:0] o_win_rdata,

    output logic [psb_pkg::EVENTS-1:0] o_events
);

  import psb_pkg::*;
  import psb_fq_pkg::*;

  localparam int DIE_SLOTS = CHANNELS * MAX_DIES;
  localparam int CHAN_IW = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;
  localparam int SLOT_AW = $clog2(DIE_SLOTS);
  localparam int TAG_PAGES = ENTRIES / TAG_ENTRIES_PER_PAGE;

  logic                                            run_r;

  // pool
  logic                                            fetch_valid;
  logic                                            fetch_ready;
  logic       [  DIE_SLOT_W-1:0]                   fetch_slot;
  logic       [ POOL_LIST_W-1:0]                   fetch_index;
  logic       [     BLOCK_W-1:0]                   fetch_block;
  logic       [   DIE_SLOTS-1:0][POOL_COUNT_W-1:0] pool_count;
  logic                                            pool_count_write;
  reserve_t   [    RESERVES-1:0]                   pool_reserve;
  logic       [POOL_PAGES_W-1:0]                   pool_pages;

  // placement and routing
  logic       [       LANES-1:0]                   route_valid;
  logic       [       LANES-1:0]                   route_ready;
  route_t                                          route;
  logic       [       LANES-1:0][    CHANNELS-1:0] route_free;
  logic       [       LANES-1:0][    CHANNELS-1:0] chan_ok;
  logic                                            prog_next;
  logic                                            prog_valid;
  logic       [      CHAN_W-1:0]                   prog_chan;
  flash_cmd_t                                      prog_cmd;
  logic       [    CHANNELS-1:0]                   prog_taken;
  logic       [       LANES-1:0]                   page_end;
  logic       [       LANES-1:0][  DIE_SLOT_W-1:0] page_end_slot;
  logic       [       LANES-1:0][            31:0] page_end_crc;
  logic       [       LANES-1:0][       SLOTS-1:0] page_end_poison;
  logic                                            prog_fail;
  logic                                            die_retired;

  // reads
  logic                                            rcmd_valid;
  logic                                            rcmd_ready;
  logic       [      CHAN_W-1:0]                   rcmd_chan;
  flash_cmd_t                                      rcmd;

  // command slots and statuses
  logic       [    CHANNELS-1:0]                   cmd_valid_r;
  flash_cmd_t [    CHANNELS-1:0]                   cmd_r;
  logic       [     CHAN_IW-1:0]                   sts_ptr_r;
  logic                                            sts_hold_valid_r;
  flash_sts_t                                      sts_hold_r;
  logic                                            sts_is_read;
  logic       [     SLOT_AW-1:0]                   sts_slot;
  logic                                            prog_sts_ready;
  logic                                            read_sts_ready;
  logic                                            sts_release;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) run_r <= 1'b0;
    else run_r <= 1'b1;
  end

  psb_fq_pool #(
      .CHANNELS (CHANNELS),
      .DIES     (DIES),
      .TAG_PAGES(TAG_PAGES)
  ) u_pool (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_win_valid   (i_win_valid),
      .o_win_ready   (o_win_ready),
      .i_win_write   (i_win_write),
      .i_win_addr    (i_win_addr),
      .i_win_wdata   (i_win_wdata),
      .o_win_rvalid  (o_win_rvalid),
      .o_win_rdata   (o_win_rdata),
      .i_fetch_valid (fetch_valid),
      .o_fetch_ready (fetch_ready),
      .i_fetch_slot  (fetch_slot),
      .i_fetch_index (fetch_index),
      .o_fetch_block (fetch_block),
      .o_count       (pool_count),
      .o_count_write (pool_count_write),
      .o_reserve     (pool_reserve),
      .o_pool_pages  (pool_pages),
      .o_pool_ok     (o_pool_ok),
      .o_pool_settled(o_pool_settled)
  );

  psb_fq_place #(
      .CHANNELS(CHANNELS),
      .DIES    (DIES),
      .LANES   (LANES)
  ) u_place (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (i_cfg),
      .i_mode           (i_mode),
      .i_job_valid      (i_job_valid),
      .o_job_ready      (o_job_ready),
      .i_job            (i_job),
      .o_done_valid     (o_done_valid),
      .i_done_ready     (i_done_ready),
      .o_done           (o_done),
      .o_free_pages     (o_free_pages),
      .o_idle           (o_idle),
      .o_fetch_valid    (fetch_valid),
      .i_fetch_ready    (fetch_ready),
      .o_fetch_slot     (fetch_slot),
      .o_fetch_index    (fetch_index),
      .i_fetch_block    (fetch_block),
      .i_count          (pool_count),
      .i_count_write    (pool_count_write),
      .i_reserve        (pool_reserve),
      .i_pool_pages     (pool_pages),
      .o_lane_job_valid (o_lane_job_valid),
      .i_lane_job_ready (i_lane_job_ready),
      .o_lane_job_hdr   (o_lane_job_hdr),
      .o_rd_job_valid   (o_rd_job_valid),
      .i_rd_job_ready   (i_rd_job_ready),
      .o_rd_job         (o_rd_job),
      .o_route_valid    (route_valid),
      .i_route_ready    (route_ready),
      .o_route          (route),
      .i_chan_ok        (chan_ok),
      .o_prog_next      (prog_next),
      .o_prog_valid     (prog_valid),
      .o_prog_chan      (prog_chan),
      .o_prog_cmd       (prog_cmd),
      .i_page_end       (page_end),
      .i_page_end_slot  (page_end_slot),
      .i_page_end_crc   (page_end_crc),
      .i_page_end_poison(page_end_poison),
      .i_sts_valid      (sts_hold_valid_r && !sts_is_read),
      .o_sts_ready      (prog_sts_ready),
      .i_sts_slot       (sts_slot),
      .i_sts_fail       (sts_hold_r.fail),
      .o_prog_fail      (prog_fail),
      .o_die_retired    (die_retired)
  );

  psb_fq_route #(
      .CHANNELS(CHANNELS),
      .LANES   (LANES)
  ) u_route (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_lane_pg_valid  (i_lane_pg_valid),
      .o_lane_pg_ready  (o_lane_pg_ready),
      .i_lane_pg_data   (i_lane_pg_data),
      .i_lane_pg_last   (i_lane_pg_last),
      .i_lane_pg_crc    (i_lane_pg_crc),
      .i_lane_pg_poison (i_lane_pg_poison),
      .i_route_valid    (route_valid),
      .o_route_ready    (route_ready),
      .i_route          (route),
      .i_prog_taken     (prog_taken),
      .o_fw_tvalid      (o_fw_tvalid),
      .i_fw_tready      (i_fw_tready),
      .o_fw_tdata       (o_fw_tdata),
      .o_fw_tlast       (o_fw_tlast),
      .o_chan_free      (route_free),
      .o_page_end       (page_end),
      .o_page_end_slot  (page_end_slot),
      .o_page_end_crc   (page_end_crc),
      .o_page_end_poison(page_end_poison)
  );

  psb_fq_read #(
      .CHANNELS(CHANNELS),
      .DECODERS(DECODERS)
  ) u_read (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rreq_valid    (i_rreq_valid),
      .o_rreq_ready    (o_rreq_ready),
      .i_rreq          (i_rreq),
      .i_read_drop     (i_read_drop),
      .o_rcmd_valid    (rcmd_valid),
      .i_rcmd_ready    (rcmd_ready),
      .o_rcmd_chan     (rcmd_chan),
      .o_rcmd          (rcmd),
      .i_sts_valid     (sts_hold_valid_r && sts_is_read),
      .o_sts_ready     (read_sts_ready),
      .i_sts_slot      (sts_slot),
      .i_fr_tvalid     (i_fr_tvalid),
      .o_fr_tready     (o_fr_tready),
      .i_fr_tdata      (i_fr_tdata),
      .i_fr_tlast      (i_fr_tlast),
      .o_dec_cw_valid  (o_dec_cw_valid),
      .i_dec_cw_ready  (i_dec_cw_ready),
      .o_dec_cw_data   (o_dec_cw_data),
      .o_dec_cw_last   (o_dec_cw_last),
      .o_dec_cw_short  (o_dec_cw_short),
      .o_dec_kind_valid(o_dec_kind_valid),
      .i_dec_kind_ready(i_dec_kind_ready),
      .o_dec_kind      (o_dec_kind),
      .o_read_idle     (o_read_idle)
  );

  // Command slots, programs first. A read also waits while o_prog_next is
  // high, because placement checks the channel from a copy one cycle old.
  assign rcmd_ready = run_r && !cmd_valid_r[CHAN_IW'(rcmd_chan)] &&
      !(prog_valid && prog_chan == rcmd_chan) && !prog_next;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_valid_r <= '0;
    end else begin
      for (int chan = 0; chan < CHANNELS; chan++) begin
        if (prog_valid && 32'(prog_chan) == chan) begin
          cmd_valid_r[chan] <= 1'b1;
        end else if (rcmd_valid && rcmd_ready && 32'(rcmd_chan) == chan) begin
          cmd_valid_r[chan] <= 1'b1;
        end else if (i_fc_cmd_ready[chan]) begin
          cmd_valid_r[chan] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int chan = 0; chan < CHANNELS; chan++) begin
      if (prog_valid && 32'(prog_chan) == chan) begin
        cmd_r[chan] <= prog_cmd;
      end else if (rcmd_valid && rcmd_ready && 32'(rcmd_chan) == chan) begin
        cmd_r[chan] <= rcmd;
      end
    end
  end

  // The command valids and status readies are gated with the reset, so they
  // are low in the first reset cycle too, before their flops clear.
  assign o_fc_cmd_valid = {CHANNELS{i_rst_n}} & cmd_valid_r;
  assign o_fc_cmd = cmd_r;

  always_comb begin
    for (int chan = 0; chan < CHANNELS; chan++) begin
      prog_taken[chan] = cmd_valid_r[chan] && i_fc_cmd_ready[chan] && cmd_r[chan].op == FOP_PROGRAM;
      for (int lane = 0; lane < LANES; lane++) begin
        chan_ok[lane][chan] = route_free[lane][chan] && !cmd_valid_r[chan];
      end
    end
  end

  // Statuses are rare, one per operation, so a pointer that visits one
  // channel a cycle is enough and keeps every ready a flop.
  assign sts_is_read = sts_hold_r.tag[TAG_READ_BIT];
  assign sts_slot = sts_hold_r.tag[SLOT_AW-1:0];
  assign sts_release = sts_hold_valid_r && (sts_is_read ? read_sts_ready : prog_sts_ready);

  always_comb begin
    o_fc_sts_ready = '0;
    o_fc_sts_ready[sts_ptr_r] = i_rst_n && run_r && !sts_hold_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sts_ptr_r        <= '0;
      sts_hold_valid_r <= 1'b0;
    end else begin
      sts_ptr_r <= (32'(sts_ptr_r) == CHANNELS - 1) ? '0 : sts_ptr_r + 1'b1;
      if (i_fc_sts_valid[sts_ptr_r] && o_fc_sts_ready[sts_ptr_r]) begin
        sts_hold_valid_r <= 1'b1;
      end else if (sts_release) begin
        sts_hold_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fc_sts_valid[sts_ptr_r] && o_fc_sts_ready[sts_ptr_r]) sts_hold_r <= i_fc_sts[sts_ptr_r];
  end

  always_comb begin
    o_events                 = '0;
    o_events[EV_PROG_FAIL]   = prog_fail;
    o_events[EV_DIE_RETIRED] = die_retired;
  end

`ifndef SYNTHESIS
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_fc_cmd_valid == '0 && o_fc_sts_ready == '0)
  else $error("psb_fq channel port active in reset");

  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      prog_valid |-> !cmd_valid_r[CHAN_IW'(prog_chan)])
  else $error("psb_fq program command into a busy slot");

  for (genvar chan = 0; chan < CHANNELS; chan++) begin : g_sva_chan
    a_cmd_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_fc_cmd_valid[chan] && !i_fc_cmd_ready[chan] |=> o_fc_cmd_valid[chan] &&
        $stable(
        o_fc_cmd[chan]
    ))
    else $error("psb_fq command changed while stalled");
  end

  // A channel turns unusable for placement only by taking a program or a read
  for (genvar lane = 0; lane < LANES; lane++) begin : g_sva_lane
    for (genvar chan = 0; chan < CHANNELS; chan++) begin : g_chan
      a_chan_ok_falls :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
          chan_ok[lane][chan]
      ) |-> $past(
          prog_valid && 32'(prog_chan) == chan
      ) || $past(
          rcmd_valid && rcmd_ready && 32'(rcmd_chan) == chan
      ))
      else $error("psb_fq channel %0d lost for lane %0d without a command", chan, lane);
    end
  end

  a_read_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rcmd_valid && rcmd_ready |-> !prog_next)
  else $error("psb_fq read command taken while placement is about to program");

  // A dump page count beyond MAX_PAGES would wrap the sequence numbers
  a_seq_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_valid && o_job_ready |-> 32'(i_job.hdr.seq) < MAX_PAGES)
  else $error("psb_fq job sequence number beyond MAX_PAGES");
`endif

endmodule
