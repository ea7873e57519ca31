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
  localparam int FLOP_MAX_BITS = 4096;
  localparam bit USE_MACRO = (WIDTH * DEPTH > FLOP_MAX_BITS);

  // macro shapes
  localparam int KINDS = 4;
  localparam int KIND_2048X39 = 0;
  localparam int KIND_256X32 = 1;
  localparam int KIND_256X64 = 2;
  localparam int KIND_512X8 = 3;

  // A macro is charged its bits plus a fixed periphery, so the choice
  // leans towards few large macros over many small exact ones.
  localparam int MACRO_OVERHEAD_BITS = 8192;

  function automatic int macro_depth(int kind);
    case (kind)
      KIND_2048X39: return 2048;
      KIND_512X8:   return 512;
      default:      return 256;
    endcase
  endfunction

  function automatic int macro_width(int kind);
    case (kind)
      KIND_2048X39: return 39;
      KIND_256X32:  return 32;
      KIND_256X64:  return 64;
      default:      return 8;
    endcase
  endfunction

  function automatic int tile_cost(int kind);
    int rows = (DEPTH + macro_depth(kind) - 1) / macro_depth(kind);
    int cols = (WIDTH + macro_width(kind) - 1) / macro_width(kind);
    return rows * cols * (macro_depth(kind) * macro_width(kind) + MACRO_OVERHEAD_BITS);
  endfunction

  function automatic int cheapest_kind();
    int best = 0;
    for (int kind = 1; kind < KINDS; kind++) begin
      if (tile_cost(kind) < tile_cost(best)) begin
        best = kind;
      end
    end
    return best;
  endfunction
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
    localparam int KIND = cheapest_kind();
    localparam int MACRO_DEPTH = macro_depth(KIND);
    localparam int MACRO_WIDTH = macro_width(KIND);
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int TILE_ADDR_W = MACRO_ADDR_W + ROW_W;
    localparam int LINE_W = COLS * MACRO_WIDTH;

    logic [TILE_ADDR_W-1:0] addr;
    logic [ROW_W-1:0] row;
    logic [LINE_W-1:0] wdata;
    logic [LINE_W-1:0] line[ROWS];
    logic read;
    logic read_r;
    logic [ROW_W-1:0] row_r;
    logic [WIDTH-1:0] fresh;
    logic [WIDTH-1:0] hold_r;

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

    // The macro output is only defined in the cycle after a read, while the
    // flop model holds its last read word. We keep a copy of that word so
    // owners see the same thing in both builds.
    always_ff @(posedge i_clk) begin
      read_r <= read;
      if (read) begin
        row_r <= row;
      end
      if (read_r) begin
        hold_r <= fresh;
      end
    end

    assign fresh   = line[row_r][WIDTH-1:0];
    assign o_rdata = read_r ? fresh : hold_r;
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
