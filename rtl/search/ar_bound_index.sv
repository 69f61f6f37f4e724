// Boundary compares of a range node or an ACL compare instruction, and the
// number of boundaries at or below the value
module ar_bound_index
  import ar_pkg::*;
#(
    // The root compares take the tree, because they share their cycle with the
    // key's fan-out. The columns keep the plain operator, which the layout
    // estimate of the full-size build rates faster there.
    parameter  bit          TREE_COMPARE = 1'b0,
    localparam int unsigned BOUNDS_W     = V6_BOUNDS * 128
) (
    input  logic [BOUNDS_W-1:0] bounds,
    input  logic [         2:0] count,
    input  logic                wide,
    input  logic [        31:0] narrow_value,
    input  logic [       127:0] wide_value,
    output logic [         2:0] index
);

  localparam int unsigned DIGITS = 32;

  logic [V4_BOUNDS-1:0] narrow_at_or_below;
  logic [V6_BOUNDS-1:0] wide_at_or_below;

  // bound <= value over 4-bit digits, because synthesis builds the plain
  // operator as a chain as long as the value. Each level merges neighbouring
  // digits, and the upper one decides unless it is equal.
  function automatic logic at_or_below(logic [127:0] bound, logic [127:0] value);
    logic [DIGITS-1:0] below;
    logic [DIGITS-1:0] equal;
    for (int unsigned digit = 0; digit < DIGITS; digit++) begin
      below[digit] = bound[4*digit+:4] < value[4*digit+:4];
      equal[digit] = bound[4*digit+:4] == value[4*digit+:4];
    end
    for (int unsigned width = DIGITS; width > 1; width >>= 1) begin
      for (int unsigned pair = 0; pair < (width >> 1); pair++) begin
        below[pair] = below[2*pair+1] || (equal[2*pair+1] && below[2*pair]);
        equal[pair] = equal[2*pair+1] && equal[2*pair];
      end
    end
    return below[0] || equal[0];
  endfunction

  function automatic logic [2:0] ones(logic [V4_BOUNDS-1:0] bits);
    ones = '0;
    for (int unsigned j = 0; j < V4_BOUNDS; j++) ones += 3'(bits[j]);
  endfunction

  // Both widths are compared side by side and the width picks the index
  // afterwards, to keep a mux off the front of the compare.
  for (genvar j = 0; j < V4_BOUNDS; j++) begin : g_narrow
    logic [31:0] bound;
    assign bound = bounds[32*j+:32];
    if (TREE_COMPARE) begin : g_tree
      assign narrow_at_or_below[j] = (j < count) && at_or_below(128'(bound), 128'(narrow_value));
    end else begin : g_plain
      assign narrow_at_or_below[j] = (j < count) && (bound <= narrow_value);
    end
  end

  for (genvar j = 0; j < V6_BOUNDS; j++) begin : g_wide
    logic [127:0] bound;
    assign bound = bounds[128*j+:128];
    if (TREE_COMPARE) begin : g_tree
      assign wide_at_or_below[j] = (j < count) && at_or_below(bound, wide_value);
    end else begin : g_plain
      assign wide_at_or_below[j] = (j < count) && (bound <= wide_value);
    end
  end

  assign index = wide ? ones(V4_BOUNDS'(wide_at_or_below)) : ones(narrow_at_or_below);

endmodule
