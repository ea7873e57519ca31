// Generations seen in pass 1 of the resume scan. We keep the newest accepted
// generation G, the first four seal copies of G and of G - 1 in scan order,
// and how many accepted trailers each holds. When a newer generation turns
// up, G moves down to G - 1 if it is exactly one below, and every trailer
// that drops out of the pair is counted as stale.
module psb_resume_newest
  import psb_pkg::*;
  import psb_resume_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // a new scan
    input logic i_clear,

    // one accepted trailer of pass 1
    input logic                    i_take,
    input logic        [GEN_W-1:0] i_generation,
    input logic                    i_seal,
    input flash_addr_t             i_addr,

    output logic                                  o_newest_valid,
    output logic        [  GEN_W-1:0]             o_newest,
    output logic        [        1:0][COPY_W-1:0] o_copy_count,
    output flash_addr_t [        1:0][COPIES-1:0] o_copy_addr,
    output logic        [TALLY_W-1:0]             o_stale
);

  localparam int COPY_IW = $clog2(COPIES);

  logic                                  newest_valid_r;
  logic                                  newest_valid_nxt;
  logic        [  GEN_W-1:0]             newest_r;
  logic        [  GEN_W-1:0]             newest_nxt;
  logic        [        1:0][COPY_W-1:0] copy_count_r;
  logic        [        1:0][COPY_W-1:0] copy_count_nxt;
  flash_addr_t [        1:0][COPIES-1:0] copy_addr_r;
  flash_addr_t [        1:0][COPIES-1:0] copy_addr_nxt;
  logic        [TALLY_W-1:0]             tally_newest_r;
  logic        [TALLY_W-1:0]             tally_newest_nxt;
  logic        [TALLY_W-1:0]             tally_below_r;
  logic        [TALLY_W-1:0]             tally_below_nxt;
  logic        [TALLY_W-1:0]             stale_r;
  logic        [TALLY_W-1:0]             stale_nxt;
  logic        [    GEN_W:0]             newest_plus_one;
  logic        [  GEN_W-1:0]             newest_minus_one;

  assign newest_plus_one  = {1'b0, newest_r} + 1'b1;
  assign newest_minus_one = newest_r - 1'b1;

  always_comb begin
    newest_valid_nxt = newest_valid_r;
    newest_nxt       = newest_r;
    copy_count_nxt   = copy_count_r;
    copy_addr_nxt    = copy_addr_r;
    tally_newest_nxt = tally_newest_r;
    tally_below_nxt  = tally_below_r;
    stale_nxt        = stale_r;

    if (i_clear) begin
      newest_valid_nxt = 1'b0;
      copy_count_nxt   = '0;
      tally_newest_nxt = '0;
      tally_below_nxt  = '0;
      stale_nxt        = '0;
    end else if (i_take) begin
      if (!newest_valid_r || (i_generation > newest_r)) begin
        // newer generation
        newest_valid_nxt = 1'b1;
        newest_nxt       = i_generation;
        copy_count_nxt   = '0;
        tally_newest_nxt = TALLY_W'(1);
        tally_below_nxt  = '0;
        stale_nxt        = stale_r + tally_newest_r + tally_below_r;
        if (newest_valid_r && ({1'b0, i_generation} == newest_plus_one)) begin
          copy_count_nxt[1] = copy_count_r[0];
          copy_addr_nxt[1]  = copy_addr_r[0];
          tally_below_nxt   = tally_newest_r;
          stale_nxt         = stale_r + tally_below_r;
        end
        if (i_seal) begin
          copy_count_nxt[0]   = COPY_W'(1);
          copy_addr_nxt[0][0] = i_addr;
        end
      end else if (i_generation == newest_r) begin
        tally_newest_nxt = tally_newest_r + 1'b1;
        if (i_seal && copy_count_r[0] != COPY_W'(COPIES)) begin
          copy_count_nxt[0] = copy_count_r[0] + 1'b1;
          copy_addr_nxt[0][copy_count_r[0][COPY_IW-1:0]] = i_addr;
        end
      end else if (i_generation == newest_minus_one) begin
        tally_below_nxt = tally_below_r + 1'b1;
        if (i_seal && copy_count_r[1] != COPY_W'(COPIES)) begin
          copy_count_nxt[1] = copy_count_r[1] + 1'b1;
          copy_addr_nxt[1][copy_count_r[1][COPY_IW-1:0]] = i_addr;
        end
      end else begin
        stale_nxt = stale_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    newest_r    <= newest_nxt;
    copy_addr_r <= copy_addr_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      newest_valid_r <= 1'b0;
      copy_count_r   <= '0;
      tally_newest_r <= '0;
      tally_below_r  <= '0;
      stale_r        <= '0;
    end else begin
      newest_valid_r <= newest_valid_nxt;
      copy_count_r   <= copy_count_nxt;
      tally_newest_r <= tally_newest_nxt;
      tally_below_r  <= tally_below_nxt;
      stale_r        <= stale_nxt;
    end
  end

  assign o_newest_valid = newest_valid_r;
  assign o_newest       = newest_r;
  assign o_copy_count   = copy_count_r;
  assign o_copy_addr    = copy_addr_r;
  assign o_stale        = stale_r;

`ifndef SYNTHESIS
  property p_copies_bound;
    @(posedge i_clk) disable iff (!i_rst_n)
        copy_count_r[0] <= COPY_W'(COPIES) && copy_count_r[1] <= COPY_W'(COPIES);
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

  property p_take_apart;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_take && i_clear);
  endproperty
  a_take_apart :
  assert property (p_take_apart)
  else $error("psb_resume_newest trailer taken in the cycle a scan starts");
`endif

endmodule
