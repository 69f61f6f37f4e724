// Longest-prefix match pipeline of one lane
//
// Every key slot reads both root words of its VRF at stage 0, because the
// family is only known when the key arrives from the key builder at stage 4,
// where the root compare runs. Columns 1 to 8 follow, three cycles each
// (address, wait, compare), and a key reads a column only when its walk points
// there. A leaf's interval result is picked in the cycle after its compare,
// and the result waits for RESULT_STAGE whatever the depth of the walk. The
// reverse-path instance (RPF set) walks the source address of keys with the
// check on, and hands its result over at ST_RPF_MAP for the map read.
module ar_lpm_pipe
  import ar_pkg::*;
#(
    parameter bit          RPF          = 1'b0,
    parameter int unsigned RESULT_STAGE = ST_SRC_RES
) (
    input logic clk,
    input logic rst_n,

    ar_slot_if.use_slot slot,
    ar_kb_if.use_kb     kb,
    ar_rd_if.req        root4_rd,
    ar_rd_if.req        root6_rd,
    ar_rd_if.req        lpm_col_rd[NUM_COLS],
    ar_src_if.lpm_src   src
);

  localparam int unsigned COL_IDX_W = $clog2(NUM_COLS);
  localparam int unsigned RESULTS_W = (V4_BOUNDS + 1) * LEAF_RES_W;
  localparam int unsigned ROOT_USED_W = V6_RES_LSB + (V6_BOUNDS + 1) * LEAF_RES_W;
  localparam int unsigned ROOT_DATA = ST_ROOT + RAM_RD_LAT;
  localparam int unsigned OUT_DELAY = RESULT_STAGE - ST_LPM_RES;

  if (RESULT_STAGE <= ST_LPM_RES) begin : g_stage_check
    $error("the result must leave after the last column");
  end

  typedef struct packed {
    logic                  valid;
    logic                  v6;
    logic [127:0]          key;
    logic                  done;
    logic                  read;
    logic [COL_IDX_W-1:0]  col;
    logic [COL_ADDR_W-1:0] addr;
    leaf_res_t             res;
    logic                  dbe;
  } walk_t;

  typedef struct packed {
    logic                 leaf;
    logic [2:0]           index;
    logic [RESULTS_W-1:0] results;
  } pending_t;

  typedef struct packed {
    logic [ROOT_USED_W-1:0] v4_node;
    logic [ROOT_USED_W-1:0] v6_node;
    logic                   dbe;
  } root_t;

  // Walk state after a compare takes one step of the walk. position is the
  // column just compared, 0 for the root, and also the index of the column
  // whose address cycle comes next.
  function automatic walk_t walk_step(walk_t current, int unsigned position, node_e kind,
                                      logic [2:0] skip, logic [COL_ADDR_W-1:0] base,
                                      logic [2:0] index, logic read_dbe);
    int unsigned target;
    walk_step = current;
    target = position + int'(skip);
    if (current.read) begin
      walk_step.dbe = current.dbe || read_dbe;
      if (kind == NODE_INTERNAL && target < NUM_COLS) begin
        walk_step.col  = COL_IDX_W'(target);
        walk_step.addr = base | COL_ADDR_W'(index);
      end else begin
        walk_step.done = 1'b1;
        walk_step.res  = '{kind: LEAF_MISS, value: '0};
      end
    end
    walk_step.read = walk_step.valid && !walk_step.done && position < NUM_COLS &&
        walk_step.col == COL_IDX_W'(position);
  endfunction

  function automatic pending_t leaf_pick(logic read, node_e kind, logic [2:0] index,
                                         logic [RESULTS_W-1:0] results);
    leaf_pick.leaf = read && kind == NODE_LEAF;
    leaf_pick.index = index;
    leaf_pick.results = results;
  endfunction

  function automatic leaf_res_t leaf_result(leaf_res_t current, pending_t pending);
    return pending.leaf ? pending.results[pending.index*LEAF_RES_W+:LEAF_RES_W] : current;
  endfunction

  logic [ST_KB_KEYS:ST_ROOT+1] root_valid;
  root_t [ST_KB_KEYS:ROOT_DATA+1] root_stage;

  walk_t root_walk;
  node_e root_kind;
  logic [2:0] root_skip;
  logic [COL_ADDR_W-1:0] root_base;
  logic [2:0] root_index;
  logic [RESULTS_W-1:0] root_results;
  node_e v4_kind;
  node_e v6_kind;
  logic [2:0] v4_skip;
  logic [2:0] v6_skip;
  logic [COL_ADDR_W-1:0] v4_base;
  logic [COL_ADDR_W-1:0] v6_base;
  logic [2:0] v4_index;
  logic [2:0] v6_index;
  logic [RESULTS_W-1:0] v4_results;
  logic [RESULTS_W-1:0] v6_results;

  walk_t [NUM_COLS:0] addr_stage;
  pending_t [NUM_COLS:0] pending;
  walk_t [NUM_COLS-1:0] wait_stage;
  walk_t [NUM_COLS-1:0] compare_stage;
  logic [NUM_COLS-1:0] col_read;
  logic [NUM_COLS-1:0][NODE_W-1:0] col_node;
  logic [NUM_COLS-1:0] col_dbe;

  lpm_res_t [OUT_DELAY-1:0] out_stage;

  logic key_en;
  logic [127:0] key_address;

  // Key of this instance
  assign key_en        = RPF ? kb.keys.rpf_en : kb.keys.lpm_en;
  assign key_address   = RPF ? kb.keys.rpf_key : kb.keys.lpm_key;

  // Root reads
  assign root4_rd.en   = slot.slot.kind == SLOT_KEY;
  assign root4_rd.addr = slot.slot.vrf;
  assign root6_rd.en   = slot.slot.kind == SLOT_KEY;
  assign root6_rd.addr = slot.slot.vrf;

  // Both root words wait for the key
  always_ff @(posedge clk) begin
    root_valid[ST_ROOT+1] <= slot.slot.kind == SLOT_KEY;
    for (int unsigned s = ST_ROOT + 2; s <= ST_KB_KEYS; s++) root_valid[s] <= root_valid[s-1];
    root_stage[ROOT_DATA+1].v4_node <= root4_rd.data[ROOT_USED_W-1:0];
    root_stage[ROOT_DATA+1].v6_node <= root6_rd.data[ROOT_USED_W-1:0];
    root_stage[ROOT_DATA+1].dbe     <= root_valid[ROOT_DATA] && (root4_rd.dbe || root6_rd.dbe);
    for (int unsigned s = ROOT_DATA + 2; s <= ST_KB_KEYS; s++) root_stage[s] <= root_stage[s-1];
    if (!rst_n) root_valid <= '0;
  end

  // Root compare, one per family
  ar_lpm_compare #(
      .TREE_COMPARE(1'b1)
  ) u_root4_compare (
      .node   (NODE_W'(root_stage[ST_KB_KEYS].v4_node)),
      .key    (key_address),
      .v6     (1'b0),
      .kind   (v4_kind),
      .skip   (v4_skip),
      .base   (v4_base),
      .index  (v4_index),
      .results(v4_results)
  );

  ar_lpm_compare #(
      .TREE_COMPARE(1'b1)
  ) u_root6_compare (
      .node   (NODE_W'(root_stage[ST_KB_KEYS].v6_node)),
      .key    (key_address),
      .v6     (1'b1),
      .kind   (v6_kind),
      .skip   (v6_skip),
      .base   (v6_base),
      .index  (v6_index),
      .results(v6_results)
  );

  assign root_kind    = kb.keys.lpm_v6 ? v6_kind : v4_kind;
  assign root_skip    = kb.keys.lpm_v6 ? v6_skip : v4_skip;
  assign root_base    = kb.keys.lpm_v6 ? v6_base : v4_base;
  assign root_index   = kb.keys.lpm_v6 ? v6_index : v4_index;
  assign root_results = kb.keys.lpm_v6 ? v6_results : v4_results;

  // A key with the lookup disabled is finished before the root and reads no column
  always_comb begin
    root_walk       = '0;
    root_walk.valid = root_valid[ST_KB_KEYS];
    root_walk.v6    = kb.keys.lpm_v6;
    root_walk.key   = key_address;
    root_walk.done  = !key_en;
    root_walk.read  = root_valid[ST_KB_KEYS] && key_en;
    root_walk.res   = '{kind: LEAF_MISS, value: '0};
    root_walk.dbe   = root_stage[ST_KB_KEYS].dbe;
  end

  always_ff @(posedge clk) begin
    addr_stage[0] <= walk_step(root_walk, 0, root_kind, root_skip, root_base, root_index, 1'b0);
    pending[0]    <= leaf_pick(root_walk.read, root_kind, root_index, root_results);
    if (!rst_n) begin
      addr_stage[0].valid <= 1'b0;
      addr_stage[0].read  <= 1'b0;
    end
  end

  // Columns 1 to 8
  for (genvar c = 0; c < NUM_COLS; c++) begin : g_col
    node_e col_kind;
    logic [2:0] col_skip;
    logic [COL_ADDR_W-1:0] col_base;
    logic [2:0] col_index;
    logic [RESULTS_W-1:0] col_results;

    assign col_read[c] = addr_stage[c].read;
    assign lpm_col_rd[c].en = col_read[c];
    assign lpm_col_rd[c].addr = addr_stage[c].addr;
    assign col_node[c] = lpm_col_rd[c].data;
    assign col_dbe[c] = lpm_col_rd[c].dbe;

    always_ff @(posedge clk) begin
      wait_stage[c]     <= addr_stage[c];
      wait_stage[c].res <= leaf_result(addr_stage[c].res, pending[c]);
      compare_stage[c]  <= wait_stage[c];
      if (!rst_n) begin
        wait_stage[c].valid    <= 1'b0;
        wait_stage[c].read     <= 1'b0;
        compare_stage[c].valid <= 1'b0;
        compare_stage[c].read  <= 1'b0;
      end
    end

    ar_lpm_compare u_compare (
        .node   (col_node[c]),
        .key    (compare_stage[c].key),
        .v6     (compare_stage[c].v6),
        .kind   (col_kind),
        .skip   (col_skip),
        .base   (col_base),
        .index  (col_index),
        .results(col_results)
    );

    always_ff @(posedge clk) begin
      addr_stage[c+1] <= walk_step(
          compare_stage[c], c + 1, col_kind, col_skip, col_base, col_index, col_dbe[c]
      );
      pending[c+1] <= leaf_pick(compare_stage[c].read, col_kind, col_index, col_results);
      if (!rst_n) begin
        addr_stage[c+1].valid <= 1'b0;
        addr_stage[c+1].read  <= 1'b0;
      end
    end
  end

  // Result delay to RESULT_STAGE
  always_ff @(posedge clk) begin
    out_stage[0].valid <= addr_stage[NUM_COLS].valid;
    out_stage[0].res   <= leaf_result(addr_stage[NUM_COLS].res, pending[NUM_COLS]);
    out_stage[0].dbe   <= addr_stage[NUM_COLS].dbe;
    for (int unsigned s = 1; s < OUT_DELAY; s++) out_stage[s] <= out_stage[s-1];
    if (!rst_n) begin
      for (int unsigned s = 0; s < OUT_DELAY; s++) out_stage[s].valid <= 1'b0;
    end
  end

  assign src.lpm = out_stage[OUT_DELAY-1];

endmodule
