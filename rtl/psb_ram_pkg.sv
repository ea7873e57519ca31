// Macro shapes and tile choice shared by the RAM wrappers
package psb_ram_pkg;

  // The flow refuses arrays above this size, so larger ones go to macros.
  localparam int FLOP_MAX_BITS = 4096;

  // A macro is charged its bits plus a fixed periphery, so the choice
  // leans towards few large macros over many small exact ones.
  localparam int MACRO_OVERHEAD_BITS = 8192;

  localparam int MAX_KINDS = 4;

  typedef struct packed {
    int depth;
    int width;
  } macro_shape_t;

  typedef macro_shape_t shape_table_t[MAX_KINDS];

  typedef struct packed {
    int kind;
    int macro_depth;
    int macro_width;
    int macro_addr_w;
    int rows;
    int cols;
    int row_w;
    int tile_addr_w;
    int line_w;
  } tile_geometry_t;

  function automatic bit use_macro(int width, int depth);
    return width * depth > FLOP_MAX_BITS;
  endfunction

  function automatic int tiles(int size, int macro_size);
    return (size + macro_size - 1) / macro_size;
  endfunction

  function automatic int tile_cost(int width, int depth, macro_shape_t shape);
    return tiles(depth, shape.depth) * tiles(width, shape.width) *
        (shape.depth * shape.width + MACRO_OVERHEAD_BITS);
  endfunction

  function automatic int cheapest_kind(int width, int depth, shape_table_t shapes, int kinds);
    int best = 0;
    for (int kind = 1; kind < kinds; kind++) begin
      if (tile_cost(width, depth, shapes[kind]) < tile_cost(width, depth, shapes[best])) begin
        best = kind;
      end
    end
    return best;
  endfunction

  // rows of macros cover the depth, columns the width
  function automatic tile_geometry_t tile_geometry(int width, int depth, shape_table_t shapes,
                                                   int kinds);
    tile_geometry_t geometry;
    geometry.kind = cheapest_kind(width, depth, shapes, kinds);
    geometry.macro_depth = shapes[geometry.kind].depth;
    geometry.macro_width = shapes[geometry.kind].width;
    geometry.macro_addr_w = $clog2(geometry.macro_depth);
    geometry.rows = tiles(depth, geometry.macro_depth);
    geometry.cols = tiles(width, geometry.macro_width);
    geometry.row_w = (geometry.rows > 1) ? $clog2(geometry.rows) : 1;
    geometry.tile_addr_w = geometry.macro_addr_w + geometry.row_w;
    geometry.line_w = geometry.cols * geometry.macro_width;
    return geometry;
  endfunction

endpackage
