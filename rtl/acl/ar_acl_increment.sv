// Hit counter increment with the carry looked ahead in 8-bit groups
//
// Written as a plain add, synthesis ripples the carry through every bit,
// which leaves no margin in the counters' one-cycle loop through the update
// register. Here every bit sees its carry through two short AND trees.
module ar_acl_increment #(
    parameter int unsigned WIDTH = 24
) (
    input  logic [WIDTH-1:0] value,
    output logic [WIDTH-1:0] incremented
);

  localparam int unsigned CARRY_GROUP_W = 8;
  localparam int unsigned CARRY_GROUPS = WIDTH / CARRY_GROUP_W;

  if (WIDTH % CARRY_GROUP_W != 0 || CARRY_GROUPS == 0) begin : g_width_check
    $error("the increment takes whole 8-bit groups");
  end

  // The top group's carry out is the wrap to zero, which needs no logic
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CARRY_GROUPS-1:0] group_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CARRY_GROUPS-1:0] group_carry;

  for (genvar g = 0; g < CARRY_GROUPS; g++) begin : g_group
    logic [CARRY_GROUP_W-1:0] bits;
    logic [CARRY_GROUP_W-1:0] below;

    assign bits = value[CARRY_GROUP_W*g+:CARRY_GROUP_W];
    assign group_full[g] = &bits;

    if (g == 0) begin : g_first
      assign group_carry[g] = 1'b1;
    end else begin : g_later
      assign group_carry[g] = &group_full[g-1:0];
    end

    assign below[0] = 1'b1;
    for (genvar k = 1; k < CARRY_GROUP_W; k++) begin : g_bit
      assign below[k] = &bits[k-1:0];
    end

    assign incremented[CARRY_GROUP_W*g+:CARRY_GROUP_W] = bits ^ (below & {CARRY_GROUP_W{group_carry[g]}});
  end

endmodule
