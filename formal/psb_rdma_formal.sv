// DRAM read port property wrapper: the lane turn when both lanes ask
module psb_rdma_formal
  import psb_pkg::*;
#(
    parameter int AXI_DATA_W = 256,
    parameter int ENTRIES    = 2048
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    input  logic      [1:0] i_job_valid,
    output logic      [1:0] o_job_ready,
    input  read_job_t [1:0] i_job,

    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,

    output logic [1:0] o_pl_valid,
    input  logic [1:0] i_pl_ready,

    input logic              i_seal_start_ready,
    input logic              i_seal_valid,
    input logic [BEAT_W-1:0] i_seal_data,
    input logic              i_seal_last,

    input logic                  i_tag_listed,
    input logic [HOST_TAG_W-1:0] i_tag_host_tag,
    input logic [   STAMP_W-1:0] i_tag_stamp
);

  localparam int LANES = 2;

  // outputs that no property here reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AXI_ADDR_W-1:0]             axi_araddr;
  logic [ AXI_LEN_W-1:0]             axi_arlen;
  logic [           2:0]             axi_arsize;
  logic [           1:0]             axi_arburst;
  logic [     LANES-1:0][BEAT_W-1:0] pl_data;
  logic [     LANES-1:0]             pl_poison;
  logic                              seal_start_valid;
  logic                              seal_ready;
  logic                              tag_read;
  logic [   ENTRY_W-1:0]             tag_entry;
  logic [    EVENTS-1:0]             events;
  /* verilator lint_on UNUSEDSIGNAL */

  psb_rdma #(
      .LANES     (LANES),
      .AXI_DATA_W(AXI_DATA_W),
      .ENTRIES   (ENTRIES)
  ) u_rdma (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_job_valid       (i_job_valid),
      .o_job_ready       (o_job_ready),
      .i_job             (i_job),
      .o_axi_arvalid     (o_axi_arvalid),
      .i_axi_arready     (i_axi_arready),
      .o_axi_arid        (o_axi_arid),
      .o_axi_araddr      (axi_araddr),
      .o_axi_arlen       (axi_arlen),
      .o_axi_arsize      (axi_arsize),
      .o_axi_arburst     (axi_arburst),
      .i_axi_rvalid      (i_axi_rvalid),
      .o_axi_rready      (o_axi_rready),
      .i_axi_rid         (i_axi_rid),
      .i_axi_rdata       (i_axi_rdata),
      .i_axi_rresp       (i_axi_rresp),
      .i_axi_rlast       (i_axi_rlast),
      .o_pl_valid        (o_pl_valid),
      .i_pl_ready        (i_pl_ready),
      .o_pl_data         (pl_data),
      .o_pl_poison       (pl_poison),
      .o_seal_start_valid(seal_start_valid),
      .i_seal_start_ready(i_seal_start_ready),
      .i_seal_valid      (i_seal_valid),
      .o_seal_ready      (seal_ready),
      .i_seal_data       (i_seal_data),
      .i_seal_last       (i_seal_last),
      .o_tag_read        (tag_read),
      .o_tag_entry       (tag_entry),
      .i_tag_listed      (i_tag_listed),
      .i_tag_host_tag    (i_tag_host_tag),
      .i_tag_stamp       (i_tag_stamp),
      .o_events          (events)
  );

  // Stimulus history
  logic                  started_r = 1'b0;
  logic      [LANES-1:0] job_stall_r;
  read_job_t [LANES-1:0] job_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    job_r     <= i_job;
    if (!i_rst_n) job_stall_r <= '0;
    else job_stall_r <= i_job_valid & ~o_job_ready;
  end

  // Legal stimulus. fq holds a job until a lane takes it. Everything else is
  // free, because the turn must hold whatever DRAM and the encoders do.
  logic legal_reset;
  logic legal_job;

  assign legal_reset = started_r || !i_rst_n;

  always_comb begin
    legal_job = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_rst_n && job_stall_r[lane] && !(i_job_valid[lane] && i_job[lane] == job_r[lane])) begin
        legal_job = 1'b0;
      end
    end
  end

  m_reset :
  assume property (@(posedge i_clk) legal_reset);
  m_job :
  assume property (@(posedge i_clk) legal_job);

  // Lane requests and the turn they meet
  logic [LANES-1:0] requests;
  logic             read_seen_r;
  logic             last_lane_r;
  logic             read_before;
  logic             turn;
  logic             turn_r;
  logic             choice;
  logic             tie;

  // a lane's burst request to the shared AR stage
  assign requests = u_rdma.lane_ar_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) read_seen_r <= 1'b0;
    else if (o_axi_arvalid) read_seen_r <= 1'b1;
    if (o_axi_arvalid) last_lane_r <= o_axi_arid[0];
    turn_r <= turn;
  end

  // The AR outputs are registered, so a read chosen in this cycle shows on
  // AR in the next one.
  assign read_before = read_seen_r || o_axi_arvalid;
  assign turn = o_axi_arvalid ? !o_axi_arid[0] : read_seen_r && !last_lane_r;
  assign choice = i_rst_n && (!o_axi_arvalid || i_axi_arready);
  assign tie = choice && requests == '1;

  // The arbiter's turn agrees with the reference.
  logic lemma_turn;

  assign lemma_turn = u_rdma.turn_r == turn;

`ifdef FORMAL
  // tie of the previous cycle
  logic tie_r = 1'b0;

  always_ff @(posedge i_clk) tie_r <= tie;

  logic check_turn;

  assign check_turn = !(tie_r && o_axi_arvalid) || o_axi_arid == AXI_ID_W'(turn_r);

  a_turn :
  assert property (@(posedge i_clk) check_turn);
  l_turn :
  assert property (@(posedge i_clk) !i_rst_n || lemma_turn);

  c_first_tie :
  cover property (@(posedge i_clk) tie && !read_before);
  c_tie_after_lane0 :
  cover property (@(posedge i_clk) tie && read_before && turn);
  c_tie_after_lane1 :
  cover property (@(posedge i_clk) tie && read_before && !turn);
`else
  a_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tie |=> !o_axi_arvalid || o_axi_arid == AXI_ID_W'(turn_r))
  else $error("lane %0d won a tie that was lane %0d's", o_axi_arid, turn_r);
  l_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_turn)
  else $error("arbiter turn %0d, reference turn %0d", u_rdma.turn_r, turn);

  c_first_tie :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tie && !read_before);
  c_tie_after_lane0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tie && read_before && turn);
  c_tie_after_lane1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tie && read_before && !turn);
`endif

endmodule
