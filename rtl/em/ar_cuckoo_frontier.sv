// Walk side of the insert engine. We keep the frontier of the current step,
// issue one quad read per member in order, evaluate the returns tagged with
// their member, and record the chosen entries on the path. A step whose
// frontier holds double-width halves first reads each half's partner through
// its link, because a half holds only 160 key bits and its other slots are
// hashes of the whole key. When the walk has found a free slot the path is
// read back from its free end for the moves, and a moved half's partner gets
// its link rewritten right after the half's write.
//
// A double-width key with none of its four slots free runs two walks. The
// second starts from the key's slots in the other three tables, continues the
// same path, and may not touch a slot that the first walk's moves write, so
// both are searched before anything is written and then moved chain by chain.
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
    input logic second_start,
    input logic walk_hash,
    input logic walk_read,
    input logic walking,
    input logic walk_next,
    input logic phase_switch,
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
    // the tables of the return that the walk looks at
    output logic      [NUM_EM_TABLES-1:0] ret_dbe_mask,

    // first frontier, from the home step
    input logic      [NUM_EM_TABLES-1:0][EM_LOG2-1:0] home,
    input logic      [NUM_EM_TABLES-1:0]              movable,
    input em_entry_t [NUM_EM_TABLES-1:0]              raw,
    input logic      [  TABLE_IDX_W-1:0]              rotate,
    input logic                                       wide,
    input logic      [  TABLE_IDX_W-1:0]              first_free_table,

    // slots read for the member being issued: its hashes, or in a partner
    // read its partner's slot
    input  logic [NUM_EM_TABLES-1:0][EM_LOG2-1:0] hash_slots,
    output logic                                  partner_phase,
    output logic [NUM_EM_TABLES-1:0][EM_LOG2-1:0] partner_slots,

    // slot queries of the member being evaluated
    output logic [NUM_EM_TABLES-1:0][EM_LOG2-1:0] query_index,
    input  logic [NUM_EM_TABLES-1:0]              listed_hit,
    input  logic [NUM_EM_TABLES-1:0]              lock_hit,

    // issue
    output logic [NUM_EM_TABLES-1:0] issue_pending,
    output logic [        KEY_W-1:0] issue_key,

    // step results
    output logic                     step_done,
    output logic                     end_found_q,
    output logic [NUM_EM_TABLES-1:0] next_valid_q,
    // entries on the path before the current step's chosen one
    output logic [   PATH_PTR_W+1:0] walk_len,
    output logic                     second_q,

    // moves
    output logic                       move_last,
    output logic      [EM_TABLE_W-1:0] path_table,
    output logic      [   EM_LOG2-1:0] path_index,
    // the write of the current move
    output logic      [EM_TABLE_W-1:0] move_table,
    output logic      [   EM_LOG2-1:0] move_index,
    output em_entry_t                  move_entry,

    // the key's second slot: a free one of its own, or where the second walk began
    output logic                  reserved_valid_q,
    output logic [EM_TABLE_W-1:0] reserved_table,
    // the slot the first walk starts from, where the key is published
    output logic [EM_TABLE_W-1:0] start_table
);

  typedef logic [NUM_EM_TABLES-1:0][EM_LOG2-1:0] slot_index_t;

  logic [NUM_EM_TABLES-1:0] frontier_valid_q;
  em_entry_t [NUM_EM_TABLES-1:0] frontier_entry_q;
  slot_index_t frontier_index_q;
  logic [NUM_EM_TABLES-1:0] frontier_half;
  logic [NUM_EM_TABLES-1:0] ok_q;
  em_entry_t [NUM_EM_TABLES-1:0] partner_q;
  logic phase_q;
  logic move_partner_q;
  logic [EM_TABLE_W-1:0] dest_table_q;
  logic [EM_LOG2-1:0] dest_index_q;
  em_entry_t path_entry;
  em_entry_t path_partner;
  slot_index_t [NUM_EM_TABLES-1:0] member_hash_q;
  logic [TABLE_IDX_W-1:0] ret_member_q;
  logic [NUM_EM_TABLES-1:0] issued_q;
  logic [NUM_EM_TABLES-1:0][TABLE_IDX_W-1:0] order_q;
  logic [TABLE_IDX_W-1:0] issue_next;
  logic [PATH_PTR_W-1:0] move_ptr_q;
  logic [PATH_PTR_W-1:0] depth_q;
  // entries on the path before the current walk's
  logic [PATH_PTR_W:0] walk_base_q;
  logic [TABLE_IDX_W-1:0] issue_member_q;
  logic [2:0] issue_count_q;
  logic [2:0] capture_count_q;
  logic [TABLE_IDX_W-1:0] chosen_q;
  logic [TABLE_IDX_W-1:0] start_pick;
  logic [TABLE_IDX_W-1:0] next_pick;
  logic [TABLE_IDX_W-1:0] ok_pick;
  logic [KEY_W-1:0] issue_key_q;
  slot_index_t partner_slots_q;

  // First frontier
  logic [NUM_EM_TABLES-1:0] start_valid;
  logic [NUM_EM_TABLES-1:0] start_half;
  logic [NUM_EM_TABLES-1:0] next_half;

  // Step results
  logic eval_valid_q;
  logic [2:0] evaluated_q;
  logic [TABLE_IDX_W-1:0] end_member_q;
  logic [EM_TABLE_W-1:0] end_table_q;
  logic [EM_LOG2-1:0] end_index_q;
  em_entry_t [NUM_EM_TABLES-1:0] next_entry_q;
  slot_index_t next_index_q;
  logic part_valid;
  logic [TABLE_IDX_W-1:0] part_member;
  logic part_good;
  em_entry_t part_entry;

  // Path
  logic [NUM_EM_TABLES-1:0] path_hit;
  logic path_half;
  logic [TABLE_IDX_W-1:0] push_member;
  em_entry_t path_push_entry;
  logic [EM_TABLE_W-1:0] path_push_table;
  logic [EM_LOG2-1:0] path_push_index;
  em_entry_t path_push_partner;
  logic [EM_TABLE_W-1:0] first_table_q;
  logic [EM_TABLE_W-1:0] first_table_now;
  logic [EM_TABLE_W-1:0] second_table_q;
  logic [EM_TABLE_W-1:0] end1_table_q;
  logic [EM_LOG2-1:0] end1_index_q;
  logic [TABLE_IDX_W-1:0] free_table_q;
  logic start_walk;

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

  // A partner read looks only at the partner's table
  always_comb begin
    ret_dbe_mask = '1;
    if (phase_q) begin
      ret_dbe_mask = '0;
      ret_dbe_mask[frontier_entry_q[ret_member_q].side.partner_table] = 1'b1;
    end
  end

  for (genvar t = 0; t < NUM_EM_TABLES; t++) begin : g_half
    assign frontier_half[t] = frontier_entry_q[t].side.wide;
    assign start_half[t] = raw[t].side.wide;
    assign next_half[t] = next_entry_q[t].side.wide;
  end

  // Next member to issue: the halves for their partner reads, then every
  // member whose partner checked out
  assign issue_pending = frontier_valid_q & ~issued_q & (phase_q ? frontier_half : ok_q);

  always_comb begin
    issue_next = '0;
    for (int t = NUM_EM_TABLES - 1; t >= 0; t--) begin
      if (issue_pending[t]) issue_next = TABLE_IDX_W'(t);
    end
  end

  // The whole key of a member: a single's 160 bits, or both halves of a pair
  function automatic logic [KEY_W-1:0] member_key(em_entry_t entry,
                                                  logic [EM_HALF_W-1:0] partner_key);
    if (!entry.side.wide) begin
      member_key = {entry.key, EM_SINGLE_LSB'(0)};
    end else if (!entry.side.half) begin
      member_key = {entry.key, partner_key[EM_SINGLE_LSB-1:0]};
    end else begin
      member_key = {partner_key, entry.key[EM_SINGLE_LSB-1:0]};
    end
  endfunction

  // A partner read takes the frontier's own slots, with the partner's slot in
  // the partner's table
  function automatic slot_index_t partner_read(
      slot_index_t slots, logic [EM_TABLE_W-1:0] partner_table, logic [EM_LOG2-1:0] partner_index);
    partner_read = slots;
    partner_read[partner_table] = partner_index;
  endfunction

  // The key and the partner read of the next member are registered one cycle
  // ahead of the read, so the hash starts from a register
  always_ff @(posedge clk) begin
    if (walk_hash) begin
      issue_key_q <= member_key(frontier_entry_q[issue_next], partner_q[issue_next].key);
      partner_slots_q <= partner_read(
          frontier_index_q,
          frontier_entry_q[issue_next].side.partner_table,
          frontier_entry_q[issue_next].side.partner_index
      );
    end
  end

  assign issue_key = issue_key_q;
  assign partner_slots = partner_slots_q;
  // A decision that does not walk leaves the phase set, so it counts only in a walk
  assign partner_phase = phase_q && walking;

  // The first frontier: the movable occupants of the key's slots, for the
  // second walk without the table where the first walk began
  assign start_walk = decide || (walk_next && second_start);
  assign first_table_now = depth_q == '0 ? path_push_table : first_table_q;
  assign start_valid = movable & ~(second_start ? NUM_EM_TABLES'(1) << first_table_now : '0);

  // Frontier, issue order and moves
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frontier_valid_q <= '0;
      issued_q <= '0;
      issue_count_q <= '0;
      depth_q <= '0;
      walk_base_q <= '0;
      second_q <= 1'b0;
      chosen_q <= '0;
      issue_member_q <= '0;
      move_ptr_q <= '0;
      move_partner_q <= 1'b0;
      reserved_valid_q <= 1'b0;
      phase_q <= 1'b0;
      ok_q <= '0;
    end else begin
      if (decide) begin
        walk_base_q <= '0;
        second_q <= 1'b0;
        move_partner_q <= 1'b0;
        reserved_valid_q <= wide;
        free_table_q <= first_free_table;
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

      if (part_valid) begin
        ok_q[part_member] <= part_good;
        partner_q[part_member] <= part_entry;
      end

      if (phase_switch) begin
        phase_q <= 1'b0;
        issued_q <= '0;
        issue_count_q <= '0;
        chosen_q <= ok_pick;
      end

      if (walk_next) begin
        if (depth_q == '0) begin
          if (!second_q) begin
            first_table_q <= path_push_table;
          end else begin
            second_table_q <= path_push_table;
          end
        end
        if (end_found_q && second_start) begin
          walk_base_q <= walk_base_q + (PATH_PTR_W + 1)'(depth_q) + 1'b1;
          second_q <= 1'b1;
          end1_table_q <= end_table_q;
          end1_index_q <= end_index_q;
        end else if (end_found_q) begin
          move_ptr_q <= PATH_PTR_W'(walk_base_q + (PATH_PTR_W + 1)'(depth_q));
          move_partner_q <= 1'b0;
          dest_table_q <= end_table_q;
          dest_index_q <= end_index_q;
        end else begin
          frontier_valid_q <= next_valid_q;
          frontier_entry_q <= next_entry_q;
          frontier_index_q <= next_index_q;
          ok_q <= ~next_half;
          phase_q <= (next_valid_q & next_half) != '0;
          issued_q <= '0;
          issue_count_q <= '0;
          depth_q <= depth_q + 1'b1;
          chosen_q <= next_pick;
        end
      end

      // Loaded after the walk_next branches, which it overrides at a second start
      if (start_walk) begin
        frontier_valid_q <= start_valid;
        frontier_entry_q <= raw;
        frontier_index_q <= home;
        ok_q <= ~start_half;
        phase_q <= (start_valid & start_half) != '0;
        issued_q <= '0;
        issue_count_q <= '0;
        depth_q <= '0;
        chosen_q <= start_pick;
      end

      // A half's write is followed by its partner's link, then the next
      // entry goes into the slot it left. The second walk's chain ends where
      // the first walk's free end takes over.
      if (move && op_free) begin
        if (!move_partner_q && path_half) begin
          move_partner_q <= 1'b1;
        end else begin
          move_partner_q <= 1'b0;
          if (second_q && (PATH_PTR_W + 1)'(move_ptr_q) == walk_base_q) begin
            dest_table_q <= end1_table_q;
            dest_index_q <= end1_index_q;
          end else begin
            dest_table_q <= path_table;
            dest_index_q <= path_index;
          end
          if (move_ptr_q != '0) move_ptr_q <= move_ptr_q - 1'b1;
        end
      end
    end
  end

  assign move_last = move_ptr_q == '0 && (move_partner_q || !path_half);

  // A moved half's partner, linked to the half's new slot
  always_comb begin
    move_table = dest_table_q;
    move_index = dest_index_q;
    move_entry = path_entry;
    if (move_partner_q) begin
      move_table = path_entry.side.partner_table;
      move_index = path_entry.side.partner_index;
      move_entry = path_partner;
      move_entry.side.partner_table = dest_table_q;
      move_entry.side.partner_index = dest_index_q;
    end
  end

  // The key's second slot, at its own index in that table: a free one, or
  // where the second walk began, whose old copy an abort must clear
  assign reserved_table = second_q ? second_table_q : EM_TABLE_W'(free_table_q);
  assign start_table = first_table_q;

  assign walk_len = (PATH_PTR_W + 2)'(walk_base_q) + (PATH_PTR_W + 2)'(depth_q);

  // Rotating pointer: first valid member at or after the pointer
  function automatic logic [TABLE_IDX_W-1:0] pick(logic [NUM_EM_TABLES-1:0] valid,
                                                  logic [TABLE_IDX_W-1:0] start);
    pick = start;
    for (int step = NUM_EM_TABLES - 1; step >= 0; step--) begin
      if (valid[TABLE_IDX_W'(32'(start)+32'(step))]) pick = TABLE_IDX_W'(32'(start) + 32'(step));
    end
  endfunction

  // A step without halves picks its member when it is loaded. With halves
  // the pick waits for the partner reads, and the pointer has moved on by then.
  assign start_pick = pick(start_valid, rotate);
  assign next_pick  = pick(next_valid_q, rotate + 1'b1);
  assign ok_pick    = pick(frontier_valid_q & ok_q, rotate);

  assign query_index = member_hash_q[ret_member_q];

  // Step evaluation
  ar_cuckoo_walk u_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .walking       (walking),
      .restart       (decide || walk_next || phase_switch),
      .partner_phase (phase_q),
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
      .frontier_entry(frontier_entry_q),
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
      .next_index_q  (next_index_q),
      .part_valid    (part_valid),
      .part_member   (part_member),
      .part_good     (part_good),
      .part_entry    (part_entry)
  );

  assign step_done = evaluated_q == issue_count_q && !eval_valid_q;

  // Path: the member of the free end, or the chosen member of the step
  assign push_member = end_found_q ? end_member_q : chosen_q;
  assign path_push_entry = frontier_entry_q[push_member];
  assign path_push_table = EM_TABLE_W'(push_member);
  assign path_push_index = frontier_index_q[push_member];
  assign path_push_partner = partner_q[push_member];

  ar_cuckoo_path u_path (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (decide),
      .push        (walk_next),
      .push_entry  (path_push_entry),
      .push_table  (path_push_table),
      .push_index  (path_push_index),
      .push_partner(path_push_partner),
      .block       (walk_next && end_found_q && second_start),
      .block_table (end_table_q),
      .block_index (end_index_q),
      .read_ptr    (move_ptr_q),
      .read_entry  (path_entry),
      .read_table  (path_table),
      .read_index  (path_index),
      .read_half   (path_half),
      .read_partner(path_partner),
      .query_index (query_index),
      .query_hit   (path_hit)
  );

endmodule
