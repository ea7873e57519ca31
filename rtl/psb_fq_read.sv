// Resume read path. Each request waits in its die's place until the die has
// no read in flight and its channel takes the command. Each channel keeps the
// reader order of its reads, and the read at the head is bound to a free
// decoder when its first beat arrives. A decoder takes whole codewords of one
// full read and one trailer read, and we report the kind and die of every
// codeword to resume in decoder order.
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

    // read requests
    input  logic      i_rreq_valid,
    output logic      o_rreq_ready,
    input  read_req_t i_rreq,

    // stop: drop every read not shown
    input logic i_read_drop,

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

    // owner of each codeword, in decoder order
    output logic      [DECODERS-1:0] o_dec_kind_valid,
    input  logic      [DECODERS-1:0] i_dec_kind_ready,
    output read_tag_t [DECODERS-1:0] o_dec_kind,

    output logic o_read_idle
);

  localparam int DEC_IW = (DECODERS > 1) ? $clog2(DECODERS) : 1;
  localparam int CHAN_IW = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;
  localparam int CHAN_QUEUE = MAX_DIES;
  localparam int KIND_QUEUE = 8;
  localparam int OUT_QUEUE = 2;
  localparam int ORDER_COUNT_W = $clog2(CHAN_QUEUE + 1);
  localparam int KIND_COUNT_W = $clog2(KIND_QUEUE + 1);
  localparam int OUT_COUNT_W = $clog2(OUT_QUEUE + 1);
  localparam int CW_BEAT_W = 8;
  localparam int CW_COUNT_W = 5;

  typedef struct packed {
    read_kind_e          kind;
    logic [BLOCK_W-1:0]  block;
    logic [PAGE_W-1:0]   page;
    logic [OFFSET_W-1:0] read_offset;
  } place_t;

  typedef struct packed {
    read_kind_e       kind;
    logic [DIE_W-1:0] die;
  } order_t;

  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic              last;
    logic              short_cw;
  } cw_beat_t;

  function automatic logic [CHAN_IW-1:0] first_chan(logic [CHANNELS-1:0] mask);
    logic [CHAN_IW-1:0] index;
    index = '0;
    for (int chan = CHANNELS - 1; chan >= 0; chan--) begin
      if (mask[chan]) index = CHAN_IW'(chan);
    end
    return index;
  endfunction

  function automatic logic [DEC_IW-1:0] first_decoder(logic [DECODERS-1:0] mask);
    logic [DEC_IW-1:0] index;
    index = '0;
    for (int decoder = DECODERS - 1; decoder >= 0; decoder--) begin
      if (mask[decoder]) index = DEC_IW'(decoder);
    end
    return index;
  endfunction

  function automatic logic [CHAN_IW-1:0] slot_chan(logic [SLOT_AW-1:0] slot);
    return CHAN_IW'(slot >> DIE_W);
  endfunction

  logic                                          run_r;

  // places
  logic       [DIE_SLOTS-1:0]                    place_valid_r;
  place_t     [DIE_SLOTS-1:0]                    place_r;
  logic       [  SLOT_AW-1:0]                    req_slot;
  logic                                          req_take;
  logic       [DIE_SLOTS-1:0]                    place_ready;
  logic       [DIE_SLOTS-1:0]                    place_turn_r;
  logic       [DIE_SLOTS-1:0]                    place_after;
  logic                                          pick_valid;
  logic       [  SLOT_AW-1:0]                    pick_slot;
  logic       [DIE_SLOTS-1:0]                    pick_turn;
  logic       [DIE_SLOTS-1:0]                    pick_onehot;
  place_t                                        pick_place;
  logic                                          load;

  // shown command
  logic                                          cmd_valid_r;
  logic                                          cmd_fresh_r;
  logic                                          cmd_cancel;
  logic                                          cmd_shown;
  logic       [DIE_SLOTS-1:0]                    place_keep;
  logic       [  SLOT_AW-1:0]                    cmd_slot_r;
  read_kind_e                                    cmd_kind_r;
  flash_cmd_t                                    cmd_r;
  logic                                          issue;
  logic       [DIE_SLOTS-1:0]                    reading_r;
  logic                                          sts_take;

  // channel reader order and binding
  logic       [ CHANNELS-1:0]                    chan_room;
  logic       [ CHANNELS-1:0]                    chan_valid;
  logic       [ CHANNELS-1:0][ORDER_COUNT_W-1:0] chan_count;
  order_t     [ CHANNELS-1:0]                    chan_head;
  logic       [ CHANNELS-1:0]                    chan_pop;
  logic       [ CHANNELS-1:0]                    head_bound_r;
  logic       [ CHANNELS-1:0]                    want_trailer;
  logic       [ CHANNELS-1:0]                    want_full;
  logic       [ CHANNELS-1:0]                    trailer_turn_r;
  logic       [ CHANNELS-1:0]                    full_turn_r;
  logic       [ CHANNELS-1:0]                    trailer_candidates;
  logic       [ CHANNELS-1:0]                    full_candidates;
  logic       [  CHAN_IW-1:0]                    trailer_bind_chan;
  logic       [  CHAN_IW-1:0]                    full_bind_chan;
  logic       [   DEC_IW-1:0]                    trailer_bind_dec;
  logic       [   DEC_IW-1:0]                    full_bind_dec;
  logic                                          trailer_bind;
  logic                                          full_bind;

  // per decoder
  logic       [ DECODERS-1:0]                    full_bound_r;
  logic       [ DECODERS-1:0][      CHAN_IW-1:0] full_chan_r;
  read_tag_t  [ DECODERS-1:0]                    full_tag_r;
  logic       [ DECODERS-1:0]                    trailer_bound_r;
  logic       [ DECODERS-1:0]                    full_after_bind;
  logic       [ DECODERS-1:0]                    trailer_idle_alone;
  logic       [ DECODERS-1:0]                    trailer_idle_beside;
  logic       [   DEC_IW-1:0]                    trailer_dec_alone;
  logic       [   DEC_IW-1:0]                    trailer_dec_beside;
  logic       [ DECODERS-1:0][      CHAN_IW-1:0] trailer_chan_r;
  read_tag_t  [ DECODERS-1:0]                    trailer_tag_r;
  logic       [ DECODERS-1:0]                    in_cw_r;
  logic       [ DECODERS-1:0]                    cur_trailer_r;
  logic       [ DECODERS-1:0]                    use_trailer;
  logic       [ DECODERS-1:0][      CHAN_IW-1:0] src_chan;
  logic       [ DECODERS-1:0]                    src_match;
  logic       [ DECODERS-1:0]                    room;
  logic       [ DECODERS-1:0]                    take;
  logic       [ DECODERS-1:0]                    short_cw;
  logic       [ DECODERS-1:0]                    cw_last;
  logic       [ DECODERS-1:0]                    read_last;
  logic       [ DECODERS-1:0]                    full_free;
  logic       [ DECODERS-1:0]                    trailer_free;
  logic       [ DECODERS-1:0][    CW_BEAT_W-1:0] beat_r;
  logic       [ DECODERS-1:0][   CW_COUNT_W-1:0] cw_r;
  logic       [ DECODERS-1:0]                    out_push_ready;
  logic       [ DECODERS-1:0][  OUT_COUNT_W-1:0] out_count;
  logic       [ DECODERS-1:0]                    out_valid;
  cw_beat_t   [ DECODERS-1:0]                    out_in;
  cw_beat_t   [ DECODERS-1:0]                    out_head;
  logic       [ DECODERS-1:0]                    kind_push_ready;
  logic       [ DECODERS-1:0][ KIND_COUNT_W-1:0] kind_count;
  logic                                          idle_r;

  // Requests. Resume asks only for a die whose place is free, so a request is
  // taken in the cycle it is offered. During a drop it is taken and dropped.
  assign req_slot = SLOT_AW'({i_rreq.addr.chan, i_rreq.addr.die});
  assign o_rreq_ready = run_r && !place_valid_r[req_slot];
  assign req_take = i_rreq_valid && o_rreq_ready;

  // Places ready to command
  always_comb begin
    for (int chan = 0; chan < CHANNELS; chan++) begin
      chan_room[chan] = 32'(chan_count[chan]) +
          32'(cmd_valid_r && slot_chan(cmd_slot_r) == CHAN_IW'(chan)) < CHAN_QUEUE;
    end
    for (int slot = 0; slot < DIE_SLOTS; slot++) begin
      place_ready[slot] = place_valid_r[slot] && !reading_r[slot] &&
          !(cmd_valid_r && cmd_slot_r == SLOT_AW'(slot)) &&
          chan_room[slot_chan(SLOT_AW'(slot))];
    end
  end

  // Round-robin pick, the places after the last one loaded first. The place
  // is selected with the one-hot pick, so the index encoder is not in series
  // with the 64-way mux.
  assign pick_valid = place_ready != '0;
  assign pick_turn = place_ready & place_turn_r;
  assign pick_onehot = pick_turn != '0 ? pick_turn & (~pick_turn + 1'b1) :
      place_ready & (~place_ready + 1'b1);

  always_comb begin
    pick_slot  = '0;
    pick_place = '0;
    for (int slot = 0; slot < DIE_SLOTS; slot++) begin
      pick_slot  = pick_slot | (pick_onehot[slot] ? SLOT_AW'(slot) : '0);
      pick_place = pick_place | (pick_onehot[slot] ? place_r[slot] : '0);
    end
    for (int slot = 0; slot < DIE_SLOTS; slot++) begin
      place_after[slot] = SLOT_AW'(slot) > pick_slot;
    end
  end

  // The command is loaded into a register and held there until its channel
  // takes it. The place stays valid until then.

  // A drop starts in the cycle after the fault pulse, which is where a
  // command loaded in the pulse cycle would first show. We hide that command
  // and drop it with the unshown places. This is the one path from
  // i_read_drop to o_rcmd_valid.
  assign cmd_cancel = i_read_drop && cmd_fresh_r;
  assign cmd_shown = cmd_valid_r && !cmd_cancel;
  assign issue = cmd_shown && i_rcmd_ready;
  assign load = pick_valid && !i_read_drop && (!cmd_valid_r || i_rcmd_ready);

  always_comb begin
    place_keep = '0;
    place_keep[cmd_slot_r] = cmd_shown;
  end

  assign o_rcmd_valid = cmd_shown;
  assign o_rcmd_chan = CHAN_W'(slot_chan(cmd_slot_r));
  assign o_rcmd = cmd_r;

  assign o_sts_ready = run_r;
  assign sts_take = i_sts_valid && o_sts_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r         <= 1'b0;
      place_valid_r <= '0;
      place_turn_r  <= '0;
      cmd_valid_r   <= 1'b0;
      cmd_fresh_r   <= 1'b0;
      cmd_slot_r    <= '0;
      reading_r     <= '0;
    end else begin
      run_r <= 1'b1;

      if (i_read_drop) begin
        place_valid_r <= place_valid_r & place_keep;
        if (issue) place_valid_r[cmd_slot_r] <= 1'b0;
      end else begin
        if (issue) place_valid_r[cmd_slot_r] <= 1'b0;
        if (req_take) place_valid_r[req_slot] <= 1'b1;
      end

      cmd_fresh_r <= load;
      if (load) begin
        cmd_valid_r  <= 1'b1;
        cmd_slot_r   <= pick_slot;
        place_turn_r <= place_after;
      end else if (issue || cmd_cancel) begin
        cmd_valid_r <= 1'b0;
      end

      if (sts_take) reading_r[i_sts_slot] <= 1'b0;
      if (issue) reading_r[cmd_slot_r] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_take) begin
      place_r[req_slot] <= '{
          kind: i_rreq.kind,
          block: i_rreq.addr.block,
          page: i_rreq.addr.page,
          read_offset: i_rreq.read_offset
      };
    end
    if (load) begin
      cmd_kind_r <= pick_place.kind;
      cmd_r <= '{
          op: pick_place.kind == RK_TRAILER ? FOP_READ_TRAILER : FOP_READ_PAGE,
          die: DIE_W'(pick_slot),
          block: pick_place.block,
          page: pick_place.page,
          tag: FTAG_W'({1'b1, (FTAG_W - 1)'(pick_slot)}),
          read_offset: pick_place.read_offset
      };
    end
  end

  // Reader order of each channel's reads
  for (genvar chan = 0; chan < CHANNELS; chan++) begin : g_chan
    psb_fifo #(
        .WIDTH($bits(order_t)),
        .DEPTH(CHAN_QUEUE)
    ) u_order (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(issue && slot_chan(cmd_slot_r) == CHAN_IW'(chan)),
        /* verilator lint_off PINCONNECTEMPTY */  // room counted in chan_room
        .o_push_ready(),
        /* verilator lint_on PINCONNECTEMPTY */
        .i_push_data (order_t'{kind: cmd_kind_r, die: cmd_r.die}),
        /* verilator lint_off PINCONNECTEMPTY */  // fill level used instead
        .o_pop_valid (),
        /* verilator lint_on PINCONNECTEMPTY */
        .i_pop_ready (chan_pop[chan]),
        .o_pop_data  (chan_head[chan]),
        .o_count     (chan_count[chan])
    );
    assign chan_valid[chan] = chan_count[chan] != '0;

    assign want_trailer[chan] = chan_valid[chan] && !head_bound_r[chan] && i_fr_tvalid[chan] &&
        chan_head[chan].kind == RK_TRAILER;
    assign want_full[chan] = chan_valid[chan] && !head_bound_r[chan] && i_fr_tvalid[chan] &&
        chan_head[chan].kind != RK_TRAILER;
  end

  // Binding, one read of each kind a cycle. Among waiting channels the one
  // after the last bound for that kind goes first. A decoder with nothing
  // bound is preferred, then the lowest one.
  assign trailer_candidates = want_trailer & trailer_turn_r;
  assign full_candidates = want_full & full_turn_r;
  assign trailer_bind_chan = first_chan(
      trailer_candidates != '0 ? trailer_candidates : want_trailer
  );
  assign full_bind_chan = first_chan(full_candidates != '0 ? full_candidates : want_full);
  assign full_bind_dec = first_decoder(
      (~full_bound_r & ~trailer_bound_r) != '0 ? ~full_bound_r & ~trailer_bound_r : ~full_bound_r
  );

  // When both kinds bind in one cycle the trailer read counts the full read
  // as bound already, so the two go to different decoders where they can.
  // Both choices come from registers and full_bind only selects one.
  always_comb begin
    full_after_bind = full_bound_r;
    full_after_bind[full_bind_dec] = 1'b1;
  end
  assign trailer_idle_alone = ~trailer_bound_r & ~full_bound_r;
  assign trailer_idle_beside = ~trailer_bound_r & ~full_after_bind;
  assign trailer_dec_alone = first_decoder(
      trailer_idle_alone != '0 ? trailer_idle_alone : ~trailer_bound_r
  );
  assign trailer_dec_beside = first_decoder(
      trailer_idle_beside != '0 ? trailer_idle_beside : ~trailer_bound_r
  );
  assign trailer_bind_dec = full_bind ? trailer_dec_beside : trailer_dec_alone;
  assign trailer_bind = want_trailer != '0 && trailer_bound_r != '1;
  assign full_bind = want_full != '0 && full_bound_r != '1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_bound_r    <= '0;
      trailer_turn_r  <= '0;
      full_turn_r     <= '0;
      trailer_bound_r <= '0;
      full_bound_r    <= '0;
      trailer_chan_r  <= '0;
      full_chan_r     <= '0;
    end else begin
      head_bound_r <= head_bound_r & ~chan_pop;
      for (int decoder = 0; decoder < DECODERS; decoder++) begin
        if (trailer_free[decoder]) trailer_bound_r[decoder] <= 1'b0;
        if (full_free[decoder]) full_bound_r[decoder] <= 1'b0;
      end

      if (trailer_bind) begin
        head_bound_r[trailer_bind_chan]   <= 1'b1;
        trailer_bound_r[trailer_bind_dec] <= 1'b1;
        trailer_chan_r[trailer_bind_dec]  <= trailer_bind_chan;
        for (int chan = 0; chan < CHANNELS; chan++) begin
          trailer_turn_r[chan] <= CHAN_IW'(chan) > trailer_bind_chan;
        end
      end
      if (full_bind) begin
        head_bound_r[full_bind_chan] <= 1'b1;
        full_bound_r[full_bind_dec]  <= 1'b1;
        full_chan_r[full_bind_dec]   <= full_bind_chan;
        for (int chan = 0; chan < CHANNELS; chan++) begin
          full_turn_r[chan] <= CHAN_IW'(chan) > full_bind_chan;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (trailer_bind) begin
      trailer_tag_r[trailer_bind_dec] <= '{
          kind: chan_head[trailer_bind_chan].kind,
          chan: CHAN_W'(trailer_bind_chan),
          die: chan_head[trailer_bind_chan].die
      };
    end
    if (full_bind) begin
      full_tag_r[full_bind_dec] <= '{
          kind: chan_head[full_bind_chan].kind,
          chan: CHAN_W'(full_bind_chan),
          die: chan_head[full_bind_chan].die
      };
    end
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

  // Per decoder: codeword choice, framing, output
  for (genvar decoder = 0; decoder < DECODERS; decoder++) begin : g_decoder
    // Between codewords a bound trailer read goes first. Binding is a
    // register, so the choice has no path from any valid.
    assign use_trailer[decoder] = in_cw_r[decoder] ? cur_trailer_r[decoder] :
        trailer_bound_r[decoder];
    assign src_chan[decoder] = use_trailer[decoder] ? trailer_chan_r[decoder] :
        full_chan_r[decoder];
    assign src_match[decoder] = use_trailer[decoder] ? trailer_bound_r[decoder] :
        full_bound_r[decoder];
    assign room[decoder] = out_push_ready[decoder] && (in_cw_r[decoder] || kind_push_ready[decoder]);
    assign take[decoder] = src_match[decoder] && room[decoder] && i_fr_tvalid[src_chan[decoder]];

    // a full read is 16 long codewords then the trailer, a trailer read one short
    assign short_cw[decoder] = use_trailer[decoder] || cw_r[decoder] == CW_COUNT_W'(CHUNKS);
    assign cw_last[decoder] = short_cw[decoder] ?
        beat_r[decoder] == CW_BEAT_W'(TRAILER_BEATS - 1) :
        beat_r[decoder] == CW_BEAT_W'(CODEWORD_BEATS - 1);
    assign read_last[decoder] = cw_last[decoder] && short_cw[decoder];
    assign full_free[decoder] = take[decoder] && read_last[decoder] && !use_trailer[decoder];
    assign trailer_free[decoder] = take[decoder] && read_last[decoder] && use_trailer[decoder];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        beat_r[decoder]        <= '0;
        cw_r[decoder]          <= '0;
        in_cw_r[decoder]       <= 1'b0;
        cur_trailer_r[decoder] <= 1'b0;
      end else if (take[decoder]) begin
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

    psb_fifo #(
        .WIDTH($bits(read_tag_t)),
        .DEPTH(KIND_QUEUE)
    ) u_kind (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(take[decoder] && !in_cw_r[decoder]),
        /* verilator lint_off PINCONNECTEMPTY */  // fill level used instead
        .o_push_ready(),
        /* verilator lint_on PINCONNECTEMPTY */
        .i_push_data (use_trailer[decoder] ? trailer_tag_r[decoder] : full_tag_r[decoder]),
        .o_pop_valid (o_dec_kind_valid[decoder]),
        .i_pop_ready (i_dec_kind_ready[decoder]),
        .o_pop_data  (o_dec_kind[decoder]),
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

  // Idle. A read held in a place keeps this low until it is commanded, or
  // dropped by a stop.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= 1'b0;
    end else begin
      idle_r <= place_valid_r == '0 && !req_take && !cmd_valid_r && reading_r == '0 &&
          chan_valid == '0 && trailer_bound_r == '0 && full_bound_r == '0 && out_valid == '0 &&
          o_dec_kind_valid == '0;
    end
  end

  assign o_read_idle = idle_r;

`ifndef SYNTHESIS
  // Read table, in the plain form that yosys-slang reads for a proof
  a_request_channel :
  assert property (@(posedge i_clk) !i_rst_n || !req_take || 32'(i_rreq.addr.chan) < CHANNELS)
  else $error("psb_fq_read request for a channel that is not built");

  a_request_free :
  assert property (@(posedge i_clk) !i_rst_n || !req_take || !place_valid_r[req_slot])
  else $error("psb_fq_read request taken into a place that holds a read");

  a_command_die_free :
  assert property (@(posedge i_clk) !i_rst_n || !issue || !reading_r[cmd_slot_r])
  else $error("psb_fq_read read command for a die with a read in flight");

  a_command_held_place :
  assert property (@(posedge i_clk) !i_rst_n || !cmd_valid_r || place_valid_r[cmd_slot_r])
  else $error("psb_fq_read command shown for an empty place");

  a_status_known :
  assert property (@(posedge i_clk) !i_rst_n || !sts_take || reading_r[i_sts_slot])
  else $error("psb_fq_read status for a die with no read");

  // Each place's read leaves it exactly once, by its command or by a drop:
  // taken minus commanded minus dropped stays 0 or 1, and 1 exactly while the
  // place is valid. A request taken during a drop is dropped in that cycle.
  logic [DIE_SLOTS-1:0][1:0] sva_place_count_r;
  logic [DIE_SLOTS-1:0]      sva_place_drop;
  logic [DIE_SLOTS-1:0]      sva_request_drop;

  always_comb begin
    for (int slot = 0; slot < DIE_SLOTS; slot++) begin
      sva_place_drop[slot]   = i_read_drop && place_valid_r[slot] && !place_keep[slot];
      sva_request_drop[slot] = i_read_drop && req_take && req_slot == SLOT_AW'(slot);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_place_count_r <= '0;
    end else begin
      for (int slot = 0; slot < DIE_SLOTS; slot++) begin
        sva_place_count_r[slot] <= sva_place_count_r[slot] +
            2'(req_take && req_slot == SLOT_AW'(slot)) -
            2'(issue && cmd_slot_r == SLOT_AW'(slot)) - 2'(sva_place_drop[slot]) -
            2'(sva_request_drop[slot]);
      end
    end
  end

  for (genvar slot = 0; slot < DIE_SLOTS; slot++) begin : g_sva_place
    a_place_once :
    assert property (@(posedge i_clk) !i_rst_n || (sva_place_count_r[slot] <= 2'd1 &&
        (sva_place_count_r[slot] == 2'd1) == place_valid_r[slot]))
    else $error("psb_fq_read place %0d read lost or commanded twice", slot);

    a_place_commanded_once :
    assert property (@(posedge i_clk) !i_rst_n || !(issue && cmd_slot_r == SLOT_AW'(slot)) ||
        sva_place_count_r[slot] == 2'd1)
    else $error("psb_fq_read place %0d commanded without a read", slot);
  end

  a_drop_no_load :
  assert property (@(posedge i_clk) !i_rst_n || !i_read_drop || !load)
  else $error("psb_fq_read command loaded during a drop");

  // Binding. A read bound in the same cycle counts as bound for the trailer
  // read's choice.
  logic [DECODERS-1:0] sva_full_busy;
  logic [DECODERS-1:0] sva_trailer_busy;

  logic [DECODERS-1:0] sva_full_below;
  logic [DECODERS-1:0] sva_trailer_below;

  assign sva_full_busy = full_bound_r | trailer_bound_r;
  assign sva_full_below = (DECODERS'(1) << full_bind_dec) - 1'b1;
  assign sva_trailer_below = (DECODERS'(1) << trailer_bind_dec) - 1'b1;
  assign sva_trailer_busy = trailer_bound_r | (full_bind ? full_after_bind : full_bound_r);

  for (genvar decoder = 0; decoder < DECODERS; decoder++) begin : g_sva_slot
    a_full_slot_free :
    assert property (@(posedge i_clk) !i_rst_n ||
        !(full_bind && full_bind_dec == DEC_IW'(decoder)) || !full_bound_r[decoder])
    else $error("psb_fq_read full read bound to decoder %0d, which has one", decoder);

    a_trailer_slot_free :
    assert property (@(posedge i_clk) !i_rst_n ||
        !(trailer_bind && trailer_bind_dec == DEC_IW'(decoder)) || !trailer_bound_r[decoder])
    else $error("psb_fq_read trailer read bound to decoder %0d, which has one", decoder);

    // a decoder with nothing bound goes first, then the lowest one
    a_full_preference :
    assert property (@(posedge i_clk) !i_rst_n || !full_bind || full_bound_r[decoder] ||
        !(!sva_full_busy[decoder] && sva_full_busy[full_bind_dec] ||
        sva_full_below[decoder] &&
        sva_full_busy[decoder] == sva_full_busy[full_bind_dec]))
    else $error("psb_fq_read full read passed over decoder %0d", decoder);

    a_trailer_preference :
    assert property (@(posedge i_clk) !i_rst_n || !trailer_bind || trailer_bound_r[decoder] ||
        !(!sva_trailer_busy[decoder] && sva_trailer_busy[trailer_bind_dec] ||
        sva_trailer_below[decoder] &&
        sva_trailer_busy[decoder] == sva_trailer_busy[trailer_bind_dec]))
    else $error("psb_fq_read trailer read passed over decoder %0d", decoder);
  end

  // The properties below use operators that yosys-slang does not take, so a
  // proof with FORMAL defined reads only those above.
`ifndef FORMAL
  a_fr_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_fr_tready == '0)
  else $error("psb_fq_read channel read ready high in reset");

  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_rreq_ready && !o_rcmd_valid && !o_sts_ready &&
      o_dec_cw_valid == '0 && o_dec_kind_valid == '0)
  else $error("psb_fq_read active in reset");

  a_command_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rcmd_valid && !i_rcmd_ready |=> o_rcmd_valid && $stable(
      o_rcmd
  ) && $stable(
      o_rcmd_chan
  ))
  else $error("psb_fq_read read command dropped or changed while waiting");

  // After a drop cycle only the place of the command shown can be left, and
  // a command shown during a drop was shown and waiting before.
  a_drop_places :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_drop |=> place_valid_r == '0 ||
      (cmd_valid_r && place_valid_r == DIE_SLOTS'(1) << cmd_slot_r))
  else $error("psb_fq_read place kept through a drop");

  a_drop_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_drop && o_rcmd_valid |-> $past(
      o_rcmd_valid && !i_rcmd_ready
  ))
  else $error("psb_fq_read new read command shown during a drop");

  for (genvar decoder = 0; decoder < DECODERS; decoder++) begin : g_sva_bind
    a_full_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
        full_bound_r[decoder]
    ) |-> $past(
        full_free[decoder]
    ))
    else $error("psb_fq_read decoder %0d full read unbound before its last beat", decoder);

    a_trailer_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
        trailer_bound_r[decoder]
    ) |-> $past(
        trailer_free[decoder]
    ))
    else $error("psb_fq_read decoder %0d trailer read unbound before its last beat", decoder);

    a_tlast :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        take[decoder] |-> i_fr_tlast[src_chan[decoder]] == read_last[decoder])
    else $error("psb_fq_read channel tlast off the expected beat");

    // a codeword that has started is finished from the same read
    a_codeword_whole :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        in_cw_r[decoder] |-> use_trailer[decoder] == cur_trailer_r[decoder])
    else $error("psb_fq_read decoder %0d switched reads inside a codeword", decoder);
  end

  // A read waiting at the head of its channel with a decoder of its kind free
  // is bound within two cycles.
  for (genvar chan = 0; chan < CHANNELS; chan++) begin : g_sva_wait
    a_full_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        not (want_full[chan] && full_bound_r != '1) [* 3])
    else $error("psb_fq_read channel %0d full read waits with a decoder free", chan);

    a_trailer_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        not (want_trailer[chan] && trailer_bound_r != '1) [* 3])
    else $error("psb_fq_read channel %0d trailer read waits with a decoder free", chan);
  end

  // two reads of one channel in flight at once
  c_channel_overlap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $countones(reading_r[MAX_DIES-1:0]) >= 2);

  // every decoder with a full read bound
  c_all_full_bound :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) full_bound_r == '1);

  // Decoder inputs against a model of each channel's read stream. The model
  // follows the read commands in channel order and counts the beats taken at
  // the channel ports, so it knows the read and codeword of every beat
  // without the reader order or framing above. It records the decoder that
  // takes a read's first beat and expects the rest of the read there.
  localparam int SVA_READS = CHAN_QUEUE;
  localparam int SVA_READ_W = $clog2(SVA_READS);

  typedef struct packed {
    logic             trailer;
    read_kind_e       kind;
    logic [DIE_W-1:0] die;
  } sva_read_t;

  sva_read_t [CHANNELS-1:0][ SVA_READS-1:0] sva_reads_r;
  logic      [CHANNELS-1:0][SVA_READ_W-1:0] sva_head_r;
  logic      [CHANNELS-1:0][  SVA_READ_W:0] sva_count_r;
  logic      [CHANNELS-1:0][CW_COUNT_W-1:0] sva_cw_r;
  logic      [CHANNELS-1:0][ CW_BEAT_W-1:0] sva_beat_r;
  logic      [CHANNELS-1:0][    DEC_IW-1:0] sva_dec_r;

  // per channel
  logic      [CHANNELS-1:0]                 sva_push;
  logic      [CHANNELS-1:0]                 sva_beat;
  logic      [CHANNELS-1:0][    DEC_IW-1:0] sva_beat_dec;
  sva_read_t [CHANNELS-1:0]                 sva_reader;
  logic      [CHANNELS-1:0]                 sva_cw_short;
  logic      [CHANNELS-1:0]                 sva_cw_first;
  logic      [CHANNELS-1:0]                 sva_cw_end;
  logic      [CHANNELS-1:0]                 sva_read_first;
  logic      [CHANNELS-1:0]                 sva_read_end;

  // per decoder
  logic      [DECODERS-1:0]                 sva_in;
  logic      [DECODERS-1:0]                 sva_in_twice;
  logic      [DECODERS-1:0][   CHAN_IW-1:0] sva_in_chan;
  sva_read_t [DECODERS-1:0]                 sva_in_read;
  logic      [DECODERS-1:0]                 sva_in_cw_first;
  logic      [DECODERS-1:0]                 sva_in_cw_end;
  logic      [DECODERS-1:0]                 sva_in_read_first;
  logic      [DECODERS-1:0]                 sva_in_read_end;
  logic      [DECODERS-1:0]                 sva_cw_open_r;
  logic      [DECODERS-1:0][   CHAN_IW-1:0] sva_cw_chan_r;
  logic      [DECODERS-1:0]                 sva_full_open_r;

  // Stream position of each channel's oldest read
  always_comb begin
    for (int chan = 0; chan < CHANNELS; chan++) begin
      sva_push[chan] = issue && slot_chan(cmd_slot_r) == CHAN_IW'(chan);
      sva_beat[chan] = i_fr_tvalid[chan] && o_fr_tready[chan];
      sva_beat_dec[chan] = '0;
      for (int decoder = 0; decoder < DECODERS; decoder++) begin
        if (take[decoder] && src_chan[decoder] == CHAN_IW'(chan)) begin
          sva_beat_dec[chan] = DEC_IW'(decoder);
        end
      end
      sva_reader[chan] = sva_reads_r[chan][sva_head_r[chan]];
      sva_cw_short[chan] = sva_reader[chan].trailer || sva_cw_r[chan] == CW_COUNT_W'(CHUNKS);
      sva_cw_first[chan] = sva_beat_r[chan] == '0;
      sva_cw_end[chan] = sva_beat_r[chan] == (sva_cw_short[chan] ?
          CW_BEAT_W'(TRAILER_BEATS - 1) : CW_BEAT_W'(CODEWORD_BEATS - 1));
      sva_read_first[chan] = sva_cw_first[chan] && sva_cw_r[chan] == '0;
      sva_read_end[chan] = sva_cw_end[chan] && sva_cw_short[chan];
    end
  end

  // Beats reaching each decoder
  always_comb begin
    sva_in            = '0;
    sva_in_twice      = '0;
    sva_in_chan       = '0;
    sva_in_read       = '0;
    sva_in_cw_first   = '0;
    sva_in_cw_end     = '0;
    sva_in_read_first = '0;
    sva_in_read_end   = '0;
    for (int decoder = 0; decoder < DECODERS; decoder++) begin
      for (int chan = 0; chan < CHANNELS; chan++) begin
        if (sva_beat[chan] && sva_beat_dec[chan] == DEC_IW'(decoder)) begin
          sva_in_twice[decoder]      = sva_in[decoder];
          sva_in[decoder]            = 1'b1;
          sva_in_chan[decoder]       = CHAN_IW'(chan);
          sva_in_read[decoder]       = sva_reader[chan];
          sva_in_cw_first[decoder]   = sva_cw_first[chan];
          sva_in_cw_end[decoder]     = sva_cw_end[chan];
          sva_in_read_first[decoder] = sva_read_first[chan];
          sva_in_read_end[decoder]   = sva_read_end[chan];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_head_r      <= '0;
      sva_count_r     <= '0;
      sva_cw_r        <= '0;
      sva_beat_r      <= '0;
      sva_dec_r       <= '0;
      sva_cw_open_r   <= '0;
      sva_cw_chan_r   <= '0;
      sva_full_open_r <= '0;
    end else begin
      for (int chan = 0; chan < CHANNELS; chan++) begin
        if (sva_beat[chan]) begin
          sva_beat_r[chan] <= sva_cw_end[chan] ? '0 : sva_beat_r[chan] + 1'b1;
          if (sva_cw_end[chan]) sva_cw_r[chan] <= sva_read_end[chan] ? '0 : sva_cw_r[chan] + 1'b1;
          if (sva_read_end[chan]) sva_head_r[chan] <= sva_head_r[chan] + 1'b1;
          if (sva_read_first[chan]) sva_dec_r[chan] <= sva_beat_dec[chan];
        end
        if (sva_push[chan]) begin
          sva_reads_r[chan][sva_head_r[chan]+SVA_READ_W'(sva_count_r[chan])] <= '{
              trailer: o_rcmd.op == FOP_READ_TRAILER,
              kind: cmd_kind_r,
              die: o_rcmd.die
          };
        end
        sva_count_r[chan] <= sva_count_r[chan] + (SVA_READ_W + 1)'(sva_push[chan]) -
            (SVA_READ_W + 1)'(sva_beat[chan] && sva_read_end[chan]);
      end
      for (int decoder = 0; decoder < DECODERS; decoder++) begin
        if (sva_in[decoder]) begin
          sva_cw_open_r[decoder] <= !sva_in_cw_end[decoder];
          sva_cw_chan_r[decoder] <= sva_in_chan[decoder];
          if (!sva_in_read[decoder].trailer && sva_in_read_first[decoder]) begin
            sva_full_open_r[decoder] <= 1'b1;
          end
          if (!sva_in_read[decoder].trailer && sva_in_read_end[decoder]) begin
            sva_full_open_r[decoder] <= 1'b0;
          end
        end
      end
    end
  end

  // the model itself: beats only of commanded reads, tlast where it counts,
  // and every beat of a read at the decoder that took its first
  for (genvar chan = 0; chan < CHANNELS; chan++) begin : g_sva_stream
    a_stream_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (!sva_beat[chan] || (sva_count_r[chan] != '0 && i_fr_tlast[chan] == sva_read_end[chan])) &&
        (!sva_push[chan] || 32'(sva_count_r[chan]) < SVA_READS))
    else $error("psb_fq_read channel %0d read stream off the command order", chan);

    a_read_one_decoder :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        sva_beat[chan] && !sva_read_first[chan] |-> sva_beat_dec[chan] == sva_dec_r[chan])
    else $error("psb_fq_read channel %0d read moved to another decoder", chan);
  end

  // First beat wait. The first beat of the read at the head of a channel is
  // taken within FIRST_BEAT_WAIT cycles of waiting with a decoder of its kind
  // free or bound to it. Reads of its kind that are bound and have not
  // started also hold decoders, so counting only the reads between their
  // first and last beat does not give a bound here: with more channels than
  // decoders waiting for trailers, each decoder passes one trailer read per
  // page codeword. We do not count cycles in which a decoder waits for its
  // channel or its output, because the bound holds for channels and decoders
  // that keep up, nor cycles in which a decoder takes a trailer beat, because
  // trailer codewords go ahead of a page's next codeword.
  localparam int FIRST_BEAT_WAIT = 394;
  localparam int SVA_WAIT_W = $clog2(FIRST_BEAT_WAIT + 1);

  logic                                sva_stalled;
  logic [CHANNELS-1:0]                 sva_first_due;
  logic [CHANNELS-1:0]                 sva_decoder_open;
  logic [CHANNELS-1:0][SVA_WAIT_W-1:0] sva_wait_r;

  always_comb begin
    sva_stalled = 1'b0;
    for (int decoder = 0; decoder < DECODERS; decoder++) begin
      if (src_match[decoder] && !take[decoder]) sva_stalled = 1'b1;
      if (take[decoder] && use_trailer[decoder]) sva_stalled = 1'b1;
    end
    for (int chan = 0; chan < CHANNELS; chan++) begin
      sva_first_due[chan] = sva_count_r[chan] != '0 && sva_read_first[chan];
      sva_decoder_open[chan] = head_bound_r[chan] ||
          (sva_reader[chan].trailer ? trailer_bound_r != '1 : full_bound_r != '1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_wait_r <= '0;
    end else begin
      for (int chan = 0; chan < CHANNELS; chan++) begin
        if (!sva_first_due[chan] || sva_beat[chan] || !sva_decoder_open[chan]) begin
          sva_wait_r[chan] <= '0;
        end else if (i_fr_tvalid[chan] && !sva_stalled &&
                     32'(sva_wait_r[chan]) < FIRST_BEAT_WAIT) begin
          sva_wait_r[chan] <= sva_wait_r[chan] + 1'b1;
        end
      end
    end
  end

  for (genvar chan = 0; chan < CHANNELS; chan++) begin : g_sva_first_beat
    a_first_beat_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(sva_wait_r[chan]) < FIRST_BEAT_WAIT)
    else $error("psb_fq_read channel %0d first beat waited %0d cycles", chan, FIRST_BEAT_WAIT);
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
        sva_in[decoder] && !sva_in_read[decoder].trailer && sva_in_read_first[decoder] |->
        !sva_full_open_r[decoder])
    else $error("psb_fq_read decoder %0d started a full read inside another", decoder);

    // between codewords the trailer read goes first once bound, and only then
    a_trailer_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        sva_in[decoder] && sva_in_cw_first[decoder] |->
        sva_in_read[decoder].trailer == trailer_bound_r[decoder])
    else $error("psb_fq_read decoder %0d codeword order off the trailer rule", decoder);

    // the owner reported for each codeword
    a_kind_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        sva_in[decoder] && sva_in_cw_first[decoder] |->
        (use_trailer[decoder] ? trailer_tag_r[decoder] : full_tag_r[decoder]) == read_tag_t
'{
        kind: sva_in_read[decoder].kind,
        chan: CHAN_W'(sva_in_chan[decoder]),
        die: sva_in_read[decoder].die
    }
    )
    else $error("psb_fq_read decoder %0d codeword reported for the wrong read", decoder);

    // a trailer codeword between two codewords of a page
    c_trailer_in_page :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        sva_in[decoder] && sva_in_read[decoder].trailer && sva_in_read_first[decoder] &&
        sva_full_open_r[decoder]);

    // a page goes in while codewords of an earlier read are still decoding
    c_page_behind_page :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        sva_in[decoder] && !sva_in_read[decoder].trailer && sva_in_read_first[decoder] &&
        o_dec_kind_valid[decoder]);
  end
`endif
`endif

endmodule
