// Read data hold behind the macro tiles of a RAM wrapper
module psb_ram_hold #(
    parameter  int WIDTH  = 64,
    parameter  int LINE_W = 64,
    parameter  int ROWS   = 1,
    localparam int ROW_W  = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input  logic                         i_clk,
    input  logic                         i_read,
    input  logic [ROW_W-1:0]             i_row,
    input  logic [ ROWS-1:0][LINE_W-1:0] i_lines,
    output logic [WIDTH-1:0]             o_rdata
);

  // The macro output is only defined in the cycle after a read, while the
  // flop model holds its last read word. We keep a copy of that word so
  // owners see the same thing in both builds.
  logic             read_r;
  logic [ROW_W-1:0] row_r;
  logic [WIDTH-1:0] fresh;
  logic [WIDTH-1:0] hold_r;

  always_ff @(posedge i_clk) begin
    read_r <= i_read;
    if (i_read) begin
      row_r <= i_row;
    end
    if (read_r) begin
      hold_r <= fresh;
    end
  end

  assign fresh   = i_lines[row_r][WIDTH-1:0];
  assign o_rdata = read_r ? fresh : hold_r;

endmodule
