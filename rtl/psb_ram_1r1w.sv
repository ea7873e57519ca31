// Two-port RAM wrapper with one read and one write port, one-cycle read latency
module psb_ram_1r1w #(
    parameter  int WIDTH  = 64,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  // Behavioural model of the PDK register file. A read of the address being
  // written in the same cycle returns the old contents; the owners never rely
  // on that case.
  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem[i_waddr] <= i_wdata;
    end
    if (i_re) begin
      rdata_r <= mem[i_raddr];
    end
  end

  assign o_rdata = rdata_r;

`ifndef SYNTHESIS
  // The owners' enables come from synchronously reset flops, which hold
  // random values until the first clock edge of reset, so the checks start
  // after that edge.
  bit sva_armed;
  initial begin
    sva_armed = 1'b0;
    repeat (2) @(posedge i_clk);
    sva_armed = 1'b1;
  end

  property p_waddr_in_range;
    @(posedge i_clk) disable iff (!sva_armed) i_we |-> (32'(i_waddr) < DEPTH);
  endproperty
  a_waddr_in_range :
  assert property (p_waddr_in_range)
  else $error("psb_ram_1r1w write address out of range");

  property p_raddr_in_range;
    @(posedge i_clk) disable iff (!sva_armed) i_re |-> (32'(i_raddr) < DEPTH);
  endproperty
  a_raddr_in_range :
  assert property (p_raddr_in_range)
  else $error("psb_ram_1r1w read address out of range");
`endif

endmodule
