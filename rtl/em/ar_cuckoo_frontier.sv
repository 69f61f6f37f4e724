// Walk side of the insert engine. We keep the frontier of the current step,
// issue one quad read per member in order, evaluate the returns tagged with
// their member, and record the chosen entries on the path. When the walk has
// found a free slot the path is read back from its free end for the moves.
module ar_cuckoo_frontier
  import ar_pkg::*;
#(
    localparam int unsigned TABLE_IDX_W = $clog2(NUM_EM_TABLES),
    localparam int unsigned PATH_PTR_W  = $clog2(MAX_KICK)
) (
    input logic clk,
    input logic rst_n,

    // engine steps
    input logic decide,
    input logic walk_hash,
    input logic walk_read,
    input logic walking,
    input logic walk_next,
    input logic move,
    input logic capture_clear,
    input logic op_free,

    // quad read returns
    input  logic                          emq_valid,
    input  em_entry_t [NUM_EM_TABLES-1:0] emq_entry,
    input  logic      [NUM_EM_TABLES-1:0] emq_dbe,
    output logic                          ret_valid_q,
    output em_entry_t [NUM_EM_TABLES-1:0] ret_entry_q,
    output logic      [NUM_EM_TABLES-1:0] ret_dbe_q,

    // first frontier, from the home step
    input logic      [NUM_EM_TABLES-1:0][EM_LOG2-1:0] home,
    input logic      [NUM_EM_TABLES-1:0]              movable,
    input em_entry_t [NUM_EM_TABLES-1:0]              raw,
    input logic      [  TABLE_IDX_W-1:0]              rotate,
    input logic                                       wide,
    input logic      [  TABLE_IDX_W-1:0]              first_free_table,

    // slots of the member being issued
    input logic [NUM_EM_TABLES-1:0][EM_LOG2-1:0] hash_slots,

    // slot queries of the member being evaluated
    output logic [NUM_EM_TABLES-1:0][EM_LOG2-1:0] query_index,
    input  logic [NUM_EM_TABLES-1:0]              listed_hit,
    input  logic [NUM_EM_TABLES-1:0]              lock_hit,

    // issue
    output logic [NUM_EM_TABLES-1:0] issue_pending,
    output logic [    EM_HALF_W-1:0] issue_key,

    // step results
    output logic                     step_done,
    output logic                     end_found_q,
    output logic [NUM_EM_TABLES-1:0] next_valid_q,
    output logic [   PATH_PTR_W-1:0] depth_q,

    // moves
    output logic      [PATH_PTR_W-1:0] move_ptr_q,
    output logic      [EM_TABLE_W-1:0] dest_table_q,
    output logic      [   EM_LOG2-1:0] dest_index_q,
    output em_entry_t                  path_entry,
    output logic      [EM_TABLE_W-1:0] path_table,
    output logic      [   EM_LOG2-1:0] path_index,

    output logic                  reserved_valid_q,
    output logic [EM_TABLE_W-1:0] reserved_table_q
);

  typedef logic [NUM_EM_TABLES-1:0][EM_LOG2-1:0] slot_index_t;

  logic [NUM_EM_TABLES-1:0] frontier_valid_q;
  em_entry_t [NUM_EM_TABLES-1:0] frontier_entry_q;
  slot_index_t frontier_index_q;
  slot_index_t [NUM_EM_TABLES-1:0] member_hash_q;
  logic [TABLE_IDX_W-1:0] ret_member_q;
  logic [NUM_EM_TABLES-1:0] issued_q;
  logic [NUM_EM_TABLES-1:0][TABLE_IDX_W-1:0] order_q;
  logic [TABLE_IDX_W-1:0] issue_next;
  logic [TABLE_IDX_W-1:0] issue_member_q;
  logic [2:0] issue_count_q;
  logic [2:0] capture_count_q;
  logic [TABLE_IDX_W-1:0] chosen_q;
  logic [TABLE_IDX_W-1:0] rotate_pick;
  logic [TABLE_IDX_W-1:0] next_pick;

  // Step results
  logic eval_valid_q;
  logic [2:0] evaluated_q;
  logic [TABLE_IDX_W-1:0] end_member_q;
  logic [EM_TABLE_W-1:0] end_table_q;
  logic [EM_LOG2-1:0] end_index_q;
  em_entry_t [NUM_EM_TABLES-1:0] next_entry_q;
  slot_index_t next_index_q;

  // Path
  logic [NUM_EM_TABLES-1:0] path_hit;
  em_entry_t path_push_entry;
  logic [EM_TABLE_W-1:0] path_push_table;
  logic [EM_LOG2-1:0] path_push_index;

  // Quad read returns, tagged in issue order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ret_valid_q <= 1'b0;
      capture_count_q <= '0;
    end else begin
      ret_valid_q <= emq_valid;
      if (capture_clear) capture_count_q <= '0;
      else if (emq_valid) capture_count_q <= capture_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (emq_valid) begin
      ret_entry_q  <= emq_entry;
      ret_dbe_q    <= emq_dbe;
      ret_member_q <= order_q[capture_count_q[TABLE_IDX_W-1:0]];
    end
  end

  // Next member to issue
  assign issue_pending = frontier_valid_q & ~issued_q;

  always_comb begin
    issue_next = '0;
    for (int t = NUM_EM_TABLES - 1; t >= 0; t--) begin
      if (issue_pending[t]) issue_next = TABLE_IDX_W'(t);
    end
  end

  // Frontier, issue order and moves
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frontier_valid_q <= '0;
      issued_q <= '0;
      issue_count_q <= '0;
      depth_q <= '0;
      chosen_q <= '0;
      issue_member_q <= '0;
      move_ptr_q <= '0;
      reserved_valid_q <= 1'b0;
    end else begin
      if (decide) begin
        frontier_valid_q <= movable;
        frontier_entry_q <= raw;
        frontier_index_q <= home;
        issued_q <= '0;
        issue_count_q <= '0;
        depth_q <= '0;
        chosen_q <= rotate_pick;
        reserved_valid_q <= wide;
        reserved_table_q <= EM_TABLE_W'(first_free_table);
      end

      if (walk_hash) issue_member_q <= issue_next;

      if (walk_read) begin
        member_hash_q[issue_member_q] <= hash_slots;
        if (op_free) begin
          issued_q[issue_member_q] <= 1'b1;
          order_q[issue_count_q[TABLE_IDX_W-1:0]] <= issue_member_q;
          issue_count_q <= issue_count_q + 1'b1;
        end
      end

      if (walk_next) begin
        if (end_found_q) begin
          move_ptr_q   <= depth_q;
          dest_table_q <= end_table_q;
          dest_index_q <= end_index_q;
        end else begin
          frontier_valid_q <= next_valid_q;
          frontier_entry_q <= next_entry_q;
          frontier_index_q <= next_index_q;
          issued_q <= '0;
          issue_count_q <= '0;
          depth_q <= depth_q + 1'b1;
          chosen_q <= next_pick;
        end
      end

      if (move && op_free) begin
        dest_table_q <= path_table;
        dest_index_q <= path_index;
        if (move_ptr_q != '0) move_ptr_q <= move_ptr_q - 1'b1;
      end
    end
  end

  // Rotating pointer: first valid member at or after the pointer
  function automatic logic [TABLE_IDX_W-1:0] pick(logic [NUM_EM_TABLES-1:0] valid,
                                                  logic [TABLE_IDX_W-1:0] start);
    pick = start;
    for (int step = NUM_EM_TABLES - 1; step >= 0; step--) begin
      if (valid[TABLE_IDX_W'(32'(start)+32'(step))]) pick = TABLE_IDX_W'(32'(start) + 32'(step));
    end
  endfunction

  assign rotate_pick = pick(movable, rotate);
  assign next_pick   = pick(next_valid_q, rotate + 1'b1);

  assign issue_key   = frontier_entry_q[issue_member_q].key;
  assign query_index = member_hash_q[ret_member_q];

  // Step evaluation
  ar_cuckoo_walk u_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .walking       (walking),
      .restart       (decide || walk_next),
      .ret_valid     (ret_valid_q),
      .ret_member    (ret_member_q),
      .ret_entry     (ret_entry_q),
      .ret_dbe       (ret_dbe_q),
      .query_index   (query_index),
      .listed_hit    (listed_hit),
      .lock_hit      (lock_hit),
      .path_hit      (path_hit),
      .home          (home),
      .frontier_valid(frontier_valid_q),
      .frontier_index(frontier_index_q),
      .chosen        (chosen_q),
      .eval_valid_q  (eval_valid_q),
      .evaluated_q   (evaluated_q),
      .end_found_q   (end_found_q),
      .end_member_q  (end_member_q),
      .end_table_q   (end_table_q),
      .end_index_q   (end_index_q),
      .next_valid_q  (next_valid_q),
      .next_entry_q  (next_entry_q),
      .next_index_q  (next_index_q)
  );

  assign step_done = evaluated_q == issue_count_q && !eval_valid_q;

  // Path: the member of the free end, or the chosen member of the step
  always_comb begin
    path_push_entry = frontier_entry_q[end_member_q];
    path_push_table = EM_TABLE_W'(end_member_q);
    path_push_index = frontier_index_q[end_member_q];
    if (!end_found_q) begin
      path_push_entry = frontier_entry_q[chosen_q];
      path_push_table = EM_TABLE_W'(chosen_q);
      path_push_index = frontier_index_q[chosen_q];
    end
  end

  ar_cuckoo_path u_path (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (decide),
      .push       (walk_next),
      .push_entry (path_push_entry),
      .push_table (path_push_table),
      .push_index (path_push_index),
      .read_ptr   (move_ptr_q),
      .read_entry (path_entry),
      .read_table (path_table),
      .read_index (path_index),
      .query_index(query_index),
      .query_hit  (path_hit)
  );

endmodule
