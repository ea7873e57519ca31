// Resume read path. Requests are issued in order, one read per die at a
// time, and request r goes to decoder r % DECODERS. Each channel keeps the
// decoder order of its reads, so a decoder takes data from a channel only
// when it is the channel's oldest reader, and the codeword framing comes
// from counting beats.
module psb_fq_read
  import psb_pkg::*;
  import psb_fq_pkg::*;
#(
    parameter  int CHANNELS  = 16,
    parameter  int DECODERS  = 2,
    localparam int DIE_SLOTS = CHANNELS * MAX_DIES,
    localparam int SLOT_AW   = $clog2(DIE_SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic      i_rreq_valid,
    output logic      o_rreq_ready,
    input  read_req_t i_rreq,

    // read commands, to the channel command slots
    output logic                    o_rcmd_valid,
    input  logic                    i_rcmd_ready,
    output logic       [CHAN_W-1:0] o_rcmd_chan,
    output flash_cmd_t              o_rcmd,

    // read statuses
    input  logic               i_sts_valid,
    output logic               o_sts_ready,
    input  logic [SLOT_AW-1:0] i_sts_slot,

    input  logic [CHANNELS-1:0]             i_fr_tvalid,
    output logic [CHANNELS-1:0]             o_fr_tready,
    input  logic [CHANNELS-1:0][BEAT_W-1:0] i_fr_tdata,
    input  logic [CHANNELS-1:0]             i_fr_tlast,

    output logic [DECODERS-1:0]             o_dec_cw_valid,
    input  logic [DECODERS-1:0]             i_dec_cw_ready,
    output logic [DECODERS-1:0][BEAT_W-1:0] o_dec_cw_data,
    output logic [DECODERS-1:0]             o_dec_cw_last,
    output logic [DECODERS-1:0]             o_dec_cw_short,

    output logic o_read_idle
);

  localparam int DEC_IW = (DECODERS > 1) ? $clog2(DECODERS) : 1;
  localparam int CHAN_IW = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;
  localparam int DEC_QUEUE = 8;
  localparam int CHAN_QUEUE = 4;
  localparam int CW_BEAT_W = 8;
  localparam int CW_COUNT_W = 5;
  localparam int PENDING_W = SLOT_AW + 1;

  typedef struct packed {
    logic [CHAN_IW-1:0] chan;
    logic               trailer_only;
  } dec_read_t;

  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic              last;
    logic              short_cw;
  } cw_beat_t;

  logic                                      run_r;
  logic                                      hold_valid_r;
  read_req_t                                 hold_r;
  logic      [  SLOT_AW-1:0]                 hold_slot;
  logic      [  CHAN_IW-1:0]                 hold_chan;
  logic      [DIE_SLOTS-1:0]                 reading_r;
  logic      [DIE_SLOTS-1:0]                 reading_nxt;
  logic      [   DEC_IW-1:0]                 dec_ptr_r;
  logic      [PENDING_W-1:0]                 pending_r;
  logic      [PENDING_W-1:0]                 pending_nxt;
  logic                                      issue;
  logic                                      sts_take;

  logic      [ CHANNELS-1:0]                 chan_push_ready;
  logic      [ CHANNELS-1:0]                 chan_valid;
  logic      [ CHANNELS-1:0][    DEC_IW-1:0] chan_head;
  logic      [ CHANNELS-1:0]                 chan_pop;
  logic      [ DECODERS-1:0]                 dec_push_ready;
  logic      [ DECODERS-1:0]                 dec_valid;
  dec_read_t [ DECODERS-1:0]                 dec_head;
  logic      [ DECODERS-1:0]                 dec_pop;
  logic      [ DECODERS-1:0]                 out_push_ready;
  logic      [ DECODERS-1:0]                 out_valid;
  cw_beat_t  [ DECODERS-1:0]                 out_in;
  cw_beat_t  [ DECODERS-1:0]                 out_head;
  logic      [ DECODERS-1:0]                 matched;
  logic      [ DECODERS-1:0]                 take;
  logic      [ DECODERS-1:0]                 short_cw;
  logic      [ DECODERS-1:0]                 cw_last;
  logic      [ DECODERS-1:0]                 read_last;
  logic      [ DECODERS-1:0][ CW_BEAT_W-1:0] beat_r;
  logic      [ DECODERS-1:0][CW_COUNT_W-1:0] cw_r;
  logic                                      idle_r;
  dec_read_t                                 hold_read;

  // Request holding register
  assign o_rreq_ready = run_r && !hold_valid_r;
  assign hold_slot = SLOT_AW'({hold_r.addr.chan, hold_r.addr.die});
  assign hold_chan = CHAN_IW'(hold_r.addr.chan);

  assign o_rcmd_valid = hold_valid_r && !reading_r[hold_slot] &&
      chan_push_ready[hold_chan] && dec_push_ready[dec_ptr_r];
  assign o_rcmd_chan = hold_r.addr.chan;
  assign o_rcmd = '{
          op: hold_r.trailer_only ? FOP_READ_TRAILER : FOP_READ_PAGE,
          die: hold_r.addr.die,
          block: hold_r.addr.block,
          page: hold_r.addr.page,
          tag: FTAG_W'({1'b1, (FTAG_W - 1)'(hold_slot)})
      };
  assign issue = o_rcmd_valid && i_rcmd_ready;
  assign hold_read = '{chan: hold_chan, trailer_only: hold_r.trailer_only};

  assign o_sts_ready = run_r;
  assign sts_take = i_sts_valid && o_sts_ready;

  always_comb begin
    reading_nxt = reading_r;
    pending_nxt = pending_r;
    if (sts_take) begin
      reading_nxt[i_sts_slot] = 1'b0;
      pending_nxt = pending_nxt - 1'b1;
    end
    if (issue) begin
      reading_nxt[hold_slot] = 1'b1;
      pending_nxt = pending_nxt + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r        <= 1'b0;
      hold_valid_r <= 1'b0;
      reading_r    <= '0;
      pending_r    <= '0;
      dec_ptr_r    <= '0;
    end else begin
      run_r     <= 1'b1;
      reading_r <= reading_nxt;
      pending_r <= pending_nxt;
      if (i_rreq_valid && o_rreq_ready) begin
        hold_valid_r <= 1'b1;
      end else if (issue) begin
        hold_valid_r <= 1'b0;
      end
      if (issue) begin
        dec_ptr_r <= (32'(dec_ptr_r) == DECODERS - 1) ? '0 : dec_ptr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rreq_valid && o_rreq_ready) hold_r <= i_rreq;
  end

  // Decoder order of each channel's reads
  for (genvar chan = 0; chan < CHANNELS; chan++) begin : g_chan
    psb_fifo #(
        .WIDTH(DEC_IW),
        .DEPTH(CHAN_QUEUE)
    ) u_order (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(issue && 32'(hold_chan) == chan),
        .o_push_ready(chan_push_ready[chan]),
        .i_push_data (dec_ptr_r),
        .o_pop_valid (chan_valid[chan]),
        .i_pop_ready (chan_pop[chan]),
        .o_pop_data  (chan_head[chan]),
        /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
        .o_count     ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  always_comb begin
    chan_pop    = '0;
    o_fr_tready = '0;
    for (int decoder = 0; decoder < DECODERS; decoder++) begin
      if (matched[decoder] && out_push_ready[decoder]) o_fr_tready[dec_head[decoder].chan] = 1'b1;
      if (take[decoder] && read_last[decoder]) chan_pop[dec_head[decoder].chan] = 1'b1;
    end
  end

  // Per decoder: its reads in request order, framing, output FIFO
  for (genvar decoder = 0; decoder < DECODERS; decoder++) begin : g_decoder
    psb_fifo #(
        .WIDTH($bits(dec_read_t)),
        .DEPTH(DEC_QUEUE)
    ) u_reads (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(issue && 32'(dec_ptr_r) == decoder),
        .o_push_ready(dec_push_ready[decoder]),
        .i_push_data (hold_read),
        .o_pop_valid (dec_valid[decoder]),
        .i_pop_ready (dec_pop[decoder]),
        .o_pop_data  (dec_head[decoder]),
        /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
        .o_count     ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign matched[decoder] = dec_valid[decoder] && chan_valid[dec_head[decoder].chan] &&
        32'(chan_head[dec_head[decoder].chan]) == decoder;
    assign take[decoder] = matched[decoder] && out_push_ready[decoder] &&
        i_fr_tvalid[dec_head[decoder].chan];

    // a page is 16 long codewords then the trailer, a trailer read is one short
    assign short_cw[decoder] = dec_head[decoder].trailer_only ||
        cw_r[decoder] == CW_COUNT_W'(CHUNKS);
    assign cw_last[decoder] = short_cw[decoder] ?
        beat_r[decoder] == CW_BEAT_W'(TRAILER_BEATS - 1) :
        beat_r[decoder] == CW_BEAT_W'(CODEWORD_BEATS - 1);
    assign read_last[decoder] = cw_last[decoder] && short_cw[decoder];
    assign dec_pop[decoder] = take[decoder] && read_last[decoder];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        beat_r[decoder] <= '0;
        cw_r[decoder]   <= '0;
      end else if (take[decoder]) begin
        if (cw_last[decoder]) begin
          beat_r[decoder] <= '0;
          cw_r[decoder]   <= read_last[decoder] ? '0 : cw_r[decoder] + 1'b1;
        end else begin
          beat_r[decoder] <= beat_r[decoder] + 1'b1;
        end
      end
    end

    assign out_in[decoder] = '{
            data: i_fr_tdata[dec_head[decoder].chan],
            last: cw_last[decoder],
            short_cw: short_cw[decoder]
        };

    psb_fifo #(
        .WIDTH($bits(cw_beat_t)),
        .DEPTH(2)
    ) u_out (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(take[decoder]),
        .o_push_ready(out_push_ready[decoder]),
        .i_push_data (out_in[decoder]),
        .o_pop_valid (out_valid[decoder]),
        .i_pop_ready (i_dec_cw_ready[decoder]),
        .o_pop_data  (out_head[decoder]),
        /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
        .o_count     ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign o_dec_cw_valid[decoder] = out_valid[decoder];
    assign o_dec_cw_data[decoder]  = out_head[decoder].data;
    assign o_dec_cw_last[decoder]  = out_head[decoder].last;
    assign o_dec_cw_short[decoder] = out_head[decoder].short_cw;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= 1'b0;
    end else begin
      idle_r <= !hold_valid_r && !(i_rreq_valid && o_rreq_ready) && pending_nxt == '0 &&
          dec_valid == '0 && out_valid == '0;
    end
  end

  assign o_read_idle = idle_r;

`ifndef SYNTHESIS
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_rreq_ready && !o_rcmd_valid &&
      o_fr_tready == '0 && o_dec_cw_valid == '0)
  else $error("psb_fq_read active in reset");

  a_request_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rreq_valid && o_rreq_ready |-> 32'(i_rreq.addr.chan) < CHANNELS)
  else $error("psb_fq_read request for a channel that is not built");

  a_status_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sts_take |-> reading_r[i_sts_slot] && pending_r != '0)
  else $error("psb_fq_read status for a die with no read");

  for (genvar decoder = 0; decoder < DECODERS; decoder++) begin : g_sva_decoder
    a_tlast :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        take[decoder] |-> i_fr_tlast[dec_head[decoder].chan] == read_last[decoder])
    else $error("psb_fq_read channel tlast off the expected beat");
  end
`endif

endmodule
