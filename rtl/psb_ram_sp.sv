// Single-port RAM wrapper, no write mask, one-cycle read latency
module psb_ram_sp #(
    parameter  int WIDTH  = 64,
    parameter  int DEPTH  = 1024,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // Behavioural model of the PDK macro. Contents are never reset, so the
  // owner clears them with a sweep or guards them with valid bits.
  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem[i_addr] <= i_wdata;
      end else begin
        rdata_r <= mem[i_addr];
      end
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

  property p_addr_in_range;
    @(posedge i_clk) disable iff (!sva_armed) i_en |-> (32'(i_addr) < DEPTH);
  endproperty
  a_addr_in_range :
  assert property (p_addr_in_range)
  else $error("psb_ram_sp address out of range");
`endif

endmodule
