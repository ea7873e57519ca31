// Flash queue testbench with job source, lanes, channels and decoders modelled around it
`timescale 1ns / 1ps

module tb_psb_fq #(
    parameter int CHANNELS  = 8,
    parameter int DIES      = 4,
    parameter int LANES     = 1,
    parameter int DECODERS  = 1,
    parameter int MAX_PAGES = 768,
    parameter int ENTRIES   = 2048
);
  import psb_pkg::*;
  import psb_fq_tb_pkg::*;

  localparam int RESERVES = 4;
  localparam int POOL_DEPTH = 16;
  localparam int WIN_COUNT_BASE = 1024;
  localparam int WIN_RESERVE_BASE = 1088;
  localparam int WIN_ANSWER_LIMIT = 4;
  localparam int FREE_SETTLE = 8;
  localparam int IDLE_LAG = 2;
  localparam int POOL_SETTLE = 16;
  localparam int ERROR_PRINT_LIMIT = 12;
  localparam int MAX_CASES = 64;
  localparam int LANE_DEPTH = 2;
  localparam int CMD_DEPTH = 4;
  localparam int DATA_GAP = 4;
  localparam longint WATCHDOG_CYCLES = 40_000_000;
  localparam int TAG_PAGES = ENTRIES / TAG_ENTRIES_PER_PAGE;

  // DUT ports
  logic                                    clk = 1'b0;
  logic                                    rst_n = 1'b0;
  cfg_t                                    cfg;
  mode_e                                   mode = MODE_IDLE;
  logic                                    job_valid = 1'b0;
  logic                                    job_ready;
  page_job_t                               job = '0;
  logic                                    done_valid;
  logic                                    done_ready = 1'b0;
  page_done_t                              done;
  logic       [ SEQ_CNT_W-1:0]             free_pages;
  logic                                    fq_idle;
  logic                                    pool_ok;
  logic                                    pool_settled;
  logic       [     LANES-1:0]             lane_job_valid;
  logic       [     LANES-1:0]             lane_job_ready = '0;
  page_hdr_t  [     LANES-1:0]             lane_job_hdr;
  logic       [     LANES-1:0]             rd_job_valid;
  logic       [     LANES-1:0]             rd_job_ready = '0;
  read_job_t  [     LANES-1:0]             rd_job;
  logic       [     LANES-1:0]             lane_pg_valid = '0;
  logic       [     LANES-1:0]             lane_pg_ready;
  logic       [     LANES-1:0][BEAT_W-1:0] lane_pg_data = '0;
  logic       [     LANES-1:0]             lane_pg_last = '0;
  logic       [     LANES-1:0][      31:0] lane_pg_crc = '0;
  logic       [     LANES-1:0][ SLOTS-1:0] lane_pg_poison = '0;
  logic       [  CHANNELS-1:0]             fc_cmd_valid;
  logic       [  CHANNELS-1:0]             fc_cmd_ready = '0;
  flash_cmd_t [  CHANNELS-1:0]             fc_cmd;
  logic       [  CHANNELS-1:0]             fc_sts_valid = '0;
  logic       [  CHANNELS-1:0]             fc_sts_ready;
  flash_sts_t [  CHANNELS-1:0]             fc_sts = '0;
  logic       [  CHANNELS-1:0]             fw_valid;
  logic       [  CHANNELS-1:0]             fw_ready = '0;
  logic       [  CHANNELS-1:0][BEAT_W-1:0] fw_data;
  logic       [  CHANNELS-1:0]             fw_last;
  logic       [  CHANNELS-1:0]             fr_valid = '0;
  logic       [  CHANNELS-1:0]             fr_ready;
  logic       [  CHANNELS-1:0][BEAT_W-1:0] fr_data = '0;
  logic       [  CHANNELS-1:0]             fr_last = '0;
  logic                                    rreq_valid = 1'b0;
  logic                                    rreq_ready;
  read_req_t                               rreq = '0;
  logic                                    read_drop = 1'b0;
  logic                                    read_idle;
  logic       [  DECODERS-1:0]             dec_valid;
  logic       [  DECODERS-1:0]             dec_ready = '0;
  logic       [  DECODERS-1:0][BEAT_W-1:0] dec_data;
  logic       [  DECODERS-1:0]             dec_last;
  logic       [  DECODERS-1:0]             dec_short;
  logic       [  DECODERS-1:0]             dec_kind_valid;
  logic       [  DECODERS-1:0]             dec_kind_ready = '0;
  read_tag_t  [  DECODERS-1:0]             dec_kind;
  logic                                    win_valid = 1'b0;
  logic                                    win_ready;
  logic                                    win_write = 1'b0;
  logic       [APB_ADDR_W-1:0]             win_addr = '0;
  logic       [APB_DATA_W-1:0]             win_wdata = '0;
  logic                                    win_rvalid;
  logic       [APB_DATA_W-1:0]             win_rdata;
  logic       [    EVENTS-1:0]             events;

  always #5 clk = ~clk;

  psb_fq #(
      .CHANNELS (CHANNELS),
      .DIES     (DIES),
      .LANES    (LANES),
      .DECODERS (DECODERS),
      .MAX_PAGES(MAX_PAGES),
      .ENTRIES  (ENTRIES)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_mode          (mode),
      .i_job_valid     (job_valid),
      .o_job_ready     (job_ready),
      .i_job           (job),
      .o_done_valid    (done_valid),
      .i_done_ready    (done_ready),
      .o_done          (done),
      .o_free_pages    (free_pages),
      .o_idle          (fq_idle),
      .o_pool_ok       (pool_ok),
      .o_pool_settled  (pool_settled),
      .o_lane_job_valid(lane_job_valid),
      .i_lane_job_ready(lane_job_ready),
      .o_lane_job_hdr  (lane_job_hdr),
      .o_rd_job_valid  (rd_job_valid),
      .i_rd_job_ready  (rd_job_ready),
      .o_rd_job        (rd_job),
      .i_lane_pg_valid (lane_pg_valid),
      .o_lane_pg_ready (lane_pg_ready),
      .i_lane_pg_data  (lane_pg_data),
      .i_lane_pg_last  (lane_pg_last),
      .i_lane_pg_crc   (lane_pg_crc),
      .i_lane_pg_poison(lane_pg_poison),
      .o_fc_cmd_valid  (fc_cmd_valid),
      .i_fc_cmd_ready  (fc_cmd_ready),
      .o_fc_cmd        (fc_cmd),
      .i_fc_sts_valid  (fc_sts_valid),
      .o_fc_sts_ready  (fc_sts_ready),
      .i_fc_sts        (fc_sts),
      .o_fw_tvalid     (fw_valid),
      .i_fw_tready     (fw_ready),
      .o_fw_tdata      (fw_data),
      .o_fw_tlast      (fw_last),
      .i_fr_tvalid     (fr_valid),
      .o_fr_tready     (fr_ready),
      .i_fr_tdata      (fr_data),
      .i_fr_tlast      (fr_last),
      .i_rreq_valid    (rreq_valid),
      .o_rreq_ready    (rreq_ready),
      .i_rreq          (rreq),
      .i_read_drop     (read_drop),
      .o_read_idle     (read_idle),
      .o_dec_cw_valid  (dec_valid),
      .i_dec_cw_ready  (dec_ready),
      .o_dec_cw_data   (dec_data),
      .o_dec_cw_last   (dec_last),
      .o_dec_cw_short  (dec_short),
      .o_dec_kind_valid(dec_kind_valid),
      .i_dec_kind_ready(dec_kind_ready),
      .o_dec_kind      (dec_kind),
      .i_win_valid     (win_valid),
      .o_win_ready     (win_ready),
      .i_win_write     (win_write),
      .i_win_addr      (win_addr),
      .i_win_wdata     (win_wdata),
      .o_win_rvalid    (win_rvalid),
      .o_win_rdata     (win_rdata),
      .o_events        (events)
  );

  // Random numbers
  logic [63:0] rng_state = 64'h2545_F491_4F6C_DD1D;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[63:32];
  endfunction

  function automatic int below(int limit);
    return limit <= 0 ? 0 : int'(rand32() % 32'(limit));
  endfunction

  function automatic int between(int low, int high);
    return low + below(high - low + 1);
  endfunction

  function automatic bit chance(int percent);
    return below(100) < percent;
  endfunction

  // Case bookkeeping
  longint cycle = 0;
  int     errors = 0;
  string  case_name = "power-up";
  int     case_errors = 0;
  bit     case_stop = 1'b0;
  int     num_cases = 0;
  string  case_names             [MAX_CASES];
  int     case_fails             [MAX_CASES];

  function automatic void fail(string message);
    errors++;
    case_errors++;
    if (case_errors <= ERROR_PRINT_LIMIT) $display("[%0d] %s: ERROR %s", cycle, case_name, message);
    else if (case_errors == ERROR_PRINT_LIMIT + 1)
      $display("[%0d] %s: further errors not printed", cycle, case_name);
  endfunction

  function automatic void note(string message);
    $display("  %s: %s", case_name, message);
  endfunction

  // Pool as loaded through the window
  int                         pool_count             [ CHANNELS] [MAX_DIES];
  int                         pool_block             [ CHANNELS] [MAX_DIES] [POOL_DEPTH];
  bit                         res_valid              [ RESERVES];
  int                         res_chan               [ RESERVES];
  int                         res_die                [ RESERVES];
  int                         res_block              [ RESERVES];

  // Die cursors of the dump, as the placements show them
  int                         cur_index              [ CHANNELS] [MAX_DIES];
  int                         cur_page               [ CHANNELS] [MAX_DIES];
  int                         res_next               [ RESERVES];
  bit                         res_dead               [ RESERVES];
  int                         ppb;
  int                         total_pool;

  // Flash dies
  bit                         die_busy               [ CHANNELS] [MAX_DIES];
  int                         die_tag                [ CHANNELS] [MAX_DIES];
  int                         die_addr               [ CHANNELS] [MAX_DIES];
  int                         die_pool_index         [ CHANNELS] [MAX_DIES];
  int                         die_reserve            [ CHANNELS] [MAX_DIES];
  int                         die_seq                [ CHANNELS] [MAX_DIES];
  int                         die_attempt            [ CHANNELS] [MAX_DIES];
  bit                         die_programming        [ CHANNELS] [MAX_DIES];
  longint                     die_done_cycle         [ CHANNELS] [MAX_DIES];
  bit                         die_fail               [ CHANNELS] [MAX_DIES];
  fill_e                      die_fill               [ CHANNELS] [MAX_DIES];
  bit                         hold_die               [ CHANNELS] [MAX_DIES];
  bit                         hold_all;

  // Channel queues
  program_t                   prog_wait              [ CHANNELS] [       $];
  read_op_t                   read_q                 [ CHANNELS] [       $];
  status_t                    sts_q                  [ CHANNELS] [       $];
  read_pending_t              read_pending           [ CHANNELS] [       $];
  bit                         sts_taken              [ CHANNELS];
  bit                         fr_taken               [ CHANNELS];

  // Page store, kept across resets and cleared at ARM like erased blocks
  fill_e                      store_fill             [int];
  int                         store_seq              [int];
  int                         store_attempt          [int];
  int                         block_last             [int];

  // Page jobs of the dump, by sequence number
  bit                         job_known              [MAX_PAGES];
  page_job_t                  job_tab                [MAX_PAGES];
  job_state_e                 job_state              [MAX_PAGES];
  int                         job_headers            [MAX_PAGES];
  int                         job_programs           [MAX_PAGES];
  int                         job_fails              [MAX_PAGES];
  int                         job_dones              [MAX_PAGES];
  int                         job_addr               [MAX_PAGES];
  int                         job_good_attempt       [MAX_PAGES];
  longint                     job_status_cycle       [MAX_PAGES];
  longint                     job_place_cycle        [MAX_PAGES];
  int                         jobs_accepted;
  int                         dones_seen;
  int                         waiting_count;
  int                         retarget_count;
  int                         active_jobs;
  int                         unknown_programs;
  longint                     last_change;
  longint                     last_accept;
  longint                     increase_cycle;
  bit                         free_check_on;
  bit                         idle_check_on;
  int                         free_reported_seen;
  int                         free_reported_expected;
  int                         abandon_ceiling;
  longint                     abandon_deadline;
  bit                         abandon_pending;
  int                         fails_seen;
  int                         ev_prog_fail;
  int                         ev_die_retired;
  int                         ev_unplaced;
  int                         place_die              [        $];
  int                         place_seq              [        $];
  int                         program_log_die        [        $];
  int                         program_log_addr       [        $];
  int                         program_log_seq        [        $];

  // Lanes
  lane_page_t                 lane_hdr_q             [    LANES] [       $];
  read_job_t                  lane_rj_q              [    LANES] [       $];
  bit                         lane_active            [    LANES];
  lane_page_t                 lane_cur               [    LANES];
  int                         lane_beat              [    LANES];
  bit                         lane_taken             [    LANES];

  // Read path
  // Commanded full and trailer reads not yet started at a decoder, the read
  // of each kind under way at each decoder, the owners fq reported, and
  // whether a codeword is under way
  stream_t                    full_q                 [        $];
  stream_t                    trailer_q              [        $];
  stream_t                    full_cur               [ DECODERS];
  stream_t                    trailer_cur            [ DECODERS];
  bit                         full_busy              [ DECODERS];
  bit                         trailer_busy           [ DECODERS];
  read_tag_t                  kind_q                 [ DECODERS] [       $];
  bit                         cw_open                [ DECODERS];
  read_tag_t                  cw_owner               [ DECODERS];
  read_req_t                  rreq_q                 [        $];
  bit                         rreq_taken;
  int                         reads_accepted;
  int                         reads_delivered;
  int                         read_status_open;
  longint                     req_open               [int];
  bit                         read_idle_reported;
  int                         reads_dropped;
  int                         drop_commands;
  bit                         prev_rcmd_hold;
  flash_cmd_t                 prev_rcmd;
  logic          [CHAN_W-1:0] prev_rcmd_chan;

  // Job source
  typedef struct {
    page_job_t job;
    bit        data;
    bit        seal;
  } plan_t;
  plan_t              plan_q                  [$];
  bit                 job_taken;
  longint             job_gap_until;
  int                 next_seq;
  int                 need_after_data;
  int                 plan_tags;
  bit                 data_stopped;
  int                 data_skipped;
  int                 data_issued;
  bit                 source_on;
  int                 source_limit;
  int                 seal_seq;
  logic   [GEN_W-1:0] dump_generation = 32'd1;

  // Window driver
  typedef struct {
    bit          write;
    int          word;
    logic [31:0] data;
  } win_req_t;
  win_req_t        win_q              [$];
  bit              win_taken;
  int              win_outstanding;
  longint          win_accept_cycle;
  int              win_answers;
  logic     [31:0] win_last_rdata;
  bit              win_busy;
  longint          win_present_cycle;
  longint          win_accept_latency;

  // Stream pacing, in percent of cycles
  int pct_job, pct_done, pct_lane_job, pct_rd_job, pct_lane_beat;
  int pct_cmd, pct_sts, pct_fw, pct_fr, pct_rreq, pct_dec, pct_win;
  int prog_min, prog_max, read_min, read_max;

  // Program failures
  int                      fail_percent;
  bit                      fail_fill_random;
  fill_e                   fail_fill;
  int                      fail_first                [MAX_PAGES];
  int                      fail_seal;
  bit                      fail_addr                 [int];

  // Previous cycle of each DUT output stream, for the hold rule
  bit                      prev_done_hold;
  page_done_t              prev_done;
  bit                      prev_lane_job_hold        [    LANES];
  page_hdr_t               prev_lane_job             [    LANES];
  bit                      prev_rd_job_hold          [    LANES];
  read_job_t               prev_rd_job               [    LANES];
  bit                      prev_cmd_hold             [ CHANNELS];
  flash_cmd_t              prev_cmd                  [ CHANNELS];
  bit                      prev_fw_hold              [ CHANNELS];
  logic       [  BEAT_W:0] prev_fw                   [ CHANNELS];
  bit                      prev_dec_hold             [ DECODERS];
  logic       [BEAT_W+1:0] prev_dec                  [ DECODERS];
  int                      reset_edges = 0;

  // What the run exercised, for the summary
  int                      seen_free_checks = 0;
  int                      seen_program_beats = 0;
  int                      seen_decoder_beats = 0;
  int                      seen_retargets = 0;
  int                      seen_reserve_programs = 0;
  int                      seen_gave_up = 0;
  int                      seen_no_space = 0;
  int                      seen_abandons = 0;
  int                      seen_idle_samples = 0;
  int                      seen_held_looks = 0;
  int                      seen_turned_looks = 0;
  int                      seen_held_reads = 0;
  int                      seen_held_read_hits = 0;
  int                      seen_reads_dropped = 0;
  int                      seen_drop_takes = 0;
  int                      seen_hidden_commands = 0;
  logic                    held_read_r = 1'b0;
  int                      held_read_chan_r = 0;

  // Refill looks held for a count written under them, and those of them in
  // which the write turned the pool compare. No port shows when a die is
  // looked at, so this one reads the die refill inside the DUT.
  always @(posedge clk) begin
    if (rst_n && dut.u_place.u_die.count_stale_r &&
        dut.u_place.u_die.refill_state_r.name() == "R_LOOK") begin
      seen_held_looks++;
      if (dut.u_place.u_die.has_block_r !=
          (dut.u_place.u_die.position_r[dut.u_place.u_die.refill_slot_r] <
           dut.u_place.u_die.i_count[dut.u_place.u_die.refill_slot_r]))
        seen_turned_looks++;
    end
  end

  // Reads that psb_fq holds back while placement may program, and those of
  // them whose channel then takes the program. Sampled mid-cycle.
  always @(negedge clk) begin
    if (rst_n && held_read_r && dut.prog_valid && int'(dut.prog_chan) == held_read_chan_r)
      seen_held_read_hits++;
    held_read_r <= 1'b0;
    if (rst_n && dut.rcmd_valid && dut.prog_next && !dut.cmd_valid_r[dut.rcmd_chan]) begin
      seen_held_reads++;
      held_read_r      <= 1'b1;
      held_read_chan_r <= int'(dut.rcmd_chan);
    end
  end

  `include "psb_fq_model.svh"
  `include "psb_fq_cases.svh"

  // One process samples before every rising edge and drives after every
  // falling edge, so test tasks only wait for it.
  event stepped;

  initial begin
    forever begin
      #4;
      sample ();
      @(negedge clk);
      cycle++;
      drive();
      ->stepped;
    end
  end

  task automatic step();
    @(stepped);
  endtask

  task automatic steps(int count);
    repeat (count) @(stepped);
  endtask

  // Watchdog
  string run_name = "tb_psb_fq";
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("%s: FAIL (watchdog after %0d cycles in %s)", run_name, WATCHDOG_CYCLES, case_name);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    int failed;
    int seed;
    int dumps;
    seed  = 1;
    dumps = 4;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("dumps=%d", dumps));
    rng_state = rng_state ^ {32'd0, 32'(seed) * 32'h9E37_79B9};
    void'(rand32());
    run_name = $sformatf("tb_psb_fq %0d/%0d/%0d/%0d/%0d seed %0d", CHANNELS, DIES, LANES, DECODERS,
                         MAX_PAGES, seed);
    $display("%s", run_name);
    cfg_defaults();
    pace_full();
    model_reset();

    case_window();
    case_pool_ok();
    case_ring();
    case_busy_skip();
    case_free_steps();
    case_disabled_pool();
    case_count_above_16();
    case_count_write_in_refill();
    case_reads_beside_dump();
    case_read_drop();
    case_seal_retarget();
    case_seal_three_fails();
    case_seal_four_fails();
    case_fail_erased_next_block(0);
    case_fail_erased_next_block(1);
    case_unplaced_seal_on_reserve();
    case_tags_on_reserve();
    case_held_statuses();
    case_exhaust();
    case_reset_traffic();
    case_done_stall();
    case_long_wide();
    case_long_deep();
    case_random(dumps);

    $display("%0d exact free-page checks, %0d cycles with o_idle checked high", seen_free_checks,
             seen_idle_samples);
    $display("%0d program beats, %0d decoder beats, %0d retargets, %0d reserve programs",
             seen_program_beats, seen_decoder_beats, seen_retargets, seen_reserve_programs);
    $display("%0d blocks abandoned, %0d pages given up, %0d unplaced for space", seen_abandons,
             seen_gave_up, seen_no_space);
    $display("%0d refill looks held for a count write, %0d of them turned by it", seen_held_looks,
             seen_turned_looks);
    $display("%0d reads held for a program, %0d of them on its channel", seen_held_reads,
             seen_held_read_hits);
    failed = 0;
    for (int i = 0; i < num_cases; i++) begin
      if (case_fails[i] != 0) begin
        $display("failed case: %s (%0d errors)", case_names[i], case_fails[i]);
        failed++;
      end
    end
    if (errors == 0) begin
      $display("%s: PASS (%0d cases, %0d cycles)", run_name, num_cases, cycle);
      $finish;
    end else begin
      $display("%s: FAIL (%0d errors in %0d of %0d cases)", run_name, errors, failed, num_cases);
      $fatal(1, "tb_psb_fq failed");
    end
  end

endmodule
