// Macro tiling of a RAM wrapper. Included after the wrapper's SHAPES and
// shape_depth, shape_width and shape_area functions.

function automatic integer best_shape;
  input integer width;
  input integer depth;
  integer shape;
  integer area;
  integer best_area;
  begin
    best_shape = 0;
    best_area  = 0;
    for (shape = 0; shape < SHAPES; shape = shape + 1) begin
      area = ((depth + shape_depth(shape) - 1) / shape_depth(shape)) *
          ((width + shape_width(shape) - 1) / shape_width(shape)) * shape_area(shape);
      if (shape == 0 || area < best_area) begin
        best_shape = shape;
        best_area  = area;
      end
    end
  end
endfunction

localparam SHAPE = best_shape(WIDTH, DEPTH);
localparam MACRO_DEPTH = shape_depth(SHAPE);
localparam MACRO_W = shape_width(SHAPE);
localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
localparam COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
localparam WIDE_ADDR_W = (ADDR_W > MACRO_ADDR_W + ROW_W) ? ADDR_W : MACRO_ADDR_W + ROW_W;
localparam PADDED_W = COLS * MACRO_W;

// Arrays over 4,096 bits go to macros in synthesis
`ifdef SYNTHESIS
localparam USE_MACRO = WIDTH * DEPTH > 4096;
`else
localparam USE_MACRO = 0;
`endif
