// ACL instruction decode, boundary compare and child address
module ar_acl_insn
  import ar_pkg::*;
#(
    // The root takes the tree compare, because its cycle also holds the field select
    parameter bit TREE_COMPARE = 1'b0
) (
    // Bits past the compare boundaries are not part of an instruction
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [        NODE_W-1:0] word,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                wide,
    input  logic           [             127:0] field,
    input  logic           [   ACL_INDEX_W-1:0] field_hash,
    output insn_e                               kind,
    output logic           [               2:0] skip,
    output logic           [    COL_ADDR_W-1:0] child,
    output field_sel_t                          child_field,
    output acl_candidate_t [ACL_CANDIDATES-1:0] candidates
);

  localparam int unsigned NARROW_BOUNDS = V4_BOUNDS;
  localparam int unsigned WIDE_BOUNDS = V6_BOUNDS;
  localparam int unsigned INDEX_W = ACL_INDEX_W;
  localparam int unsigned CANDIDATE_W = $bits(acl_candidate_t);
  localparam int unsigned DIGITS = 32;

  // Header bit 31 is spare
  /* verilator lint_off UNUSEDSIGNAL */
  insn_hdr_t header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NARROW_BOUNDS-1:0] narrow_at_or_below;
  logic [WIDE_BOUNDS-1:0] wide_at_or_below;
  logic [2:0] compare_index;
  logic [INDEX_W-1:0] hash_mask;
  logic [INDEX_W-1:0] index;

  // bound <= value over 4-bit digits, merged pairwise from the top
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

  function automatic logic [2:0] ones(logic [NARROW_BOUNDS-1:0] bits);
    ones = '0;
    for (int unsigned j = 0; j < NARROW_BOUNDS; j++) ones += 3'(bits[j]);
  endfunction

  assign header = insn_hdr_t'(word[31:0]);
  assign kind = header.kind;
  assign skip = header.skip;
  assign child_field = header.child_field;

  // Boundary compares, both widths side by side
  for (genvar j = 0; j < NARROW_BOUNDS; j++) begin : g_narrow
    logic [31:0] bound;
    assign bound = word[NODE_BOUNDS_LSB+32*j+:32];
    if (TREE_COMPARE) begin : g_tree
      assign narrow_at_or_below[j] = (j < header.count) && at_or_below(
          128'(bound), 128'(field[127:96])
      );
    end else begin : g_plain
      assign narrow_at_or_below[j] = (j < header.count) && (bound <= field[127:96]);
    end
  end

  for (genvar j = 0; j < WIDE_BOUNDS; j++) begin : g_wide
    logic [127:0] bound;
    assign bound = word[NODE_BOUNDS_LSB+128*j+:128];
    if (TREE_COMPARE) begin : g_tree
      assign wide_at_or_below[j] = (j < header.count) && at_or_below(bound, field);
    end else begin : g_plain
      assign wide_at_or_below[j] = (j < header.count) && (bound <= field);
    end
  end

  assign compare_index = wide ? ones(NARROW_BOUNDS'(wide_at_or_below)) : ones(narrow_at_or_below);

  // Hash index, count low bits
  always_comb begin
    for (int unsigned b = 0; b < INDEX_W; b++) hash_mask[b] = header.count > 3'(b);
  end

  assign index = (header.kind == INSN_HASH) ? field_hash & hash_mask : INDEX_W'(compare_index);

  // Child blocks are aligned, so the index is ORed into the base
  assign child = header.base | COL_ADDR_W'(index);

  for (genvar j = 0; j < ACL_CANDIDATES; j++) begin : g_candidate
    assign candidates[j] = word[NODE_BOUNDS_LSB+CANDIDATE_W*j+:CANDIDATE_W];
  end

endmodule
