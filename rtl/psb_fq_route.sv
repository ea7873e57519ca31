// Lane to channel router. Each lane's encoded beats pass a two-beat FIFO
// and go to the channel at the head of the lane's route queue, once that
// channel has taken the page's program command. A channel stays locked to
// one lane while any of that lane's routed pages is unfinished on it.
module psb_fq_route
  import psb_pkg::*;
  import psb_fq_pkg::*;
#(
    parameter int CHANNELS = 16,
    parameter int LANES    = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // encoded pages
    input  logic [LANES-1:0]             i_lane_pg_valid,
    output logic [LANES-1:0]             o_lane_pg_ready,
    input  logic [LANES-1:0][BEAT_W-1:0] i_lane_pg_data,
    input  logic [LANES-1:0]             i_lane_pg_last,
    input  logic [LANES-1:0][      31:0] i_lane_pg_crc,
    input  logic [LANES-1:0][ SLOTS-1:0] i_lane_pg_poison,

    // routes from placement
    input  logic   [LANES-1:0] i_route_valid,
    output logic   [LANES-1:0] o_route_ready,
    input  route_t             i_route,

    // a program command taken by the channel
    input logic [CHANNELS-1:0] i_prog_taken,

    output logic [CHANNELS-1:0]             o_fw_tvalid,
    input  logic [CHANNELS-1:0]             i_fw_tready,
    output logic [CHANNELS-1:0][BEAT_W-1:0] o_fw_tdata,
    output logic [CHANNELS-1:0]             o_fw_tlast,

    output logic [LANES-1:0][CHANNELS-1:0] o_chan_free,

    output logic [LANES-1:0]                 o_page_end,
    output logic [LANES-1:0][DIE_SLOT_W-1:0] o_page_end_slot,
    output logic [LANES-1:0][          31:0] o_page_end_crc,
    output logic [LANES-1:0][     SLOTS-1:0] o_page_end_poison
);

  localparam int ROUTE_DEPTH = 2;
  localparam int LANE_IW = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int PENDING_W = 2;
  localparam int CHAN_IW = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;

  logic                                     run_r;
  logic       [   LANES-1:0]                beat_push_ready;
  logic       [   LANES-1:0]                beat_valid;
  lane_beat_t [   LANES-1:0]                beat_head;
  lane_beat_t [   LANES-1:0]                beat_in;
  logic       [   LANES-1:0]                beat_pop;
  logic       [   LANES-1:0]                route_push_ready;
  logic       [   LANES-1:0]                route_valid;
  route_t     [   LANES-1:0]                route_head;
  logic       [   LANES-1:0][  CHAN_IW-1:0] head_chan;
  logic       [ CHAN_IW-1:0]                push_chan;
  logic       [   LANES-1:0]                out_valid;
  logic       [   LANES-1:0]                page_done;
  logic       [CHANNELS-1:0][PENDING_W-1:0] locked_r;
  logic       [CHANNELS-1:0][PENDING_W-1:0] locked_nxt;
  logic       [CHANNELS-1:0][  LANE_IW-1:0] owner_r;
  logic       [CHANNELS-1:0][  LANE_IW-1:0] owner_nxt;
  logic       [CHANNELS-1:0][PENDING_W-1:0] credit_r;
  logic       [CHANNELS-1:0][PENDING_W-1:0] credit_nxt;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign beat_in[lane] = '{
            data: i_lane_pg_data[lane],
            last: i_lane_pg_last[lane],
            crc: i_lane_pg_crc[lane],
            poison: i_lane_pg_poison[lane]
        };
    assign o_lane_pg_ready[lane] = beat_push_ready[lane] && run_r;

    psb_fifo #(
        .WIDTH($bits(lane_beat_t)),
        .DEPTH(2)
    ) u_beats (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(i_lane_pg_valid[lane] && run_r),
        .o_push_ready(beat_push_ready[lane]),
        .i_push_data (beat_in[lane]),
        .o_pop_valid (beat_valid[lane]),
        .i_pop_ready (beat_pop[lane]),
        .o_pop_data  (beat_head[lane]),
        /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
        .o_count     ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    psb_fifo #(
        .WIDTH($bits(route_t)),
        .DEPTH(ROUTE_DEPTH)
    ) u_routes (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(i_route_valid[lane]),
        .o_push_ready(route_push_ready[lane]),
        .i_push_data (i_route),
        .o_pop_valid (route_valid[lane]),
        .i_pop_ready (page_done[lane]),
        .o_pop_data  (route_head[lane]),
        /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
        .o_count     ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
    assign o_route_ready[lane] = route_push_ready[lane] && run_r;

    // a page's beats wait for its program command
    assign head_chan[lane] = CHAN_IW'(route_head[lane].chan);
    assign out_valid[lane] = beat_valid[lane] && route_valid[lane] && credit_r[head_chan[lane]] != '0;
    assign beat_pop[lane] = out_valid[lane] && i_fw_tready[head_chan[lane]];
    assign page_done[lane] = beat_pop[lane] && beat_head[lane].last;

    assign o_page_end[lane] = page_done[lane];
    assign o_page_end_slot[lane] = route_head[lane].slot;
    assign o_page_end_crc[lane] = beat_head[lane].crc;
    assign o_page_end_poison[lane] = beat_head[lane].poison;
  end

  // channel streams, at most one lane each
  always_comb begin
    o_fw_tvalid = '0;
    o_fw_tlast  = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (out_valid[lane]) begin
        o_fw_tvalid[head_chan[lane]] = 1'b1;
        o_fw_tlast[head_chan[lane]]  = beat_head[lane].last;
      end
    end
  end

  // A channel's data comes from the lane that owns its lock, which is the
  // only lane that can stream to it (a_owner). Selected by the valids, the
  // 1,024 data outputs sat behind the FIFOs' reset gates.
  for (genvar chan = 0; chan < CHANNELS; chan++) begin : g_chan_data
    if (LANES > 1) begin : g_select
      assign o_fw_tdata[chan] = beat_head[owner_r[chan]].data;
    end else begin : g_single
      assign o_fw_tdata[chan] = beat_head[0].data;
    end
  end

  // locks and command credits
  assign push_chan = CHAN_IW'(i_route.chan);

  always_comb begin
    locked_nxt = locked_r;
    owner_nxt  = owner_r;
    credit_nxt = credit_r;
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_route_valid[lane] && o_route_ready[lane]) begin
        locked_nxt[push_chan] = locked_nxt[push_chan] + 1'b1;
        owner_nxt[push_chan]  = LANE_IW'(lane);
      end
      if (page_done[lane]) begin
        locked_nxt[head_chan[lane]] = locked_nxt[head_chan[lane]] - 1'b1;
        credit_nxt[head_chan[lane]] = credit_nxt[head_chan[lane]] - 1'b1;
      end
    end
    for (int chan = 0; chan < CHANNELS; chan++) begin
      if (i_prog_taken[chan]) credit_nxt[chan] = credit_nxt[chan] + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r    <= 1'b0;
      locked_r <= '0;
      owner_r  <= '0;
      credit_r <= '0;
    end else begin
      run_r    <= 1'b1;
      locked_r <= locked_nxt;
      owner_r  <= owner_nxt;
      credit_r <= credit_nxt;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int chan = 0; chan < CHANNELS; chan++) begin
        o_chan_free[lane][chan] = locked_r[chan] == '0 || 32'(owner_r[chan]) == lane;
      end
    end
  end

`ifndef SYNTHESIS
  logic [LANES-1:0][PAGE_BEAT_W-1:0] sva_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_beat_r <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (beat_pop[lane]) begin
          sva_beat_r[lane] <= beat_head[lane].last ? '0 : sva_beat_r[lane] + 1'b1;
        end
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_sva_lane
    a_page_length :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        beat_pop[lane] |-> beat_head[lane].last == (sva_beat_r[lane] == PAGE_BEAT_W'(PAGE_BEATS - 1)))
    else $error("psb_fq_route page of the wrong length");

    a_beat_routed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_valid[lane] |-> route_valid[lane])
    else $error("psb_fq_route beat without a destination");

    a_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        route_valid[lane] |-> 32'(owner_r[head_chan[lane]]) == lane &&
        locked_r[head_chan[lane]] != '0)
    else $error("psb_fq_route lane streams to a channel it does not own");
  end

  for (genvar chan = 0; chan < CHANNELS; chan++) begin : g_sva_chan
    a_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r[chan] <= locked_r[chan])
    else $error("psb_fq_route program command without a routed page");

    a_fw_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_fw_tvalid[chan] && !i_fw_tready[chan] |=> o_fw_tvalid[chan] &&
        $stable(
        o_fw_tdata[chan]
    ) && $stable(
        o_fw_tlast[chan]
    ))
    else $error("psb_fq_route channel beat changed while stalled");
  end

  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_lane_pg_ready == '0 && o_fw_tvalid == '0)
  else $error("psb_fq_route active in reset");
`endif

endmodule
