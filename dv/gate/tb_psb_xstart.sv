// Reset of the synthesized netlist from an all-X start
`timescale 1ns / 1ps

`ifdef PSB_LARGE
`define PSB_DUT psb_top_large
`else
`define PSB_DUT psb_top_small
`endif

module tb_psb_xstart;

  import psb_pkg::*;

`ifdef PSB_LARGE
  localparam int CHANNELS = 16;
  localparam int AXI_DATA_W = 256;
`else
  localparam int CHANNELS = 8;
  localparam int AXI_DATA_W = 128;
`endif
  localparam realtime PERIOD = 4ns;
  localparam int CMD_W = $bits(flash_cmd_t);
  localparam int STS_W = $bits(flash_sts_t);
  localparam int FLUSH_OP_W = $bits(flush_op_e);

  logic clk;
  logic rst_n;
  int cycle;
  int errors;
  int reset_cycles;
  int run_cycles;

  // idle inputs
  logic [PG_LINES-1:0] pwr_good;
  logic [SHED_DOMAINS-1:0] shed_ack;
  logic [CHANNELS-1:0] chan_ready;
  logic [CHANNELS-1:0] chan_idle;
  logic [CHANNELS-1:0][BEAT_W-1:0] chan_data;
  logic [CHANNELS-1:0][STS_W-1:0] chan_sts;

  // outputs under check
  logic cap_load;
  logic [SHED_DOMAINS-1:0] shed_req;
  logic axi_arvalid;
  logic axi_rready;
  logic [CHANNELS-1:0] fc_cmd_valid;
  logic [CHANNELS-1:0] fc_sts_ready;
  logic [CHANNELS-1:0] fw_tvalid;
  logic [CHANNELS-1:0] fr_tready;
  logic adm_ready;
  logic cmp_ready;
  logic ack_valid;
  logic abn_ready;
  logic fl_ready;
  logic quiesce_req;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // data outputs, connected only
  logic [AXI_ID_W-1:0] axi_arid;
  logic [AXI_ADDR_W-1:0] axi_araddr;
  logic [AXI_LEN_W-1:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic [CHANNELS-1:0][CMD_W-1:0] fc_cmd;
  logic [CHANNELS-1:0][BEAT_W-1:0] fw_tdata;
  logic [CHANNELS-1:0] fw_tlast;
  logic [TAG_W-1:0] ack_tag;
  logic ack_granted;

  assign pwr_good   = '1;
  assign shed_ack   = '0;
  assign chan_ready = '1;
  assign chan_idle  = '0;
  assign chan_data  = '0;
  assign chan_sts   = '0;

  initial clk = 0;
  always #(PERIOD / 2) clk = ~clk;

  `PSB_DUT u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_pwr_good(pwr_good),
      .i_vs_valid(1'b0),
      .i_vs_data(12'd0),
      .o_cap_load(cap_load),
      .o_shed_req(shed_req),
      .i_shed_ack(shed_ack),
      .o_axi_arvalid(axi_arvalid),
      .i_axi_arready(1'b1),
      .o_axi_arid(axi_arid),
      .o_axi_araddr(axi_araddr),
      .o_axi_arlen(axi_arlen),
      .o_axi_arsize(axi_arsize),
      .o_axi_arburst(axi_arburst),
      .i_axi_rvalid(1'b0),
      .o_axi_rready(axi_rready),
      .i_axi_rid({AXI_ID_W{1'b0}}),
      .i_axi_rdata({AXI_DATA_W{1'b0}}),
      .i_axi_rresp(2'd0),
      .i_axi_rlast(1'b0),
      .o_fc_cmd_valid(fc_cmd_valid),
      .i_fc_cmd_ready(chan_ready),
      .o_fc_cmd(fc_cmd),
      .i_fc_sts_valid(chan_idle),
      .o_fc_sts_ready(fc_sts_ready),
      .i_fc_sts(chan_sts),
      .o_fw_tvalid(fw_tvalid),
      .i_fw_tready(chan_ready),
      .o_fw_tdata(fw_tdata),
      .o_fw_tlast(fw_tlast),
      .i_fr_tvalid(chan_idle),
      .o_fr_tready(fr_tready),
      .i_fr_tdata(chan_data),
      .i_fr_tlast(chan_idle),
      .i_adm_valid(1'b0),
      .o_adm_ready(adm_ready),
      .i_adm_tag({TAG_W{1'b0}}),
      .i_cmp_valid(1'b0),
      .o_cmp_ready(cmp_ready),
      .i_cmp_tag({TAG_W{1'b0}}),
      .i_cmp_entry({ENTRY_W{1'b0}}),
      .i_cmp_class({CLASS_W{1'b0}}),
      .i_cmp_host_tag({HOST_TAG_W{1'b0}}),
      .o_ack_valid(ack_valid),
      .i_ack_ready(1'b1),
      .o_ack_tag(ack_tag),
      .o_ack_granted(ack_granted),
      .i_abn_valid(1'b0),
      .o_abn_ready(abn_ready),
      .i_abn_tag({TAG_W{1'b0}}),
      .i_fl_valid(1'b0),
      .o_fl_ready(fl_ready),
      .i_fl_op({FLUSH_OP_W{1'b0}}),
      .i_fl_entry({ENTRY_W{1'b0}}),
      .o_quiesce_req(quiesce_req),
      .i_quiesce_ack(1'b0),
      .i_psel(1'b0),
      .i_penable(1'b0),
      .i_pwrite(1'b0),
      .i_paddr({APB_ADDR_W{1'b0}}),
      .i_pwdata({APB_DATA_W{1'b0}}),
      .i_pstrb(4'd0),
      .i_pprot(3'd0),
      .o_prdata(prdata),
      .o_pready(pready),
      .o_pslverr(pslverr),
      .o_irq(irq)
  );

  // One output against its value after reset. A value of 'x stands for an
  // output that must only be known, because its level after reset is left
  // open. While the reset input is low every output checked must be low.
  localparam int OUTPUTS = 18;
  string names[OUTPUTS];
  int fails[OUTPUTS];
  int first_fail[OUTPUTS];
  bit in_reset;

  task automatic expect_output(int id, string name, logic [31:0] value, logic [31:0] expected);
    names[id] = name;
    if (in_reset) expected = '0;
    if ($isunknown(value) || (!$isunknown(expected) && value !== expected)) begin
      if (fails[id] == 0) first_fail[id] = cycle;
      if (fails[id] < 3)
        $display("cycle %0d: %s is %0b, expected %0b", cycle, name, value, expected);
      fails[id]++;
      errors++;
    end
  endtask

  // The levels of the specification's clock and reset section with the ports
  // idle: no transfer, power good, sweep still running
  task automatic check_outputs();
    expect_output(0, "o_cap_load", 32'(cap_load), 32'd0);
    expect_output(1, "o_shed_req", 32'(shed_req), 32'd0);
    expect_output(2, "o_axi_arvalid", 32'(axi_arvalid), 32'd0);
    expect_output(3, "o_axi_rready", 32'(axi_rready), 32'd1);
    expect_output(4, "o_fc_cmd_valid", 32'(fc_cmd_valid), 32'd0);
    expect_output(5, "o_fc_sts_ready", 32'(fc_sts_ready), 32'bx);
    expect_output(6, "o_fw_tvalid", 32'(fw_tvalid), 32'd0);
    expect_output(7, "o_fr_tready", 32'(fr_tready), 32'bx);
    expect_output(8, "o_adm_ready", 32'(adm_ready), 32'd0);
    expect_output(9, "o_cmp_ready", 32'(cmp_ready), 32'd0);
    expect_output(10, "o_ack_valid", 32'(ack_valid), 32'd0);
    expect_output(11, "o_abn_ready", 32'(abn_ready), 32'd0);
    expect_output(12, "o_fl_ready", 32'(fl_ready), 32'd0);
    expect_output(13, "o_quiesce_req", 32'(quiesce_req), 32'd0);
    expect_output(14, "o_prdata", 32'(prdata), 32'd0);
    expect_output(15, "o_pready", 32'(pready), 32'd0);
    expect_output(16, "o_pslverr", 32'(pslverr), 32'd0);
    expect_output(17, "o_irq", 32'(irq), 32'd0);
  endtask

  // The reset is released just after a rising edge, and cycle 1 is the
  // clock cycle that follows. Outputs are sampled at the falling edge, and
  // the reset cycles count as cycle 0. The first check comes before the
  // first edge, with every flop still unknown.
  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 1;
    if (!$value$plusargs("run_cycles=%d", run_cycles)) run_cycles = 500;
    errors = 0;
    cycle  = 0;
    for (int id = 0; id < OUTPUTS; id++) fails[id] = 0;
    rst_n = 0;

    in_reset = 1;
    #(PERIOD / 4) check_outputs();
    @(posedge clk);
    for (int count = 1; count < reset_cycles; count++) begin
      @(negedge clk) check_outputs();
      @(posedge clk);
    end
    in_reset = 0;
    #(PERIOD / 8) rst_n = 1;

    for (cycle = 1; cycle <= run_cycles; cycle++) begin
      @(negedge clk);
      check_outputs();
      @(posedge clk);
    end

    for (int id = 0; id < OUTPUTS; id++) begin
      if (fails[id] != 0) begin
        $display("%s: wrong or unknown in %0d cycles, first in cycle %0d", names[id], fails[id],
                 first_fail[id]);
      end
    end
    if (errors == 0) begin
      $display("netlist_xstart: %0d reset cycles, %0d cycles checked: PASS", reset_cycles,
               run_cycles);
    end else begin
      $display("netlist_xstart: %0d reset cycles, %0d cycles checked: FAIL %0d errors",
               reset_cycles, run_cycles, errors);
    end
    $finish;
  end

endmodule
