// Die walk of the resume scan. A sweep at the start links the scan list
// entries of each die, and every pass then runs all dies side by side, each
// reading its entries page by page with one read outstanding at a time. We
// offer at most one request a cycle, picked round-robin, and handle the
// trailer verdicts one at a time, so a die moves on only after its verdict or,
// for a wanted page in pass 2, after fetch has taken the full read's verdict.
// A read that does not decode is requested again at the next level of its
// order, and each die carries its entry's remembered level, which pass 1
// leaves in a small RAM for pass 2 of the newest generation.
module psb_resume_walk
  import psb_pkg::*;
  import psb_resume_pkg::*;
#(
    parameter int CHANNELS = 8,
    parameter int DIES     = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // scan settings, held by the sequencer
    input logic [LIST_COUNT_W-1:0] i_list_count,
    input logic [PAGE_COUNT_W-1:0] i_block_pages,
    input logic [       SEQ_W-1:0] i_pages_n,

    // retry table, frozen for the scan
    input logic [   LEVEL_W-1:0]               i_retry_count,
    input logic [RETRY_LEVELS:1][OFFSET_W-1:0] i_retry_offset,

    // sweep of the scan list, then one pass at a time; entries start at the
    // levels pass 1 left only in pass 2 of the newest generation
    input  logic i_sweep,
    input  logic i_pass,
    input  logic i_pass2,
    input  logic i_kept_levels,
    input  logic i_stop,
    output logic o_idle,

    // scan list, entry data the cycle after the grant
    output logic                    o_list_read,
    output logic [LIST_INDEX_W-1:0] o_list_index,
    input  logic                    i_list_grant,
    input  logic [      CHAN_W-1:0] i_list_chan,
    input  logic [       DIE_W-1:0] i_list_die,
    input  logic [     BLOCK_W-1:0] i_list_block,

    // trailer and page reads
    output logic      o_rreq_valid,
    input  logic      i_rreq_ready,
    output read_req_t o_rreq,

    // trailer verdicts, the payload fields go unused
    input logic i_res_valid,
    output logic o_res_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input verdict_t i_res,
    /* verilator lint_on UNUSEDSIGNAL */

    // one pulse per final trailer verdict, with its read and its attempts
    output logic                      o_trailer,
    output verdict_t                  o_trailer_res,
    output position_t                 o_trailer_position,
    output flash_addr_t               o_trailer_addr,
    output logic        [LEVEL_W-1:0] o_trailer_level,
    output logic                      o_trailer_retried,
    output logic                      o_trailer_recovered,

    // not-placed lookup, answer the cycle after
    output logic             o_lookup,
    output logic [SEQ_W-1:0] o_lookup_seq,
    input  logic             i_unplaced,

    // page wanted in pass 2
    output logic                      o_want,
    output logic        [PLACE_W-1:0] o_want_place,
    output logic        [  SEQ_W-1:0] o_want_seq,
    output logic        [        2:0] o_want_type,
    output logic                      o_want_earlier,
    output position_t                 o_want_position,
    output flash_addr_t               o_want_addr,

    // attempt of a die's full read, asked by fetch with its verdict
    input  logic [PLACE_W-1:0] i_query_place,
    output logic [LEVEL_W-1:0] o_query_level,
    output logic               o_query_first,
    output logic               o_query_last,

    // fetch has taken the final verdict of a die's full read, or asks for its
    // next attempt
    input logic               i_page_done,
    input logic               i_page_retry,
    input logic [PLACE_W-1:0] i_page_done_place
);

  localparam int RECORDS = CHANNELS * DIES;
  localparam int RECORD_W = (RECORDS > 1) ? $clog2(RECORDS) : 1;
  localparam int LINK_W = LIST_INDEX_W + BLOCK_W;

  typedef enum logic [2:0] {
    D_DONE,
    D_READY,
    D_WAIT,
    D_FULL,
    D_NEXT,
    D_LINK
  } die_state_e;

  typedef enum logic [1:0] {
    V_IDLE,
    V_CHECK,
    V_DECIDE
  } verdict_state_e;

  typedef enum logic [1:0] {
    GO_ADVANCE,
    GO_END,
    GO_PAGE,
    GO_RETRY
  } outcome_e;

  function automatic logic [RECORD_W-1:0] record_of(logic [PLACE_W-1:0] place);
    return RECORD_W'(32'(place[PLACE_W-1-:CHAN_W]) * DIES + 32'(place[DIE_W-1:0]));
  endfunction

  // sweep
  logic                              sweeping_r;
  logic           [LIST_COUNT_W-1:0] sweep_index_r;
  logic                              fill_valid_r;
  logic           [LIST_INDEX_W-1:0] fill_index_r;
  logic                              fill_ok;
  logic           [    RECORD_W-1:0] fill_record;
  logic           [     RECORDS-1:0] first_valid_r;
  logic           [LIST_INDEX_W-1:0] first_entry_r     [       RECORDS];
  logic           [     BLOCK_W-1:0] first_block_r     [       RECORDS];
  logic           [LIST_INDEX_W-1:0] last_entry_r      [       RECORDS];

  // next entry of the same die, with its block
  logic                              link_we;
  logic           [LIST_INDEX_W-1:0] link_waddr;
  logic           [      LINK_W-1:0] link_wdata;
  logic                              link_re;
  logic           [LIST_INDEX_W-1:0] link_raddr;
  logic           [      LINK_W-1:0] link_rdata;
  logic                              link_back_r;
  logic           [    RECORD_W-1:0] link_record_r;
  logic           [     RECORDS-1:0] link_wanted;
  logic                              link_found;
  logic           [    RECORD_W-1:0] link_pick;

  // die records
  logic           [     PLACE_W-1:0] record_place      [       RECORDS];
  die_state_e                        die_state_r       [       RECORDS];
  die_state_e                        die_state_nxt     [       RECORDS];
  logic           [     RECORDS-1:0] die_page_read_r;
  logic           [     RECORDS-1:0] die_page_read_nxt;
  logic           [LIST_INDEX_W-1:0] die_entry_r       [       RECORDS];
  logic           [LIST_INDEX_W-1:0] die_entry_nxt     [       RECORDS];
  logic           [     BLOCK_W-1:0] die_block_r       [       RECORDS];
  logic           [     BLOCK_W-1:0] die_block_nxt     [       RECORDS];
  logic           [      PAGE_W-1:0] die_page_r        [       RECORDS];
  logic           [      PAGE_W-1:0] die_page_nxt      [       RECORDS];
  logic           [     RECORDS-1:0] die_done;

  // remembered level of each die's entry, and the level of its attempt
  logic           [     LEVEL_W-1:0] die_level_r       [       RECORDS];
  logic           [     LEVEL_W-1:0] die_level_nxt     [       RECORDS];
  logic           [     LEVEL_W-1:0] die_try_r         [       RECORDS];
  logic           [     LEVEL_W-1:0] die_try_nxt       [       RECORDS];
  logic           [LIST_INDEX_W-1:0] die_prev_entry_r  [       RECORDS];
  logic           [     LEVEL_W-1:0] first_level_r     [       RECORDS];

  // Levels that pass 1 left, each kept at the entry before it on the die so
  // that the link read fetches the next entry's level beside its index. The
  // first entry of a die has none before it and is kept in a register.
  logic                              level_we;
  logic           [LIST_INDEX_W-1:0] level_waddr;
  logic           [     LEVEL_W-1:0] level_wdata;
  logic           [     LEVEL_W-1:0] level_rdata;
  logic           [     LEVEL_W-1:0] link_level;
  logic           [     LEVEL_W-1:0] first_level       [       RECORDS];

  // request pick
  logic           [     RECORDS-1:0] ready;
  logic                              pick_found;
  logic           [    RECORD_W-1:0] pick;
  logic                              pick_take;
  logic           [    RECORD_W-1:0] pointer_r;
  logic                              rreq_valid_r;
  flash_addr_t                       rreq_addr_r;
  read_kind_e                        rreq_kind_r;
  logic           [     LEVEL_W-1:0] rreq_level_r;
  logic           [    OFFSET_W-1:0] offset_of         [RETRY_LEVELS+1];

  // verdict in process
  verdict_state_e                    verdict_state_r;
  verdict_t                          res_r;
  logic           [    RECORD_W-1:0] res_record_r;
  position_t                         res_position_r;
  flash_addr_t                       res_addr_r;
  logic                              trailer_ok;
  logic                              candidate;
  logic                              lookup_r;
  logic                              decide;
  outcome_e                          outcome;
  logic           [    RECORD_W-1:0] page_done_record;
  logic           [     LEVEL_W-1:0] page_next_level;

  // attempt of the verdict in process
  logic           [     LEVEL_W-1:0] res_try_r;
  logic           [     LEVEL_W-1:0] res_start_r;
  logic           [     LEVEL_W-1:0] res_next_r;
  logic                              res_last_r;
  logic                              res_decoded;
  logic                              res_erased;
  logic           [     LEVEL_W-1:0] res_level;
  logic                              res_entry_end;
  logic                              res_first_entry_r;
  logic           [LIST_INDEX_W-1:0] res_prev_entry_r;

  // attempt asked for by fetch
  logic           [    RECORD_W-1:0] query_record;

  for (genvar chan = 0; chan < CHANNELS; chan++) begin : g_chan
    for (genvar die = 0; die < DIES; die++) begin : g_die
      assign record_place[chan*DIES+die] = {CHAN_W'(chan), DIE_W'(die)};
    end
  end

  // Sweep
  assign o_list_read = sweeping_r && (sweep_index_r != i_list_count);
  assign o_list_index = sweep_index_r[LIST_INDEX_W-1:0];

  assign fill_ok = fill_valid_r && (32'(i_list_chan) < CHANNELS) && (32'(i_list_die) < DIES) &&
      (i_block_pages != '0);
  assign fill_record = record_of({i_list_chan, i_list_die});

  assign link_we = fill_ok && first_valid_r[fill_record];
  assign link_waddr = last_entry_r[fill_record];
  assign link_wdata = {fill_index_r, i_list_block};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweeping_r    <= 1'b0;
      sweep_index_r <= '0;
      fill_valid_r  <= 1'b0;
      first_valid_r <= '0;
    end else if (i_sweep) begin
      sweeping_r    <= 1'b1;
      sweep_index_r <= '0;
      fill_valid_r  <= 1'b0;
      first_valid_r <= '0;
    end else if (i_stop) begin
      sweeping_r   <= 1'b0;
      fill_valid_r <= 1'b0;
    end else begin
      fill_valid_r <= o_list_read && i_list_grant;
      if (o_list_read && i_list_grant) begin
        sweep_index_r <= sweep_index_r + 1'b1;
      end
      if (sweeping_r && !o_list_read && !fill_valid_r) begin
        sweeping_r <= 1'b0;
      end
      if (fill_ok) begin
        first_valid_r[fill_record] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    fill_index_r <= o_list_index;
    if (fill_ok) begin
      if (!first_valid_r[fill_record]) begin
        first_entry_r[fill_record] <= fill_index_r;
        first_block_r[fill_record] <= i_list_block;
      end
      last_entry_r[fill_record] <= fill_index_r;
    end
  end

  // The last entry of each die keeps whatever link a former scan left, so we
  // compare with last_entry_r before following a link.
  psb_ram_1r1w #(
      .WIDTH(LINK_W),
      .DEPTH(LIST_ENTRIES)
  ) u_link (
      .i_clk  (i_clk),
      .i_we   (link_we),
      .i_waddr(link_waddr),
      .i_wdata(link_wdata),
      .i_re   (link_re),
      .i_raddr(link_raddr),
      .o_rdata(link_rdata)
  );

  psb_ram_1r1w #(
      .WIDTH(LEVEL_W),
      .DEPTH(LIST_ENTRIES)
  ) u_level (
      .i_clk  (i_clk),
      .i_we   (level_we),
      .i_waddr(level_waddr),
      .i_wdata(level_wdata),
      .i_re   (link_re),
      .i_raddr(link_raddr),
      .o_rdata(level_rdata)
  );

  // Link reads, lowest die first
  always_comb begin
    link_found = 1'b0;
    link_pick  = '0;
    for (int record = RECORDS - 1; record >= 0; record--) begin
      link_wanted[record] = (die_state_r[record] == D_NEXT);
      if (link_wanted[record]) begin
        link_found = 1'b1;
        link_pick  = RECORD_W'(record);
      end
    end
  end

  assign link_re = link_found && !i_stop;
  assign link_raddr = die_entry_r[link_pick];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_back_r <= 1'b0;
    end else begin
      link_back_r <= link_re;
    end
    link_record_r <= link_pick;
  end

  // Request pick, round-robin from the pointer
  always_comb begin
    logic                above_found;
    logic [RECORD_W-1:0] above;
    above_found = 1'b0;
    above       = '0;
    pick_found  = 1'b0;
    pick        = '0;
    for (int record = RECORDS - 1; record >= 0; record--) begin
      ready[record] = (die_state_r[record] == D_READY);
      if (ready[record]) begin
        pick_found = 1'b1;
        pick       = RECORD_W'(record);
        if (RECORD_W'(record) >= pointer_r) begin
          above_found = 1'b1;
          above       = RECORD_W'(record);
        end
      end
    end
    if (above_found) pick = above;
  end

  assign pick_take = pick_found && !i_stop && (!rreq_valid_r || i_rreq_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rreq_valid_r <= 1'b0;
      pointer_r    <= '0;
    end else begin
      if (pick_take) begin
        rreq_valid_r <= 1'b1;
        pointer_r    <= (32'(pick) == RECORDS - 1) ? '0 : pick + 1'b1;
      end else if (i_rreq_ready) begin
        rreq_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_take) begin
      rreq_addr_r.chan  <= record_place[pick][PLACE_W-1-:CHAN_W];
      rreq_addr_r.die   <= record_place[pick][DIE_W-1:0];
      rreq_addr_r.block <= die_block_r[pick];
      rreq_addr_r.page  <= die_page_r[pick];
      rreq_kind_r       <= die_page_read_r[pick] ? RK_PAGE : RK_TRAILER;
      rreq_level_r      <= die_try_r[pick];
    end
  end

  // The offset is looked up after the request register, off the pick path.
  always_comb begin
    offset_of[0] = '0;
    for (int level = 1; level <= RETRY_LEVELS; level++) begin
      offset_of[level] = i_retry_offset[level];
    end
  end

  assign o_rreq_valid = rreq_valid_r;
  assign o_rreq = '{addr: rreq_addr_r, kind: rreq_kind_r, read_offset: offset_of[rreq_level_r]};

  // Verdicts, one at a time
  assign o_res_ready = (verdict_state_r == V_IDLE);

  assign trailer_ok = !res_r.erased && !res_r.trailer_fail && res_r.header_ok && res_r.range_ok;
  assign candidate = i_pass2 && trailer_ok && res_r.link_match &&
      (res_r.page_type != PT_SEAL) && (res_r.seq < i_pages_n);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      verdict_state_r <= V_IDLE;
      lookup_r        <= 1'b0;
    end else begin
      unique case (verdict_state_r)
        V_IDLE:   if (i_res_valid) verdict_state_r <= V_CHECK;
        V_CHECK:  verdict_state_r <= V_DECIDE;
        V_DECIDE: verdict_state_r <= V_IDLE;
        default:  verdict_state_r <= V_IDLE;
      endcase
      lookup_r <= o_lookup;
    end
  end

  always_ff @(posedge i_clk) begin
    if (verdict_state_r == V_IDLE) begin
      res_r        <= i_res;
      res_record_r <= record_of(i_res.place);
    end
    if (verdict_state_r == V_CHECK) begin
      res_position_r <= '{entry: die_entry_r[res_record_r], page: die_page_r[res_record_r]};
      res_addr_r <= '{
          chan: record_place[res_record_r][PLACE_W-1-:CHAN_W],
          die: record_place[res_record_r][DIE_W-1:0],
          block: die_block_r[res_record_r],
          page: die_page_r[res_record_r]
      };
      res_try_r <= die_try_r[res_record_r];
      res_start_r <= die_level_r[res_record_r];
      res_next_r <= next_level(die_try_r[res_record_r], die_level_r[res_record_r]);
      res_last_r <= next_level(die_try_r[res_record_r], die_level_r[res_record_r]) > i_retry_count;
      res_first_entry_r <= die_entry_r[res_record_r] == first_entry_r[res_record_r];
      res_prev_entry_r <= die_prev_entry_r[res_record_r];
    end
  end

  // Erased is judged only at level 0. A trailer that decodes sets its
  // entry's level, whatever its header checks find.
  assign res_decoded = !res_r.trailer_fail;
  assign res_erased = res_r.erased && (res_try_r == '0);
  assign res_level = res_decoded ? res_try_r : res_start_r;

  assign o_lookup = (verdict_state_r == V_CHECK) && candidate && !i_stop;
  assign o_lookup_seq = res_r.seq;

  assign decide = (verdict_state_r == V_DECIDE) && !i_stop;
  always_comb begin
    if (res_erased) begin
      outcome = GO_END;
    end else if (!res_decoded && !res_last_r) begin
      outcome = GO_RETRY;
    end else if (lookup_r && !i_unplaced) begin
      outcome = GO_PAGE;
    end else begin
      outcome = GO_ADVANCE;
    end
  end

  // a failed attempt at a shifted level is never taken as erased
  always_comb begin
    o_trailer_res        = res_r;
    o_trailer_res.erased = res_erased;
  end

  assign o_trailer = decide && (outcome != GO_RETRY);
  assign o_trailer_position = res_position_r;
  assign o_trailer_addr = res_addr_r;
  assign o_trailer_level = res_try_r;
  assign o_trailer_retried = (res_try_r != res_start_r) && !res_erased;
  assign o_trailer_recovered = (res_try_r != res_start_r) && res_decoded;

  // Pass 1 leaves each entry's level when the entry ends
  assign res_entry_end = decide && !i_pass2 && ((outcome == GO_END) ||
      (outcome == GO_ADVANCE && {1'b0, res_position_r.page} + 1'b1 == i_block_pages));
  assign level_we = res_entry_end && !res_first_entry_r;
  assign level_waddr = res_prev_entry_r;
  assign level_wdata = res_level;

  always_ff @(posedge i_clk) begin
    for (int record = 0; record < RECORDS; record++) begin
      if (res_entry_end && res_first_entry_r && res_record_r == RECORD_W'(record)) begin
        first_level_r[record] <= res_level;
      end
    end
  end

  always_comb begin
    for (int record = 0; record < RECORDS; record++) begin
      first_level[record] = i_kept_levels ? first_level_r[record] : '0;
    end
  end
  assign link_level = i_kept_levels ? level_rdata : '0;

  // Attempt of a die's full read, for fetch
  assign query_record = record_of(i_query_place);
  assign o_query_level = die_try_r[query_record];
  assign o_query_first = die_try_r[query_record] == die_level_r[query_record];
  assign o_query_last = next_level(
      die_try_r[query_record], die_level_r[query_record]
  ) > i_retry_count;

  assign o_want = decide && (outcome == GO_PAGE);
  assign o_want_place = res_r.place;
  assign o_want_seq = res_r.seq;
  assign o_want_type = res_r.page_type[2:0];
  assign o_want_earlier = res_r.link_earlier;
  assign o_want_position = res_position_r;
  assign o_want_addr = res_addr_r;

  assign page_done_record = record_of(i_page_done_place);
  assign page_next_level = next_level(die_try_r[page_done_record], die_level_r[page_done_record]);

  // Die records
  always_comb begin
    for (int record = 0; record < RECORDS; record++) begin
      logic advance;
      logic finish;
      advance                   = 1'b0;
      finish                    = 1'b0;
      die_state_nxt[record]     = die_state_r[record];
      die_page_read_nxt[record] = die_page_read_r[record];
      die_entry_nxt[record]     = die_entry_r[record];
      die_block_nxt[record]     = die_block_r[record];
      die_page_nxt[record]      = die_page_r[record];
      die_level_nxt[record]     = die_level_r[record];
      die_try_nxt[record]       = die_try_r[record];

      if (i_pass) begin
        die_state_nxt[record]     = first_valid_r[record] ? D_READY : D_DONE;
        die_page_read_nxt[record] = 1'b0;
        die_entry_nxt[record]     = first_entry_r[record];
        die_block_nxt[record]     = first_block_r[record];
        die_page_nxt[record]      = '0;
        die_level_nxt[record]     = first_level[record];
        die_try_nxt[record]       = first_level[record];
      end else begin
        if (pick_take && pick == RECORD_W'(record)) begin
          die_state_nxt[record] = die_page_read_r[record] ? D_FULL : D_WAIT;
        end

        // a full read starts at the level its trailer decoded at
        if (decide && res_record_r == RECORD_W'(record)) begin
          die_level_nxt[record] = res_level;
          die_try_nxt[record]   = res_level;
          unique case (outcome)
            GO_END:  finish = 1'b1;
            GO_PAGE: begin
              die_state_nxt[record]     = D_READY;
              die_page_read_nxt[record] = 1'b1;
            end
            GO_RETRY: begin
              die_state_nxt[record] = D_READY;
              die_try_nxt[record]   = res_next_r;
            end
            default: advance = 1'b1;
          endcase
        end

        if (i_page_done && page_done_record == RECORD_W'(record)) begin
          advance = 1'b1;
          die_try_nxt[record] = die_level_r[record];
        end

        if (i_page_retry && page_done_record == RECORD_W'(record)) begin
          die_state_nxt[record] = D_READY;
          die_try_nxt[record]   = page_next_level;
        end

        if (link_re && link_pick == RECORD_W'(record)) begin
          die_state_nxt[record] = D_LINK;
        end

        if (link_back_r && link_record_r == RECORD_W'(record)) begin
          die_state_nxt[record]     = D_READY;
          die_page_read_nxt[record] = 1'b0;
          die_entry_nxt[record]     = link_rdata[LINK_W-1-:LIST_INDEX_W];
          die_block_nxt[record]     = link_rdata[BLOCK_W-1:0];
          die_page_nxt[record]      = '0;
          die_level_nxt[record]     = link_level;
          die_try_nxt[record]       = link_level;
        end

        // next page, or the end of the entry
        if (advance) begin
          if ({1'b0, die_page_r[record]} + 1'b1 == i_block_pages) begin
            finish = 1'b1;
          end else begin
            die_state_nxt[record]     = D_READY;
            die_page_read_nxt[record] = 1'b0;
            die_page_nxt[record]      = die_page_r[record] + 1'b1;
          end
        end

        if (finish) begin
          die_state_nxt[record] = (die_entry_r[record] == last_entry_r[record]) ? D_DONE : D_NEXT;
          die_page_read_nxt[record] = 1'b0;
        end

        if (i_stop) begin
          die_state_nxt[record] = D_DONE;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int record = 0; record < RECORDS; record++) begin
      if (!i_rst_n) begin
        die_state_r[record] <= D_DONE;
      end else begin
        die_state_r[record] <= die_state_nxt[record];
      end
      die_entry_r[record] <= die_entry_nxt[record];
      die_block_r[record] <= die_block_nxt[record];
      die_page_r[record]  <= die_page_nxt[record];
      die_level_r[record] <= die_level_nxt[record];
      die_try_r[record]   <= die_try_nxt[record];
      if (link_back_r && link_record_r == RECORD_W'(record)) begin
        die_prev_entry_r[record] <= die_entry_r[record];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      die_page_read_r <= '0;
    end else begin
      die_page_read_r <= die_page_read_nxt;
    end
  end

  always_comb begin
    for (int record = 0; record < RECORDS; record++) begin
      die_done[record] = (die_state_r[record] == D_DONE);
    end
  end

  assign o_idle = !sweeping_r && (&die_done) && (verdict_state_r == V_IDLE) && !rreq_valid_r &&
      !link_back_r;

`ifndef SYNTHESIS
  logic                       sva_res_take;
  logic      [  RECORD_W-1:0] sva_res_record;
  logic      [   RECORDS-1:0] sva_busy;
  logic                       sva_bounds_ok;
  logic                       sva_earlier_busy;
  logic      [   RECORDS-1:0] sva_seen_r;
  position_t                  sva_last_r        [RECORDS];
  logic      [   RECORDS-1:0] sva_last_full_r;
  position_t                  sva_pick_position;
  logic                       sva_order_ok;

  // levels tried by the read of each die
  logic      [RETRY_LEVELS:0] sva_tried_r       [RECORDS];
  logic      [   LEVEL_W-1:0] sva_last_level_r  [RECORDS];
  logic                       sva_same_read;
  logic                       sva_pick_full;
  logic      [   LEVEL_W-1:0] sva_pick_level;

  assign sva_res_take = i_res_valid && o_res_ready;
  assign sva_res_record = record_of(i_res.place);
  assign sva_pick_position = '{entry: die_entry_r[pick], page: die_page_r[pick]};

  always_comb begin
    sva_bounds_ok    = 1'b1;
    sva_earlier_busy = 1'b0;
    for (int record = 0; record < RECORDS; record++) begin
      sva_busy[record] = die_state_r[record] inside {D_WAIT, D_FULL};
      if (die_state_r[record] != D_DONE) begin
        if (32'(die_entry_r[record]) >= 32'(i_list_count)) sva_bounds_ok = 1'b0;
        if (32'(die_page_r[record]) >= 32'(i_block_pages)) sva_bounds_ok = 1'b0;
      end
      if (sva_busy[record] && die_entry_r[record] < die_entry_r[sva_res_record]) begin
        sva_earlier_busy = 1'b1;
      end
    end
  end

  // Reads of a die go up in position, a page read repeats its trailer's, and
  // a trailer is read again at its own position only as a retry.
  assign sva_pick_full = die_page_read_r[pick];
  assign sva_pick_level = die_try_r[pick];
  assign sva_same_read = sva_seen_r[pick] && sva_pick_position == sva_last_r[pick] &&
      sva_pick_full == sva_last_full_r[pick];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_pass) begin
      sva_seen_r <= '0;
    end else if (pick_take) begin
      sva_seen_r[pick]       <= 1'b1;
      sva_last_r[pick]       <= sva_pick_position;
      sva_last_full_r[pick]  <= sva_pick_full;
      sva_last_level_r[pick] <= sva_pick_level;
      if (sva_same_read) begin
        sva_tried_r[pick][sva_pick_level] <= 1'b1;
      end else begin
        sva_tried_r[pick] <= '0;
        sva_tried_r[pick][sva_pick_level] <= 1'b1;
      end
    end
  end

  assign sva_order_ok = sva_pick_full ?
      (sva_seen_r[pick] && sva_pick_position == sva_last_r[pick]) :
      (!sva_seen_r[pick] || sva_pick_position > sva_last_r[pick] || sva_same_read);

  // Each attempt of a read is at a level of its own, at most K, so a read
  // is commanded at most K + 1 times. The first starts at the die's level.
  property p_levels_once;
    @(posedge i_clk) disable iff (!i_rst_n) pick_take |-> sva_pick_level <= i_retry_count &&
        (sva_same_read ? !sva_tried_r[pick][sva_pick_level] : sva_pick_level == die_level_r[pick]);
  endproperty
  a_levels_once :
  assert property (p_levels_once)
  else $error("psb_resume_walk die %0d read again at level %0d", pick, sva_pick_level);

  property p_attempts_bound;
    @(posedge i_clk) disable iff (!i_rst_n) pick_take && sva_same_read |-> $countones(
        sva_tried_r[pick]
    ) <= 32'(i_retry_count);
  endproperty
  a_attempts_bound :
  assert property (p_attempts_bound)
  else $error("psb_resume_walk read of die %0d past %0d attempts", pick, i_retry_count + 1);

  // a full read starts at the level its trailer decoded at
  property p_page_start;
    @(posedge i_clk) disable iff (!i_rst_n) pick_take && sva_pick_full && !sva_same_read |->
        sva_pick_level == sva_last_level_r[pick];
  endproperty
  a_page_start :
  assert property (p_page_start)
  else $error("psb_resume_walk full read of die %0d not at its trailer's level", pick);

  // every entry of pass 1 and of pass 2 after a fall-back starts at level 0
  property p_entry_level;
    @(posedge i_clk) disable iff (!i_rst_n) pick_take && !i_kept_levels &&
        sva_pick_position.page == '0 && !sva_pick_full && !sva_same_read |-> sva_pick_level == '0;
  endproperty
  a_entry_level :
  assert property (p_entry_level)
  else $error("psb_resume_walk entry started above level 0 with no level kept");

  property p_offset_zero;
    @(posedge i_clk) disable iff (!i_rst_n)
        o_rreq_valid && (rreq_level_r == '0 || i_retry_count == '0) |-> o_rreq.read_offset == '0;
  endproperty
  a_offset_zero :
  assert property (p_offset_zero)
  else $error("psb_resume_walk read at level 0 or with retry off carries an offset");

  property p_erased_at_zero;
    @(posedge i_clk) disable iff (!i_rst_n) decide && outcome == GO_END |-> res_try_r == '0;
  endproperty
  a_erased_at_zero :
  assert property (p_erased_at_zero)
  else $error("psb_resume_walk entry ended on an erased trailer at a shifted level");

  property p_retry_failed;
    @(posedge i_clk) disable iff (!i_rst_n) decide && outcome == GO_RETRY |->
        !res_decoded && !res_last_r && res_next_r <= i_retry_count;
  endproperty
  a_retry_failed :
  assert property (p_retry_failed)
  else $error("psb_resume_walk retry of a trailer that decoded or has no level left");

  property p_page_retry_waited;
    @(posedge i_clk) disable iff (!i_rst_n) i_page_retry && !i_stop |->
        32'(page_done_record) < RECORDS && die_state_r[page_done_record] == D_FULL &&
        page_next_level <= i_retry_count && !i_page_done;
  endproperty
  a_page_retry_waited :
  assert property (p_page_retry_waited)
  else $error("psb_resume_walk page retry for a die with no full read or no level left");

  c_trailer_retry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) decide && outcome == GO_RETRY);

  c_erased_after_shifted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && outcome == GO_END && res_start_r != '0);

  c_kept_level_used :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      link_back_r && i_kept_levels && link_level != '0);

  property p_order;
    @(posedge i_clk) disable iff (!i_rst_n) pick_take |-> sva_order_ok;
  endproperty
  a_order :
  assert property (p_order)
  else $error("psb_resume_walk die read out of order");

  property p_rreq_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_rreq_valid && !i_rreq_ready |=> o_rreq_valid &&
        $stable(
        o_rreq
    );
  endproperty
  a_rreq_held :
  assert property (p_rreq_held)
  else $error("psb_resume_walk request dropped or changed while waiting");

  property p_no_request_when_stopping;
    @(posedge i_clk) disable iff (!i_rst_n) i_stop && !o_rreq_valid |=> !o_rreq_valid;
  endproperty
  a_no_request_when_stopping :
  assert property (p_no_request_when_stopping)
  else $error("psb_resume_walk request raised while stopping");

  property p_bounds;
    @(posedge i_clk) disable iff (!i_rst_n) sva_bounds_ok;
  endproperty
  a_bounds :
  assert property (p_bounds)
  else $error("psb_resume_walk die beyond SCAN_COUNT or the pages per block");

  property p_verdict_waited;
    @(posedge i_clk) disable iff (!i_rst_n) sva_res_take && !i_stop |->
        i_res.kind == RK_TRAILER && 32'(sva_res_record) < RECORDS &&
        die_state_r[sva_res_record] == D_WAIT;
  endproperty
  a_verdict_waited :
  assert property (p_verdict_waited)
  else $error("psb_resume_walk trailer verdict for a die with no trailer read");

  property p_page_done_waited;
    @(posedge i_clk) disable iff (!i_rst_n) i_page_done && !i_stop |->
        32'(page_done_record) < RECORDS && die_state_r[page_done_record] == D_FULL;
  endproperty
  a_page_done_waited :
  assert property (p_page_done_waited)
  else $error("psb_resume_walk page done for a die with no full read");

  property p_pass_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_pass || i_sweep |-> o_idle;
  endproperty
  a_pass_when_idle :
  assert property (p_pass_when_idle)
  else $error("psb_resume_walk pass or sweep started while the walk is busy");

  c_two_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $countones(sva_busy) >= 2);

  c_all_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      first_valid_r
  ) >= 2 && sva_busy == first_valid_r);

  c_later_entry_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sva_res_take && sva_earlier_busy);
`endif

endmodule
