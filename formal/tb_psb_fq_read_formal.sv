// Resume read table property wrapper: every read taken leaves its place once
module tb_psb_fq_read_formal
  import psb_pkg::*;
#(
    parameter  int CHANNELS  = 2,
    parameter  int DECODERS  = 1,
    localparam int DIE_SLOTS = CHANNELS * MAX_DIES,
    localparam int SLOT_AW   = $clog2(DIE_SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic      i_rreq_valid,
    input read_req_t i_rreq,
    input logic      i_rcmd_ready,
    input logic      i_read_drop,

    input logic               i_sts_valid,
    input logic [SLOT_AW-1:0] i_sts_slot,

    input logic [CHANNELS-1:0]             i_fr_tvalid,
    input logic [CHANNELS-1:0][BEAT_W-1:0] i_fr_tdata,
    input logic [CHANNELS-1:0]             i_fr_tlast,
    input logic [DECODERS-1:0]             i_dec_cw_ready,
    input logic [DECODERS-1:0]             i_dec_kind_ready
);

  localparam int CHAN_IW = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;

  logic                                  rreq_ready;
  logic                                  rcmd_valid;
  logic       [  CHAN_W-1:0]             rcmd_chan;
  flash_cmd_t                            rcmd;
  logic                                  sts_ready;

  // decoder side, which no property here reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [CHANNELS-1:0]             fr_tready;
  logic       [DECODERS-1:0]             dec_cw_valid;
  logic       [DECODERS-1:0][BEAT_W-1:0] dec_cw_data;
  logic       [DECODERS-1:0]             dec_cw_last;
  logic       [DECODERS-1:0]             dec_cw_short;
  logic       [DECODERS-1:0]             dec_kind_valid;
  read_tag_t  [DECODERS-1:0]             dec_kind;
  logic                                  read_idle;
  /* verilator lint_on UNUSEDSIGNAL */

  psb_fq_read #(
      .CHANNELS(CHANNELS),
      .DECODERS(DECODERS)
  ) u_read (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rreq_valid    (i_rreq_valid),
      .o_rreq_ready    (rreq_ready),
      .i_rreq          (i_rreq),
      .o_rcmd_valid    (rcmd_valid),
      .i_rcmd_ready    (i_rcmd_ready),
      .o_rcmd_chan     (rcmd_chan),
      .o_rcmd          (rcmd),
      .i_read_drop     (i_read_drop),
      .i_sts_valid     (i_sts_valid),
      .o_sts_ready     (sts_ready),
      .i_sts_slot      (i_sts_slot),
      .i_fr_tvalid     (i_fr_tvalid),
      .o_fr_tready     (fr_tready),
      .i_fr_tdata      (i_fr_tdata),
      .i_fr_tlast      (i_fr_tlast),
      .o_dec_cw_valid  (dec_cw_valid),
      .i_dec_cw_ready  (i_dec_cw_ready),
      .o_dec_cw_data   (dec_cw_data),
      .o_dec_cw_last   (dec_cw_last),
      .o_dec_cw_short  (dec_cw_short),
      .o_dec_kind_valid(dec_kind_valid),
      .i_dec_kind_ready(i_dec_kind_ready),
      .o_dec_kind      (dec_kind),
      .o_read_idle     (read_idle)
  );

  // Handshakes
  logic               request_take;
  logic [SLOT_AW-1:0] request_slot;
  logic               command_take;
  logic [SLOT_AW-1:0] command_slot;
  logic               status_take;

  assign request_slot = SLOT_AW'({i_rreq.addr.chan[CHAN_IW-1:0], i_rreq.addr.die});
  assign request_take = i_rreq_valid && rreq_ready;
  assign command_slot = SLOT_AW'({rcmd_chan[CHAN_IW-1:0], rcmd.die});
  assign command_take = rcmd_valid && i_rcmd_ready;
  assign status_take  = i_sts_valid && sts_ready;

  // Reference read table. A place holds from the request taken until its
  // command is taken or a drop clears it, and the die is in flight from the
  // command to its status. A drop keeps only the place of a command shown,
  // and a request taken during a drop is dropped at once.
  typedef struct packed {
    read_kind_e          kind;
    logic [BLOCK_W-1:0]  block;
    logic [PAGE_W-1:0]   page;
    logic [OFFSET_W-1:0] read_offset;
  } want_t;

  logic                       started_r = 1'b0;
  logic                       running_r;
  logic       [DIE_SLOTS-1:0] held_r;
  logic       [DIE_SLOTS-1:0] flight_r;
  want_t      [DIE_SLOTS-1:0] want_r;
  logic                       shown_r;
  flash_cmd_t                 shown_cmd_r;
  logic       [   CHAN_W-1:0] shown_chan_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_rst_n) begin
      running_r <= 1'b0;
      held_r    <= '0;
      flight_r  <= '0;
      shown_r   <= 1'b0;
    end else begin
      running_r <= 1'b1;
      if (i_read_drop) begin
        held_r <= '0;
        if (rcmd_valid && !i_rcmd_ready) held_r[command_slot] <= held_r[command_slot];
      end else begin
        if (command_take) held_r[command_slot] <= 1'b0;
        if (request_take) held_r[request_slot] <= 1'b1;
      end
      if (status_take) flight_r[i_sts_slot] <= 1'b0;
      if (command_take) flight_r[command_slot] <= 1'b1;
      shown_r <= rcmd_valid && !i_rcmd_ready;
    end
    if (request_take) begin
      want_r[request_slot] <= '{
          kind: i_rreq.kind,
          block: i_rreq.addr.block,
          page: i_rreq.addr.page,
          read_offset: i_rreq.read_offset
      };
    end
    shown_cmd_r  <= rcmd;
    shown_chan_r <= rcmd_chan;
  end

  // Legal stimulus. Resume asks only for channels that are built, and a die
  // returns a status only for a read commanded and not yet answered. Every
  // other input is free, so requests may name a held place and the channel
  // beats follow no read.
  logic legal_reset;
  logic legal_request;
  logic legal_status;

  assign legal_reset   = started_r || !i_rst_n;
  assign legal_request = !i_rreq_valid || 32'(i_rreq.addr.chan) < CHANNELS;
  assign legal_status  = !i_rst_n || !i_sts_valid || flight_r[i_sts_slot];

  m_reset :
  assume property (@(posedge i_clk) legal_reset);
  m_request :
  assume property (@(posedge i_clk) legal_request);
  m_status :
  assume property (@(posedge i_clk) legal_status);

  // Checks
  want_t      command_want;
  flash_cmd_t command_expected;
  logic       check_request_free;
  logic       check_ready;
  logic       check_command_owed;
  logic       check_command_payload;
  logic       check_die_free;
  logic       check_command_stable;
  logic       check_drop_shown;

  assign command_want = want_r[command_slot];
  assign command_expected = '{
          op: command_want.kind == RK_TRAILER ? FOP_READ_TRAILER : FOP_READ_PAGE,
          die: rcmd.die,
          block: command_want.block,
          page: command_want.page,
          tag: FTAG_W'({1'b1, (FTAG_W - 1)'(command_slot)}),
          read_offset: command_want.read_offset
      };

  assign check_request_free = !request_take || !held_r[request_slot];
  assign check_ready = !(32'(i_rreq.addr.chan) < CHANNELS) ||
      rreq_ready == (running_r && !held_r[request_slot]);
  assign check_command_owed = !rcmd_valid || (32'(rcmd_chan) < CHANNELS && held_r[command_slot]);
  assign check_command_payload = !rcmd_valid || rcmd == command_expected;
  assign check_die_free = !command_take || !flight_r[command_slot];
  assign check_command_stable = !shown_r ||
      (rcmd_valid && rcmd == shown_cmd_r && rcmd_chan == shown_chan_r);
  assign check_drop_shown = !(i_read_drop && rcmd_valid) || shown_r;

  a_request_free :
  assert property (@(posedge i_clk) !i_rst_n || check_request_free);
  a_ready :
  assert property (@(posedge i_clk) !i_rst_n || check_ready);
  a_command_owed :
  assert property (@(posedge i_clk) !i_rst_n || check_command_owed);
  a_command_payload :
  assert property (@(posedge i_clk) !i_rst_n || check_command_payload);
  a_die_free :
  assert property (@(posedge i_clk) !i_rst_n || check_die_free);
  a_command_stable :
  assert property (@(posedge i_clk) !i_rst_n || check_command_stable);
  a_drop_shown :
  assert property (@(posedge i_clk) !i_rst_n || check_drop_shown);

  // Proof lemmas. The table, the dies in flight, the stored requests and
  // the loaded command match the reference, and no channel's reader order
  // can overflow.
  logic       lemma_places;
  logic       lemma_reading;
  logic       lemma_stored;
  logic       lemma_loaded;
  logic       lemma_order;
  want_t      loaded_want;
  flash_cmd_t loaded_cmd;

  assign loaded_want = u_read.place_r[u_read.cmd_slot_r];
  assign loaded_cmd = '{
          op: loaded_want.kind == RK_TRAILER ? FOP_READ_TRAILER : FOP_READ_PAGE,
          die: DIE_W'(u_read.cmd_slot_r),
          block: loaded_want.block,
          page: loaded_want.page,
          tag: FTAG_W'({1'b1, (FTAG_W - 1)'(u_read.cmd_slot_r)}),
          read_offset: loaded_want.read_offset
      };

  always_comb begin
    lemma_places  = u_read.place_valid_r == held_r;
    lemma_reading = u_read.reading_r == flight_r;
    lemma_stored  = 1'b1;
    for (int slot = 0; slot < DIE_SLOTS; slot++) begin
      if (held_r[slot] && u_read.place_r[slot] != want_r[slot]) lemma_stored = 1'b0;
    end
    lemma_loaded = !u_read.cmd_valid_r || (u_read.place_valid_r[u_read.cmd_slot_r] &&
        !u_read.reading_r[u_read.cmd_slot_r] &&
        u_read.cmd_r == loaded_cmd && u_read.cmd_kind_r == loaded_want.kind);
    lemma_order = 1'b1;
    for (int chan = 0; chan < CHANNELS; chan++) begin
      if (32'(u_read.chan_count[chan]) + 32'(u_read.cmd_valid_r &&
          32'(u_read.cmd_slot_r >> DIE_W) == chan) > MAX_DIES) begin
        lemma_order = 1'b0;
      end
    end
  end

  l_places :
  assert property (@(posedge i_clk) !i_rst_n || lemma_places);
  l_reading :
  assert property (@(posedge i_clk) !i_rst_n || lemma_reading);
  l_stored :
  assert property (@(posedge i_clk) !i_rst_n || lemma_stored);
  l_loaded :
  assert property (@(posedge i_clk) !i_rst_n || lemma_loaded);
  l_order :
  assert property (@(posedge i_clk) !i_rst_n || lemma_order);

  // Reachability
  c_channel_full :
  cover property (@(posedge i_clk) i_rst_n && held_r[MAX_DIES-1:0] == '1 &&
      flight_r[MAX_DIES-1:0] == '1);
  c_command_waits :
  cover property (@(posedge i_clk) i_rst_n && shown_r && held_r == '1);
  c_held_in_flight :
  cover property (@(posedge i_clk) i_rst_n && (held_r & flight_r) != '0);
  c_drop_keeps_shown :
  cover property (@(posedge i_clk) i_rst_n && i_read_drop && shown_r && $countones(held_r) >= 3);
  c_request_dropped :
  cover property (@(posedge i_clk) i_rst_n && i_read_drop && request_take);
  c_command_after_drop :
  cover property (@(posedge i_clk) i_rst_n && i_read_drop && command_take);

endmodule
