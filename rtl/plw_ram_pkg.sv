// RAM macro shapes

package plw_ram_pkg;

  // Arrays up to this size stay in flops
  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  // One-read one-write fakeregfile shapes, area in 0.001 um2 from the macro LEF
  localparam int unsigned REGFILE_SHAPES = 3;
  localparam int unsigned REGFILE_DEPTH[REGFILE_SHAPES] = '{32, 64, 128};
  localparam int unsigned REGFILE_WIDTH[REGFILE_SHAPES] = '{46, 64, 64};
  localparam longint unsigned REGFILE_AREA[REGFILE_SHAPES] = '{102144, 234080, 280896};

  function automatic int unsigned tiles(int unsigned size, int unsigned tile_size);
    return (size + tile_size - 1) / tile_size;
  endfunction

  function automatic bit use_macro(int unsigned depth, int unsigned width);
    return depth * width > FLOP_LIMIT_BITS;
  endfunction

  // Pick the shape of least total macro area, the first of equal ones
  function automatic int unsigned regfile_shape(int unsigned depth, int unsigned width);
    int unsigned best = 0;
    longint unsigned best_area = 0;
    for (int unsigned shape = 0; shape < REGFILE_SHAPES; shape++) begin
      longint unsigned area;
      area = REGFILE_AREA[shape] * tiles(depth, REGFILE_DEPTH[shape]) *
          tiles(width, REGFILE_WIDTH[shape]);
      if (shape == 0 || area < best_area) begin
        best = shape;
        best_area = area;
      end
    end
    return best;
  endfunction

endpackage
