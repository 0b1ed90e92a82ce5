// RAM macro shapes

package plw_ram_pkg;

  // Arrays up to this size stay in flops
  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  // One-port fakeram shapes, area in 0.001 um2 from the macro LEF
  localparam int unsigned RAM_SHAPES = 9;
  localparam int unsigned RAM_DEPTH[RAM_SHAPES] = '{64, 64, 64, 256, 128, 256, 64, 256, 2048};
  localparam int unsigned RAM_WIDTH[RAM_SHAPES] = '{21, 25, 28, 32, 64, 34, 256, 256, 39};
  localparam longint unsigned RAM_AREA[RAM_SHAPES] = '{
      61712,
      78660,
      87780,
      351120,
      361152,
      375060,
      1556100,
      2793000,
      3386978
  };

  // One-read one-write fakeregfile shapes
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
  function automatic int unsigned ram_shape(int unsigned depth, int unsigned width);
    int unsigned best = 0;
    longint unsigned best_area = 0;
    for (int unsigned shape = 0; shape < RAM_SHAPES; shape++) begin
      longint unsigned area;
      area = RAM_AREA[shape] * tiles(depth, RAM_DEPTH[shape]) * tiles(width, RAM_WIDTH[shape]);
      if (shape == 0 || area < best_area) begin
        best = shape;
        best_area = area;
      end
    end
    return best;
  endfunction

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
