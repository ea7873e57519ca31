// Multi-flop synchronizer wrapper
module psb_sync #(
    parameter int        WIDTH       = 1,
    parameter int        STAGES      = 2,
    parameter bit [63:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_async,
    output logic [WIDTH-1:0] o_sync
);

  logic [STAGES-1:0][WIDTH-1:0] stage_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= {STAGES{RESET_VALUE[WIDTH-1:0]}};
    end else begin
      stage_r[0] <= i_async;
      for (int index = 1; index < STAGES; index++) begin
        stage_r[index] <= stage_r[index-1];
      end
    end
  end

  assign o_sync = stage_r[STAGES-1];

`ifndef SYNTHESIS
  initial
    assert (STAGES >= 2)
    else $fatal(1, "psb_sync needs at least two stages");
`endif

endmodule
