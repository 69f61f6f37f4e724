// One walk step, one quad read return at a time. A step whose frontier holds
// double-width halves starts with a partner read per half: the return checks
// that the partner names the half back, is clean, unlisted, unlocked and off
// the path, and hands the partner word to the frontier. The step's main reads
// then give, per member, which alternative slots are free or movable, the
// first free slot in return order, and the alternatives of the chosen member,
// which become the next frontier.
module ar_cuckoo_walk
  import ar_pkg::*;
#(
    localparam int unsigned TABLE_IDX_W = $clog2(NUM_EM_TABLES)
) (
    input logic clk,
    input logic rst_n,

    input logic walking,
    input logic restart,
    // the returns are partner reads
    input logic partner_phase,

    // quad read return and the member it belongs to
    input logic                                       ret_valid,
    input logic      [  TABLE_IDX_W-1:0]              ret_member,
    input em_entry_t [NUM_EM_TABLES-1:0]              ret_entry,
    input logic      [NUM_EM_TABLES-1:0]              ret_dbe,
    input logic      [NUM_EM_TABLES-1:0][EM_LOG2-1:0] query_index,
    input logic      [NUM_EM_TABLES-1:0]              listed_hit,
    input logic      [NUM_EM_TABLES-1:0]              lock_hit,
    input logic      [NUM_EM_TABLES-1:0]              path_hit,

    // slots the path must not enter
    input logic      [NUM_EM_TABLES-1:0][EM_LOG2-1:0] home,
    input logic      [NUM_EM_TABLES-1:0]              frontier_valid,
    input em_entry_t [NUM_EM_TABLES-1:0]              frontier_entry,
    input logic      [NUM_EM_TABLES-1:0][EM_LOG2-1:0] frontier_index,
    input logic      [  TABLE_IDX_W-1:0]              chosen,

    output logic                                       eval_valid_q,
    output logic      [              2:0]              evaluated_q,
    output logic                                       end_found_q,
    output logic      [  TABLE_IDX_W-1:0]              end_member_q,
    output logic      [   EM_TABLE_W-1:0]              end_table_q,
    output logic      [      EM_LOG2-1:0]              end_index_q,
    output logic      [NUM_EM_TABLES-1:0]              next_valid_q,
    output em_entry_t [NUM_EM_TABLES-1:0]              next_entry_q,
    output logic      [NUM_EM_TABLES-1:0][EM_LOG2-1:0] next_index_q,

    // partner read results, valid for one cycle
    output logic                   part_valid,
    output logic [TABLE_IDX_W-1:0] part_member,
    output logic                   part_good,
    output em_entry_t              part_entry
);

  logic      [  TABLE_IDX_W-1:0]              eval_member_q;
  logic                                       eval_phase_q;
  em_entry_t [NUM_EM_TABLES-1:0]              eval_entry_q;
  logic      [NUM_EM_TABLES-1:0][EM_LOG2-1:0] eval_index_q;
  logic      [NUM_EM_TABLES-1:0]              eval_free_q;
  logic      [NUM_EM_TABLES-1:0]              eval_movable_q;
  logic                                       eval_part_good_q;
  em_entry_t                                  eval_part_entry_q;
  logic      [NUM_EM_TABLES-1:0]              walk_excluded;
  logic      [NUM_EM_TABLES-1:0]              walk_free;
  logic      [NUM_EM_TABLES-1:0]              walk_movable;

  // The member whose read came back
  em_entry_t                                  member;
  logic      [      EM_LOG2-1:0]              member_index;
  logic      [   EM_TABLE_W-1:0]              partner_table;
  logic      [      EM_LOG2-1:0]              partner_index;
  em_entry_t                                  partner;
  // bits 159:136 of the half that holds key bits 135:0
  logic      [EM_HALF_W-EM_SINGLE_LSB-1:0]    low_half_top;
  logic                                       partner_good;
  logic                                       consistent;

  // Walk step results: the first free slot in return order, and the
  // alternatives of the chosen member for the next step. Only a step's main
  // reads give them. A partner read's result goes straight to the frontier
  // (part_*), which marks the half as movable or not before the step's main
  // reads are issued, so the two kinds of return never mix, and both advance
  // the count of evaluated returns that ends each phase of the step.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_found_q  <= 1'b0;
      next_valid_q <= '0;
      evaluated_q  <= '0;
    end else if (restart) begin
      end_found_q  <= 1'b0;
      next_valid_q <= '0;
      evaluated_q  <= '0;
    end else if (eval_valid_q) begin
      evaluated_q <= evaluated_q + 1'b1;
      if (!eval_phase_q) begin
        if (!end_found_q && eval_free_q != '0) end_found_q <= 1'b1;
        if (eval_member_q == chosen) next_valid_q <= eval_movable_q;
      end
    end
  end

  assign member = frontier_entry[ret_member];
  assign member_index = frontier_index[ret_member];
  assign partner_table = member.side.partner_table;
  assign partner_index = member.side.partner_index;
  assign partner = ret_entry[partner_table];
  assign low_half_top = member.side.half ? member.key[EM_HALF_W-1:EM_SINGLE_LSB] :
      partner.key[EM_HALF_W-1:EM_SINGLE_LSB];

  // A half moves only with a partner that names it back and that nothing else
  // will write: not flagged, listed, locked or on the path. Half 1 holds key
  // bits 135:0, so its upper bits must be zero for the pair to hit at all.
  assign partner_good = partner_table != EM_TABLE_W'(ret_member) && !ret_dbe[partner_table] &&
      partner.side.valid && partner.side.wide && partner.side.half != member.side.half &&
      partner.side.key_class == member.side.key_class &&
      partner.side.partner_table == EM_TABLE_W'(ret_member) &&
      partner.side.partner_index == member_index &&
      query_index[partner_table] == partner_index && !listed_hit[partner_table] &&
      !lock_hit[partner_table] && !path_hit[partner_table] &&
      low_half_top == '0;

  // The member must sit at its key's hash slot, and a half's partner at the
  // key's slot in the partner table, or the entry never hits and must not be
  // moved to where it would
  assign consistent = query_index[ret_member] == member_index &&
      (!member.side.wide || query_index[partner_table] == partner_index);

  // Walk step evaluation. A slot already on the path, in the frontier or among
  // the key's own slots is neither free nor movable, so the path never loops.
  // A half never goes into its partner's table.
  always_comb begin
    for (int unsigned u = 0; u < NUM_EM_TABLES; u++) begin
      walk_excluded[u] = !consistent || u == 32'(ret_member) ||
          (member.side.wide && EM_TABLE_W'(u) == partner_table) || query_index[u] == home[u] ||
          path_hit[u] || (frontier_valid[u] && frontier_index[u] == query_index[u]);
      walk_free[u] = !walk_excluded[u] && !ret_entry[u].side.valid && !ret_dbe[u] &&
          !listed_hit[u] && !lock_hit[u];
      walk_movable[u] = !walk_excluded[u] && ret_entry[u].side.valid && !ret_dbe[u] &&
          !listed_hit[u] && !lock_hit[u];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eval_valid_q <= 1'b0;
    end else begin
      eval_valid_q <= ret_valid && walking;
    end
  end

  always_ff @(posedge clk) begin
    if (ret_valid) begin
      eval_member_q     <= ret_member;
      eval_phase_q      <= partner_phase;
      eval_entry_q      <= ret_entry;
      eval_index_q      <= query_index;
      eval_free_q       <= walk_free;
      eval_movable_q    <= walk_movable;
      eval_part_good_q  <= partner_good;
      eval_part_entry_q <= partner;
    end
  end

  assign part_valid  = eval_valid_q && eval_phase_q;
  assign part_member = eval_member_q;
  assign part_good   = eval_part_good_q;
  assign part_entry  = eval_part_entry_q;

  always_ff @(posedge clk) begin
    if (eval_valid_q && !eval_phase_q && !end_found_q && eval_free_q != '0) begin
      end_member_q <= eval_member_q;
      for (int u = NUM_EM_TABLES - 1; u >= 0; u--) begin
        if (eval_free_q[u]) begin
          end_table_q <= EM_TABLE_W'(u);
          end_index_q <= eval_index_q[u];
        end
      end
    end
    if (eval_valid_q && !eval_phase_q && eval_member_q == chosen) begin
      next_entry_q <= eval_entry_q;
      next_index_q <= eval_index_q;
    end
  end

endmodule
