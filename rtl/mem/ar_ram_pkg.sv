// Choice of the PDK macro that builds a RAM wrapper
package ar_ram_pkg;

  localparam int unsigned MACROS_MAX = 8;

  typedef int unsigned macro_size_t[MACROS_MAX];
  typedef longint unsigned macro_cost_t[MACROS_MAX];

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
      tiles = ((depth + macro_depth[macro] - 1) / macro_depth[macro])
          * ((width + macro_width[macro] - 1) / macro_width[macro]);
      cost = 64'(tiles) * macro_cost[macro];
      if (cost < best_cost) begin
        best_cost = cost;
        best = macro;
      end
    end
    return best;
  endfunction

endpackage
