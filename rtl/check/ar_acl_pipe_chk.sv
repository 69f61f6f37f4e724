// Bound checker of the ACL pipeline
module ar_acl_pipe_chk
  import ar_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input slot_e                                   slot_kind,
    input logic                                    key_valid,
    input logic                                    acl_en,
    input insn_e                                   root_kind,
    input logic  [                2:0]             root_skip,
    input logic  [       NUM_COLS-1:0]             col_read,
    // Only the kind and skip fields of the instruction words are needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic  [       NUM_COLS-1:0][NODE_W-1:0] col_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic  [       NUM_COLS-1:0]             col_dbe,
    input logic  [ACL_RULE_COPIES-1:0]             rule_read,
    input logic  [ACL_RULE_COPIES-1:0]             rule_dbe,
    input logic                                    result_valid,
    input logic                                    result_hit,
    input logic                                    result_dbe
);

  // We follow each key's walk from the instruction words seen at the read
  // ports, apart from the pipeline's own walk state.
  typedef struct packed {
    logic                       key;
    logic                       live;
    logic [2:0]                 next;
    logic                       leaf;
    logic [ACL_RULE_COPIES-1:0] rule_read;
    logic                       dbe;
  } shadow_t;

  localparam int unsigned LAST_AGE = ST_SRC_RES;
  localparam int unsigned RULE_DATA_AGE = ST_ACL_RULE + RAM_RD_LAT;

  shadow_t shadow[LAST_AGE+1];
  shadow_t aged[LAST_AGE+1];
  shadow_t root_state;
  logic [NUM_COLS-1:0] read_due;
  logic [NUM_COLS-1:0] compare_due;

  function automatic shadow_t step(shadow_t current, insn_e kind, logic [2:0] skip,
                                   int unsigned position);
    int unsigned target;
    step   = current;
    target = position + int'(skip);
    if ((kind == INSN_COMPARE || kind == INSN_HASH) && target < NUM_COLS) begin
      step.next = 3'(target);
    end else begin
      step.live = 1'b0;
      step.leaf = kind == INSN_LEAF;
    end
  endfunction

  always_comb begin
    shadow[0] = '0;
    shadow[0].key = slot_kind == SLOT_KEY;
    for (int unsigned age = 1; age <= LAST_AGE; age++) shadow[age] = aged[age];
  end

  always_comb begin
    root_state = shadow[ST_KB_KEYS];
    root_state.live = shadow[ST_KB_KEYS].key && acl_en;
    if (root_state.live) root_state = step(root_state, root_kind, root_skip, 0);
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

    aged[ST_KB_KEYS+1] <= root_state;

    for (int unsigned c = 0; c < NUM_COLS; c++) begin
      if (compare_due[c]) begin
        aged[col_stage(
            c
        )+RAM_RD_LAT+1] <= step(
            shadow[col_stage(c)+RAM_RD_LAT], insn_e'(col_word[c][1:0]), col_word[c][7:5], c + 1
        );
        aged[col_stage(c)+RAM_RD_LAT+1].dbe <= shadow[col_stage(c)+RAM_RD_LAT].dbe || col_dbe[c];
      end
    end

    aged[ST_ACL_RULE+1].rule_read <= rule_read;
    aged[RULE_DATA_AGE+1].dbe <= shadow[RULE_DATA_AGE].dbe ||
        (|(shadow[RULE_DATA_AGE].rule_read & rule_dbe));

    if (!rst_n) begin
      for (int unsigned age = 1; age <= LAST_AGE; age++) aged[age].key <= 1'b0;
    end
  end

  a_key_stage :
  assert property (@(posedge clk) disable iff (!rst_n) key_valid == shadow[ST_KB_KEYS].key);

  // Column reads follow the walk, each in its own column's stage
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

  // Rule reads only at ST_ACL_RULE for a key whose walk ended on a leaf
  a_rule_read_leaf :
  assert property (@(posedge clk) disable iff (!rst_n)
      |rule_read |-> shadow[ST_ACL_RULE].key && shadow[ST_ACL_RULE].leaf);

  // One result per key slot, a hit only after a leaf and never with an error
  a_result_stage :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid == shadow[ST_SRC_RES].key);

  a_hit_after_leaf :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_hit |-> result_valid && shadow[ST_SRC_RES].leaf && |shadow[ST_SRC_RES].rule_read);

  a_result_dbe :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> result_dbe == shadow[ST_SRC_RES].dbe);

  a_no_hit_on_error :
  assert property (@(posedge clk) disable iff (!rst_n) result_dbe |-> !result_hit);

endmodule

bind ar_acl_pipe ar_acl_pipe_chk u_acl_pipe_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .slot_kind   (slot.slot.kind),
    .key_valid   (kb.keys.valid),
    .acl_en      (kb.keys.acl_en),
    .root_kind   (root_kind),
    .root_skip   (root_skip),
    .col_read    (col_read),
    .col_word    (col_word),
    .col_dbe     (col_dbe),
    .rule_read   (u_check.rule_read),
    .rule_dbe    (u_check.rule_dbe),
    .result_valid(src.acl.valid),
    .result_hit  (src.acl.hit),
    .result_dbe  (src.acl.dbe)
);
