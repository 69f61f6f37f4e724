// Range tree node decode and boundary compare
module ar_lpm_compare
  import ar_pkg::*;
#(
    localparam int unsigned V4_RESULTS = V4_BOUNDS + 1,
    localparam int unsigned V6_RESULTS = V6_BOUNDS + 1,
    localparam int unsigned RESULTS_W  = V4_RESULTS * LEAF_RES_W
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
    assign v4_at_or_below[j] = (j < count) && (node[NODE_BOUNDS_LSB+32*j+:32] <= key[31:0]);
  end

  for (genvar j = 0; j < V6_BOUNDS; j++) begin : g_v6
    assign v6_at_or_below[j] = (j < count) && (node[NODE_BOUNDS_LSB+128*j+:128] <= key);
  end

  assign index = v6 ? ones(V4_BOUNDS'(v6_at_or_below)) : ones(v4_at_or_below);

  assign results = v6 ? RESULTS_W'(node[V6_RES_LSB+:V6_RESULTS*LEAF_RES_W])
                      : node[V4_RES_LSB+:RESULTS_W];

endmodule
