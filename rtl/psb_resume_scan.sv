// Pass sequencer of the resume engine. Pass 1 reads every trailer of the scan
// list and keeps the newest generation G with up to four seal copies each for
// G and G - 1. A candidate's seal copies are then read in full until one
// checks out, the page table is cleared and pass 2 reads the candidate's
// pages in full, with one fallback from G to G - 1. We keep one read in flight
// and, after a stop, wait for every codeword already asked for to come back.
module psb_resume_scan
  import psb_pkg::*;
#(
    parameter  int CHANNELS     = 8,
    parameter  int DIES         = 4,
    localparam int LIST_INDEX_W = 8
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

    // reads through fq
    output logic      o_rreq_valid,
    input  logic      i_rreq_ready,
    output read_req_t o_rreq,
    input  logic      i_read_idle,

    // checker
    output logic                 o_issue,
    output logic                 o_issue_full,
    output logic                 o_issue_seal,
    output logic [    GEN_W-1:0] o_gen_min,
    output logic [    GEN_W-1:0] o_gen_max,
    output logic [    GEN_W-1:0] o_candidate,
    input  logic                 i_check_idle,
    input  logic                 i_res_valid,
    input  logic                 i_res_erased,
    input  logic                 i_res_trailer_fail,
    input  logic                 i_res_header_ok,
    input  logic                 i_res_range_ok,
    input  logic [    GEN_W-1:0] i_res_generation,
    input  logic [    SEQ_W-1:0] i_res_seq,
    input  logic [          7:0] i_res_type,
    input  logic [          4:0] i_res_chunk_fails,
    input  logic                 i_res_crc_match,
    input  logic [         31:0] i_res_crc,
    input  logic                 i_res_seal_ok,
    input  logic [    SEQ_W-1:0] i_res_pages,
    input  logic [SEQ_CNT_W-1:0] i_res_unplaced,

    // tables
    output logic                           o_list_read,
    output logic        [LIST_INDEX_W-1:0] o_list_index,
    input  logic                           i_list_grant,
    input  logic        [      CHAN_W-1:0] i_list_chan,
    input  logic        [       DIE_W-1:0] i_list_die,
    input  logic        [     BLOCK_W-1:0] i_list_block,
    output logic                           o_clear,
    output logic        [       SEQ_W-1:0] o_clear_count,
    input  logic                           i_clear_busy,
    output logic                           o_lookup,
    output logic        [       SEQ_W-1:0] o_lookup_seq,
    input  logic                           i_found,
    input  logic                           i_unplaced,
    input  logic        [            31:0] i_expected_crc,
    output logic                           o_record,
    output logic        [       SEQ_W-1:0] o_record_seq,
    output logic        [             2:0] o_record_type,
    output flash_addr_t                    o_record_addr,

    // results
    output logic [         31:0]       o_status,
    output logic [    GEN_W-1:0]       o_generation,
    output logic [SEQ_CNT_W-1:0]       o_pages,
    output logic [          7:0][15:0] o_counters,
    output logic [   EVENTS-1:0]       o_events
);

  localparam int LIST_ENTRIES = 256;
  localparam int LIST_COUNT_W = LIST_INDEX_W + 1;
  localparam int PAGE_COUNT_W = PAGE_W + 1;
  localparam int BLOCK_PAGES = 2 ** PAGE_W;
  localparam int COPIES = 4;
  localparam int COPY_W = 3;
  // trailers in one pass can reach 256 blocks of 512 pages
  localparam int TALLY_W = LIST_COUNT_W + PAGE_COUNT_W;
  localparam int COUNTER_W = 16;

  typedef enum logic [3:0] {
    S_IDLE,
    S_LIST_READ,
    S_LIST_WAIT,
    S_READ,
    S_SEAL_NEXT,
    S_CLEAR,
    S_CLEAR_WAIT,
    S_SEAL_ENTRY,
    S_LOOKUP,
    S_LOOKUP_WAIT,
    S_FINISH,
    S_DRAIN
  } state_e;

  typedef enum logic [1:0] {
    PH_PASS1,
    PH_SEAL,
    PH_PASS2
  } phase_e;

  typedef enum logic [1:0] {
    RESULT_NONE    = 2'd0,
    RESULT_VALID   = 2'd1,
    RESULT_INVALID = 2'd2,
    RESULT_STOPPED = 2'd3
  } result_e;

  typedef enum int {
    CNT_ERASED      = 0,
    CNT_UNCORRECTED = 1,
    CNT_HEADER      = 2,
    CNT_RANGE       = 3,
    CNT_STALE       = 4,
    CNT_CONFLICT    = 5,
    CNT_SEAL_FAIL   = 6,
    CNT_CHUNK_FAIL  = 7
  } counter_e;

  function automatic logic [COUNTER_W-1:0] saturate_add(logic [COUNTER_W-1:0] count,
                                                        logic [COUNTER_W-1:0] amount);
    logic [COUNTER_W:0] sum;
    sum = {1'b0, count} + {1'b0, amount};
    return sum[COUNTER_W] ? '1 : sum[COUNTER_W-1:0];
  endfunction

  // scan settings, sampled at start
  logic [LIST_COUNT_W-1:0] list_count_r;
  logic [PAGE_COUNT_W-1:0] block_pages_r;
  logic [GEN_W-1:0] gen_min_r;
  logic [GEN_W-1:0] gen_max_r;

  // position
  state_e state_r;
  state_e state_nxt;
  phase_e phase_r;
  phase_e phase_nxt;
  logic [LIST_COUNT_W-1:0] entry_r;
  logic [LIST_COUNT_W-1:0] entry_nxt;
  logic [PAGE_COUNT_W-1:0] page_r;
  logic [PAGE_COUNT_W-1:0] page_nxt;
  logic [CHAN_W-1:0] chan_r;
  logic [DIE_W-1:0] die_r;
  logic [BLOCK_W-1:0] block_r;
  logic capture_block;
  logic list_entry_ok;
  flash_addr_t page_addr;

  // read request
  logic rreq_valid_r;
  logic rreq_valid_nxt;
  read_req_t rreq_r;
  read_req_t rreq_nxt;
  logic issue;

  // generations seen in pass 1
  logic newest_valid_r;
  logic newest_valid_nxt;
  logic [GEN_W-1:0] newest_r;
  logic [GEN_W-1:0] newest_nxt;
  logic [1:0][COPY_W-1:0] copy_count_r;
  logic [1:0][COPY_W-1:0] copy_count_nxt;
  flash_addr_t [1:0][COPIES-1:0] copy_addr_r;
  flash_addr_t [1:0][COPIES-1:0] copy_addr_nxt;
  logic [TALLY_W-1:0] tally_newest_r;
  logic [TALLY_W-1:0] tally_newest_nxt;
  logic [TALLY_W-1:0] tally_below_r;
  logic [TALLY_W-1:0] tally_below_nxt;
  logic [TALLY_W-1:0] stale_r;
  logic [TALLY_W-1:0] stale_nxt;
  logic [GEN_W:0] newest_plus_one;
  logic [GEN_W-1:0] newest_minus_one;

  // candidate
  logic below_r;
  logic below_nxt;
  logic [COPY_W-1:0] copy_r;
  logic [COPY_W-1:0] copy_nxt;
  logic [SEQ_W-1:0] pages_n_r;
  logic [SEQ_W-1:0] pages_n_nxt;
  logic [SEQ_CNT_W-1:0] unplaced_r;
  logic [SEQ_CNT_W-1:0] unplaced_nxt;
  logic [SEQ_CNT_W-1:0] found_r;
  logic [SEQ_CNT_W-1:0] found_nxt;
  flash_addr_t seal_addr_r;
  flash_addr_t seal_addr_nxt;
  logic [SEQ_W-1:0] page_seq_r;
  logic [SEQ_W-1:0] page_seq_nxt;
  logic [7:0] page_type_r;
  logic [7:0] page_type_nxt;
  logic [31:0] expected_crc_r;
  logic [31:0] expected_crc_nxt;
  logic [GEN_W-1:0] candidate;
  logic candidate_copy;
  flash_addr_t candidate_addr;
  logic fallback_ok;
  logic advance;
  logic next_block;

  // verdict of the read just finished
  logic trailer_ok;
  logic page_wanted;
  logic seal_good;
  logic page_good;
  logic [SEQ_CNT_W-1:0] accounted;

  // results
  result_e result_r;
  result_e result_nxt;
  result_e outcome_r;
  result_e outcome_nxt;
  logic fell_back_r;
  logic fell_back_nxt;
  logic [COPY_W-1:0] tried_r;
  logic [COPY_W-1:0] tried_nxt;
  logic [COPY_W-1:0] tried_shown_r;
  logic [COPY_W-1:0] tried_shown_nxt;
  logic [GEN_W-1:0] generation_r;
  logic [GEN_W-1:0] generation_nxt;
  logic [SEQ_CNT_W-1:0] pages_r;
  logic [SEQ_CNT_W-1:0] pages_nxt;
  logic [7:0][COUNTER_W-1:0] counters_r;
  logic [7:0][COUNTER_W-1:0] counters_nxt;
  logic done_nxt;
  logic [EVENTS-1:0] events_nxt;

  // Addresses
  assign page_addr = '{chan: chan_r, die: die_r, block: block_r, page: page_r[PAGE_W-1:0]};
  assign candidate = below_r ? newest_minus_one : newest_r;
  assign candidate_copy = (copy_r < copy_count_r[below_r]);
  assign candidate_addr = copy_addr_r[below_r][copy_r[1:0]];
  assign fallback_ok = !below_r && (copy_count_r[1] != '0);
  assign newest_plus_one = {1'b0, newest_r} + 1'b1;
  assign newest_minus_one = newest_r - 1'b1;

  assign list_entry_ok = (32'(i_list_chan) < CHANNELS) && (32'(i_list_die) < DIES) &&
      (block_pages_r != '0);

  // Verdicts
  assign trailer_ok = !i_res_trailer_fail && i_res_header_ok && i_res_range_ok;
  assign page_wanted = trailer_ok && (i_res_generation == candidate) &&
      (i_res_type != PT_SEAL) && (i_res_seq < pages_n_r);
  assign seal_good = (i_res_chunk_fails == '0) && i_res_header_ok && i_res_crc_match &&
      i_res_seal_ok && (i_res_type == PT_SEAL) && (i_res_generation == candidate);
  assign page_good = (i_res_chunk_fails == '0) && i_res_header_ok && i_res_crc_match &&
      (i_res_crc == expected_crc_r) && (i_res_generation == candidate) &&
      (i_res_seq == page_seq_r) && (i_res_type == page_type_r);
  assign accounted = found_r + unplaced_r;

  assign issue = rreq_valid_r && i_rreq_ready;

  // Sequencer
  always_comb begin
    state_nxt        = state_r;
    phase_nxt        = phase_r;
    entry_nxt        = entry_r;
    page_nxt         = page_r;
    capture_block    = 1'b0;
    rreq_valid_nxt   = rreq_valid_r && !i_rreq_ready;
    rreq_nxt         = rreq_r;
    newest_valid_nxt = newest_valid_r;
    newest_nxt       = newest_r;
    copy_count_nxt   = copy_count_r;
    copy_addr_nxt    = copy_addr_r;
    tally_newest_nxt = tally_newest_r;
    tally_below_nxt  = tally_below_r;
    stale_nxt        = stale_r;
    below_nxt        = below_r;
    copy_nxt         = copy_r;
    pages_n_nxt      = pages_n_r;
    unplaced_nxt     = unplaced_r;
    found_nxt        = found_r;
    seal_addr_nxt    = seal_addr_r;
    page_seq_nxt     = page_seq_r;
    page_type_nxt    = page_type_r;
    expected_crc_nxt = expected_crc_r;
    result_nxt       = result_r;
    outcome_nxt      = outcome_r;
    fell_back_nxt    = fell_back_r;
    tried_nxt        = tried_r;
    tried_shown_nxt  = tried_shown_r;
    generation_nxt   = generation_r;
    pages_nxt        = pages_r;
    counters_nxt     = counters_r;
    done_nxt         = 1'b0;
    events_nxt       = '0;
    o_list_read      = 1'b0;
    o_clear          = 1'b0;
    o_lookup         = 1'b0;
    o_record         = 1'b0;
    o_record_seq     = page_seq_r;
    o_record_type    = page_type_r[2:0];
    o_record_addr    = rreq_r.addr;
    advance          = 1'b0;
    next_block       = 1'b0;

    unique case (state_r)
      S_IDLE: begin
        if (i_start) begin
          state_nxt        = S_LIST_READ;
          phase_nxt        = PH_PASS1;
          entry_nxt        = '0;
          page_nxt         = '0;
          newest_valid_nxt = 1'b0;
          copy_count_nxt   = '0;
          tally_newest_nxt = '0;
          tally_below_nxt  = '0;
          stale_nxt        = '0;
          below_nxt        = 1'b0;
          result_nxt       = RESULT_NONE;
          fell_back_nxt    = 1'b0;
          tried_shown_nxt  = '0;
          generation_nxt   = '0;
          pages_nxt        = '0;
          counters_nxt     = '0;
        end
      end

      // Scan list walk, shared by both passes
      S_LIST_READ: begin
        if (entry_r == list_count_r) begin
          if (phase_r == PH_PASS1 && !newest_valid_r) begin
            outcome_nxt = RESULT_INVALID;
            state_nxt   = S_FINISH;
          end else if (phase_r == PH_PASS1) begin
            copy_nxt  = '0;
            tried_nxt = '0;
            phase_nxt = PH_SEAL;
            state_nxt = S_SEAL_NEXT;
          end else if (accounted == SEQ_CNT_W'(pages_n_r)) begin
            outcome_nxt     = RESULT_VALID;
            tried_shown_nxt = tried_r;
            state_nxt       = S_FINISH;
          end else if (fallback_ok) begin
            below_nxt = 1'b1;
            copy_nxt  = '0;
            tried_nxt = '0;
            phase_nxt = PH_SEAL;
            state_nxt = S_SEAL_NEXT;
          end else begin
            outcome_nxt = RESULT_INVALID;
            state_nxt   = S_FINISH;
          end
        end else begin
          o_list_read = 1'b1;
          if (i_list_grant) begin
            state_nxt = S_LIST_WAIT;
          end
        end
      end

      S_LIST_WAIT: begin
        capture_block = 1'b1;
        page_nxt      = '0;
        // entries naming a channel or die this build lacks are skipped
        if (list_entry_ok) begin
          rreq_valid_nxt = 1'b1;
          rreq_nxt = '{
              addr: '{chan: i_list_chan, die: i_list_die, block: i_list_block, page: '0},
              trailer_only: 1'b1
          };
          state_nxt = S_READ;
        end else begin
          next_block = 1'b1;
        end
      end

      // One read in flight, then its verdict
      S_READ: begin
        if (i_res_valid) begin
          unique case (phase_r)
            PH_PASS1: begin
              advance = 1'b1;
              if (i_res_erased) begin
                next_block = 1'b1;
                counters_nxt[CNT_ERASED] = saturate_add(counters_r[CNT_ERASED], 16'd1);
              end else if (i_res_trailer_fail) begin
                counters_nxt[CNT_UNCORRECTED] = saturate_add(counters_r[CNT_UNCORRECTED], 16'd1);
              end else if (!i_res_header_ok) begin
                counters_nxt[CNT_HEADER] = saturate_add(counters_r[CNT_HEADER], 16'd1);
              end else if (!i_res_range_ok) begin
                counters_nxt[CNT_RANGE] = saturate_add(counters_r[CNT_RANGE], 16'd1);
              end else if (!newest_valid_r || (i_res_generation > newest_r)) begin
                // A newer generation. The old G moves down when it is exactly
                // one below, and whatever drops out of the pair turns stale.
                newest_valid_nxt = 1'b1;
                newest_nxt       = i_res_generation;
                copy_count_nxt   = '0;
                tally_newest_nxt = TALLY_W'(1);
                tally_below_nxt  = '0;
                stale_nxt        = stale_r + tally_newest_r + tally_below_r;
                if (newest_valid_r && ({1'b0, i_res_generation} == newest_plus_one)) begin
                  copy_count_nxt[1] = copy_count_r[0];
                  copy_addr_nxt[1]  = copy_addr_r[0];
                  tally_below_nxt   = tally_newest_r;
                  stale_nxt         = stale_r + tally_below_r;
                end
                if (i_res_type == PT_SEAL) begin
                  copy_count_nxt[0]   = COPY_W'(1);
                  copy_addr_nxt[0][0] = rreq_r.addr;
                end
              end else if (i_res_generation == newest_r) begin
                tally_newest_nxt = tally_newest_r + 1'b1;
                if (i_res_type == PT_SEAL && copy_count_r[0] != COPY_W'(COPIES)) begin
                  copy_count_nxt[0] = copy_count_r[0] + 1'b1;
                  copy_addr_nxt[0][copy_count_r[0][1:0]] = rreq_r.addr;
                end
              end else if (i_res_generation == newest_minus_one) begin
                tally_below_nxt = tally_below_r + 1'b1;
                if (i_res_type == PT_SEAL && copy_count_r[1] != COPY_W'(COPIES)) begin
                  copy_count_nxt[1] = copy_count_r[1] + 1'b1;
                  copy_addr_nxt[1][copy_count_r[1][1:0]] = rreq_r.addr;
                end
              end else begin
                stale_nxt = stale_r + 1'b1;
              end
            end

            PH_SEAL: begin
              if (seal_good) begin
                pages_n_nxt   = i_res_pages;
                unplaced_nxt  = i_res_unplaced;
                seal_addr_nxt = rreq_r.addr;
                state_nxt     = S_CLEAR;
              end else begin
                counters_nxt[CNT_SEAL_FAIL] = saturate_add(counters_r[CNT_SEAL_FAIL], 16'd1);
                copy_nxt                    = copy_r + 1'b1;
                state_nxt                   = S_SEAL_NEXT;
              end
            end

            PH_PASS2: begin
              if (!rreq_r.trailer_only) begin
                advance = 1'b1;
                counters_nxt[CNT_CHUNK_FAIL] =
                    saturate_add(counters_r[CNT_CHUNK_FAIL], COUNTER_W'(i_res_chunk_fails));
                if (page_good) begin
                  o_record  = 1'b1;
                  found_nxt = found_r + 1'b1;
                end else begin
                  counters_nxt[CNT_CONFLICT] = saturate_add(counters_r[CNT_CONFLICT], 16'd1);
                end
              end else if (i_res_erased) begin
                next_block = 1'b1;
              end else if (page_wanted) begin
                page_seq_nxt  = i_res_seq;
                page_type_nxt = i_res_type;
                state_nxt     = S_LOOKUP;
              end else begin
                advance = 1'b1;
              end
            end

            default: ;
          endcase
        end
      end

      // Seal copies of the candidate, in scan order
      S_SEAL_NEXT: begin
        if (candidate_copy) begin
          tried_nxt      = tried_r + 1'b1;
          rreq_valid_nxt = 1'b1;
          rreq_nxt       = '{addr: candidate_addr, trailer_only: 1'b0};
          state_nxt      = S_READ;
        end else if (fallback_ok) begin
          below_nxt = 1'b1;
          copy_nxt  = '0;
          tried_nxt = '0;
        end else begin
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
        o_record_seq  = pages_n_r;
        o_record_type = 3'(PT_SEAL);
        o_record_addr = seal_addr_r;
        phase_nxt     = PH_PASS2;
        entry_nxt     = '0;
        found_nxt     = '0;
        state_nxt     = S_LIST_READ;
      end

      // Pass 2 page table check
      S_LOOKUP: begin
        o_lookup  = 1'b1;
        state_nxt = S_LOOKUP_WAIT;
      end

      S_LOOKUP_WAIT: begin
        expected_crc_nxt = i_expected_crc;
        if (i_found || i_unplaced) begin
          advance = 1'b1;
        end else begin
          rreq_valid_nxt        = 1'b1;
          rreq_nxt.trailer_only = 1'b0;
          state_nxt             = S_READ;
        end
      end

      // Wait for the reads and the sweep to settle before reporting
      S_FINISH, S_DRAIN: begin
        if (!rreq_valid_r && i_check_idle && i_read_idle && !i_clear_busy) begin
          state_nxt = S_IDLE;
          done_nxt  = 1'b1;
          if (state_r == S_DRAIN) begin
            result_nxt                    = RESULT_STOPPED;
            events_nxt[EV_RESUME_STOPPED] = 1'b1;
          end else begin
            result_nxt                 = outcome_r;
            events_nxt[EV_RESUME_DONE] = 1'b1;
            if (outcome_r == RESULT_VALID) begin
              fell_back_nxt  = below_r;
              generation_nxt = candidate;
              pages_nxt      = SEQ_CNT_W'(pages_n_r) + 1'b1;
            end
          end
        end
      end

      default: state_nxt = S_IDLE;
    endcase

    // Next page of the block, or the next scan entry
    if (next_block || (advance && (page_r + 1'b1 == block_pages_r))) begin
      entry_nxt = entry_r + 1'b1;
      state_nxt = S_LIST_READ;
    end else if (advance) begin
      page_nxt              = page_r + 1'b1;
      rreq_valid_nxt        = 1'b1;
      rreq_nxt.addr         = page_addr;
      rreq_nxt.addr.page    = page_nxt[PAGE_W-1:0];
      rreq_nxt.trailer_only = 1'b1;
      state_nxt             = S_READ;
    end

    // A stop ends the walk wherever it is. A request already offered stays
    // valid until fq takes it, so the drain counts it with the rest.
    if (i_stop && state_r != S_IDLE && state_r != S_DRAIN && !done_nxt) begin
      state_nxt      = S_DRAIN;
      rreq_valid_nxt = rreq_valid_r && !i_rreq_ready;
      rreq_nxt       = rreq_r;
      o_clear        = 1'b0;
      o_lookup       = 1'b0;
      o_record       = 1'b0;
    end
  end

  // Scan block
  always_ff @(posedge i_clk) begin
    if (capture_block) begin
      chan_r  <= i_list_chan;
      die_r   <= i_list_die;
      block_r <= i_list_block;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start && state_r == S_IDLE) begin
      list_count_r  <= (i_cfg.scan_count > 9'(LIST_ENTRIES)) ? LIST_COUNT_W'(LIST_ENTRIES) :
          LIST_COUNT_W'(i_cfg.scan_count);
      block_pages_r <= (i_cfg.pages_per_block > PAGE_COUNT_W'(BLOCK_PAGES)) ?
          PAGE_COUNT_W'(BLOCK_PAGES) : i_cfg.pages_per_block;
      gen_min_r <= i_cfg.gen_min;
      gen_max_r <= i_cfg.gen_max;
    end
  end

  // Candidate and pass registers, guarded by the state
  always_ff @(posedge i_clk) begin
    rreq_r         <= rreq_nxt;
    newest_r       <= newest_nxt;
    copy_addr_r    <= copy_addr_nxt;
    pages_n_r      <= pages_n_nxt;
    unplaced_r     <= unplaced_nxt;
    seal_addr_r    <= seal_addr_nxt;
    page_seq_r     <= page_seq_nxt;
    page_type_r    <= page_type_nxt;
    expected_crc_r <= expected_crc_nxt;
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= S_IDLE;
      phase_r        <= PH_PASS1;
      entry_r        <= '0;
      page_r         <= '0;
      rreq_valid_r   <= 1'b0;
      newest_valid_r <= 1'b0;
      copy_count_r   <= '0;
      tally_newest_r <= '0;
      tally_below_r  <= '0;
      stale_r        <= '0;
      below_r        <= 1'b0;
      copy_r         <= '0;
      found_r        <= '0;
      result_r       <= RESULT_NONE;
      outcome_r      <= RESULT_NONE;
      fell_back_r    <= 1'b0;
      tried_r        <= '0;
      tried_shown_r  <= '0;
      generation_r   <= '0;
      pages_r        <= '0;
      counters_r     <= '0;
      o_done         <= 1'b0;
      o_events       <= '0;
    end else begin
      state_r        <= state_nxt;
      phase_r        <= phase_nxt;
      entry_r        <= entry_nxt;
      page_r         <= page_nxt;
      rreq_valid_r   <= rreq_valid_nxt;
      newest_valid_r <= newest_valid_nxt;
      copy_count_r   <= copy_count_nxt;
      tally_newest_r <= tally_newest_nxt;
      tally_below_r  <= tally_below_nxt;
      stale_r        <= stale_nxt;
      below_r        <= below_nxt;
      copy_r         <= copy_nxt;
      found_r        <= found_nxt;
      result_r       <= result_nxt;
      outcome_r      <= outcome_nxt;
      fell_back_r    <= fell_back_nxt;
      tried_r        <= tried_nxt;
      tried_shown_r  <= tried_shown_nxt;
      generation_r   <= generation_nxt;
      pages_r        <= pages_nxt;
      counters_r     <= counters_nxt;
      o_done         <= done_nxt;
      o_events       <= events_nxt;
    end
  end

  // Outputs
  assign o_busy        = (state_r != S_IDLE);
  assign o_drain       = (state_r == S_DRAIN);
  assign o_rreq_valid  = i_rst_n && rreq_valid_r;
  assign o_rreq        = rreq_r;
  assign o_issue       = issue;
  assign o_issue_full  = !rreq_r.trailer_only;
  assign o_issue_seal  = (phase_r == PH_SEAL);
  assign o_gen_min     = gen_min_r;
  assign o_gen_max     = gen_max_r;
  assign o_candidate   = candidate;
  assign o_list_index  = entry_r[LIST_INDEX_W-1:0];
  assign o_clear_count = pages_n_r;
  assign o_lookup_seq  = page_seq_r;

  always_comb begin
    o_status      = '0;
    o_status[1:0] = result_r;
    o_status[2]   = fell_back_r;
    o_status[3]   = o_busy;
    o_status[7:4] = 4'(tried_shown_r);
  end

  assign o_generation = generation_r;
  assign o_pages      = pages_r;

  always_comb begin
    o_counters            = counters_r;
    o_counters[CNT_STALE] = (stale_r > TALLY_W'(16'hFFFF)) ? 16'hFFFF : stale_r[COUNTER_W-1:0];
  end

`ifndef SYNTHESIS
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

  // a stop issues nothing new
  property p_no_request_when_stopping;
    @(posedge i_clk) disable iff (!i_rst_n) o_drain && !$past(
        o_rreq_valid
    ) |-> !o_rreq_valid;
  endproperty
  a_no_request_when_stopping :
  assert property (p_no_request_when_stopping)
  else $error("psb_resume_scan read request raised while stopping");

  property p_one_in_flight;
    @(posedge i_clk) disable iff (!i_rst_n) $rose(
        o_rreq_valid
    ) |-> i_check_idle;
  endproperty
  a_one_in_flight :
  assert property (p_one_in_flight)
  else $error("psb_resume_scan second read offered while one is in flight");

  // loop bounds
  property p_walk_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) o_busy |-> (entry_r <= list_count_r) &&
        (32'(list_count_r) <= LIST_ENTRIES) && (page_r < block_pages_r || block_pages_r == '0) &&
        (32'(copy_r) <= COPIES);
  endproperty
  a_walk_bounded :
  assert property (p_walk_bounded)
  else $error("psb_resume_scan walk beyond its bounds");

  property p_fallback_once;
    @(posedge i_clk) disable iff (!i_rst_n) below_r && !$past(
        below_r
    ) |-> $past(
        o_busy
    );
  endproperty
  a_fallback_once :
  assert property (p_fallback_once)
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
    @(posedge i_clk) disable iff (!i_rst_n) phase_r == PH_PASS2 |-> accounted <= SEQ_CNT_W'(
        pages_n_r);
  endproperty
  a_found_bound :
  assert property (p_found_bound)
  else $error("psb_resume_scan more pages accounted for than the seal lists");

  property p_result_seen_when_waiting;
    @(posedge i_clk) disable iff (!i_rst_n) i_res_valid |-> state_r inside {S_READ, S_DRAIN};
  endproperty
  a_result_seen_when_waiting :
  assert property (p_result_seen_when_waiting)
  else $error("psb_resume_scan verdict arrived with no read in flight");
`endif

endmodule
