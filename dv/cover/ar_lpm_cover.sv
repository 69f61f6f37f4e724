// Test plan cover points of the LPM walk
module ar_lpm_cover
  import ar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                            root_valid,
    input logic [  NODE_W-1:0]             root_node,
    input logic [       127:0]             root_key,
    input logic [NUM_COLS-1:0]             col_valid,
    input logic [NUM_COLS-1:0][NODE_W-1:0] col_node,
    input logic [NUM_COLS-1:0][     127:0] col_key
);

  localparam int unsigned COUNT_LSB = 2;

  // An IPv6 leaf whose key sits in an interval one address wide (a /128) between two
  // intervals of one other route (the covering /0 of the same tree)
  function automatic logic host_in_default(logic [NODE_W-1:0] node, logic [127:0] key);
    logic [2:0] count;
    int unsigned index;
    leaf_res_t below;
    leaf_res_t host;
    leaf_res_t above;

    count = node[COUNT_LSB+:3];
    index = 0;
    for (int unsigned j = 0; j < V6_BOUNDS; j++)
    if (j < 32'(count) && node[NODE_BOUNDS_LSB+128*j+:128] <= key) index++;
    if (node_e'(node[1:0]) != NODE_LEAF || index == 0 || index >= 32'(count)) return 1'b0;

    below = node[V6_RES_LSB+LEAF_RES_W*(index-1)+:LEAF_RES_W];
    host  = node[V6_RES_LSB+LEAF_RES_W*index+:LEAF_RES_W];
    above = node[V6_RES_LSB+LEAF_RES_W*(index+1)+:LEAF_RES_W];
    return node[NODE_BOUNDS_LSB+128*(index-1)+:128] == key &&
        node[NODE_BOUNDS_LSB+128*index+:128] == key + 128'd1 &&
        host.kind != LEAF_MISS && below.kind != LEAF_MISS && below == above && host != below;
  endfunction

  logic [NUM_COLS:0] host_hit;

  assign host_hit[0] = root_valid && host_in_default(root_node, root_key);
  for (genvar c = 0; c < NUM_COLS; c++) begin : g_col
    assign host_hit[c+1] = col_valid[c] && host_in_default(col_node[c], col_key[c]);
  end

  c_v6_host_and_default :
  cover property (@(posedge clk) disable iff (!rst_n) |host_hit);

endmodule

bind ar_lpm_pipe ar_lpm_cover u_lpm_cover (
    .clk(clk),
    .rst_n(rst_n),
    .root_valid(root_valid[ST_KB_KEYS] && key_en && kb.keys.lpm_v6),
    .root_node(NODE_W'(root_stage[ST_KB_KEYS].v6_node)),
    .root_key(key_address),
    .col_valid({
      compare_stage[7].read && compare_stage[7].v6,
      compare_stage[6].read && compare_stage[6].v6,
      compare_stage[5].read && compare_stage[5].v6,
      compare_stage[4].read && compare_stage[4].v6,
      compare_stage[3].read && compare_stage[3].v6,
      compare_stage[2].read && compare_stage[2].v6,
      compare_stage[1].read && compare_stage[1].v6,
      compare_stage[0].read && compare_stage[0].v6
    }),
    .col_node(col_node),
    .col_key({
      compare_stage[7].key,
      compare_stage[6].key,
      compare_stage[5].key,
      compare_stage[4].key,
      compare_stage[3].key,
      compare_stage[2].key,
      compare_stage[1].key,
      compare_stage[0].key
    })
);
