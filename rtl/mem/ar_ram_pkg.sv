// Choice of the PDK macro that builds a RAM wrapper, and the tiling it gives
package ar_ram_pkg;

  localparam int unsigned MACROS_MAX = 8;

  typedef int unsigned macro_size_t[MACROS_MAX];
  typedef longint unsigned macro_cost_t[MACROS_MAX];

  // Macro and tile grid of a wrapper
  typedef struct packed {
    int unsigned macro;
    int unsigned tile_depth;
    int unsigned tile_width;
    int unsigned tile_aw;
    int unsigned rows;
    int unsigned cols;
    int unsigned row_w;
  } grid_t;

  function automatic int unsigned tiles_over(int unsigned size, int unsigned tile);
    return (size + tile - 1) / tile;
  endfunction

  // The macro whose tiles cover depth x width at the lowest total cost. The cost of a macro is
  // its footprint with the halo, so a few large macros win over many small ones of the same bits.
  function automatic int unsigned cheapest_macro(int unsigned depth, int unsigned width,
                                                 int unsigned macros, macro_size_t macro_depth,
                                                 macro_size_t macro_width, macro_cost_t macro_cost);
    longint unsigned best_cost;
    longint unsigned cost;
    int unsigned tiles;
    int unsigned best;
    best = 0;
    best_cost = '1;
    for (int unsigned macro = 0; macro < macros; macro++) begin
      tiles = tiles_over(depth, macro_depth[macro]) * tiles_over(width, macro_width[macro]);
      cost  = 64'(tiles) * macro_cost[macro];
      if (cost < best_cost) begin
        best_cost = cost;
        best = macro;
      end
    end
    return best;
  endfunction

  function automatic grid_t cheapest_grid(int unsigned depth, int unsigned width,
                                          int unsigned macros, macro_size_t macro_depth,
                                          macro_size_t macro_width, macro_cost_t macro_cost);
    grid_t grid;
    grid.macro = cheapest_macro(depth, width, macros, macro_depth, macro_width, macro_cost);
    grid.tile_depth = macro_depth[grid.macro];
    grid.tile_width = macro_width[grid.macro];
    grid.tile_aw = $clog2(grid.tile_depth);
    grid.rows = tiles_over(depth, grid.tile_depth);
    grid.cols = tiles_over(width, grid.tile_width);
    grid.row_w = (grid.rows > 1) ? $clog2(grid.rows) : 1;
    return grid;
  endfunction

endpackage
