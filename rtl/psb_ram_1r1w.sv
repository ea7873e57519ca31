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

  // The ASAP7 synthesis run defines PSB_FAKERAM. An array above the flow's
  // memory limit is then built from fakeregfile macros, everything else
  // stays in flops.
`ifdef PSB_FAKERAM
  import psb_ram_pkg::*;

  // macro shapes
  localparam int KINDS = 2;
  localparam int KIND_128X64 = 0;
  localparam int KIND_64X64 = 1;

  // one shape per kind, in kind order
  localparam shape_table_t SHAPES = '{
      '{depth: 128, width: 64},
      '{depth: 64, width: 64},
      '0,
      '0
  };

  localparam bit USE_MACRO = use_macro(WIDTH, DEPTH);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // Behavioural model of the PDK register file. A read of the address being
  // written in the same cycle returns the old contents; the owners never rely
  // on that case.
  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  if (!USE_MACRO) begin : g_flops
    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        rdata_r <= mem[i_raddr];
      end
    end

    assign o_rdata = rdata_r;
  end else begin : g_macro
`ifdef PSB_FAKERAM
    // tile geometry
    localparam tile_geometry_t TILE = tile_geometry(WIDTH, DEPTH, SHAPES, KINDS);
    localparam int KIND = TILE.kind;
    localparam int MACRO_WIDTH = TILE.macro_width;
    localparam int MACRO_ADDR_W = TILE.macro_addr_w;
    localparam int ROWS = TILE.rows;
    localparam int COLS = TILE.cols;
    localparam int ROW_W = TILE.row_w;
    localparam int TILE_ADDR_W = TILE.tile_addr_w;
    localparam int LINE_W = TILE.line_w;

    logic [TILE_ADDR_W-1:0] waddr;
    logic [TILE_ADDR_W-1:0] raddr;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row;
    logic [LINE_W-1:0] wdata;
    logic [ROWS-1:0][LINE_W-1:0] line;

    // address decode
    assign waddr     = TILE_ADDR_W'(i_waddr);
    assign raddr     = TILE_ADDR_W'(i_raddr);
    assign write_row = waddr[TILE_ADDR_W-1:MACRO_ADDR_W];
    assign read_row  = raddr[TILE_ADDR_W-1:MACRO_ADDR_W];
    assign wdata     = LINE_W'(i_wdata);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic write;
      logic read;
      assign write = i_we && (write_row == ROW_W'(r));
      assign read  = i_re && (read_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (KIND == KIND_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (i_clk),
              .wen_in   (write),
              .waddr_in (waddr[MACRO_ADDR_W-1:0]),
              .wdata_in (wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (i_clk),
              .ren_in   (read),
              .raddr_in (raddr[MACRO_ADDR_W-1:0]),
              .rdata_out(line[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == KIND_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (i_clk),
              .wen_in   (write),
              .waddr_in (waddr[MACRO_ADDR_W-1:0]),
              .wdata_in (wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (i_clk),
              .ren_in   (read),
              .raddr_in (raddr[MACRO_ADDR_W-1:0]),
              .rdata_out(line[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    psb_ram_hold #(
        .WIDTH (WIDTH),
        .LINE_W(LINE_W),
        .ROWS  (ROWS)
    ) u_hold (
        .i_clk  (i_clk),
        .i_read (i_re),
        .i_row  (read_row),
        .i_lines(line),
        .o_rdata(o_rdata)
    );
`endif
  end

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
