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

  // The ASAP7 synthesis run defines PSB_FAKERAM. An array above the flow's
  // memory limit is then built from fakeram macros, everything else stays in
  // flops.
`ifdef PSB_FAKERAM
  import psb_ram_pkg::*;

  // macro shapes
  localparam int KINDS = 4;
  localparam int KIND_2048X39 = 0;
  localparam int KIND_256X32 = 1;
  localparam int KIND_256X64 = 2;
  localparam int KIND_512X8 = 3;

  // one shape per kind, in kind order
  localparam shape_table_t SHAPES = '{
      '{depth: 2048, width: 39},
      '{depth: 256, width: 32},
      '{depth: 256, width: 64},
      '{depth: 512, width: 8}
  };

  localparam bit USE_MACRO = use_macro(WIDTH, DEPTH);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // Behavioural model of the PDK macro. Contents are never reset, so the
  // owner clears them with a sweep or guards them with valid bits.
  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  if (!USE_MACRO) begin : g_flops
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

    logic [TILE_ADDR_W-1:0] addr;
    logic [ROW_W-1:0] row;
    logic [LINE_W-1:0] wdata;
    logic [ROWS-1:0][LINE_W-1:0] line;
    logic read;

    // address decode
    assign addr  = TILE_ADDR_W'(i_addr);
    assign row   = addr[TILE_ADDR_W-1:MACRO_ADDR_W];
    assign wdata = LINE_W'(i_wdata);
    assign read  = i_en && !i_we;

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic select;
      assign select = i_en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (KIND == KIND_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (select),
              .we_in  (i_we),
              .addr_in(addr[MACRO_ADDR_W-1:0]),
              .wd_in  (wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (line[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == KIND_256X32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (select),
              .we_in  (i_we),
              .addr_in(addr[MACRO_ADDR_W-1:0]),
              .wd_in  (wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (line[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == KIND_256X64) begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (i_clk),
              .ce_in  (select),
              .we_in  (i_we),
              .addr_in(addr[MACRO_ADDR_W-1:0]),
              .wd_in  (wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (line[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == KIND_512X8) begin : g_512x8
          fakeram_512x8 u_macro (
              .clk    (i_clk),
              .ce_in  (select),
              .we_in  (i_we),
              .addr_in(addr[MACRO_ADDR_W-1:0]),
              .wd_in  (wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (line[r][c*MACRO_WIDTH+:MACRO_WIDTH])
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
        .i_read (read),
        .i_row  (row),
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

  property p_addr_in_range;
    @(posedge i_clk) disable iff (!sva_armed) i_en |-> (32'(i_addr) < DEPTH);
  endproperty
  a_addr_in_range :
  assert property (p_addr_in_range)
  else $error("psb_ram_sp address out of range");
`endif

endmodule
