// Range tree node decode and boundary compare
module ar_lpm_compare
  import ar_pkg::*;
#(
    // The root compare takes the tree, see ar_bound_index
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

  assign kind  = node_e'(node[KIND_LSB+:2]);
  assign count = node[COUNT_LSB+:3];
  assign skip  = node[SKIP_LSB+:3];
  assign base  = node[BASE_LSB+:COL_ADDR_W];

  ar_bound_index #(
      .TREE_COMPARE(TREE_COMPARE)
  ) u_bounds (
      .bounds      (node[NODE_BOUNDS_LSB+:V6_BOUNDS*128]),
      .count       (count),
      .wide        (v6),
      .narrow_value(key[31:0]),
      .wide_value  (key),
      .index       (index)
  );

  assign results = v6 ? RESULTS_W'(node[V6_RES_LSB+:V6_RESULTS*LEAF_RES_W])
                      : node[V4_RES_LSB+:RESULTS_W];

endmodule
