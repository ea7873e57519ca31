// Generations seen in pass 1 of the resume scan. We keep the newest accepted
// generation G, the four seal copies of G and of G - 1 with the lowest scan
// positions and the levels their trailers decoded at, and how many accepted
// trailers each generation holds. Copies are inserted in position order
// because verdicts come in any order, and a copy of a page that is already
// kept (a block listed twice) only moves that copy down. When a newer
// generation turns up, G moves down to G - 1 if it is exactly one below, and
// every trailer that drops out of the pair is counted as stale.
module psb_resume_newest
  import psb_pkg::*;
  import psb_resume_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // a new scan
    input logic i_clear,

    // one accepted trailer of pass 1
    input logic                      i_take,
    input logic        [  GEN_W-1:0] i_generation,
    input logic                      i_seal,
    input flash_addr_t               i_addr,
    input position_t                 i_position,
    input logic        [LEVEL_W-1:0] i_level,

    output logic                                               o_newest_valid,
    output logic        [  GEN_W-1:0]                          o_newest,
    output logic        [        1:0][COPY_W-1:0]              o_copy_count,
    output flash_addr_t [        1:0][COPIES-1:0]              o_copy_addr,
    output position_t   [        1:0][COPIES-1:0]              o_copy_position,
    output logic        [        1:0][COPIES-1:0][LEVEL_W-1:0] o_copy_level,
    output logic        [TALLY_W-1:0]                          o_stale
);

  // copies of one generation, lowest position first
  typedef struct packed {
    logic [COPY_W-1:0]              count;
    position_t [COPIES-1:0]         position;
    flash_addr_t [COPIES-1:0]       addr;
    logic [COPIES-1:0][LEVEL_W-1:0] level;
  } copies_t;

  // A copy with the address of a kept one is the same page seen through a
  // second list entry. It takes no new place, and only a lower position moves
  // the kept copy down, with the level read there, shifting the copies between
  // up by one.
  function automatic copies_t insert(copies_t copies, position_t position, flash_addr_t addr,
                                     logic [LEVEL_W-1:0] level);
    copies_t result;
    logic [COPY_W-1:0] slot;
    logic [COPY_W-1:0] last;
    logic same;
    result = copies;
    slot   = '0;
    last   = COPY_W'(COPIES - 1);
    same   = 1'b0;
    for (int copy = 0; copy < COPIES; copy++) begin
      if (COPY_W'(copy) < copies.count && copies.position[copy] < position) begin
        slot = slot + 1'b1;
      end
      if (COPY_W'(copy) < copies.count && copies.addr[copy] == addr) begin
        same = 1'b1;
        last = COPY_W'(copy);
      end
    end

    // a kept copy below the new one has slot above last, so nothing moves
    for (int copy = 0; copy < COPIES; copy++) begin
      if (COPY_W'(copy) == slot && slot <= last) begin
        result.position[copy] = position;
        result.addr[copy]     = addr;
        result.level[copy]    = level;
      end else if (COPY_W'(copy) > slot && COPY_W'(copy) <= last) begin
        result.position[copy] = copies.position[copy-1];
        result.addr[copy]     = copies.addr[copy-1];
        result.level[copy]    = copies.level[copy-1];
      end
    end
    if (!same && copies.count != COPY_W'(COPIES)) begin
      result.count = copies.count + 1'b1;
    end
    return result;
  endfunction

  logic                  newest_valid_r;
  logic                  newest_valid_nxt;
  logic    [  GEN_W-1:0] newest_r;
  logic    [  GEN_W-1:0] newest_nxt;
  copies_t [        1:0] copies_r;
  copies_t [        1:0] copies_nxt;
  logic    [TALLY_W-1:0] tally_newest_r;
  logic    [TALLY_W-1:0] tally_newest_nxt;
  logic    [TALLY_W-1:0] tally_below_r;
  logic    [TALLY_W-1:0] tally_below_nxt;
  logic    [TALLY_W-1:0] stale_r;
  logic    [TALLY_W-1:0] stale_nxt;
  logic    [    GEN_W:0] newest_plus_one;
  logic    [  GEN_W-1:0] newest_minus_one;

  assign newest_plus_one  = {1'b0, newest_r} + 1'b1;
  assign newest_minus_one = newest_r - 1'b1;

  always_comb begin
    newest_valid_nxt = newest_valid_r;
    newest_nxt       = newest_r;
    copies_nxt       = copies_r;
    tally_newest_nxt = tally_newest_r;
    tally_below_nxt  = tally_below_r;
    stale_nxt        = stale_r;

    if (i_clear) begin
      newest_valid_nxt    = 1'b0;
      copies_nxt[0].count = '0;
      copies_nxt[1].count = '0;
      tally_newest_nxt    = '0;
      tally_below_nxt     = '0;
      stale_nxt           = '0;
    end else if (i_take) begin
      if (!newest_valid_r || (i_generation > newest_r)) begin
        // newer generation
        newest_valid_nxt    = 1'b1;
        newest_nxt          = i_generation;
        copies_nxt[0].count = '0;
        copies_nxt[1].count = '0;
        tally_newest_nxt    = TALLY_W'(1);
        tally_below_nxt     = '0;
        stale_nxt           = stale_r + tally_newest_r + tally_below_r;
        if (newest_valid_r && ({1'b0, i_generation} == newest_plus_one)) begin
          copies_nxt[1]   = copies_r[0];
          tally_below_nxt = tally_newest_r;
          stale_nxt       = stale_r + tally_below_r;
        end
        if (i_seal) begin
          copies_nxt[0].count       = COPY_W'(1);
          copies_nxt[0].position[0] = i_position;
          copies_nxt[0].addr[0]     = i_addr;
          copies_nxt[0].level[0]    = i_level;
        end
      end else if (i_generation == newest_r) begin
        tally_newest_nxt = tally_newest_r + 1'b1;
        if (i_seal) begin
          copies_nxt[0] = insert(copies_r[0], i_position, i_addr, i_level);
        end
      end else if (i_generation == newest_minus_one) begin
        tally_below_nxt = tally_below_r + 1'b1;
        if (i_seal) begin
          copies_nxt[1] = insert(copies_r[1], i_position, i_addr, i_level);
        end
      end else begin
        stale_nxt = stale_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    newest_r <= newest_nxt;
  end

  // only the counts need a reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      newest_valid_r    <= 1'b0;
      copies_r[0].count <= '0;
      copies_r[1].count <= '0;
      tally_newest_r    <= '0;
      tally_below_r     <= '0;
      stale_r           <= '0;
    end else begin
      newest_valid_r <= newest_valid_nxt;
      copies_r       <= copies_nxt;
      tally_newest_r <= tally_newest_nxt;
      tally_below_r  <= tally_below_nxt;
      stale_r        <= stale_nxt;
    end
  end

  assign o_newest_valid = newest_valid_r;
  assign o_newest       = newest_r;
  assign o_stale        = stale_r;

  for (genvar list = 0; list < 2; list++) begin : g_out
    assign o_copy_count[list] = copies_r[list].count;
    assign o_copy_addr[list] = copies_r[list].addr;
    assign o_copy_position[list] = copies_r[list].position;
    assign o_copy_level[list] = copies_r[list].level;
  end

`ifndef SYNTHESIS
  property p_copies_bound;
    @(posedge i_clk) disable iff (!i_rst_n)
        copies_r[0].count <= COPY_W'(COPIES) && copies_r[1].count <= COPY_W'(COPIES);
  endproperty
  a_copies_bound :
  assert property (p_copies_bound)
  else $error("psb_resume_newest more than %0d seal copies kept", COPIES);

  property p_newest_grows;
    @(posedge i_clk) disable iff (!i_rst_n)
        newest_valid_r && !i_clear |=> newest_valid_r && newest_r >= $past(
        newest_r
    );
  endproperty
  a_newest_grows :
  assert property (p_newest_grows)
  else $error("psb_resume_newest newest generation went down within a scan");

  // kept copies stay in strictly rising position order
  logic sva_sorted;
  logic sva_insert_below;

  always_comb begin
    sva_sorted       = 1'b1;
    sva_insert_below = 1'b0;
    for (int list = 0; list < 2; list++) begin
      for (int copy = 1; copy < COPIES; copy++) begin
        if (COPY_W'(copy) < copies_r[list].count &&
            copies_r[list].position[copy] <= copies_r[list].position[copy-1]) begin
          sva_sorted = 1'b0;
        end
      end
    end
    for (int copy = 0; copy < COPIES; copy++) begin
      if (i_take && i_seal && newest_valid_r && i_generation == newest_r &&
          COPY_W'(copy) < copies_r[0].count && copies_r[0].position[copy] > i_position) begin
        sva_insert_below = 1'b1;
      end
      if (i_take && i_seal && newest_valid_r && i_generation == newest_minus_one &&
          COPY_W'(copy) < copies_r[1].count && copies_r[1].position[copy] > i_position) begin
        sva_insert_below = 1'b1;
      end
    end
  end

  // kept copies of one generation are different pages
  logic sva_distinct;
  logic sva_same_page;
  logic sva_same_lower;
  logic [1:0] sva_list_hit;

  assign sva_list_hit[0] = i_take && i_seal && newest_valid_r && i_generation == newest_r;
  assign sva_list_hit[1] = i_take && i_seal && newest_valid_r && i_generation < newest_r &&
      i_generation == newest_minus_one;

  always_comb begin
    sva_distinct   = 1'b1;
    sva_same_page  = 1'b0;
    sva_same_lower = 1'b0;
    for (int list = 0; list < 2; list++) begin
      for (int copy = 0; copy < COPIES; copy++) begin
        for (int other = copy + 1; other < COPIES; other++) begin
          if (COPY_W'(other) < copies_r[list].count &&
              copies_r[list].addr[copy] == copies_r[list].addr[other]) begin
            sva_distinct = 1'b0;
          end
        end
        if (sva_list_hit[list] && COPY_W'(copy) < copies_r[list].count &&
            copies_r[list].addr[copy] == i_addr) begin
          sva_same_page = 1'b1;
          if (i_position < copies_r[list].position[copy]) begin
            sva_same_lower = 1'b1;
          end
        end
      end
    end
  end

  property p_distinct;
    @(posedge i_clk) disable iff (!i_rst_n) sva_distinct;
  endproperty
  a_distinct :
  assert property (p_distinct)
  else $error("psb_resume_newest one seal page kept twice");

  property p_same_page_no_place;
    @(posedge i_clk) disable iff (!i_rst_n) sva_same_page && !i_clear |=>
        copies_r[0].count == $past(
        copies_r[0].count
    ) && copies_r[1].count == $past(
        copies_r[1].count
    );
  endproperty
  a_same_page_no_place :
  assert property (p_same_page_no_place)
  else $error("psb_resume_newest second copy of a kept seal page took a place");

  c_same_page :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sva_same_page);

  // a copy moved down takes the level read at its new position
  flash_addr_t               sva_addr_r;
  logic        [LEVEL_W-1:0] sva_level_r;
  logic        [        1:0] sva_list_r;
  logic                      sva_moved_r;
  logic                      sva_level_kept;

  always_ff @(posedge i_clk) begin
    sva_addr_r  <= i_addr;
    sva_level_r <= i_level;
    sva_list_r  <= sva_list_hit;
    sva_moved_r <= sva_same_lower && !i_clear;
  end

  always_comb begin
    sva_level_kept = 1'b0;
    for (int list = 0; list < 2; list++) begin
      for (int copy = 0; copy < COPIES; copy++) begin
        if (sva_list_r[list] && COPY_W'(copy) < copies_r[list].count &&
            copies_r[list].addr[copy] == sva_addr_r && copies_r[list].level[copy] == sva_level_r) begin
          sva_level_kept = 1'b1;
        end
      end
    end
  end

  property p_moved_level;
    @(posedge i_clk) disable iff (!i_rst_n) sva_moved_r |-> sva_level_kept;
  endproperty
  a_moved_level :
  assert property (p_moved_level)
  else $error("psb_resume_newest seal copy moved down without the level read there");

  // The walk reads the entries of a die in list order, so in the engine the
  // second copy of a page always sits higher. Only a unit bench reaches this.
  c_same_page_lower :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sva_same_lower);

  property p_sorted;
    @(posedge i_clk) disable iff (!i_rst_n) sva_sorted;
  endproperty
  a_sorted :
  assert property (p_sorted)
  else $error("psb_resume_newest seal copies out of position order");

  c_insert_below :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sva_insert_below);

  property p_take_apart;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_take && i_clear);
  endproperty
  a_take_apart :
  assert property (p_take_apart)
  else $error("psb_resume_newest trailer taken in the cycle a scan starts");
`endif

endmodule
