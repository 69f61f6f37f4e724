// One walk step, one quad read return at a time: which alternative slots of
// the member are free or movable, the first free slot in return order, and
// the alternatives of the chosen member, which become the next frontier.
module ar_cuckoo_walk
  import ar_pkg::*;
#(
    localparam int unsigned TABLE_IDX_W = $clog2(NUM_EM_TABLES)
) (
    input logic clk,
    input logic rst_n,

    input logic walking,
    input logic restart,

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
    input logic [NUM_EM_TABLES-1:0][EM_LOG2-1:0] home,
    input logic [NUM_EM_TABLES-1:0]              frontier_valid,
    input logic [NUM_EM_TABLES-1:0][EM_LOG2-1:0] frontier_index,
    input logic [  TABLE_IDX_W-1:0]              chosen,

    output logic                                       eval_valid_q,
    output logic      [              2:0]              evaluated_q,
    output logic                                       end_found_q,
    output logic      [  TABLE_IDX_W-1:0]              end_member_q,
    output logic      [   EM_TABLE_W-1:0]              end_table_q,
    output logic      [      EM_LOG2-1:0]              end_index_q,
    output logic      [NUM_EM_TABLES-1:0]              next_valid_q,
    output em_entry_t [NUM_EM_TABLES-1:0]              next_entry_q,
    output logic      [NUM_EM_TABLES-1:0][EM_LOG2-1:0] next_index_q
);

  logic      [  TABLE_IDX_W-1:0]              eval_member_q;
  em_entry_t [NUM_EM_TABLES-1:0]              eval_entry_q;
  logic      [NUM_EM_TABLES-1:0][EM_LOG2-1:0] eval_index_q;
  logic      [NUM_EM_TABLES-1:0]              eval_free_q;
  logic      [NUM_EM_TABLES-1:0]              eval_movable_q;
  logic      [NUM_EM_TABLES-1:0]              walk_excluded;
  logic      [NUM_EM_TABLES-1:0]              walk_free;
  logic      [NUM_EM_TABLES-1:0]              walk_movable;

  // Walk step evaluation. A slot already on the path, in the frontier or among
  // the key's own slots is neither free nor movable, so the path never loops.
  always_comb begin
    for (int unsigned u = 0; u < NUM_EM_TABLES; u++) begin
      walk_excluded[u] = u == 32'(ret_member) || query_index[u] == home[u] || path_hit[u] ||
          (frontier_valid[u] && frontier_index[u] == query_index[u]);
      walk_free[u] = !walk_excluded[u] && !ret_entry[u].side.valid && !ret_dbe[u] &&
          !listed_hit[u] && !lock_hit[u];
      walk_movable[u] = !walk_excluded[u] && ret_entry[u].side.valid &&
          !ret_entry[u].side.wide && !ret_dbe[u] && !listed_hit[u] && !lock_hit[u];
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
      eval_member_q  <= ret_member;
      eval_entry_q   <= ret_entry;
      eval_index_q   <= query_index;
      eval_free_q    <= walk_free;
      eval_movable_q <= walk_movable;
    end
  end

  // Walk step results: the first free slot in return order, and the
  // alternatives of the chosen member for the next step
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
      if (!end_found_q && eval_free_q != '0) end_found_q <= 1'b1;
      if (eval_member_q == chosen) next_valid_q <= eval_movable_q;
    end
  end

  always_ff @(posedge clk) begin
    if (eval_valid_q && !end_found_q && eval_free_q != '0) begin
      end_member_q <= eval_member_q;
      for (int u = NUM_EM_TABLES - 1; u >= 0; u--) begin
        if (eval_free_q[u]) begin
          end_table_q <= EM_TABLE_W'(u);
          end_index_q <= eval_index_q[u];
        end
      end
    end
    if (eval_valid_q && eval_member_q == chosen) begin
      next_entry_q <= eval_entry_q;
      next_index_q <= eval_index_q;
    end
  end

endmodule
