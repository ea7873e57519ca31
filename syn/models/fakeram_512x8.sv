// Simulation model of the ASAP7 fakeram_512x8 macro
module fakeram_512x8 (
    input  logic       clk,
    input  logic       ce_in,
    input  logic       we_in,
    input  logic [8:0] addr_in,
    input  logic [7:0] wd_in,
    output logic [7:0] rd_out
);

  localparam int WIDTH = 8;
  localparam int DEPTH = 512;

  logic [WIDTH-1:0] mem[DEPTH];

  // Read data is only defined after a read. Any other cycle leaves the port
  // unknown, so a user that relies on it holding shows up in simulation.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    rd_out <= (ce_in && !we_in) ? mem[addr_in] : 'x;
  end

endmodule
