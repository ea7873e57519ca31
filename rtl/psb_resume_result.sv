// Results of the resume scan: the saturating counters, the status word, the
// chosen generation and the retried read that failed at the lowest scan
// position, cleared when a scan starts and set when it reports.
module psb_resume_result
  import psb_pkg::*;
  import psb_resume_pkg::*;
#(
    localparam int STAGE_W = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,
    input logic i_busy,

    // amount added to each counter
    input logic [COUNTERS-1:0][COUNTER_W-1:0] i_count,
    input logic [ TALLY_W-1:0]                i_stale,

    // Retried reads that decoded at no attempt, from the scan (trailer or
    // seal copy) and from fetch (page). The stage is the candidate below G
    // and the pass or seal check, in the order they run.
    input logic        [1:0]              i_fail,
    input position_t   [1:0]              i_fail_position,
    input logic        [1:0][STAGE_W-1:0] i_fail_stage,
    input read_kind_e  [1:0]              i_fail_kind,
    input flash_addr_t [1:0]              i_fail_addr,

    // the seal copies tried for the candidate that passed
    input logic              i_show_tried,
    input logic [COPY_W-1:0] i_tried,

    // end of the scan
    input logic                    i_report,
    input logic                    i_stopped,
    input result_e                 i_outcome,
    input logic                    i_fell_back,
    input logic    [    GEN_W-1:0] i_generation,
    input logic    [SEQ_CNT_W-1:0] i_pages,

    output logic        [         31:0]                o_status,
    output logic        [    GEN_W-1:0]                o_generation,
    output logic        [SEQ_CNT_W-1:0]                o_pages,
    output logic        [ COUNTERS-1:0][COUNTER_W-1:0] o_counters,
    output logic        [   EVENTS-1:0]                o_events,
    output flash_addr_t                                o_retry_fail_addr,
    output read_kind_e                                 o_retry_fail_kind
);

  localparam int KEY_W = $bits(position_t) + STAGE_W + 1;

  function automatic logic [COUNTER_W-1:0] saturate_add(logic [COUNTER_W-1:0] count,
                                                        logic [COUNTER_W-1:0] amount);
    logic [COUNTER_W:0] sum;
    sum = {1'b0, count} + {1'b0, amount};
    return sum[COUNTER_W] ? '1 : sum[COUNTER_W-1:0];
  endfunction

  result_e                                    result_r;
  logic                                       fell_back_r;
  logic        [   COPY_W-1:0]                tried_r;
  logic        [    GEN_W-1:0]                generation_r;
  logic        [SEQ_CNT_W-1:0]                pages_r;
  logic        [ COUNTERS-1:0][COUNTER_W-1:0] counters_r;
  logic        [ COUNTERS-1:0][COUNTER_W-1:0] counters_nxt;
  logic        [   EVENTS-1:0]                events_r;

  // lowest failed read so far
  logic                                       fail_valid_r;
  logic        [    KEY_W-1:0]                fail_key_r;
  flash_addr_t                                fail_addr_r;
  read_kind_e                                 fail_kind_r;
  logic        [          1:0][    KEY_W-1:0] key;
  logic        [          1:0]                below;
  logic                                       fail_take;
  logic                                       fail_pick;

  always_comb begin
    counters_nxt = counters_r;
    for (int counter = 0; counter < COUNTERS; counter++) begin
      counters_nxt[counter] = saturate_add(counters_r[counter], i_count[counter]);
    end
    if (i_clear) counters_nxt = '0;
  end

  // Order by scan position, then stage, then a trailer before the full read
  // of its position. Both sources can report in one cycle.
  for (genvar source = 0; source < 2; source++) begin : g_key
    assign key[source] = {
      i_fail_position[source], i_fail_stage[source], i_fail_kind[source] != RK_TRAILER
    };
    assign below[source] = i_fail[source] && (!fail_valid_r || key[source] < fail_key_r);
  end

  assign fail_pick = below[1] && (!below[0] || key[1] < key[0]);
  assign fail_take = below[0] || below[1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_valid_r <= 1'b0;
    end else if (i_clear) begin
      fail_valid_r <= 1'b0;
    end else if (fail_take) begin
      fail_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      fail_addr_r <= '0;
      fail_kind_r <= RK_TRAILER;
    end else if (fail_take) begin
      fail_key_r  <= key[fail_pick];
      fail_addr_r <= i_fail_addr[fail_pick];
      fail_kind_r <= i_fail_kind[fail_pick];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_r     <= RESULT_NONE;
      fell_back_r  <= 1'b0;
      tried_r      <= '0;
      generation_r <= '0;
      pages_r      <= '0;
      counters_r   <= '0;
      events_r     <= '0;
    end else begin
      counters_r <= counters_nxt;
      events_r   <= '0;
      if (i_clear) begin
        result_r     <= RESULT_NONE;
        fell_back_r  <= 1'b0;
        tried_r      <= '0;
        generation_r <= '0;
        pages_r      <= '0;
      end
      if (i_show_tried) tried_r <= i_tried;
      if (i_report && i_stopped) begin
        result_r                    <= RESULT_STOPPED;
        events_r[EV_RESUME_STOPPED] <= 1'b1;
      end else if (i_report) begin
        result_r                 <= i_outcome;
        events_r[EV_RESUME_DONE] <= 1'b1;
        events_r[EV_RETRY_FAIL]  <= fail_valid_r;
        if (i_outcome == RESULT_VALID) begin
          fell_back_r  <= i_fell_back;
          generation_r <= i_generation;
          pages_r      <= i_pages;
        end
      end
    end
  end

  always_comb begin
    o_status      = '0;
    o_status[1:0] = result_r;
    o_status[2]   = fell_back_r;
    o_status[3]   = i_busy;
    o_status[7:4] = 4'(tried_r);
  end

  always_comb begin
    o_counters            = counters_r;
    o_counters[CNT_STALE] = (i_stale > TALLY_W'(16'hFFFF)) ? 16'hFFFF : i_stale[COUNTER_W-1:0];
  end

  assign o_generation      = generation_r;
  assign o_pages           = pages_r;
  assign o_events          = events_r;
  assign o_retry_fail_addr = fail_addr_r;
  assign o_retry_fail_kind = fail_kind_r;

`ifndef SYNTHESIS
  property p_report_alone;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_report && i_clear);
  endproperty
  a_report_alone :
  assert property (p_report_alone)
  else $error("psb_resume_result report in the cycle a scan starts");

  property p_stale_from_pass1;
    @(posedge i_clk) disable iff (!i_rst_n) i_count[CNT_STALE] == '0;
  endproperty
  a_stale_from_pass1 :
  assert property (p_stale_from_pass1)
  else $error("psb_resume_result stale pages counted outside pass 1");

  // the difference of the two retry counters is the retried reads that failed
  property p_recovered_retried;
    @(posedge i_clk) disable iff (!i_rst_n) i_count[CNT_RECOVERED] <= i_count[CNT_RETRIED];
  endproperty
  a_recovered_retried :
  assert property (p_recovered_retried)
  else $error("psb_resume_result more reads recovered than retried");

  property p_fail_retried;
    @(posedge i_clk) disable iff (!i_rst_n) i_count[CNT_RETRIED] - i_count[CNT_RECOVERED] ==
        COUNTER_W'($countones(
        i_fail
    ));
  endproperty
  a_fail_retried :
  assert property (p_fail_retried)
  else $error("psb_resume_result failed retried read not offered for RETRY_FAIL");

  // one RETRY_FAIL at most, with RESUME_DONE and never with a stop
  property p_retry_fail_with_done;
    @(posedge i_clk) disable iff (!i_rst_n) o_events[EV_RETRY_FAIL] |-> o_events[EV_RESUME_DONE];
  endproperty
  a_retry_fail_with_done :
  assert property (p_retry_fail_with_done)
  else $error("psb_resume_result RETRY_FAIL without RESUME_DONE");

  property p_retry_fail_stable;
    @(posedge i_clk) disable iff (!i_rst_n) fail_valid_r && !fail_take && !i_clear |=> $stable(
        {fail_addr_r, fail_kind_r}
    );
  endproperty
  a_retry_fail_stable :
  assert property (p_retry_fail_stable)
  else $error("psb_resume_result RETRY_FAIL argument moved with no lower failed read");

  c_two_fails :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_fail == 2'b11);
`endif

endmodule
