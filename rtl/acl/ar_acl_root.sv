// Rule-set root of the ACL: register read at ST_ACL_ROOT, root instruction at ST_KB_KEYS
module ar_acl_root
  import ar_pkg::*;
(
    input logic clk,

    ar_cfg_if.use_cfg cfg,
    input logic [3:0] rule_set,
    input logic [KEY_W-1:0] key,

    output insn_e                               kind,
    output logic           [               2:0] skip,
    output logic           [    COL_ADDR_W-1:0] child,
    output field_sel_t                          child_field,
    output acl_candidate_t [ACL_CANDIDATES-1:0] candidates
);

  localparam int unsigned ROOT_USED_W = NODE_BOUNDS_LSB + V6_BOUNDS * 128;

  // Bits between the boundaries and the root's own field selector are spare
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NODE_W-1:0] root_word;
  /* verilator lint_on UNUSEDSIGNAL */
  field_sel_t root_field;
  logic [KEY_BYTES-1:0] root_first;

  logic [ROOT_USED_W-1:0] word_q;
  logic wide_q;
  logic [KEY_BYTES-1:0] first_q;

  logic [127:0] field;
  logic [ACL_INDEX_W-1:0] field_hash;

  // Root register read and field decode at stage 3
  assign root_word  = cfg.acl_root[rule_set];
  assign root_field = field_sel_t'(root_word[INSN_ROOT_FIELD_LSB+:$bits(field_sel_t)]);

  always_comb begin
    for (int unsigned offset = 0; offset < KEY_BYTES; offset++) begin
      root_first[offset] = root_field.offset == BYTE_SEL_W'(offset);
    end
  end

  always_ff @(posedge clk) begin
    word_q  <= root_word[ROOT_USED_W-1:0];
    wide_q  <= root_field.wide;
    first_q <= root_first;
  end

  // Root instruction at stage 4
  ar_acl_window u_window (
      .key   (key),
      .first (first_q),
      .window(field)
  );

  ar_acl_hash u_hash (
      .window(field),
      .wide  (wide_q),
      .hash  (field_hash)
  );

  ar_acl_insn #(
      .TREE_COMPARE(1'b1)
  ) u_insn (
      .word       (NODE_W'(word_q)),
      .wide       (wide_q),
      .field      (field),
      .field_hash (field_hash),
      .kind       (kind),
      .skip       (skip),
      .child      (child),
      .child_field(child_field),
      .candidates (candidates)
  );

endmodule
