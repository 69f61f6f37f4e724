// Bound checker of the LPM pipeline
module ar_lpm_pipe_chk
  import ar_pkg::*;
#(
    parameter bit          RPF          = 1'b0,
    parameter int unsigned RESULT_STAGE = ST_SRC_RES
) (
    input logic                             clk,
    input logic                             rst_n,
    input slot_e                            slot_kind,
    input logic  [   VRF_W-1:0]             slot_vrf,
    input logic                             root4_en,
    input logic                             root6_en,
    input logic  [   VRF_W-1:0]             root4_addr,
    input logic  [   VRF_W-1:0]             root6_addr,
    input logic                             key_valid,
    input logic                             lpm_en,
    input logic                             rpf_en,
    input logic                             lpm_v6,
    input logic  [NUM_COLS-1:0]             col_read,
    // Only the kind and skip fields of the node words are needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic  [         7:0]             root4_head,
    input logic  [         7:0]             root6_head,
    input logic  [NUM_COLS-1:0][NODE_W-1:0] col_node,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                             lpm_valid
);

  // We follow each key's walk from the node words seen at the read ports,
  // apart from the pipeline's own walk state. live drops when the walk has
  // finished, and next is the column the walk points to.
  typedef struct packed {
    logic       key;
    logic       live;
    logic [2:0] next;
    node_e      root4_kind;
    logic [2:0] root4_skip;
    node_e      root6_kind;
    logic [2:0] root6_skip;
  } shadow_t;

  localparam int unsigned LAST_AGE = RESULT_STAGE;
  localparam int unsigned ROOT_DATA = ST_ROOT + RAM_RD_LAT;

  shadow_t shadow[LAST_AGE+1];
  shadow_t aged[LAST_AGE+1];
  shadow_t root_step;
  logic [NUM_COLS-1:0] read_due;
  logic [NUM_COLS-1:0] compare_due;

  function automatic shadow_t step(shadow_t current, node_e kind, logic [2:0] skip,
                                   int unsigned position);
    int unsigned target;
    step   = current;
    target = position + int'(skip);
    if (kind == NODE_INTERNAL && target < NUM_COLS) step.next = 3'(target);
    else step.live = 1'b0;
  endfunction

  always_comb begin
    shadow[0] = '0;
    shadow[0].key = slot_kind == SLOT_KEY;
    for (int unsigned age = 1; age <= LAST_AGE; age++) shadow[age] = aged[age];
  end

  always_comb begin
    root_step = shadow[ST_KB_KEYS];
    root_step.live = shadow[ST_KB_KEYS].key && (RPF ? rpf_en : lpm_en);
    if (lpm_v6) root_step = step(root_step, root_step.root6_kind, root_step.root6_skip, 0);
    else root_step = step(root_step, root_step.root4_kind, root_step.root4_skip, 0);
  end

  for (genvar c = 0; c < NUM_COLS; c++) begin : g_due
    localparam int unsigned READ_AGE = col_stage(c);
    localparam int unsigned DATA_AGE = col_stage(c) + RAM_RD_LAT;

    assign read_due[c] = shadow[READ_AGE].key && shadow[READ_AGE].live &&
        shadow[READ_AGE].next == 3'(c);
    assign compare_due[c] = shadow[DATA_AGE].key && shadow[DATA_AGE].live &&
        shadow[DATA_AGE].next == 3'(c);
  end

  always_ff @(posedge clk) begin
    for (int unsigned age = 1; age <= LAST_AGE; age++) aged[age] <= shadow[age-1];

    aged[ROOT_DATA+1].root4_kind <= node_e'(root4_head[1:0]);
    aged[ROOT_DATA+1].root4_skip <= root4_head[7:5];
    aged[ROOT_DATA+1].root6_kind <= node_e'(root6_head[1:0]);
    aged[ROOT_DATA+1].root6_skip <= root6_head[7:5];
    aged[ST_KB_KEYS+1] <= root_step;

    for (int unsigned c = 0; c < NUM_COLS; c++) begin
      if (compare_due[c]) begin
        aged[col_stage(c)+RAM_RD_LAT+1] <= step(shadow[col_stage(c)+RAM_RD_LAT],
                                                node_e'(col_node[c][1:0]), col_node[c][7:5], c + 1);
      end
    end

    if (!rst_n) begin
      for (int unsigned age = 1; age <= LAST_AGE; age++) aged[age].key <= 1'b0;
    end
  end

  // Root reads
  a_root_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      root4_en == (slot_kind == SLOT_KEY) && root6_en == (slot_kind == SLOT_KEY));

  a_root_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_kind == SLOT_KEY |-> root4_addr == slot_vrf && root6_addr == slot_vrf);

  a_key_stage :
  assert property (@(posedge clk) disable iff (!rst_n) key_valid == shadow[ST_KB_KEYS].key);

  // Column reads follow the walk. A key is at each column's read cycle once,
  // so together these also allow at most one read per column and key.
  for (genvar c = 0; c < NUM_COLS; c++) begin : g_col
    localparam int unsigned AGE = col_stage(c);

    a_read_by_key :
    assert property (@(posedge clk) disable iff (!rst_n) col_read[c] |-> shadow[AGE].key);

    a_no_read_after_done :
    assert property (@(posedge clk) disable iff (!rst_n) col_read[c] |-> shadow[AGE].live);

    a_read_in_order :
    assert property (@(posedge clk) disable iff (!rst_n) col_read[c] |-> shadow[AGE].next == 3'(c));

    a_read_when_due :
    assert property (@(posedge clk) disable iff (!rst_n) read_due[c] |-> col_read[c]);
  end

  // One result per key slot
  a_result_stage :
  assert property (@(posedge clk) disable iff (!rst_n) lpm_valid == shadow[RESULT_STAGE].key);

endmodule

bind ar_lpm_pipe ar_lpm_pipe_chk #(
    .RPF         (RPF),
    .RESULT_STAGE(RESULT_STAGE)
) u_lpm_pipe_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .slot_kind (slot.slot.kind),
    .slot_vrf  (slot.slot.vrf),
    .root4_en  (root4_rd.en),
    .root6_en  (root6_rd.en),
    .root4_addr(root4_rd.addr),
    .root6_addr(root6_rd.addr),
    .root4_head(root4_rd.data[7:0]),
    .root6_head(root6_rd.data[7:0]),
    .key_valid (kb.keys.valid),
    .lpm_en    (kb.keys.lpm_en),
    .rpf_en    (kb.keys.rpf_en),
    .lpm_v6    (kb.keys.lpm_v6),
    .col_read  (col_read),
    .col_node  (col_node),
    .lpm_valid (src.lpm.valid)
);
