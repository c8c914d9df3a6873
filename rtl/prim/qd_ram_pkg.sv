// RAM macro shapes

package qd_ram_pkg;

  // One-port macro shapes: 0 is fakeram7_64x256, 1 is fakeram7_256x256, 2 is fakeram7_128x64
  localparam int unsigned RAM_1P_SHAPES = 3;
  localparam int unsigned RAM_1P_DEPTH[RAM_1P_SHAPES] = '{64, 256, 128};
  localparam int unsigned RAM_1P_WIDTH[RAM_1P_SHAPES] = '{256, 256, 64};
  localparam int unsigned RAM_1P_AREA[RAM_1P_SHAPES] = '{1517, 2752, 344};

  // Pick the one-port shape with the fewest macros, then the least area
  function automatic int unsigned ram_1p_shape(int unsigned depth, int unsigned width);
    int unsigned best;
    int unsigned best_tiles;
    int unsigned best_area;
    best = 0;
    best_tiles = '1;
    best_area = '1;
    for (int unsigned s = 0; s < RAM_1P_SHAPES; s++) begin
      int unsigned tiles;
      int unsigned area;
      tiles = ((depth + RAM_1P_DEPTH[s] - 1) / RAM_1P_DEPTH[s]) *
          ((width + RAM_1P_WIDTH[s] - 1) / RAM_1P_WIDTH[s]);
      area = tiles * RAM_1P_AREA[s];
      if (tiles < best_tiles || (tiles == best_tiles && area < best_area)) begin
        best = s;
        best_tiles = tiles;
        best_area = area;
      end
    end
    return best;
  endfunction

endpackage
