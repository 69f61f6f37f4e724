// ACL lookup pipeline of one lane
//
// The key's rule set picks its root register at stage 3, and the root
// instruction runs at stage 4 when the ACL key arrives. The walk then visits
// the ACL banks of columns 1 to 8 in lockstep with the LPM, three cycles a
// column, and the child's field is cut from the key and hashed while its word
// is being read. A leaf's candidates wait for the rule check at ST_ACL_RULE.
module ar_acl_pipe
  import ar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ar_slot_if.use_slot slot,
    ar_kb_if.use_kb     kb,
    ar_cfg_if.use_cfg   cfg,
    ar_rd_if.req        acl_col_rd [       NUM_COLS],
    ar_rd_if.req        acl_rule_rd[ACL_RULE_COPIES],
    ar_src_if.acl_src   src
);

  localparam int unsigned COL_IDX_W = $clog2(NUM_COLS);

  typedef struct packed {
    logic                                valid;
    logic                                done;
    logic                                read;
    logic [COL_IDX_W-1:0]                col;
    logic [COL_ADDR_W-1:0]               addr;
    field_sel_t                          field;
    acl_candidate_t [ACL_CANDIDATES-1:0] candidates;
    logic                                dbe;
  } walk_t;

  typedef struct packed {
    walk_t        walk;
    logic [127:0] window;
  } wait_t;

  typedef struct packed {
    walk_t                  walk;
    logic [127:0]           window;
    logic [ACL_INDEX_W-1:0] hash;
  } compare_t;

  // Walk state after an instruction. position is the column just run, 0 for the root, and
  // also the index of the column whose address cycle comes next.
  function automatic walk_t walk_step(
      walk_t current, int unsigned position, insn_e kind, logic [2:0] skip,
      logic [COL_ADDR_W-1:0] child, field_sel_t child_field,
      acl_candidate_t [ACL_CANDIDATES-1:0] candidates, logic read_dbe);
    int unsigned target;
    walk_step = current;
    target = position + int'(skip);
    if (current.read) begin
      walk_step.dbe = current.dbe || read_dbe;
      if ((kind == INSN_COMPARE || kind == INSN_HASH) && target < NUM_COLS) begin
        walk_step.col   = COL_IDX_W'(target);
        walk_step.addr  = child;
        walk_step.field = child_field;
      end else begin
        walk_step.done = 1'b1;
        if (kind == INSN_LEAF) walk_step.candidates = candidates;
      end
    end
    walk_step.read = walk_step.valid && !walk_step.done && position < NUM_COLS &&
        walk_step.col == COL_IDX_W'(position);
  endfunction

  logic [ST_KB_KEYS:ST_ROOT+1] slot_valid;
  logic [ST_ACL_RULE:ST_KB_KEYS+1][KEY_W-1:0] key_stage;

  insn_e root_kind;
  logic [2:0] root_skip;
  logic [COL_ADDR_W-1:0] root_child;
  field_sel_t root_child_field;
  acl_candidate_t [ACL_CANDIDATES-1:0] root_candidates;
  walk_t root_walk;

  walk_t [NUM_COLS:0] addr_stage;
  wait_t [NUM_COLS-1:0] wait_stage;
  compare_t [NUM_COLS-1:0] compare_stage;
  logic [NUM_COLS-1:0] col_read;
  logic [NUM_COLS-1:0][NODE_W-1:0] col_word;
  logic [NUM_COLS-1:0] col_dbe;

  // Key slots up to the root, ACL key from stage 4 to the rule check
  always_ff @(posedge clk) begin
    slot_valid[ST_ROOT+1] <= slot.slot.kind == SLOT_KEY;
    for (int unsigned s = ST_ROOT + 2; s <= ST_KB_KEYS; s++) slot_valid[s] <= slot_valid[s-1];
    key_stage[ST_KB_KEYS+1] <= kb.keys.acl_key;
    for (int unsigned s = ST_KB_KEYS + 2; s <= ST_ACL_RULE; s++) key_stage[s] <= key_stage[s-1];
    if (!rst_n) slot_valid <= '0;
  end

  // Root at stages 3 and 4
  ar_acl_root u_root (
      .clk        (clk),
      .cfg        (cfg),
      .rule_set   (kb.acl_root_set),
      .key        (kb.keys.acl_key),
      .kind       (root_kind),
      .skip       (root_skip),
      .child      (root_child),
      .child_field(root_child_field),
      .candidates (root_candidates)
  );

  // A key with the ACL disabled is finished before the root and reads nothing
  always_comb begin
    root_walk       = '0;
    root_walk.valid = slot_valid[ST_KB_KEYS];
    root_walk.done  = !kb.keys.acl_en;
    root_walk.read  = slot_valid[ST_KB_KEYS] && kb.keys.acl_en;
  end

  always_ff @(posedge clk) begin
    addr_stage[0] <= walk_step(
        root_walk, 0, root_kind, root_skip, root_child, root_child_field, root_candidates, 1'b0
    );
    if (!rst_n) begin
      addr_stage[0].valid <= 1'b0;
      addr_stage[0].read  <= 1'b0;
    end
  end

  // Columns 1 to 8
  for (genvar c = 0; c < NUM_COLS; c++) begin : g_col
    localparam int unsigned READ_STAGE = col_stage(c);

    logic [KEY_BYTES-1:0] first;
    logic [127:0] window;
    logic [ACL_INDEX_W-1:0] hash;
    insn_e col_kind;
    logic [2:0] col_skip;
    logic [COL_ADDR_W-1:0] col_child;
    field_sel_t col_child_field;
    acl_candidate_t [ACL_CANDIDATES-1:0] col_candidates;

    assign col_read[c] = addr_stage[c].read;
    assign acl_col_rd[c].en = col_read[c];
    assign acl_col_rd[c].addr = addr_stage[c].addr;
    assign col_word[c] = acl_col_rd[c].data;
    assign col_dbe[c] = acl_col_rd[c].dbe;

    // Field select in the address cycle, hash in the wait cycle
    always_comb begin
      for (int unsigned offset = 0; offset < KEY_BYTES; offset++) begin
        first[offset] = addr_stage[c].field.offset == BYTE_SEL_W'(offset);
      end
    end

    ar_acl_window u_window (
        .key   (key_stage[READ_STAGE]),
        .first (first),
        .window(window)
    );

    ar_acl_hash u_hash (
        .window(wait_stage[c].window),
        .wide  (wait_stage[c].walk.field.wide),
        .hash  (hash)
    );

    always_ff @(posedge clk) begin
      wait_stage[c].walk      <= addr_stage[c];
      wait_stage[c].window    <= window;
      compare_stage[c].walk   <= wait_stage[c].walk;
      compare_stage[c].window <= wait_stage[c].window;
      compare_stage[c].hash   <= hash;
      if (!rst_n) begin
        wait_stage[c].walk.valid    <= 1'b0;
        wait_stage[c].walk.read     <= 1'b0;
        compare_stage[c].walk.valid <= 1'b0;
        compare_stage[c].walk.read  <= 1'b0;
      end
    end

    ar_acl_insn u_insn (
        .word       (col_word[c]),
        .wide       (compare_stage[c].walk.field.wide),
        .field      (compare_stage[c].window),
        .field_hash (compare_stage[c].hash),
        .kind       (col_kind),
        .skip       (col_skip),
        .child      (col_child),
        .child_field(col_child_field),
        .candidates (col_candidates)
    );

    always_ff @(posedge clk) begin
      addr_stage[c+1] <= walk_step(
          compare_stage[c].walk,
          c + 1,
          col_kind,
          col_skip,
          col_child,
          col_child_field,
          col_candidates,
          col_dbe[c]
      );
      if (!rst_n) begin
        addr_stage[c+1].valid <= 1'b0;
        addr_stage[c+1].read  <= 1'b0;
      end
    end
  end

  // Rule check from ST_ACL_RULE to ST_SRC_RES
  ar_acl_check u_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .valid      (addr_stage[NUM_COLS].valid),
      .candidates (addr_stage[NUM_COLS].candidates),
      .walk_dbe   (addr_stage[NUM_COLS].dbe),
      .key        (key_stage[ST_ACL_RULE]),
      .acl_rule_rd(acl_rule_rd),
      .result     (src.acl)
  );

endmodule
