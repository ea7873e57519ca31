// Pass sequencer of the resume engine. psb_resume_walk links the scan list
// once and then walks it for pass 1, and psb_resume_newest keeps the newest
// generation G with its four lowest seal copies and those of G - 1.
// psb_resume_seal checks the candidate's seal copies, the page table is
// cleared and pass 2 walks again, with the wanted pages going to
// psb_resume_fetch, and we fall back once from G to G - 1. After a stop, or
// before a result, we wait until every read asked for is back.
module psb_resume_scan
  import psb_pkg::*;
  import psb_resume_pkg::*;
#(
    parameter int CHANNELS = 8,
    parameter int DIES     = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // only the scan settings are read
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic i_start,
    input  logic i_stop,
    output logic o_done,
    output logic o_busy,
    output logic o_drain,

    // every read of the engine, to fq
    output logic      o_rreq_valid,
    input  logic      i_rreq_ready,
    output read_req_t o_rreq,
    input  logic      i_read_idle,

    // retry table as it stood at the start, and the seal records' bank
    output logic [RETRY_LEVELS:1][OFFSET_W-1:0] o_retry_offset,
    output logic                                o_seal_bank,

    // checkers
    output logic     [GEN_W-1:0] o_gen_min,
    output logic     [GEN_W-1:0] o_gen_max,
    output logic     [GEN_W-1:0] o_candidate,
    input  logic                 i_check_idle,
    input  logic                 i_res_valid,
    output logic                 o_res_ready,
    input  verdict_t             i_res,

    // page wanted in pass 2
    output logic                      o_want,
    output logic        [PLACE_W-1:0] o_want_place,
    output logic        [  SEQ_W-1:0] o_want_seq,
    output logic        [        2:0] o_want_type,
    output logic                      o_want_earlier,
    output position_t                 o_want_position,
    output flash_addr_t               o_want_addr,

    // fetch
    input  logic                      i_page_done,
    input  logic                      i_page_retry,
    input  logic        [PLACE_W-1:0] i_page_done_place,
    input  logic                      i_fetch_empty,
    input  logic                      i_fetch_idle,
    input  logic                      i_page_found,
    input  logic                      i_page_conflict,
    input  logic        [        4:0] i_page_chunk_fails,
    input  logic                      i_page_retried,
    input  logic                      i_page_recovered,
    input  position_t                 i_page_position,
    input  flash_addr_t               i_page_addr,
    output logic                      o_fetch_clear,
    input  logic        [PLACE_W-1:0] i_query_place,
    output logic        [LEVEL_W-1:0] o_query_level,
    output logic                      o_query_first,
    output logic                      o_query_last,

    // scan list
    output logic                    o_list_read,
    output logic [LIST_INDEX_W-1:0] o_list_index,
    input  logic                    i_list_grant,
    input  logic [      CHAN_W-1:0] i_list_chan,
    input  logic [       DIE_W-1:0] i_list_die,
    input  logic [     BLOCK_W-1:0] i_list_block,

    // page table
    output logic                      o_clear,
    output logic        [  SEQ_W-1:0] o_clear_count,
    input  logic                      i_clear_busy,
    output logic                      o_record,
    output logic        [  SEQ_W-1:0] o_record_seq,
    output logic        [        2:0] o_record_type,
    output logic                      o_record_earlier,
    output flash_addr_t               o_record_addr,
    output logic        [LEVEL_W-1:0] o_record_level,
    output logic                      o_lookup,
    output logic        [  SEQ_W-1:0] o_lookup_seq,
    input  logic                      i_unplaced,

    // results
    output logic        [         31:0]       o_status,
    output logic        [    GEN_W-1:0]       o_generation,
    output logic        [SEQ_CNT_W-1:0]       o_pages,
    output logic        [ COUNTERS-1:0][15:0] o_counters,
    output logic        [   EVENTS-1:0]       o_events,
    output logic        [    GEN_W-1:0]       o_newest_gen,
    output flash_addr_t                       o_retry_fail_addr,
    output read_kind_e                        o_retry_fail_kind
);

  localparam int BLOCK_PAGES = 2 ** PAGE_W;
  localparam int STAGE_W = 3;

  typedef enum logic [3:0] {
    S_IDLE,
    S_SWEEP,
    S_WALK,
    S_PASS2_END,
    S_SEAL,
    S_CLEAR,
    S_CLEAR_WAIT,
    S_SEAL_ENTRY,
    S_FINISH,
    S_DRAIN
  } state_e;

  typedef enum logic [1:0] {
    PH_PASS1,
    PH_SEAL,
    PH_PASS2
  } phase_e;

  // scan settings, sampled at start
  logic        [LIST_COUNT_W-1:0]                             list_count_r;
  logic        [PAGE_COUNT_W-1:0]                             block_pages_r;
  logic        [       GEN_W-1:0]                             gen_min_r;
  logic        [       GEN_W-1:0]                             gen_max_r;
  logic        [     LEVEL_W-1:0]                             retry_count_r;
  logic        [  RETRY_LEVELS:1][ OFFSET_W-1:0]              retry_offset_r;

  // sequencer
  state_e                                                     state_r;
  state_e                                                     state_nxt;
  phase_e                                                     phase_r;
  phase_e                                                     phase_nxt;
  logic                                                       sweep;
  logic                                                       pass;
  logic                                                       stopping;

  // walk
  logic                                                       walk_idle;
  logic                                                       walk_rreq_valid;
  read_req_t                                                  walk_rreq;
  logic                                                       walk_res_valid;
  logic                                                       walk_res_ready;
  logic                                                       trailer;
  // pass 1 reads only the header checks of a trailer verdict
  /* verilator lint_off UNUSEDSIGNAL */
  verdict_t                                                   trailer_res;
  /* verilator lint_on UNUSEDSIGNAL */
  position_t                                                  trailer_position;
  flash_addr_t                                                trailer_addr;
  logic        [     LEVEL_W-1:0]                             trailer_level;
  logic                                                       trailer_retried;
  logic                                                       trailer_recovered;
  logic                                                       kept_levels;

  // seal check
  logic                                                       seal_start;
  logic                                                       seal_rreq_valid;
  read_req_t                                                  seal_rreq;
  logic                                                       seal_done;
  logic                                                       seal_found;
  logic        [       SEQ_W-1:0]                             seal_pages;
  logic        [   SEQ_CNT_W-1:0]                             seal_unplaced;
  flash_addr_t                                                seal_addr;
  logic        [     LEVEL_W-1:0]                             seal_level;
  logic        [      COPY_W-1:0]                             seal_tried;
  logic        [      COPY_W-1:0]                             seal_fails;
  logic                                                       seal_retried;
  logic                                                       seal_recovered;
  position_t                                                  seal_read_position;
  flash_addr_t                                                seal_read_addr;

  // generations seen in pass 1
  logic                                                       newest_clear;
  logic                                                       newest_take;
  logic                                                       newest_valid;
  logic        [       GEN_W-1:0]                             newest;
  logic        [             1:0][   COPY_W-1:0]              copy_count;
  flash_addr_t [             1:0][   COPIES-1:0]              copy_addr;
  position_t   [             1:0][   COPIES-1:0]              copy_position;
  logic        [             1:0][   COPIES-1:0][LEVEL_W-1:0] copy_level;
  logic        [     TALLY_W-1:0]                             stale;
  logic        [       GEN_W-1:0]                             newest_minus_one;
  logic                                                       pass1_end;
  logic        [       GEN_W-1:0]                             newest_gen_r;

  // candidate
  logic                                                       below_r;
  logic                                                       below_nxt;
  logic        [       SEQ_W-1:0]                             pages_n_r;
  logic        [       SEQ_W-1:0]                             pages_n_nxt;
  logic        [   SEQ_CNT_W-1:0]                             unplaced_r;
  logic        [   SEQ_CNT_W-1:0]                             unplaced_nxt;
  logic        [   SEQ_CNT_W-1:0]                             found_r;
  logic        [   SEQ_CNT_W-1:0]                             found_nxt;
  flash_addr_t                                                seal_addr_r;
  flash_addr_t                                                seal_addr_nxt;
  logic        [     LEVEL_W-1:0]                             seal_level_r;
  logic        [     LEVEL_W-1:0]                             seal_level_nxt;
  logic        [       GEN_W-1:0]                             candidate;
  logic                                                       fallback_ok;
  logic        [   SEQ_CNT_W-1:0]                             accounted;

  // results
  result_e                                                    outcome_r;
  result_e                                                    outcome_nxt;
  logic                                                       show_tried;
  logic        [    COUNTERS-1:0]                             count;
  logic        [    COUNTERS-1:0][COUNTER_W-1:0]              amount;
  logic                                                       settled;
  logic                                                       drained;
  logic                                                       done_nxt;

  // failed retried reads for RETRY_FAIL, the scan's own and fetch's pages
  logic        [     STAGE_W-1:0]                             stage;
  logic                                                       trailer_fail;
  logic                                                       seal_fail;
  logic        [             1:0]                             fail;
  position_t   [             1:0]                             fail_position;
  read_kind_e  [             1:0]                             fail_kind;
  flash_addr_t [             1:0]                             fail_addr;

  assign newest_minus_one = newest - 1'b1;
  assign candidate = below_r ? newest_minus_one : newest;
  assign fallback_ok = !below_r && (copy_count[1] != '0);
  assign accounted = found_r + unplaced_r;

  assign stopping = (state_r == S_DRAIN);
  assign settled = !o_rreq_valid && i_check_idle && i_read_idle && !i_clear_busy &&
      i_fetch_empty && walk_idle;
  assign drained = !o_rreq_valid && i_check_idle && i_read_idle && !i_clear_busy &&
      i_fetch_idle && walk_idle;

  // the fall-back sets every entry's level to 0
  assign kept_levels = !below_r && (phase_r != PH_PASS1);

  // Walk of both passes
  assign walk_res_valid = i_res_valid && (i_res.kind != RK_SEAL);

  psb_resume_walk #(
      .CHANNELS(CHANNELS),
      .DIES    (DIES)
  ) u_walk (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_list_count       (list_count_r),
      .i_block_pages      (block_pages_r),
      .i_pages_n          (pages_n_r),
      .i_retry_count      (retry_count_r),
      .i_retry_offset     (retry_offset_r),
      .i_sweep            (sweep),
      .i_pass             (pass),
      .i_pass2            (phase_r == PH_PASS2),
      .i_kept_levels      (kept_levels),
      .i_stop             (stopping),
      .o_idle             (walk_idle),
      .o_list_read        (o_list_read),
      .o_list_index       (o_list_index),
      .i_list_grant       (i_list_grant),
      .i_list_chan        (i_list_chan),
      .i_list_die         (i_list_die),
      .i_list_block       (i_list_block),
      .o_rreq_valid       (walk_rreq_valid),
      .i_rreq_ready       (i_rreq_ready),
      .o_rreq             (walk_rreq),
      .i_res_valid        (walk_res_valid),
      .o_res_ready        (walk_res_ready),
      .i_res              (i_res),
      .o_trailer          (trailer),
      .o_trailer_res      (trailer_res),
      .o_trailer_position (trailer_position),
      .o_trailer_addr     (trailer_addr),
      .o_trailer_level    (trailer_level),
      .o_trailer_retried  (trailer_retried),
      .o_trailer_recovered(trailer_recovered),
      .o_lookup           (o_lookup),
      .o_lookup_seq       (o_lookup_seq),
      .i_unplaced         (i_unplaced),
      .o_want             (o_want),
      .o_want_place       (o_want_place),
      .o_want_seq         (o_want_seq),
      .o_want_type        (o_want_type),
      .o_want_earlier     (o_want_earlier),
      .o_want_position    (o_want_position),
      .o_want_addr        (o_want_addr),
      .i_query_place      (i_query_place),
      .o_query_level      (o_query_level),
      .o_query_first      (o_query_first),
      .o_query_last       (o_query_last),
      .i_page_done        (i_page_done),
      .i_page_retry       (i_page_retry),
      .i_page_done_place  (i_page_done_place)
  );

  // seal verdicts are ours, trailer verdicts the walk's
  assign o_res_ready = (i_res.kind == RK_SEAL) || walk_res_ready;

  // Generations of pass 1
  assign newest_clear = i_start && state_r == S_IDLE;
  assign newest_take = trailer && (phase_r == PH_PASS1) && (state_r == S_WALK) &&
      !trailer_res.trailer_fail && trailer_res.header_ok && trailer_res.range_ok;

  psb_resume_newest u_newest (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (newest_clear),
      .i_take         (newest_take),
      .i_generation   (trailer_res.generation),
      .i_seal         (trailer_res.page_type == PT_SEAL),
      .i_addr         (trailer_addr),
      .i_position     (trailer_position),
      .i_level        (trailer_level),
      .o_newest_valid (newest_valid),
      .o_newest       (newest),
      .o_copy_count   (copy_count),
      .o_copy_addr    (copy_addr),
      .o_copy_position(copy_position),
      .o_copy_level   (copy_level),
      .o_stale        (stale)
  );

  // Seal check of the candidate. At the stop pulse no further copy is asked
  // for, as in the walk a cycle later.
  psb_resume_seal u_seal (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (seal_start),
      .i_stop         (i_stop || stopping),
      .i_retry_count  (retry_count_r),
      .i_retry_offset (retry_offset_r),
      .i_candidate    (candidate),
      .i_copy_count   (copy_count[below_r]),
      .i_copy_addr    (copy_addr[below_r]),
      .i_copy_position(copy_position[below_r]),
      .i_copy_level   (copy_level[below_r]),
      .o_rreq_valid   (seal_rreq_valid),
      .i_rreq_ready   (i_rreq_ready),
      .o_rreq         (seal_rreq),
      .i_res_valid    (i_res_valid),
      .i_res          (i_res),
      .o_bank         (o_seal_bank),
      .o_done         (seal_done),
      .o_found        (seal_found),
      .o_pages        (seal_pages),
      .o_unplaced     (seal_unplaced),
      .o_addr         (seal_addr),
      .o_level        (seal_level),
      .o_tried        (seal_tried),
      .o_fails        (seal_fails),
      .o_retried      (seal_retried),
      .o_recovered    (seal_recovered),
      .o_read_position(seal_read_position),
      .o_read_addr    (seal_read_addr)
  );

  // Sequencer
  always_comb begin
    state_nxt      = state_r;
    phase_nxt      = phase_r;
    below_nxt      = below_r;
    pages_n_nxt    = pages_n_r;
    unplaced_nxt   = unplaced_r;
    found_nxt      = found_r + SEQ_CNT_W'(i_page_found);
    seal_addr_nxt  = seal_addr_r;
    seal_level_nxt = seal_level_r;
    outcome_nxt    = outcome_r;
    seal_start     = 1'b0;
    done_nxt       = 1'b0;
    show_tried     = 1'b0;
    count          = '0;
    sweep          = 1'b0;
    pass           = 1'b0;
    o_clear        = 1'b0;
    o_record       = 1'b0;
    o_fetch_clear  = 1'b0;
    pass1_end      = 1'b0;

    unique case (state_r)
      S_IDLE: begin
        if (i_start) begin
          sweep     = 1'b1;
          phase_nxt = PH_PASS1;
          below_nxt = 1'b0;
          state_nxt = S_SWEEP;
        end
      end

      S_SWEEP: begin
        if (walk_idle) begin
          pass      = 1'b1;
          state_nxt = S_WALK;
        end
      end

      // Pass 1 counts every trailer verdict, pass 2 none
      S_WALK: begin
        if (trailer && phase_r == PH_PASS1) begin
          if (trailer_res.erased) begin
            count[CNT_ERASED] = 1'b1;
          end else if (trailer_res.trailer_fail) begin
            count[CNT_UNCORRECTED] = 1'b1;
          end else if (!trailer_res.header_ok) begin
            count[CNT_HEADER] = 1'b1;
          end else if (!trailer_res.range_ok) begin
            count[CNT_RANGE] = 1'b1;
          end
        end

        if (walk_idle && phase_r == PH_PASS1) begin
          pass1_end = 1'b1;
          if (!newest_valid) begin
            outcome_nxt = RESULT_INVALID;
            state_nxt   = S_FINISH;
          end else begin
            seal_start = 1'b1;
            phase_nxt  = PH_SEAL;
            state_nxt  = S_SEAL;
          end
        end else if (walk_idle && i_fetch_empty) begin
          state_nxt = S_PASS2_END;
        end
      end

      // One cycle for the last found pulse to land in found_r
      S_PASS2_END: begin
        if (accounted == SEQ_CNT_W'(pages_n_r)) begin
          outcome_nxt = RESULT_VALID;
          show_tried  = 1'b1;
          state_nxt   = S_FINISH;
        end else if (fallback_ok) begin
          seal_start = 1'b1;
          below_nxt  = 1'b1;
          phase_nxt  = PH_SEAL;
          state_nxt  = S_SEAL;
        end else begin
          outcome_nxt = RESULT_INVALID;
          state_nxt   = S_FINISH;
        end
      end

      // Seal copies of the candidate. The check reads the copies of the new
      // candidate from the cycle after its start.
      S_SEAL: begin
        if (seal_done && seal_found) begin
          pages_n_nxt    = seal_pages;
          unplaced_nxt   = seal_unplaced;
          seal_addr_nxt  = seal_addr;
          seal_level_nxt = seal_level;
          state_nxt      = S_CLEAR;
        end else if (seal_done && fallback_ok) begin
          seal_start = 1'b1;
          below_nxt  = 1'b1;
        end else if (seal_done) begin
          outcome_nxt = RESULT_INVALID;
          state_nxt   = S_FINISH;
        end
      end

      // Fresh page table for the candidate, then its seal as entry N
      S_CLEAR: begin
        o_clear   = 1'b1;
        state_nxt = S_CLEAR_WAIT;
      end

      S_CLEAR_WAIT: begin
        if (!i_clear_busy) begin
          state_nxt = S_SEAL_ENTRY;
        end
      end

      S_SEAL_ENTRY: begin
        o_record      = 1'b1;
        o_fetch_clear = 1'b1;
        pass          = 1'b1;
        phase_nxt     = PH_PASS2;
        found_nxt     = '0;
        state_nxt     = S_WALK;
      end

      // Every read asked for is back before we report
      S_FINISH: begin
        if (settled) begin
          state_nxt = S_IDLE;
          done_nxt  = 1'b1;
        end
      end

      // A page read that fq dropped unshown never gets a verdict, so its
      // fetch slot is cleared once fq and the checkers are empty.
      S_DRAIN: begin
        if (drained) begin
          o_fetch_clear = 1'b1;
          state_nxt     = S_IDLE;
          done_nxt      = 1'b1;
        end
      end

      default: state_nxt = S_IDLE;
    endcase

    // A stop drops the walk and the sequencer wherever they are. A request
    // already offered stays valid until fq takes it. A stop in the cycle pass
    // 1 would end counts as before its end and leaves RESUME_NEWEST alone.
    if (i_stop && state_r != S_IDLE && state_r != S_DRAIN && !done_nxt) begin
      state_nxt     = S_DRAIN;
      sweep         = 1'b0;
      pass          = 1'b0;
      seal_start    = 1'b0;
      o_clear       = 1'b0;
      o_record      = 1'b0;
      o_fetch_clear = 1'b0;
      pass1_end     = 1'b0;
      count         = '0;
    end
  end

  // Counter amounts. A read that was retried counts once at its end, in
  // whichever pass or seal check it is made.
  always_comb begin
    amount = '0;
    for (int counter = 0; counter < COUNTERS; counter++) begin
      amount[counter] = COUNTER_W'(count[counter]);
    end
    amount[CNT_SEAL_FAIL] = COUNTER_W'(seal_fails);
    amount[CNT_CONFLICT] = COUNTER_W'(i_page_conflict);
    amount[CNT_CHUNK_FAIL] = i_page_conflict ? COUNTER_W'(i_page_chunk_fails) : '0;
    amount[CNT_RETRIED] = COUNTER_W'(trailer && trailer_retried) + COUNTER_W'(seal_retried) +
        COUNTER_W'(i_page_retried);
    amount[CNT_RECOVERED] = COUNTER_W'(trailer && trailer_recovered) +
        COUNTER_W'(seal_recovered) + COUNTER_W'(i_page_recovered);
  end

  // Failed retried reads, keyed by stage: pass 1, then the seal check and
  // pass 2 of G, then those of G - 1. A seal copy and a trailer never end in
  // one cycle, because the seal check runs with the walk idle.
  assign stage = {below_r, 2'(phase_r)};
  assign trailer_fail = trailer && trailer_retried && !trailer_recovered;
  assign seal_fail = seal_retried && !seal_recovered;

  assign fail[0] = trailer_fail || seal_fail;
  assign fail_position[0] = seal_fail ? seal_read_position : trailer_position;
  assign fail_kind[0] = seal_fail ? RK_SEAL : RK_TRAILER;
  assign fail_addr[0] = seal_fail ? seal_read_addr : trailer_addr;

  assign fail[1] = i_page_retried && !i_page_recovered;
  assign fail_position[1] = i_page_position;
  assign fail_kind[1] = RK_PAGE;
  assign fail_addr[1] = i_page_addr;

  always_ff @(posedge i_clk) begin
    if (i_start && state_r == S_IDLE) begin
      list_count_r <= LIST_COUNT_W'(i_cfg.scan_count);
      block_pages_r <= (i_cfg.pages_per_block > PAGE_COUNT_W'(BLOCK_PAGES)) ?
          PAGE_COUNT_W'(BLOCK_PAGES) : i_cfg.pages_per_block;
      gen_min_r <= i_cfg.gen_min;
      gen_max_r <= i_cfg.gen_max;
      retry_offset_r <= i_cfg.retry_offset;
    end
  end

  // The count is reset so that retry stays off until a scan has started.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retry_count_r <= '0;
    end else if (i_start && state_r == S_IDLE) begin
      retry_count_r <= (i_cfg.retry_count > LEVEL_W'(RETRY_LEVELS)) ? LEVEL_W'(RETRY_LEVELS) :
          i_cfg.retry_count;
    end
  end

  // Candidate registers, guarded by the state
  always_ff @(posedge i_clk) begin
    pages_n_r    <= pages_n_nxt;
    unplaced_r   <= unplaced_nxt;
    seal_addr_r  <= seal_addr_nxt;
    seal_level_r <= seal_level_nxt;
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= S_IDLE;
      phase_r      <= PH_PASS1;
      below_r      <= 1'b0;
      found_r      <= '0;
      outcome_r    <= RESULT_NONE;
      newest_gen_r <= '0;
      o_done       <= 1'b0;
    end else begin
      state_r   <= state_nxt;
      phase_r   <= phase_nxt;
      below_r   <= below_nxt;
      found_r   <= found_nxt;
      outcome_r <= outcome_nxt;
      o_done    <= done_nxt;
      if (pass1_end) begin
        newest_gen_r <= newest_valid ? newest : '0;
      end
    end
  end

  // Outputs
  assign o_busy = (state_r != S_IDLE);
  assign o_drain = stopping;
  assign o_rreq_valid = i_rst_n && (walk_rreq_valid || seal_rreq_valid);
  assign o_rreq = seal_rreq_valid ? seal_rreq : walk_rreq;
  assign o_retry_offset = retry_offset_r;
  assign o_gen_min = gen_min_r;
  assign o_gen_max = gen_max_r;
  assign o_candidate = candidate;
  assign o_clear_count = pages_n_r;
  assign o_newest_gen = newest_gen_r;

  // seal entry of the page table
  assign o_record_seq = pages_n_r;
  assign o_record_type = 3'(PT_SEAL);
  assign o_record_earlier = 1'b0;
  assign o_record_addr = seal_addr_r;
  assign o_record_level = seal_level_r;

  // Results
  psb_resume_result u_result (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_clear          (newest_clear),
      .i_busy           (o_busy),
      .i_count          (amount),
      .i_stale          (stale),
      .i_fail           (fail),
      .i_fail_position  (fail_position),
      .i_fail_stage     ({stage, stage}),
      .i_fail_kind      (fail_kind),
      .i_fail_addr      (fail_addr),
      .i_show_tried     (show_tried),
      .i_tried          (seal_tried),
      .i_report         (done_nxt),
      .i_stopped        (stopping),
      .i_outcome        (outcome_r),
      .i_fell_back      (below_r),
      .i_generation     (candidate),
      .i_pages          (SEQ_CNT_W'(pages_n_r) + 1'b1),
      .o_status         (o_status),
      .o_generation     (o_generation),
      .o_pages          (o_pages),
      .o_counters       (o_counters),
      .o_events         (o_events),
      .o_retry_fail_addr(o_retry_fail_addr),
      .o_retry_fail_kind(o_retry_fail_kind)
  );

`ifndef SYNTHESIS
  // Every read gets exactly one verdict: a trailer or seal copy on i_res, a
  // page through fetch's done pulse.
  logic                     sva_take;
  logic                     sva_res_take;
  logic       [PLACE_W-1:0] sva_rreq_place;
  logic       [ PLACES-1:0] sva_out_r;
  read_kind_e               sva_kind_r     [PLACES];

  assign sva_take = o_rreq_valid && i_rreq_ready;
  assign sva_res_take = i_res_valid && o_res_ready;
  assign sva_rreq_place = {o_rreq.addr.chan, o_rreq.addr.die};

  // A stop lets fq drop reads that it has not shown, and those never get a
  // verdict, so a stopped scan ends with the record cleared.
  logic sva_stopping_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_out_r      <= '0;
      sva_stopping_r <= 1'b0;
    end else if (o_done) begin
      sva_out_r      <= '0;
      sva_stopping_r <= 1'b0;
    end else begin
      if (o_drain) sva_stopping_r <= 1'b1;
      if (sva_res_take) sva_out_r[i_res.place] <= 1'b0;
      if (i_page_done || i_page_retry) sva_out_r[i_page_done_place] <= 1'b0;
      if (sva_take) sva_out_r[sva_rreq_place] <= 1'b1;
    end
    if (sva_take) sva_kind_r[sva_rreq_place] <= o_rreq.kind;
  end

  property p_request_free;
    @(posedge i_clk) disable iff (!i_rst_n) sva_take |-> !sva_out_r[sva_rreq_place];
  endproperty
  a_request_free :
  assert property (p_request_free)
  else $error("psb_resume_scan request for a die with a read outstanding");

  property p_verdict_outstanding;
    @(posedge i_clk) disable iff (!i_rst_n) sva_res_take |->
        sva_out_r[i_res.place] && sva_kind_r[i_res.place] == i_res.kind &&
        i_res.kind != RK_PAGE;
  endproperty
  a_verdict_outstanding :
  assert property (p_verdict_outstanding)
  else $error("psb_resume_scan verdict for place %0d with no such read", i_res.place);

  property p_page_done_outstanding;
    @(posedge i_clk) disable iff (!i_rst_n) i_page_done |->
        sva_out_r[i_page_done_place] && sva_kind_r[i_page_done_place] == RK_PAGE;
  endproperty
  a_page_done_outstanding :
  assert property (p_page_done_outstanding)
  else $error("psb_resume_scan page done for place %0d with no page read", i_page_done_place);

  property p_done_all_back;
    @(posedge i_clk) disable iff (!i_rst_n) o_done |-> (sva_out_r == '0 || sva_stopping_r) &&
        !o_rreq_valid;
  endproperty
  a_done_all_back :
  assert property (p_done_all_back)
  else $error("psb_resume_scan done with reads outstanding");

  property p_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |=> !o_rreq_valid && !o_done && !o_busy;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else $error("psb_resume_scan active out of reset");

  property p_rreq_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_rreq_valid && !i_rreq_ready |=> o_rreq_valid &&
        $stable(
        o_rreq
    );
  endproperty
  a_rreq_held :
  assert property (p_rreq_held)
  else $error("psb_resume_scan read request dropped or changed while waiting");

  property p_no_request_when_stopping;
    @(posedge i_clk) disable iff (!i_rst_n) o_drain && !o_rreq_valid |=> !o_rreq_valid;
  endproperty
  a_no_request_when_stopping :
  assert property (p_no_request_when_stopping)
  else $error("psb_resume_scan read request raised while stopping");

  property p_one_source;
    @(posedge i_clk) disable iff (!i_rst_n) !(walk_rreq_valid && seal_rreq_valid);
  endproperty
  a_one_source :
  assert property (p_one_source)
  else $error("psb_resume_scan seal copy requested beside the walk");

  // the seal check reads while the walk is idle, one copy at a time
  property p_seal_alone;
    @(posedge i_clk) disable iff (!i_rst_n) seal_rreq_valid |-> walk_idle && sva_out_r == '0;
  endproperty
  a_seal_alone :
  assert property (p_seal_alone)
  else $error("psb_resume_scan seal copy requested with other reads outstanding");

  property p_scan_count_fits;
    @(posedge i_clk) disable iff (!i_rst_n) i_start && state_r == S_IDLE |->
        32'(i_cfg.scan_count) <= LIST_ENTRIES;
  endproperty
  a_scan_count_fits :
  assert property (p_scan_count_fits)
  else $error("psb_resume_scan SCAN_COUNT above the scan list");

  property p_copies_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) o_busy |-> 32'(seal_tried) <= COPIES;
  endproperty
  a_copies_bounded :
  assert property (p_copies_bounded)
  else $error("psb_resume_scan more than %0d seal copies tried", COPIES);

  // a page retry is the die's own next attempt, never beside its final verdict
  property p_page_retry_alone;
    @(posedge i_clk) disable iff (!i_rst_n) i_page_retry |-> !i_page_done && !i_page_retried &&
        !i_page_conflict && !i_page_found;
  endproperty
  a_page_retry_alone :
  assert property (p_page_retry_alone)
  else $error("psb_resume_scan page retry with a final page verdict");

  // the seal copy used went into manifest entry N with its level
  property p_seal_level;
    @(posedge i_clk) disable iff (!i_rst_n) o_record |-> o_record_level <= retry_count_r;
  endproperty
  a_seal_level :
  assert property (p_seal_level)
  else $error("psb_resume_scan seal copy used at a level above RETRY_COUNT");

  property p_retry_table_frozen;
    @(posedge i_clk) disable iff (!i_rst_n) o_busy && !(i_start && state_r == S_IDLE) |=> $stable(
        retry_count_r
    ) && $stable(
        retry_offset_r
    );
  endproperty
  a_retry_table_frozen :
  assert property (p_retry_table_frozen)
  else $error("psb_resume_scan retry table changed during RESUME");

  property p_fallback_once;
    @(posedge i_clk) disable iff (!i_rst_n) o_busy && below_r |=> below_r || !o_busy;
  endproperty
  a_fallback_once :
  assert property (p_fallback_once)
  else $error("psb_resume_scan candidate went back to G within a scan");

  property p_fallback_in_scan;
    @(posedge i_clk) disable iff (!i_rst_n) below_r && !$past(
        below_r
    ) |-> $past(
        o_busy
    );
  endproperty
  a_fallback_in_scan :
  assert property (p_fallback_in_scan)
  else $error("psb_resume_scan fell back outside a scan");

  property p_start_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy;
  endproperty
  a_start_when_idle :
  assert property (p_start_when_idle)
  else $error("psb_resume_scan start while busy");

  property p_done_pulse;
    @(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done;
  endproperty
  a_done_pulse :
  assert property (p_done_pulse)
  else $error("psb_resume_scan done held high");

  property p_found_bound;
    @(posedge i_clk) disable iff (!i_rst_n) phase_r == PH_PASS2 && !stopping |->
        accounted <= SEQ_CNT_W'(pages_n_r);
  endproperty
  a_found_bound :
  assert property (p_found_bound)
  else $error("psb_resume_scan more pages accounted for than the seal lists");

  property p_pass2_settled;
    @(posedge i_clk) disable iff (!i_rst_n) state_r == S_PASS2_END |->
        i_fetch_empty && walk_idle && !i_page_found;
  endproperty
  a_pass2_settled :
  assert property (p_pass2_settled)
  else $error("psb_resume_scan left pass 2 with page reads outstanding");

  property p_want_in_pass2;
    @(posedge i_clk) disable iff (!i_rst_n) o_want |-> phase_r == PH_PASS2 && !stopping;
  endproperty
  a_want_in_pass2 :
  assert property (p_want_in_pass2)
  else $error("psb_resume_scan page wanted outside pass 2");

  // RESUME_NEWEST moves only at the end of pass 1
  property p_newest_at_pass1_end;
    @(posedge i_clk) disable iff (!i_rst_n) $changed(
        o_newest_gen
    ) |-> $past(
        pass1_end
    );
  endproperty
  a_newest_at_pass1_end :
  assert property (p_newest_at_pass1_end)
  else $error("psb_resume_scan RESUME_NEWEST changed outside the end of pass 1");

  property p_newest_written;
    @(posedge i_clk) disable iff (!i_rst_n) pass1_end |=> o_newest_gen == $past(
        newest_valid ? newest : '0
    );
  endproperty
  a_newest_written :
  assert property (p_newest_written)
  else $error("psb_resume_scan RESUME_NEWEST not the newest generation of pass 1");

  property p_newest_reset;
    @(posedge i_clk) !i_rst_n |=> o_newest_gen == '0;
  endproperty
  a_newest_reset :
  assert property (p_newest_reset)
  else $error("psb_resume_scan RESUME_NEWEST not cleared by reset");

  property p_pass1_end_settled;
    @(posedge i_clk) disable iff (!i_rst_n) pass1_end |->
        phase_r == PH_PASS1 && state_r == S_WALK && sva_out_r == '0 && !i_stop;
  endproperty
  a_pass1_end_settled :
  assert property (p_pass1_end_settled)
  else $error("psb_resume_scan pass 1 ended with trailer reads outstanding");

  c_stop_in_pass1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_stop && state_r == S_WALK && phase_r == PH_PASS1);

  c_two_outstanding :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $countones(sva_out_r) >= 2);

  c_fallback :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) below_r && !$past(below_r));
`endif

endmodule
