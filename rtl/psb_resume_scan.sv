// Pass sequencer of the resume engine. Pass 1 reads every trailer of the scan
// list, and psb_resume_newest keeps the newest generation G with up to four
// seal copies each for G and G - 1. A candidate's seal copies are then read in
// full until one checks out, the page table is cleared and pass 2 walks the
// trailers again, handing psb_resume_fetch every page whose trailer carries
// the generation that the seal's links give for its sequence number, with one
// fallback from G to G - 1. We keep one read of our own in flight and, after a
// stop, wait for every codeword already asked for to come back.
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

    // reads through fq
    output logic      o_rreq_valid,
    input  logic      i_rreq_ready,
    output read_req_t o_rreq,
    input  logic      i_read_idle,

    // checkers
    output logic                 o_rreq_seal,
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
    input  logic                 i_res_seal_ok,
    input  logic [    SEQ_W-1:0] i_res_pages,
    input  logic [SEQ_CNT_W-1:0] i_res_unplaced,
    input  logic                 i_res_link_match,

    // page reads of pass 2
    output logic              o_push,
    input  logic              i_push_ready,
    output logic [       7:0] o_push_type,
    input  logic              i_pending,
    input  logic              i_fetch_empty,
    output logic              o_walk_idle,
    output logic [CHAN_W-1:0] o_walk_chan,
    input  logic              i_page_record,
    input  logic              i_page_count,
    input  logic              i_page_conflict,
    input  logic [       4:0] i_page_chunk_fails,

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
    output logic                           o_record,
    output logic        [       SEQ_W-1:0] o_record_seq,
    output logic        [             2:0] o_record_type,
    output logic                           o_record_earlier,
    output flash_addr_t                    o_record_addr,

    // results
    output logic [         31:0]       o_status,
    output logic [    GEN_W-1:0]       o_generation,
    output logic [SEQ_CNT_W-1:0]       o_pages,
    output logic [          7:0][15:0] o_counters,
    output logic [   EVENTS-1:0]       o_events,
    output logic [    GEN_W-1:0]       o_newest_gen
);

  localparam int BLOCK_PAGES = 2 ** PAGE_W;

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
  logic walk_wait_r;
  logic walk_wait_nxt;

  // generations seen in pass 1
  logic newest_clear;
  logic newest_take;
  logic newest_valid;
  logic [GEN_W-1:0] newest;
  logic [1:0][COPY_W-1:0] copy_count;
  flash_addr_t [1:0][COPIES-1:0] copy_addr;
  logic [TALLY_W-1:0] stale;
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
  logic [SEQ_CNT_W-1:0] accounted;

  // results
  result_e outcome_r;
  result_e outcome_nxt;
  logic [COPY_W-1:0] tried_r;
  logic [COPY_W-1:0] tried_nxt;
  logic show_tried;
  logic [COUNTERS-1:0] count;
  logic done_nxt;

  // Addresses
  assign page_addr = '{chan: chan_r, die: die_r, block: block_r, page: page_r[PAGE_W-1:0]};
  assign candidate = below_r ? newest_minus_one : newest;
  assign candidate_copy = (copy_r < copy_count[below_r]);
  assign candidate_addr = copy_addr[below_r][copy_r[1:0]];
  assign fallback_ok = !below_r && (copy_count[1] != '0);
  assign newest_minus_one = newest - 1'b1;

  assign list_entry_ok = (32'(i_list_chan) < CHANNELS) && (32'(i_list_die) < DIES) &&
      (block_pages_r != '0);

  // Verdicts
  assign trailer_ok = !i_res_trailer_fail && i_res_header_ok && i_res_range_ok;
  assign page_wanted = trailer_ok && i_res_link_match && (i_res_type != PT_SEAL) &&
      (i_res_seq < pages_n_r);
  assign seal_good = (i_res_chunk_fails == '0) && i_res_header_ok && i_res_crc_match &&
      i_res_seal_ok && (i_res_type == PT_SEAL) && (i_res_generation == candidate);
  assign accounted = found_r + unplaced_r;

  assign issue = rreq_valid_r && i_rreq_ready;

  // Generations of pass 1
  assign newest_clear = i_start && state_r == S_IDLE;
  assign newest_take = state_r == S_READ && phase_r == PH_PASS1 && i_res_valid && trailer_ok;

  psb_resume_newest u_newest (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (newest_clear),
      .i_take        (newest_take),
      .i_generation  (i_res_generation),
      .i_seal        (i_res_type == PT_SEAL),
      .i_addr        (rreq_r.addr),
      .o_newest_valid(newest_valid),
      .o_newest      (newest),
      .o_copy_count  (copy_count),
      .o_copy_addr   (copy_addr),
      .o_stale       (stale)
  );

  // Sequencer
  always_comb begin
    state_nxt      = state_r;
    phase_nxt      = phase_r;
    entry_nxt      = entry_r;
    page_nxt       = page_r;
    capture_block  = 1'b0;
    rreq_valid_nxt = rreq_valid_r && !i_rreq_ready;
    rreq_nxt       = rreq_r;
    below_nxt      = below_r;
    copy_nxt       = copy_r;
    pages_n_nxt    = pages_n_r;
    unplaced_nxt   = unplaced_r;
    found_nxt      = found_r + SEQ_CNT_W'(i_page_record);
    seal_addr_nxt  = seal_addr_r;
    page_seq_nxt   = page_seq_r;
    page_type_nxt  = page_type_r;
    walk_wait_nxt  = walk_wait_r;
    outcome_nxt    = outcome_r;
    tried_nxt      = tried_r;
    done_nxt       = 1'b0;
    show_tried     = 1'b0;
    count          = '0;
    o_list_read    = 1'b0;
    o_clear        = 1'b0;
    o_lookup       = 1'b0;
    o_push         = 1'b0;
    o_record       = 1'b0;
    advance        = 1'b0;
    next_block     = 1'b0;

    unique case (state_r)
      S_IDLE: begin
        if (i_start) begin
          state_nxt = S_LIST_READ;
          phase_nxt = PH_PASS1;
          entry_nxt = '0;
          page_nxt  = '0;
          below_nxt = 1'b0;
        end
      end

      // Scan list walk, shared by both passes
      S_LIST_READ: begin
        if (entry_r == list_count_r) begin
          if (phase_r == PH_PASS1 && !newest_valid) begin
            outcome_nxt = RESULT_INVALID;
            state_nxt   = S_FINISH;
          end else if (phase_r == PH_PASS1) begin
            copy_nxt  = '0;
            tried_nxt = '0;
            phase_nxt = PH_SEAL;
            state_nxt = S_SEAL_NEXT;
          end else if (!i_fetch_empty) begin
            // pages still being read
          end else if (accounted == SEQ_CNT_W'(pages_n_r)) begin
            outcome_nxt = RESULT_VALID;
            show_tried  = 1'b1;
            state_nxt   = S_FINISH;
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
              trailer_only: 1'b1,
              decoder: '0
          };
          state_nxt = S_READ;
        end else begin
          next_block = 1'b1;
        end
      end

      // One read of our own in flight, then its verdict
      S_READ: begin
        if (i_res_valid) begin
          unique case (phase_r)
            PH_PASS1: begin
              advance = 1'b1;
              if (i_res_erased) begin
                next_block = 1'b1;
                count[CNT_ERASED] = 1'b1;
              end else if (i_res_trailer_fail) begin
                count[CNT_UNCORRECTED] = 1'b1;
              end else if (!i_res_header_ok) begin
                count[CNT_HEADER] = 1'b1;
              end else if (!i_res_range_ok) begin
                count[CNT_RANGE] = 1'b1;
              end
            end

            PH_SEAL: begin
              if (seal_good) begin
                pages_n_nxt   = i_res_pages;
                unplaced_nxt  = i_res_unplaced;
                seal_addr_nxt = rreq_r.addr;
                state_nxt     = S_CLEAR;
              end else begin
                count[CNT_SEAL_FAIL] = 1'b1;
                copy_nxt             = copy_r + 1'b1;
                state_nxt            = S_SEAL_NEXT;
              end
            end

            PH_PASS2: begin
              if (i_res_erased) begin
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
          rreq_nxt       = '{addr: candidate_addr, trailer_only: 1'b0, decoder: '0};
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
        o_record  = 1'b1;
        phase_nxt = PH_PASS2;
        entry_nxt = '0;
        found_nxt = '0;
        state_nxt = S_LIST_READ;
      end

      // Pass 2 page table check. A page recorded from a verdict takes the
      // table port first.
      S_LOOKUP: begin
        if (!i_page_record) begin
          o_lookup  = 1'b1;
          state_nxt = S_LOOKUP_WAIT;
        end
      end

      // While an earlier copy of the page is still being read we look again
      // once its verdict is in, so the first copy in scan order that passes
      // is the one recorded.
      S_LOOKUP_WAIT: begin
        if (i_found || i_unplaced) begin
          walk_wait_nxt = 1'b0;
          advance       = 1'b1;
        end else if (i_pending || !i_push_ready) begin
          walk_wait_nxt = 1'b1;
          state_nxt     = S_LOOKUP;
        end else begin
          walk_wait_nxt = 1'b0;
          o_push        = 1'b1;
          advance       = 1'b1;
        end
      end

      // Wait for the reads and the sweep to settle before reporting
      S_FINISH, S_DRAIN: begin
        if (!rreq_valid_r && i_check_idle && i_read_idle && !i_clear_busy && i_fetch_empty) begin
          state_nxt = S_IDLE;
          done_nxt  = 1'b1;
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
      o_push         = 1'b0;
      o_record       = 1'b0;
      walk_wait_nxt  = 1'b0;
    end

    // page verdicts from psb_resume_fetch
    count[CNT_CHUNK_FAIL] = i_page_count;
    count[CNT_CONFLICT]   = i_page_conflict;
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
      list_count_r <= LIST_COUNT_W'(i_cfg.scan_count);
      block_pages_r <= (i_cfg.pages_per_block > PAGE_COUNT_W'(BLOCK_PAGES)) ?
          PAGE_COUNT_W'(BLOCK_PAGES) : i_cfg.pages_per_block;
      gen_min_r <= i_cfg.gen_min;
      gen_max_r <= i_cfg.gen_max;
    end
  end

  // Candidate and pass registers, guarded by the state
  always_ff @(posedge i_clk) begin
    rreq_r      <= rreq_nxt;
    pages_n_r   <= pages_n_nxt;
    unplaced_r  <= unplaced_nxt;
    seal_addr_r <= seal_addr_nxt;
    page_seq_r  <= page_seq_nxt;
    page_type_r <= page_type_nxt;
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= S_IDLE;
      phase_r      <= PH_PASS1;
      entry_r      <= '0;
      page_r       <= '0;
      rreq_valid_r <= 1'b0;
      walk_wait_r  <= 1'b0;
      below_r      <= 1'b0;
      copy_r       <= '0;
      found_r      <= '0;
      outcome_r    <= RESULT_NONE;
      tried_r      <= '0;
      o_done       <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      phase_r      <= phase_nxt;
      entry_r      <= entry_nxt;
      page_r       <= page_nxt;
      rreq_valid_r <= rreq_valid_nxt;
      walk_wait_r  <= walk_wait_nxt;
      below_r      <= below_nxt;
      copy_r       <= copy_nxt;
      found_r      <= found_nxt;
      outcome_r    <= outcome_nxt;
      tried_r      <= tried_nxt;
      o_done       <= done_nxt;
    end
  end

  // Outputs
  assign o_busy = (state_r != S_IDLE);
  assign o_drain = (state_r == S_DRAIN);
  assign o_rreq_valid = i_rst_n && rreq_valid_r;
  assign o_rreq = rreq_r;
  assign o_rreq_seal = (phase_r == PH_SEAL);
  assign o_gen_min = gen_min_r;
  assign o_gen_max = gen_max_r;
  assign o_candidate = candidate;
  assign o_list_index = entry_r[LIST_INDEX_W-1:0];
  assign o_clear_count = pages_n_r;
  assign o_lookup_seq = page_seq_r;
  assign o_newest_gen = newest_valid ? newest : '0;

  // seal entry of the page table
  assign o_record_seq = pages_n_r;
  assign o_record_type = 3'(PT_SEAL);
  assign o_record_earlier = 1'b0;
  assign o_record_addr = seal_addr_r;

  // page wanted by the walk
  assign o_push_type = page_type_r;
  assign o_walk_chan = chan_r;
  assign o_walk_idle = (phase_r == PH_PASS2) && (walk_wait_r ||
      (state_r == S_LIST_READ && entry_r == list_count_r));

  // Results
  psb_resume_result u_result (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (newest_clear),
      .i_busy       (o_busy),
      .i_count      (count),
      .i_chunk_fails(i_page_chunk_fails),
      .i_stale      (stale),
      .i_show_tried (show_tried),
      .i_tried      (tried_r),
      .i_report     (done_nxt),
      .i_stopped    (state_r == S_DRAIN),
      .i_outcome    (outcome_r),
      .i_fell_back  (below_r),
      .i_generation (candidate),
      .i_pages      (SEQ_CNT_W'(pages_n_r) + 1'b1),
      .o_status     (o_status),
      .o_generation (o_generation),
      .o_pages      (o_pages),
      .o_counters   (o_counters),
      .o_events     (o_events)
  );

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

  logic [1:0] sva_reads_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_reads_r <= '0;
    end else begin
      sva_reads_r <= sva_reads_r + 2'(issue) - 2'(i_res_valid);
    end
  end

  property p_one_in_flight;
    @(posedge i_clk) disable iff (!i_rst_n) issue |-> sva_reads_r == '0;
  endproperty
  a_one_in_flight :
  assert property (p_one_in_flight)
  else $error("psb_resume_scan second read of its own issued while one is in flight");

  // loop bounds, with SCAN_COUNT above the list refused by the registers
  property p_scan_count_fits;
    @(posedge i_clk) disable iff (!i_rst_n) i_start && state_r == S_IDLE |->
        32'(i_cfg.scan_count) <= LIST_ENTRIES;
  endproperty
  a_scan_count_fits :
  assert property (p_scan_count_fits)
  else $error("psb_resume_scan SCAN_COUNT above the scan list");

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

  // A page is handed on in pass 2 only after its trailer matched the
  // generation of its link.
  logic sva_link_match_r;

  always_ff @(posedge i_clk) begin
    if (i_res_valid) sva_link_match_r <= i_res_link_match;
  end

  property p_page_read_on_link;
    @(posedge i_clk) disable iff (!i_rst_n) o_push |-> phase_r == PH_PASS2 && sva_link_match_r;
  endproperty
  a_page_read_on_link :
  assert property (p_page_read_on_link)
  else $error("psb_resume_scan page wanted for a trailer off its link's generation");

  property p_walk_trailers;
    @(posedge i_clk) disable iff (!i_rst_n) issue && phase_r == PH_PASS2 |-> rreq_r.trailer_only;
  endproperty
  a_walk_trailers :
  assert property (p_walk_trailers)
  else $error("psb_resume_scan full read of its own in pass 2");

  // the table port is never shared in a cycle
  property p_lookup_alone;
    @(posedge i_clk) disable iff (!i_rst_n) o_lookup || o_record |-> !i_page_record;
  endproperty
  a_lookup_alone :
  assert property (p_lookup_alone)
  else $error("psb_resume_scan table lookup or seal entry beside a page record");

  // pass 2 ends only once every page read is back
  property p_pass2_settled;
    @(posedge i_clk) disable iff (!i_rst_n) phase_r == PH_PASS2 && phase_nxt != PH_PASS2 |->
        i_fetch_empty;
  endproperty
  a_pass2_settled :
  assert property (p_pass2_settled)
  else $error("psb_resume_scan left pass 2 with page reads outstanding");

  property p_result_seen_when_waiting;
    @(posedge i_clk) disable iff (!i_rst_n) i_res_valid |-> state_r inside {S_READ, S_DRAIN};
  endproperty
  a_result_seen_when_waiting :
  assert property (p_result_seen_when_waiting)
  else $error("psb_resume_scan verdict arrived with no read in flight");

  // The walk's channel in pass 2, rebuilt from the walk's own trailer reads
  // and from the lookups that ended in a wait. A block is started when its
  // first trailer read is offered, so the channel is that of the read on
  // offer or else of the last one.
  logic              sva_walking;
  logic              sva_started_r;
  logic [CHAN_W-1:0] sva_chan_r;
  logic [CHAN_W-1:0] sva_chan;
  logic              sva_lookup_r;
  logic              sva_wait_r;
  logic              sva_passed;

  assign sva_walking = phase_r == PH_PASS2 &&
      state_r inside {S_LIST_READ, S_LIST_WAIT, S_READ, S_LOOKUP, S_LOOKUP_WAIT};
  assign sva_chan = o_rreq_valid ? o_rreq.addr.chan : sva_chan_r;
  assign sva_passed = entry_r == list_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !sva_walking) begin
      sva_started_r <= 1'b0;
      sva_lookup_r  <= 1'b0;
      sva_wait_r    <= 1'b0;
    end else begin
      if (o_rreq_valid) sva_started_r <= 1'b1;
      sva_lookup_r <= o_lookup;
      if (sva_lookup_r) sva_wait_r <= !(i_found || i_unplaced || o_push);
    end
    if (o_rreq_valid) sva_chan_r <= o_rreq.addr.chan;
  end

  property p_walk_chan;
    @(posedge i_clk) disable iff (!i_rst_n) sva_walking && (sva_started_r || o_rreq_valid) &&
        !sva_wait_r && !sva_passed |-> !o_walk_idle && o_walk_chan == sva_chan;
  endproperty
  a_walk_chan :
  assert property (p_walk_chan)
  else
    $error(
        "psb_resume_scan walk's channel %0d, its last block started is on %0d",
        o_walk_chan,
        sva_chan
    );

  property p_walk_lapse;
    @(posedge i_clk) disable iff (!i_rst_n) sva_walking && (sva_wait_r || sva_passed) |->
        o_walk_idle;
  endproperty
  a_walk_lapse :
  assert property (p_walk_lapse)
  else $error("psb_resume_scan walk's channel held while the walk waits or has ended");

  // the channel moves on between two entries, with no lapse in between
  c_walk_chan_moves :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      sva_walking && sva_started_r && !sva_wait_r && !sva_passed && !$past(
      o_walk_idle
  ) && o_walk_chan != $past(
      o_walk_chan
  ));

  c_walk_lapse_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sva_walking && sva_wait_r && !$past(
      sva_wait_r
  ));

  c_walk_lapse_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      sva_walking && sva_passed && !i_fetch_empty);
`endif

endmodule
