// Results of the resume scan: the saturating counters, the status word and
// the chosen generation, cleared when a scan starts and set when it reports.
module psb_resume_result
  import psb_pkg::*;
  import psb_resume_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,
    input logic i_busy,

    // one more of each counter, and the chunk failures of a full read
    input logic [COUNTERS-1:0] i_count,
    input logic [         4:0] i_chunk_fails,
    input logic [ TALLY_W-1:0] i_stale,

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

    output logic [         31:0]                o_status,
    output logic [    GEN_W-1:0]                o_generation,
    output logic [SEQ_CNT_W-1:0]                o_pages,
    output logic [ COUNTERS-1:0][COUNTER_W-1:0] o_counters,
    output logic [   EVENTS-1:0]                o_events
);

  function automatic logic [COUNTER_W-1:0] saturate_add(logic [COUNTER_W-1:0] count,
                                                        logic [COUNTER_W-1:0] amount);
    logic [COUNTER_W:0] sum;
    sum = {1'b0, count} + {1'b0, amount};
    return sum[COUNTER_W] ? '1 : sum[COUNTER_W-1:0];
  endfunction

  result_e                                result_r;
  logic                                   fell_back_r;
  logic    [   COPY_W-1:0]                tried_r;
  logic    [    GEN_W-1:0]                generation_r;
  logic    [SEQ_CNT_W-1:0]                pages_r;
  logic    [ COUNTERS-1:0][COUNTER_W-1:0] counters_r;
  logic    [ COUNTERS-1:0][COUNTER_W-1:0] counters_nxt;
  logic    [   EVENTS-1:0]                events_r;

  always_comb begin
    counters_nxt = counters_r;
    for (int counter = 0; counter < COUNTERS; counter++) begin
      if (i_count[counter]) begin
        counters_nxt[counter] = saturate_add(
          counters_r[counter],
          (counter == CNT_CHUNK_FAIL) ? COUNTER_W'(i_chunk_fails) : COUNTER_W'(1)
        );
      end
    end
    if (i_clear) counters_nxt = '0;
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

  assign o_generation = generation_r;
  assign o_pages      = pages_r;
  assign o_events     = events_r;

`ifndef SYNTHESIS
  property p_report_alone;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_report && i_clear);
  endproperty
  a_report_alone :
  assert property (p_report_alone)
  else $error("psb_resume_result report in the cycle a scan starts");

  property p_stale_from_pass1;
    @(posedge i_clk) disable iff (!i_rst_n) !i_count[CNT_STALE];
  endproperty
  a_stale_from_pass1 :
  assert property (p_stale_from_pass1)
  else $error("psb_resume_result stale pages counted outside pass 1");
`endif

endmodule
