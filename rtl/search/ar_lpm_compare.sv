// Range tree node decode and boundary compare
module ar_lpm_compare
  import ar_pkg::*;
#(
    // The root compare takes the tree, because it shares its cycle with the key's fan-out from
    // the key builder. The columns keep the plain operator, which the layout estimate of the
    // full-size build rates faster there.
    parameter  bit          TREE_COMPARE = 1'b0,
    localparam int unsigned V4_RESULTS   = V4_BOUNDS + 1,
    localparam int unsigned V6_RESULTS   = V6_BOUNDS + 1,
    localparam int unsigned RESULTS_W    = V4_RESULTS * LEAF_RES_W
) (
    // Bits 31:24 and the bits above the IPv6 results are not part of a node
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic  [    NODE_W-1:0] node,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic  [         127:0] key,
    input  logic                   v6,
    output node_e                  kind,
    output logic  [           2:0] skip,
    output logic  [COL_ADDR_W-1:0] base,
    output logic  [           2:0] index,
    output logic  [ RESULTS_W-1:0] results
);

  // Header fields as laid out in the node word, kind in the low bits
  localparam int unsigned KIND_LSB = 0;
  localparam int unsigned COUNT_LSB = 2;
  localparam int unsigned SKIP_LSB = 5;
  localparam int unsigned BASE_LSB = 8;

  logic [2:0] count;
  logic [V4_BOUNDS-1:0] v4_at_or_below;
  logic [V6_BOUNDS-1:0] v6_at_or_below;

  // bound <= value over 4-bit digits, because synthesis builds the plain operator as a chain as
  // long as the key. Each level merges neighbouring digits, and the upper one decides unless it is
  // equal.
  localparam int unsigned DIGITS = 32;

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

  assign kind  = node_e'(node[KIND_LSB+:2]);
  assign count = node[COUNT_LSB+:3];
  assign skip  = node[SKIP_LSB+:3];
  assign base  = node[BASE_LSB+:COL_ADDR_W];

  // Both families are compared side by side and the family picks the index
  // afterwards, to keep a mux off the front of the compare.
  for (genvar j = 0; j < V4_BOUNDS; j++) begin : g_v4
    if (TREE_COMPARE) begin : g_tree
      assign v4_at_or_below[j] = (j < count) && at_or_below(
          128'(node[NODE_BOUNDS_LSB+32*j+:32]), 128'(key[31:0])
      );
    end else begin : g_plain
      assign v4_at_or_below[j] = (j < count) && (node[NODE_BOUNDS_LSB+32*j+:32] <= key[31:0]);
    end
  end

  for (genvar j = 0; j < V6_BOUNDS; j++) begin : g_v6
    if (TREE_COMPARE) begin : g_tree
      assign v6_at_or_below[j] = (j < count) && at_or_below(node[NODE_BOUNDS_LSB+128*j+:128], key);
    end else begin : g_plain
      assign v6_at_or_below[j] = (j < count) && (node[NODE_BOUNDS_LSB+128*j+:128] <= key);
    end
  end

  assign index = v6 ? ones(V4_BOUNDS'(v6_at_or_below)) : ones(v4_at_or_below);

  assign results = v6 ? RESULTS_W'(node[V6_RES_LSB+:V6_RESULTS*LEAF_RES_W])
                      : node[V4_RES_LSB+:RESULTS_W];

endmodule
