// Page verdicts of pass 2. The walk hands us each page it wants read in full,
// and we hold it in the slot of its die until the final verdict of that read.
// We take one verdict at a time. An attempt with an uncorrectable codeword
// and a level left goes back to the walk for the next attempt. Otherwise we
// read the slot, look up the seal's CRC and the page table entry, then write
// the entry when the copy passes and is preferred over the stored one: level
// 0 first, then the lower scan position. Every page table update goes
// through this one path, so the result is the same in whatever order the
// verdicts come.
module psb_resume_fetch
  import psb_pkg::*;
  import psb_resume_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,
    input logic i_drain,

    // pages the walk wants
    input logic                      i_want,
    input logic        [PLACE_W-1:0] i_want_place,
    input logic        [  SEQ_W-1:0] i_want_seq,
    input logic        [        2:0] i_want_type,
    input logic                      i_want_earlier,
    input position_t                 i_want_position,
    input flash_addr_t               i_want_addr,

    // read requests to fq, to see which wants have their read made
    input logic      i_rreq_valid,
    input logic      i_rreq_ready,
    // only the die of a request is looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input read_req_t i_rreq,
    /* verilator lint_on UNUSEDSIGNAL */

    // page verdicts
    input  logic     i_res_valid,
    output logic     o_res_ready,
    // only the page checks of a verdict are looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input  verdict_t i_res,
    /* verilator lint_on UNUSEDSIGNAL */

    // attempt of the verdict's read, from the walk
    output logic [PLACE_W-1:0] o_query_place,
    input  logic [LEVEL_W-1:0] i_query_level,
    input  logic               i_query_first,
    input  logic               i_query_last,

    // to the scan
    output logic                      o_page_done,
    output logic                      o_page_retry,
    output logic        [PLACE_W-1:0] o_page_done_place,
    output logic                      o_empty,
    output logic                      o_idle,
    output logic                      o_page_found,
    output logic                      o_page_conflict,
    output logic        [        4:0] o_page_chunk_fails,
    output logic                      o_page_retried,
    output logic                      o_page_recovered,
    output position_t                 o_page_position,
    output flash_addr_t               o_page_addr,

    // seal CRC of a page, the cycle after the read
    output logic             o_crc_read,
    output logic [SEQ_W-1:0] o_crc_seq,
    input  logic [     31:0] i_crc,

    // page table entry, read then written
    output logic                        o_page_read,
    output logic                        o_page_write,
    output logic            [SEQ_W-1:0] o_page_seq,
    output manifest_entry_t             o_page_entry,
    // only the valid bit, position and level of the stored entry are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input  manifest_entry_t             i_page_entry
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SLOT,
    ST_WANT,
    ST_LOOKUP,
    ST_COMPARE,
    ST_DECIDE
  } state_e;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic [2:0]       ptype;
    logic             earlier;
    position_t        position;
    flash_addr_t      addr;
  } want_t;

  // slots
  logic      [ PLACES-1:0] valid_r;
  logic      [ PLACES-1:0] valid_nxt;
  logic      [ PLACES-1:0] issued_r;
  logic      [ PLACES-1:0] issued_nxt;
  logic      [PLACE_W-1:0] request_place;
  logic                    request_page;
  want_t                   want_in;
  want_t                   slot_rdata;

  // verdict in process
  state_e                  state_r;
  state_e                  state_nxt;
  logic                    take;
  logic      [PLACE_W-1:0] place_r;
  logic                    decoded_r;
  logic      [       31:0] res_crc_r;
  logic      [        4:0] chunk_fails_r;
  logic                    drop_r;
  want_t                   want_r;
  logic                    crc_ok_r;
  logic                    stored_valid_r;
  position_t               stored_position_r;
  logic      [LEVEL_W-1:0] stored_level_r;
  logic                    decide;
  logic                    pass;
  logic                    lower;
  logic                    preferred;

  // attempt of the read
  logic      [LEVEL_W-1:0] level_r;
  logic                    first_r;
  logic                    last_r;
  logic                    retry;

  // Slot contents, one entry a die
  assign want_in = '{
          seq: i_want_seq,
          ptype: i_want_type,
          earlier: i_want_earlier,
          position: i_want_position,
          addr: i_want_addr
      };

  psb_ram_1r1w #(
      .WIDTH($bits(want_t)),
      .DEPTH(PLACES)
  ) u_slots (
      .i_clk  (i_clk),
      .i_we   (i_want),
      .i_waddr(i_want_place),
      .i_wdata(want_in),
      .i_re   (state_r == ST_SLOT),
      .i_raddr(place_r),
      .o_rdata(slot_rdata)
  );

  // Page reads made for a want
  assign request_place = {i_rreq.addr.chan, i_rreq.addr.die};
  assign request_page = i_rreq_valid && i_rreq.kind == RK_PAGE;

  // Verdict steps
  assign o_res_ready = i_rst_n && state_r == ST_IDLE;
  assign take = i_res_valid && o_res_ready;

  // Only an attempt of a running scan gets another, and a stop ends the read.
  assign retry = (state_r == ST_WANT) && !decoded_r && !last_r && !drop_r && !i_drain;

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      ST_IDLE:    if (take) state_nxt = ST_SLOT;
      ST_SLOT:    state_nxt = ST_WANT;
      ST_WANT:    state_nxt = retry ? ST_IDLE : ST_LOOKUP;
      ST_LOOKUP:  state_nxt = ST_COMPARE;
      ST_COMPARE: state_nxt = ST_DECIDE;
      ST_DECIDE:  state_nxt = ST_IDLE;
      default:    state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      place_r       <= i_res.place;
      decoded_r     <= i_res.chunk_fails == '0 && !i_res.trailer_fail;
      res_crc_r     <= i_res.crc;
      chunk_fails_r <= i_res.chunk_fails;
      drop_r        <= i_drain;
    end
    if (state_r == ST_SLOT) begin
      level_r <= i_query_level;
      first_r <= i_query_first;
      last_r  <= i_query_last;
    end
    if (state_r == ST_WANT) begin
      want_r <= slot_rdata;
    end
    if (state_r == ST_COMPARE) begin
      crc_ok_r <= i_crc == res_crc_r;
      stored_valid_r    <= i_page_entry.valid;
      stored_position_r <= i_page_entry.position;
      stored_level_r    <= i_page_entry.level;
    end
  end

  assign o_query_place = place_r;

  // Table reads and the write
  assign o_crc_read = state_r == ST_LOOKUP && !drop_r;
  assign o_crc_seq = want_r.seq;
  assign o_page_read = o_crc_read;
  assign o_page_seq = want_r.seq;

  // A copy read at level 0 beats one read at a shifted level, and between
  // equals the lower scan position wins.
  assign decide = state_r == ST_DECIDE;
  assign pass = decoded_r && crc_ok_r;
  assign lower = want_r.position < stored_position_r;
  assign preferred = !stored_valid_r || ((level_r == '0) && (stored_level_r != '0)) ||
      (((level_r == '0) == (stored_level_r == '0)) && lower);

  assign o_page_write = decide && !drop_r && pass && preferred;
  assign o_page_entry = '{
          valid: 1'b1,
          ptype: want_r.ptype,
          earlier: want_r.earlier,
          addr: want_r.addr,
          position: want_r.position,
          level: level_r
      };

  assign o_page_found = decide && !drop_r && pass && !stored_valid_r;
  assign o_page_conflict = decide && !drop_r && !pass;
  assign o_page_chunk_fails = chunk_fails_r;
  assign o_page_done = decide;
  assign o_page_retry = retry;
  assign o_page_done_place = place_r;

  // a read counts as retried once, at its final verdict
  assign o_page_retried = decide && !drop_r && !first_r;
  assign o_page_recovered = decide && !drop_r && !first_r && decoded_r;
  assign o_page_position = want_r.position;
  assign o_page_addr = want_r.addr;

  assign o_empty = valid_r == '0 && state_r == ST_IDLE;
  assign o_idle = state_r == ST_IDLE;

  // Slot state. A stop drops the wants whose read was never asked for,
  // because the walk that would have asked has gone.
  always_comb begin
    valid_nxt  = valid_r;
    issued_nxt = issued_r;
    if (request_page && i_rreq_ready) issued_nxt[request_place] = 1'b1;
    if (decide) valid_nxt[place_r] = 1'b0;
    if (retry) issued_nxt[place_r] = 1'b0;
    if (i_drain) begin
      for (int place = 0; place < PLACES; place++) begin
        if (!issued_r[place] && !(request_page && request_place == PLACE_W'(place))) begin
          valid_nxt[place] = 1'b0;
        end
      end
    end
    if (i_clear) valid_nxt = '0;
    if (i_want) begin
      valid_nxt[i_want_place]  = 1'b1;
      issued_nxt[i_want_place] = 1'b0;
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= ST_IDLE;
      valid_r  <= '0;
      issued_r <= '0;
    end else begin
      state_r  <= state_nxt;
      valid_r  <= valid_nxt;
      issued_r <= issued_nxt;
    end
  end

`ifndef SYNTHESIS
  property p_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_res_ready;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else $error("psb_resume_fetch ready high in reset");

  property p_verdict_page;
    @(posedge i_clk) disable iff (!i_rst_n) i_res_valid |-> i_res.kind == RK_PAGE;
  endproperty
  a_verdict_page :
  assert property (p_verdict_page)
  else $error("psb_resume_fetch verdict of kind %0d", i_res.kind);

  property p_verdict_held_slot;
    @(posedge i_clk) disable iff (!i_rst_n) take |-> valid_r[i_res.place] && issued_r[i_res.place];
  endproperty
  a_verdict_held_slot :
  assert property (p_verdict_held_slot)
  else $error("psb_resume_fetch verdict for place %0d, which holds no read", i_res.place);

  property p_want_free_slot;
    @(posedge i_clk) disable iff (!i_rst_n) i_want |-> !valid_r[i_want_place];
  endproperty
  a_want_free_slot :
  assert property (p_want_free_slot)
  else $error("psb_resume_fetch want for place %0d, whose slot is held", i_want_place);

  property p_want_place;
    @(posedge i_clk) disable iff (!i_rst_n) i_want |->
        i_want_place == {i_want_addr.chan, i_want_addr.die} &&
        i_want_position.page == i_want_addr.page;
  endproperty
  a_want_place :
  assert property (p_want_place)
  else $error("psb_resume_fetch want whose address is not its place and position");

  // a page read only for a want, once
  property p_read_wanted;
    @(posedge i_clk) disable iff (!i_rst_n) request_page && i_rreq_ready |->
        valid_r[request_place] && !issued_r[request_place];
  endproperty
  a_read_wanted :
  assert property (p_read_wanted)
  else $error("psb_resume_fetch page read for place %0d with no want", request_place);

  // a slot is freed once per want, by its verdict
  property p_free_once;
    @(posedge i_clk) disable iff (!i_rst_n) decide |-> valid_r[place_r] && issued_r[place_r];
  endproperty
  a_free_once :
  assert property (p_free_once)
  else $error("psb_resume_fetch slot %0d freed while not held", place_r);

  property p_write_lower;
    @(posedge i_clk) disable iff (!i_rst_n) o_page_write && stored_valid_r &&
        (level_r == '0) == (stored_level_r == '0) |-> want_r.position < stored_position_r;
  endproperty
  a_write_lower :
  assert property (p_write_lower)
  else $error("psb_resume_fetch page %0d replaced by a copy no lower in the scan", want_r.seq);

  property p_keep_level0;
    @(posedge i_clk) disable iff (!i_rst_n) o_page_write && stored_valid_r |->
        stored_level_r != '0 || level_r == '0;
  endproperty
  a_keep_level0 :
  assert property (p_keep_level0)
  else $error("psb_resume_fetch page %0d read at level 0 replaced by a shifted copy", want_r.seq);

  // only an attempt with an uncorrectable codeword is retried
  property p_retry_failed;
    @(posedge i_clk) disable iff (!i_rst_n) o_page_retry |-> !decoded_r && !last_r &&
        valid_r[place_r] && issued_r[place_r];
  endproperty
  a_retry_failed :
  assert property (p_retry_failed)
  else $error("psb_resume_fetch page retry of a read that decoded or has no level left");

  property p_retried_first;
    @(posedge i_clk) disable iff (!i_rst_n) o_page_recovered |-> o_page_retried;
  endproperty
  a_retried_first :
  assert property (p_retried_first)
  else $error("psb_resume_fetch read recovered without a retry");

  c_page_retry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_page_retry);

  c_shifted_replaced :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_page_write && stored_valid_r && stored_level_r != '0 && level_r == '0 && !lower);

  c_shifted_loses :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && !drop_r && pass && stored_valid_r && stored_level_r == '0 && level_r != '0 && lower);

  property p_clear_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_clear |-> state_r == ST_IDLE && !i_res_valid;
  endproperty
  a_clear_idle :
  assert property (p_clear_idle)
  else $error("psb_resume_fetch cleared with a verdict in process");

  property p_want_alone;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_want && i_clear);
  endproperty
  a_want_alone :
  assert property (p_want_alone)
  else $error("psb_resume_fetch want in the cycle of a clear");

  // two verdicts of one page, the second right behind the first
  c_same_seq_back_to_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      take ##1 i_res_valid && i_res.seq == $past(
      i_res.seq
  ) && i_res.place != $past(
      i_res.place
  ));

  c_replace_higher :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_page_write && stored_valid_r);

  c_lose_to_lower :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && !drop_r && pass && stored_valid_r && !lower);

  c_dropped_want :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_drain && (valid_r & ~issued_r) != '0);
`endif

endmodule
