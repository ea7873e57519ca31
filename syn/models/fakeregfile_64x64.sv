// Simulation model of the ASAP7 fakeregfile_64x64 macro
module fakeregfile_64x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out
);

  localparam int WIDTH = 64;
  localparam int DEPTH = 64;

  logic [WIDTH-1:0] mem[DEPTH];

  // write with bit mask
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read data is only defined after a read. A read of the word being written
  // on the same edge returns the old contents.
  always_ff @(posedge rclk) begin
    rdata_out <= ren_in ? mem[raddr_in] : 'x;
  end

endmodule
