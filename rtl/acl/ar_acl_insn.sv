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

  localparam int unsigned INDEX_W = ACL_INDEX_W;
  localparam int unsigned CANDIDATE_W = $bits(acl_candidate_t);

  // Header bit 31 is spare
  /* verilator lint_off UNUSEDSIGNAL */
  insn_hdr_t header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2:0] compare_index;
  logic [INDEX_W-1:0] hash_mask;
  logic [INDEX_W-1:0] index;

  assign header = insn_hdr_t'(word[31:0]);
  assign kind = header.kind;
  assign skip = header.skip;
  assign child_field = header.child_field;

  // Boundary compares, the field's top 32 bits for a narrow compare
  ar_bound_index #(
      .TREE_COMPARE(TREE_COMPARE)
  ) u_bounds (
      .bounds      (word[NODE_BOUNDS_LSB+:V6_BOUNDS*128]),
      .count       (header.count),
      .wide        (wide),
      .narrow_value(field[127:96]),
      .wide_value  (field),
      .index       (compare_index)
  );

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
