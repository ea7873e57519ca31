// Resume read path. Scan reads name their decoder, and page reads arrive on
// a port of each decoder. Every request waits for its die in a holding
// register of its own, so no read queues behind another stream's. Each
// channel keeps the reader order of its reads. A decoder takes whole
// codewords of one full read and one trailer read, the trailer read's first
// whenever its data waits, and we report the kind of every codeword to
// resume in decoder order.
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

    // scan reads, trailers and seal copies
    input  logic      i_rreq_valid,
    output logic      o_rreq_ready,
    input  read_req_t i_rreq,

    // page reads of pass 2, a port for each decoder
    input  logic        [DECODERS-1:0] i_preq_valid,
    output logic        [DECODERS-1:0] o_preq_ready,
    input  flash_addr_t [DECODERS-1:0] i_preq_addr,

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

    // kind of each codeword, in decoder order
    output logic [DECODERS-1:0] o_dec_kind_valid,
    input  logic [DECODERS-1:0] i_dec_kind_ready,
    output logic [DECODERS-1:0] o_dec_kind_trailer,

    // status of a decoder's page read taken
    output logic [DECODERS-1:0] o_page_done,

    output logic o_read_idle
);

  localparam int HOLDS = DECODERS + 1;
  localparam int HOLD_SCAN = 0;
  localparam int HOLD_IW = $clog2(HOLDS);
  localparam int DEC_IW = (DECODERS > 1) ? $clog2(DECODERS) : 1;
  localparam int CHAN_IW = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;
  localparam int FULL_QUEUE = 2;
  localparam int TRAILER_QUEUE = 2;
  localparam int CHAN_QUEUE = 4;
  localparam int KIND_QUEUE = 8;
  localparam int OUT_QUEUE = 2;
  localparam int ORDER_COUNT_W = $clog2(CHAN_QUEUE + 1);
  localparam int FULL_COUNT_W = $clog2(FULL_QUEUE + 1);
  localparam int TRAILER_COUNT_W = $clog2(TRAILER_QUEUE + 1);
  localparam int KIND_COUNT_W = $clog2(KIND_QUEUE + 1);
  localparam int OUT_COUNT_W = $clog2(OUT_QUEUE + 1);
  localparam int CW_BEAT_W = 8;
  localparam int CW_COUNT_W = 5;
  localparam int PENDING_W = SLOT_AW + 1;

  typedef struct packed {
    logic [DEC_IW-1:0] decoder;
    logic              trailer;
  } reader_t;

  typedef struct packed {logic [CHAN_IW-1:0] chan;} full_read_t;

  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic              last;
    logic              short_cw;
  } cw_beat_t;

  logic                                            run_r;

  // holding registers, the scan read's and one page read's a decoder
  logic       [    HOLDS-1:0]                      hold_valid_r;
  read_req_t  [    HOLDS-1:0]                      hold_r;
  logic       [    HOLDS-1:0][        SLOT_AW-1:0] hold_slot;
  logic       [    HOLDS-1:0][        CHAN_IW-1:0] hold_chan;
  logic       [    HOLDS-1:0][         DEC_IW-1:0] hold_dec;
  logic       [    HOLDS-1:0]                      hold_trailer;
  logic       [    HOLDS-1:0]                      can_issue;
  logic       [  HOLD_IW-1:0]                      first_hold;
  logic       [  HOLD_IW-1:0]                      sel;
  logic       [  HOLD_IW-1:0]                      sel_r;
  logic                                            shown_r;
  logic                                            issue;
  reader_t                                         issue_reader;
  full_read_t                                      issue_full;
  logic       [DIE_SLOTS-1:0]                      reading_r;
  logic       [DIE_SLOTS-1:0]                      reading_nxt;
  logic       [PENDING_W-1:0]                      pending_r;
  logic       [PENDING_W-1:0]                      pending_nxt;
  logic                                            sts_take;
  logic       [ DECODERS-1:0]                      page_open_r;
  logic       [DIE_SLOTS-1:0]                      page_die_r;
  logic       [DIE_SLOTS-1:0][         DEC_IW-1:0] page_die_dec_r;
  logic       [ DECODERS-1:0]                      page_status;

  // channel reader order
  logic       [ CHANNELS-1:0]                      chan_push_ready;
  logic       [ CHANNELS-1:0]                      chan_valid;
  logic       [ CHANNELS-1:0][  ORDER_COUNT_W-1:0] chan_count;
  reader_t    [ CHANNELS-1:0]                      chan_head;
  logic       [ CHANNELS-1:0]                      chan_pop;

  // per decoder
  logic       [ DECODERS-1:0]                      full_push_ready;
  logic       [ DECODERS-1:0]                      full_valid;
  logic       [ DECODERS-1:0][   FULL_COUNT_W-1:0] full_count;
  full_read_t [ DECODERS-1:0]                      full_head;
  logic       [ DECODERS-1:0]                      full_pop;
  logic       [ DECODERS-1:0]                      trailer_push_ready;
  logic       [ DECODERS-1:0]                      trailer_valid;
  logic       [ DECODERS-1:0][TRAILER_COUNT_W-1:0] trailer_count;
  logic       [ DECODERS-1:0][        CHAN_IW-1:0] trailer_head;
  logic       [ DECODERS-1:0]                      trailer_pop;
  logic       [ DECODERS-1:0]                      full_match;
  logic       [ DECODERS-1:0]                      trailer_match;
  logic       [ DECODERS-1:0]                      trailer_waiting_r;
  logic       [ DECODERS-1:0]                      in_cw_r;
  logic       [ DECODERS-1:0]                      cur_trailer_r;
  logic       [ DECODERS-1:0]                      use_trailer;
  logic       [ DECODERS-1:0][        CHAN_IW-1:0] src_chan;
  logic       [ DECODERS-1:0]                      src_match;
  logic       [ DECODERS-1:0]                      room;
  logic       [ DECODERS-1:0]                      take;
  logic       [ DECODERS-1:0]                      short_cw;
  logic       [ DECODERS-1:0]                      cw_last;
  logic       [ DECODERS-1:0]                      read_last;
  logic       [ DECODERS-1:0][      CW_BEAT_W-1:0] beat_r;
  logic       [ DECODERS-1:0][     CW_COUNT_W-1:0] cw_r;
  logic       [ DECODERS-1:0]                      out_push_ready;
  logic       [ DECODERS-1:0][    OUT_COUNT_W-1:0] out_count;
  logic       [ DECODERS-1:0]                      out_valid;
  cw_beat_t   [ DECODERS-1:0]                      out_in;
  cw_beat_t   [ DECODERS-1:0]                      out_head;
  logic       [ DECODERS-1:0]                      kind_push_ready;
  logic       [ DECODERS-1:0][   KIND_COUNT_W-1:0] kind_count;
  logic       [ DECODERS-1:0]                      page_done_r;
  logic                                            idle_r;

  // Holding registers
  assign o_rreq_ready = run_r && !hold_valid_r[HOLD_SCAN];

  for (genvar decoder = 0; decoder < DECODERS; decoder++) begin : g_page_port
    assign o_preq_ready[decoder] = run_r && !hold_valid_r[decoder+1];
  end

  for (genvar hold = 0; hold < HOLDS; hold++) begin : g_hold
    assign hold_slot[hold] = SLOT_AW'({hold_r[hold].addr.chan, hold_r[hold].addr.die});
    assign hold_chan[hold] = CHAN_IW'(hold_r[hold].addr.chan);
    assign hold_dec[hold] = DEC_IW'(hold_r[hold].decoder);
    assign hold_trailer[hold] = hold_r[hold].trailer_only;
    assign can_issue[hold] = hold_valid_r[hold] && !reading_r[hold_slot[hold]] &&
        chan_push_ready[hold_chan[hold]] && (hold_trailer[hold] ?
        trailer_push_ready[hold_dec[hold]] : full_push_ready[hold_dec[hold]]);
  end

  // Command, the scan read first, then the page reads by decoder. A command
  // shown and not yet taken keeps the slot, because the command slot's ready
  // depends on its channel.
  always_comb begin
    first_hold = '0;
    for (int hold = HOLDS - 1; hold >= 0; hold--) begin
      if (can_issue[hold]) first_hold = HOLD_IW'(hold);
    end
  end

  assign sel = shown_r ? sel_r : first_hold;
  assign o_rcmd_valid = can_issue[sel];
  assign o_rcmd_chan = hold_r[sel].addr.chan;
  assign o_rcmd = '{
          op: hold_trailer[sel] ? FOP_READ_TRAILER : FOP_READ_PAGE,
          die: hold_r[sel].addr.die,
          block: hold_r[sel].addr.block,
          page: hold_r[sel].addr.page,
          tag: FTAG_W'({1'b1, (FTAG_W - 1)'(hold_slot[sel])})
      };
  assign issue = o_rcmd_valid && i_rcmd_ready;
  assign issue_reader = '{decoder: hold_dec[sel], trailer: hold_trailer[sel]};
  assign issue_full = '{chan: hold_chan[sel]};

  // A page read stays open until its status, so a decoder's next page never
  // waits in its holding register for the die of the last one.
  assign o_sts_ready = run_r;
  assign sts_take = i_sts_valid && o_sts_ready;

  always_comb begin
    reading_nxt = reading_r;
    pending_nxt = pending_r;
    page_status = '0;
    if (sts_take) begin
      reading_nxt[i_sts_slot] = 1'b0;
      pending_nxt = pending_nxt - 1'b1;
      page_status[page_die_dec_r[i_sts_slot]] = page_die_r[i_sts_slot];
    end
    if (issue) begin
      reading_nxt[hold_slot[sel]] = 1'b1;
      pending_nxt = pending_nxt + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r        <= 1'b0;
      hold_valid_r <= '0;
      reading_r    <= '0;
      pending_r    <= '0;
      sel_r        <= '0;
      shown_r      <= 1'b0;
      page_open_r  <= '0;
      page_done_r  <= '0;
      page_die_r   <= '0;
    end else begin
      run_r       <= 1'b1;
      reading_r   <= reading_nxt;
      pending_r   <= pending_nxt;
      sel_r       <= sel;
      shown_r     <= o_rcmd_valid && !i_rcmd_ready;
      page_done_r <= page_status;
      if (i_rreq_valid && o_rreq_ready) begin
        hold_valid_r[HOLD_SCAN] <= 1'b1;
      end else if (issue && sel == HOLD_IW'(HOLD_SCAN)) begin
        hold_valid_r[HOLD_SCAN] <= 1'b0;
      end
      for (int decoder = 0; decoder < DECODERS; decoder++) begin
        if (i_preq_valid[decoder] && o_preq_ready[decoder]) begin
          hold_valid_r[decoder+1] <= 1'b1;
        end else if (issue && sel == HOLD_IW'(decoder + 1)) begin
          hold_valid_r[decoder+1] <= 1'b0;
        end
        if (i_preq_valid[decoder] && o_preq_ready[decoder]) begin
          page_open_r[decoder] <= 1'b1;
        end else if (page_status[decoder]) begin
          page_open_r[decoder] <= 1'b0;
        end
      end
      if (sts_take) page_die_r[i_sts_slot] <= 1'b0;
      if (issue) page_die_r[hold_slot[sel]] <= sel != HOLD_IW'(HOLD_SCAN);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rreq_valid && o_rreq_ready) hold_r[HOLD_SCAN] <= i_rreq;
    for (int decoder = 0; decoder < DECODERS; decoder++) begin
      if (i_preq_valid[decoder] && o_preq_ready[decoder]) begin
        hold_r[decoder+1] <= '{
            addr: i_preq_addr[decoder],
            trailer_only: 1'b0,
            decoder: DECODER_W'(decoder)
        };
      end
    end
    if (issue) page_die_dec_r[hold_slot[sel]] <= hold_dec[sel];
  end

  // Reader order of each channel's reads
  for (genvar chan = 0; chan < CHANNELS; chan++) begin : g_chan
    psb_fifo #(
        .WIDTH($bits(reader_t)),
        .DEPTH(CHAN_QUEUE)
    ) u_order (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(issue && 32'(hold_chan[sel]) == chan),
        .o_push_ready(chan_push_ready[chan]),
        .i_push_data (issue_reader),
        /* verilator lint_off PINCONNECTEMPTY */  // fill level used instead
        .o_pop_valid (),
        /* verilator lint_on PINCONNECTEMPTY */
        .i_pop_ready (chan_pop[chan]),
        .o_pop_data  (chan_head[chan]),
        .o_count     (chan_count[chan])
    );
    assign chan_valid[chan] = chan_count[chan] != '0;
  end

  // The FIFOs gate their handshakes with i_rst_n. The read path here works
  // from their fill levels instead and the reset gates o_fr_tready at the
  // port, because a gate at each FIFO put the reset port at the start of
  // fifteen levels of logic to that output.
  always_comb begin
    chan_pop    = '0;
    o_fr_tready = '0;
    for (int decoder = 0; decoder < DECODERS; decoder++) begin
      if (i_rst_n && src_match[decoder] && room[decoder]) o_fr_tready[src_chan[decoder]] = 1'b1;
      if (take[decoder] && read_last[decoder]) chan_pop[src_chan[decoder]] = 1'b1;
    end
  end

  // Per decoder: full and trailer reads, codeword choice, framing, output
  for (genvar decoder = 0; decoder < DECODERS; decoder++) begin : g_decoder
    psb_fifo #(
        .WIDTH($bits(full_read_t)),
        .DEPTH(FULL_QUEUE)
    ) u_full (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(issue && !hold_trailer[sel] && 32'(hold_dec[sel]) == decoder),
        .o_push_ready(full_push_ready[decoder]),
        .i_push_data (issue_full),
        /* verilator lint_off PINCONNECTEMPTY */  // fill level used instead
        .o_pop_valid (),
        /* verilator lint_on PINCONNECTEMPTY */
        .i_pop_ready (full_pop[decoder]),
        .o_pop_data  (full_head[decoder]),
        .o_count     (full_count[decoder])
    );
    assign full_valid[decoder] = full_count[decoder] != '0;

    psb_fifo #(
        .WIDTH(CHAN_IW),
        .DEPTH(TRAILER_QUEUE)
    ) u_trailer (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(issue && hold_trailer[sel] && 32'(hold_dec[sel]) == decoder),
        .o_push_ready(trailer_push_ready[decoder]),
        .i_push_data (hold_chan[sel]),
        /* verilator lint_off PINCONNECTEMPTY */  // fill level used instead
        .o_pop_valid (),
        /* verilator lint_on PINCONNECTEMPTY */
        .i_pop_ready (trailer_pop[decoder]),
        .o_pop_data  (trailer_head[decoder]),
        .o_count     (trailer_count[decoder])
    );
    assign trailer_valid[decoder] = trailer_count[decoder] != '0;

    assign full_match[decoder] = full_valid[decoder] &&
        chan_valid[full_head[decoder].chan] &&
        chan_head[full_head[decoder].chan] == reader_t'{
            decoder: DEC_IW'(decoder),
            trailer: 1'b0
        };
    assign trailer_match[decoder] = trailer_valid[decoder] &&
        chan_valid[trailer_head[decoder]] &&
        chan_head[trailer_head[decoder]] == reader_t'{
            decoder: DEC_IW'(decoder),
            trailer: 1'b1
        };
    // Between codewords the trailer read goes first when its data waits. We
    // look at the channel's valid a cycle late, which is safe because a beat
    // once offered stays until taken, and keeps every ready free of a path
    // from any valid.
    assign use_trailer[decoder] = in_cw_r[decoder] ? cur_trailer_r[decoder] :
        trailer_match[decoder] && trailer_waiting_r[decoder];
    assign src_chan[decoder] = use_trailer[decoder] ? trailer_head[decoder] :
        full_head[decoder].chan;
    assign src_match[decoder] = use_trailer[decoder] ? trailer_match[decoder] : full_match[decoder];
    assign room[decoder] = out_push_ready[decoder] && (in_cw_r[decoder] || kind_push_ready[decoder]);
    assign take[decoder] = src_match[decoder] && room[decoder] && i_fr_tvalid[src_chan[decoder]];

    // a full read is 16 long codewords then the trailer, a trailer read one short
    assign short_cw[decoder] = use_trailer[decoder] || cw_r[decoder] == CW_COUNT_W'(CHUNKS);
    assign cw_last[decoder] = short_cw[decoder] ?
        beat_r[decoder] == CW_BEAT_W'(TRAILER_BEATS - 1) :
        beat_r[decoder] == CW_BEAT_W'(CODEWORD_BEATS - 1);
    assign read_last[decoder] = cw_last[decoder] && short_cw[decoder];
    assign full_pop[decoder] = take[decoder] && read_last[decoder] && !use_trailer[decoder];
    assign trailer_pop[decoder] = take[decoder] && read_last[decoder] && use_trailer[decoder];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        beat_r[decoder]            <= '0;
        cw_r[decoder]              <= '0;
        in_cw_r[decoder]           <= 1'b0;
        cur_trailer_r[decoder]     <= 1'b0;
        trailer_waiting_r[decoder] <= 1'b0;
      end else begin
        trailer_waiting_r[decoder] <= trailer_match[decoder] &&
            i_fr_tvalid[trailer_head[decoder]] && !trailer_pop[decoder];
        if (take[decoder]) begin
          in_cw_r[decoder]       <= !cw_last[decoder];
          cur_trailer_r[decoder] <= use_trailer[decoder];
          if (cw_last[decoder]) begin
            beat_r[decoder] <= '0;
          end else begin
            beat_r[decoder] <= beat_r[decoder] + 1'b1;
          end
          if (cw_last[decoder] && !use_trailer[decoder]) begin
            cw_r[decoder] <= read_last[decoder] ? '0 : cw_r[decoder] + 1'b1;
          end
        end
      end
    end

    psb_fifo #(
        .WIDTH(1),
        .DEPTH(KIND_QUEUE)
    ) u_kind (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(take[decoder] && !in_cw_r[decoder]),
        /* verilator lint_off PINCONNECTEMPTY */  // fill level used instead
        .o_push_ready(),
        /* verilator lint_on PINCONNECTEMPTY */
        .i_push_data (use_trailer[decoder]),
        .o_pop_valid (o_dec_kind_valid[decoder]),
        .i_pop_ready (i_dec_kind_ready[decoder]),
        .o_pop_data  (o_dec_kind_trailer[decoder]),
        .o_count     (kind_count[decoder])
    );
    assign kind_push_ready[decoder] = kind_count[decoder] != KIND_COUNT_W'(KIND_QUEUE);

    assign out_in[decoder] = '{
            data: i_fr_tdata[src_chan[decoder]],
            last: cw_last[decoder],
            short_cw: short_cw[decoder]
        };

    psb_fifo #(
        .WIDTH($bits(cw_beat_t)),
        .DEPTH(OUT_QUEUE)
    ) u_out (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(take[decoder]),
        /* verilator lint_off PINCONNECTEMPTY */  // fill level used instead
        .o_push_ready(),
        /* verilator lint_on PINCONNECTEMPTY */
        .i_push_data (out_in[decoder]),
        .o_pop_valid (out_valid[decoder]),
        .i_pop_ready (i_dec_cw_ready[decoder]),
        .o_pop_data  (out_head[decoder]),
        .o_count     (out_count[decoder])
    );
    assign out_push_ready[decoder] = out_count[decoder] != OUT_COUNT_W'(OUT_QUEUE);

    assign o_dec_cw_valid[decoder] = out_valid[decoder];
    assign o_dec_cw_data[decoder]  = out_head[decoder].data;
    assign o_dec_cw_last[decoder]  = out_head[decoder].last;
    assign o_dec_cw_short[decoder] = out_head[decoder].short_cw;
  end

  assign o_page_done = page_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= 1'b0;
    end else begin
      idle_r <= hold_valid_r == '0 && !(i_rreq_valid && o_rreq_ready) &&
          (i_preq_valid & o_preq_ready) == '0 && pending_nxt == '0 && full_valid == '0 &&
          trailer_valid == '0 && out_valid == '0;
    end
  end

  assign o_read_idle = idle_r;

`ifndef SYNTHESIS
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_rreq_ready && o_preq_ready == '0 &&
      !o_rcmd_valid && o_fr_tready == '0 && o_dec_cw_valid == '0 && o_dec_kind_valid == '0)
  else $error("psb_fq_read active in reset");

  a_request_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rreq_valid && o_rreq_ready |-> 32'(i_rreq.addr.chan) < CHANNELS &&
      32'(i_rreq.decoder) < DECODERS)
  else $error("psb_fq_read request for a channel or decoder that is not built");

  for (genvar decoder = 0; decoder < DECODERS; decoder++) begin : g_sva_port
    a_page_channel :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_preq_valid[decoder] && o_preq_ready[decoder] |->
        32'(i_preq_addr[decoder].chan) < CHANNELS)
    else $error("psb_fq_read page read for a channel that is not built");

    // one page read open per decoder, which resume keeps to
    a_page_decoder_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_preq_valid[decoder] && o_preq_ready[decoder] |-> !page_open_r[decoder])
    else $error("psb_fq_read page read for decoder %0d while it has one open", decoder);
  end

  a_page_status_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (page_status & ~page_open_r) == '0)
  else $error("psb_fq_read page read status for a decoder with none open");

  a_status_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sts_take |-> reading_r[i_sts_slot] && pending_r != '0)
  else $error("psb_fq_read status for a die with no read");

  a_command_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rcmd_valid && !i_rcmd_ready |=> o_rcmd_valid && $stable(
      o_rcmd
  ) && $stable(
      o_rcmd_chan
  ))
  else $error("psb_fq_read read command dropped or changed while waiting");

  for (genvar decoder = 0; decoder < DECODERS; decoder++) begin : g_sva_decoder
    a_tlast :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        take[decoder] |-> i_fr_tlast[src_chan[decoder]] == read_last[decoder])
    else $error("psb_fq_read channel tlast off the expected beat");

    // a codeword that has started is finished from the same read
    a_codeword_whole :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        in_cw_r[decoder] |-> use_trailer[decoder] == cur_trailer_r[decoder])
    else $error("psb_fq_read decoder %0d switched reads inside a codeword", decoder);

    a_trailer_between :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        take[decoder] && use_trailer[decoder] |-> !in_cw_r[decoder] || cur_trailer_r[decoder])
    else $error("psb_fq_read trailer read entered inside a codeword");
  end

  // Decoder inputs against a model of each channel's read stream. The model
  // follows the read commands in channel order and counts the beats taken at
  // the channel ports, so it knows the read, decoder and codeword of every
  // beat without the reader order, framing or choice above. Resume keeps one
  // trailer read in flight, but fq takes more. A decoder has one trailer read
  // on its input at a time, so the next one counts from the cycle after the
  // last beat of the one before.
  localparam int SVA_READS = CHAN_QUEUE;
  localparam int SVA_READ_W = $clog2(SVA_READS);
  localparam int SVA_TAG_W = 3;

  reader_t [CHANNELS-1:0][ SVA_READS-1:0]                sva_reads_r;
  logic    [CHANNELS-1:0][ SVA_READS-1:0][SVA_TAG_W-1:0] sva_tags_r;
  logic    [CHANNELS-1:0][SVA_READ_W-1:0]                sva_head_r;
  logic    [CHANNELS-1:0][  SVA_READ_W:0]                sva_count_r;
  logic    [CHANNELS-1:0][CW_COUNT_W-1:0]                sva_cw_r;
  logic    [CHANNELS-1:0][ CW_BEAT_W-1:0]                sva_beat_r;

  // per channel
  logic    [CHANNELS-1:0]                                sva_push;
  logic    [CHANNELS-1:0]                                sva_beat;
  reader_t [CHANNELS-1:0]                                sva_reader;
  logic    [CHANNELS-1:0]                                sva_cw_short;
  logic    [CHANNELS-1:0]                                sva_cw_first;
  logic    [CHANNELS-1:0]                                sva_cw_end;
  logic    [CHANNELS-1:0]                                sva_read_first;
  logic    [CHANNELS-1:0]                                sva_read_end;
  logic    [CHANNELS-1:0]                                sva_trailer_at_port;
  logic    [CHANNELS-1:0][ SVA_TAG_W-1:0]                sva_tag;

  // per decoder
  logic    [DECODERS-1:0]                                sva_in;
  logic    [DECODERS-1:0]                                sva_in_twice;
  logic    [DECODERS-1:0][   CHAN_IW-1:0]                sva_in_chan;
  logic    [DECODERS-1:0]                                sva_in_trailer;
  logic    [DECODERS-1:0]                                sva_in_cw_first;
  logic    [DECODERS-1:0]                                sva_in_cw_end;
  logic    [DECODERS-1:0]                                sva_in_read_first;
  logic    [DECODERS-1:0]                                sva_in_read_end;
  logic    [DECODERS-1:0]                                sva_trailer_waits;
  logic    [DECODERS-1:0]                                sva_trailer_waits_r;
  logic    [DECODERS-1:0]                                sva_cw_open_r;
  logic    [DECODERS-1:0][   CHAN_IW-1:0]                sva_cw_chan_r;
  logic    [DECODERS-1:0]                                sva_full_open_r;
  logic    [DECODERS-1:0][ SVA_TAG_W-1:0]                sva_trailers_sent_r;
  logic    [DECODERS-1:0][ SVA_TAG_W-1:0]                sva_trailers_in_r;

  // Stream position of each channel's oldest read
  always_comb begin
    for (int chan = 0; chan < CHANNELS; chan++) begin
      sva_push[chan] = issue && 32'(o_rcmd_chan) == chan;
      sva_beat[chan] = i_fr_tvalid[chan] && o_fr_tready[chan];
      sva_reader[chan] = sva_reads_r[chan][sva_head_r[chan]];
      sva_tag[chan] = sva_tags_r[chan][sva_head_r[chan]];
      sva_cw_short[chan] = sva_reader[chan].trailer || sva_cw_r[chan] == CW_COUNT_W'(CHUNKS);
      sva_cw_first[chan] = sva_beat_r[chan] == '0;
      sva_cw_end[chan] = sva_beat_r[chan] == (sva_cw_short[chan] ?
          CW_BEAT_W'(TRAILER_BEATS - 1) : CW_BEAT_W'(CODEWORD_BEATS - 1));
      sva_read_first[chan] = sva_cw_first[chan] && sva_cw_r[chan] == '0;
      sva_read_end[chan] = sva_cw_end[chan] && sva_cw_short[chan];
      sva_trailer_at_port[chan] = sva_count_r[chan] != '0 && sva_reader[chan].trailer &&
          sva_read_first[chan] && i_fr_tvalid[chan];
    end
  end

  // Beats reaching each decoder
  always_comb begin
    sva_in            = '0;
    sva_in_twice      = '0;
    sva_in_chan       = '0;
    sva_in_trailer    = '0;
    sva_in_cw_first   = '0;
    sva_in_cw_end     = '0;
    sva_in_read_first = '0;
    sva_in_read_end   = '0;
    sva_trailer_waits = '0;
    for (int decoder = 0; decoder < DECODERS; decoder++) begin
      for (int chan = 0; chan < CHANNELS; chan++) begin
        if (sva_count_r[chan] != '0 && sva_reader[chan].decoder == DEC_IW'(decoder)) begin
          if (sva_beat[chan]) begin
            sva_in_twice[decoder]      = sva_in[decoder];
            sva_in[decoder]            = 1'b1;
            sva_in_chan[decoder]       = CHAN_IW'(chan);
            sva_in_trailer[decoder]    = sva_reader[chan].trailer;
            sva_in_cw_first[decoder]   = sva_cw_first[chan];
            sva_in_cw_end[decoder]     = sva_cw_end[chan];
            sva_in_read_first[decoder] = sva_read_first[chan];
            sva_in_read_end[decoder]   = sva_read_end[chan];
          end
          // only the decoder's oldest trailer read counts
          if (sva_trailer_at_port[chan] && sva_tag[chan] == sva_trailers_in_r[decoder]) begin
            sva_trailer_waits[decoder] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_head_r          <= '0;
      sva_count_r         <= '0;
      sva_cw_r            <= '0;
      sva_beat_r          <= '0;
      sva_trailer_waits_r <= '0;
      sva_cw_open_r       <= '0;
      sva_cw_chan_r       <= '0;
      sva_full_open_r     <= '0;
      sva_trailers_sent_r <= '0;
      sva_trailers_in_r   <= '0;
    end else begin
      for (int chan = 0; chan < CHANNELS; chan++) begin
        if (sva_beat[chan]) begin
          sva_beat_r[chan] <= sva_cw_end[chan] ? '0 : sva_beat_r[chan] + 1'b1;
          if (sva_cw_end[chan]) sva_cw_r[chan] <= sva_read_end[chan] ? '0 : sva_cw_r[chan] + 1'b1;
          if (sva_read_end[chan]) sva_head_r[chan] <= sva_head_r[chan] + 1'b1;
        end
        if (sva_push[chan]) begin
          sva_reads_r[chan][sva_head_r[chan]+SVA_READ_W'(sva_count_r[chan])] <= '{
              decoder: hold_dec[sel],
              trailer: o_rcmd.op == FOP_READ_TRAILER
          };
          sva_tags_r[chan][sva_head_r[chan]+SVA_READ_W'(sva_count_r[chan])] <=
              sva_trailers_sent_r[hold_dec[sel]];
        end
        sva_count_r[chan] <= sva_count_r[chan] + (SVA_READ_W + 1)'(sva_push[chan]) -
            (SVA_READ_W + 1)'(sva_beat[chan] && sva_read_end[chan]);
      end
      sva_trailer_waits_r <= sva_trailer_waits;
      for (int decoder = 0; decoder < DECODERS; decoder++) begin
        if (issue && o_rcmd.op == FOP_READ_TRAILER && hold_dec[sel] == DEC_IW'(decoder)) begin
          sva_trailers_sent_r[decoder] <= sva_trailers_sent_r[decoder] + 1'b1;
        end
        if (sva_in[decoder] && sva_in_trailer[decoder] && sva_in_read_end[decoder]) begin
          sva_trailers_in_r[decoder] <= sva_trailers_in_r[decoder] + 1'b1;
        end
        if (sva_in[decoder]) begin
          sva_cw_open_r[decoder] <= !sva_in_cw_end[decoder];
          sva_cw_chan_r[decoder] <= sva_in_chan[decoder];
          if (!sva_in_trailer[decoder] && sva_in_read_first[decoder]) begin
            sva_full_open_r[decoder] <= 1'b1;
          end
          if (!sva_in_trailer[decoder] && sva_in_read_end[decoder]) begin
            sva_full_open_r[decoder] <= 1'b0;
          end
        end
      end
    end
  end

  // the model itself: beats only of commanded reads, tlast where it counts
  for (genvar chan = 0; chan < CHANNELS; chan++) begin : g_sva_stream
    a_stream_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (!sva_beat[chan] || (sva_count_r[chan] != '0 && i_fr_tlast[chan] == sva_read_end[chan])) &&
        (!sva_push[chan] || 32'(sva_count_r[chan]) < SVA_READS))
    else $error("psb_fq_read channel %0d read stream off the command order", chan);
  end

  for (genvar decoder = 0; decoder < DECODERS; decoder++) begin : g_sva_input
    // a codeword at a time, each from start to last beat
    a_codeword_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !sva_in_twice[decoder] && (!sva_in[decoder] ||
        (sva_in_cw_first[decoder] == !sva_cw_open_r[decoder] &&
        (sva_in_cw_first[decoder] || sva_in_chan[decoder] == sva_cw_chan_r[decoder]))))
    else $error("psb_fq_read decoder %0d took a beat outside its open codeword", decoder);

    // one full read on the input at a time
    a_one_full_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        sva_in[decoder] && !sva_in_trailer[decoder] && sva_in_read_first[decoder] |->
        !sva_full_open_r[decoder])
    else $error("psb_fq_read decoder %0d started a full read inside another", decoder);

    // Between codewords the trailer read goes first once its first beat has
    // waited at the channel port since the cycle before, and only then.
    a_trailer_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        sva_in[decoder] && sva_in_cw_first[decoder] |->
        sva_in_trailer[decoder] == sva_trailer_waits_r[decoder])
    else $error("psb_fq_read decoder %0d codeword order off the trailer rule", decoder);

    // a trailer codeword between two codewords of a page
    c_trailer_in_page :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        sva_in[decoder] && sva_in_trailer[decoder] && sva_in_read_first[decoder] &&
        sva_full_open_r[decoder]);

    // a page codeword goes first because the trailer's beat has only just come
    c_trailer_seen_late :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        sva_in[decoder] && !sva_in_trailer[decoder] && sva_in_cw_first[decoder] &&
        sva_trailer_waits[decoder] && !sva_trailer_waits_r[decoder]);

    // a page goes in while codewords of an earlier read are still decoding
    c_page_behind_page :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        sva_in[decoder] && !sva_in_trailer[decoder] && sva_in_read_first[decoder] &&
        o_dec_kind_valid[decoder]);
  end
`endif

endmodule
