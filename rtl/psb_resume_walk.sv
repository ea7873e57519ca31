// Die walk of the resume scan. A sweep at the start links the scan list
// entries of each die, and every pass then runs all dies side by side, each
// reading its entries page by page with one read outstanding at a time. We
// offer at most one request a cycle, picked round-robin, and handle the
// trailer verdicts one at a time, so a die moves on only after its verdict or,
// for a wanted page in pass 2, after fetch has taken the full read's verdict.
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

    // sweep of the scan list, then one pass at a time
    input  logic i_sweep,
    input  logic i_pass,
    input  logic i_pass2,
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

    // one pulse per verdict handled, with its read
    output logic        o_trailer,
    output verdict_t    o_trailer_res,
    output position_t   o_trailer_position,
    output flash_addr_t o_trailer_addr,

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

    // fetch has taken the verdict of a die's full read
    input logic               i_page_done,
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
    GO_PAGE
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
  logic           [LIST_INDEX_W-1:0] first_entry_r     [RECORDS];
  logic           [     BLOCK_W-1:0] first_block_r     [RECORDS];
  logic           [LIST_INDEX_W-1:0] last_entry_r      [RECORDS];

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
  logic           [     PLACE_W-1:0] record_place      [RECORDS];
  die_state_e                        die_state_r       [RECORDS];
  die_state_e                        die_state_nxt     [RECORDS];
  logic           [     RECORDS-1:0] die_page_read_r;
  logic           [     RECORDS-1:0] die_page_read_nxt;
  logic           [LIST_INDEX_W-1:0] die_entry_r       [RECORDS];
  logic           [LIST_INDEX_W-1:0] die_entry_nxt     [RECORDS];
  logic           [     BLOCK_W-1:0] die_block_r       [RECORDS];
  logic           [     BLOCK_W-1:0] die_block_nxt     [RECORDS];
  logic           [      PAGE_W-1:0] die_page_r        [RECORDS];
  logic           [      PAGE_W-1:0] die_page_nxt      [RECORDS];
  logic           [     RECORDS-1:0] die_done;

  // request pick
  logic           [     RECORDS-1:0] ready;
  logic                              pick_found;
  logic           [    RECORD_W-1:0] pick;
  logic                              pick_take;
  logic           [    RECORD_W-1:0] pointer_r;
  logic                              rreq_valid_r;
  read_req_t                         rreq_r;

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
      rreq_r.addr.chan  <= record_place[pick][PLACE_W-1-:CHAN_W];
      rreq_r.addr.die   <= record_place[pick][DIE_W-1:0];
      rreq_r.addr.block <= die_block_r[pick];
      rreq_r.addr.page  <= die_page_r[pick];
      rreq_r.kind       <= die_page_read_r[pick] ? RK_PAGE : RK_TRAILER;
      rreq_r.read_offset <= '0;
    end
  end

  assign o_rreq_valid = rreq_valid_r;
  assign o_rreq = rreq_r;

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
    end
  end

  assign o_lookup = (verdict_state_r == V_CHECK) && candidate && !i_stop;
  assign o_lookup_seq = res_r.seq;

  assign decide = (verdict_state_r == V_DECIDE) && !i_stop;
  always_comb begin
    if (res_r.erased) begin
      outcome = GO_END;
    end else if (lookup_r && !i_unplaced) begin
      outcome = GO_PAGE;
    end else begin
      outcome = GO_ADVANCE;
    end
  end

  assign o_trailer = decide;
  assign o_trailer_res = res_r;
  assign o_trailer_position = res_position_r;
  assign o_trailer_addr = res_addr_r;

  assign o_want = decide && (outcome == GO_PAGE);
  assign o_want_place = res_r.place;
  assign o_want_seq = res_r.seq;
  assign o_want_type = res_r.page_type[2:0];
  assign o_want_earlier = res_r.link_earlier;
  assign o_want_position = res_position_r;
  assign o_want_addr = res_addr_r;

  assign page_done_record = record_of(i_page_done_place);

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

      if (i_pass) begin
        die_state_nxt[record]     = first_valid_r[record] ? D_READY : D_DONE;
        die_page_read_nxt[record] = 1'b0;
        die_entry_nxt[record]     = first_entry_r[record];
        die_block_nxt[record]     = first_block_r[record];
        die_page_nxt[record]      = '0;
      end else begin
        if (pick_take && pick == RECORD_W'(record)) begin
          die_state_nxt[record] = die_page_read_r[record] ? D_FULL : D_WAIT;
        end

        if (decide && res_record_r == RECORD_W'(record)) begin
          unique case (outcome)
            GO_END:  finish = 1'b1;
            GO_PAGE: begin
              die_state_nxt[record]     = D_READY;
              die_page_read_nxt[record] = 1'b1;
            end
            default: advance = 1'b1;
          endcase
        end

        if (i_page_done && page_done_record == RECORD_W'(record)) begin
          advance = 1'b1;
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
  logic                     sva_res_take;
  logic      [RECORD_W-1:0] sva_res_record;
  logic      [ RECORDS-1:0] sva_busy;
  logic                     sva_bounds_ok;
  logic                     sva_earlier_busy;
  logic      [ RECORDS-1:0] sva_seen_r;
  position_t                sva_last_r        [RECORDS];
  position_t                sva_pick_position;
  logic                     sva_order_ok;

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

  // reads of a die go up in position, and a page read repeats its trailer's
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_pass) begin
      sva_seen_r <= '0;
    end else if (pick_take) begin
      sva_seen_r[pick] <= 1'b1;
      sva_last_r[pick] <= sva_pick_position;
    end
  end

  assign sva_order_ok = die_page_read_r[pick] ?
      (sva_seen_r[pick] && sva_pick_position == sva_last_r[pick]) :
      (!sva_seen_r[pick] || sva_pick_position > sva_last_r[pick]);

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
