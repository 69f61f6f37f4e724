// The insert engine takes exact-match messages one at a time and reads their
// slots with quad reads sent to both lanes, whose answers ar_emq_merge turns into
// one. An insert that finds no free slot walks, one quad read per occupant of the
// last step (halves after a read of their partners, twice for a double-width key
// with no free slot), until a free slot turns up or the kick-out bound is reached.
// The path is then moved from its free end with ordinary writes to both lanes, and
// publishes and clears wait in the pending list for the commit. Before a message
// moves or changes anything we check that its writes fit in the list. When they
// do not, the batch will abort, so it is marked doomed and its later messages are
// dropped, which keeps every move of the batch listed for the abort clean-up.
module ar_cuckoo_insert
  import ar_pkg::*;
  import ar_upd_pkg::*;
#(
    parameter int unsigned TABLE_SHIFT = 0
) (
    input logic clk,
    input logic rst_n,

    ar_em_req_if.engine req,
    input logic [7:0] kick_bound,

    // operations into the lane queues
    output logic                 op_valid,
    input  logic                 op_ready,
    output logic [NUM_LANES-1:0] op_lanes,
    output op_t                  op,

    ar_emq_if.dst      emq,
    ar_stash_if.insert stash,

    // exact-match writes of the commit
    output logic                 part_valid,
    output logic   [ PART_W-1:0] part_index,
    output table_e               part_table,
    output logic   [ ADDR_W-1:0] part_addr,
    output logic   [ NODE_W-1:0] part_data,
    output logic   [STAGE_W-1:0] part_stage,

    // a completion record was pushed
    input logic landed,

    // counts of the batch, read at its commit
    output logic [7:0] insert_ok_count,
    output logic [7:0] insert_fail_count,
    output logic [7:0] delete_count,
    output logic       dbe_count,
    output logic       repair_alone,

    output logic                   em_insert_ok,
    output logic                   em_insert_fail,
    output logic                   em_delete,
    output logic [STASH_INDEX_W:0] stash_used
);

  localparam int unsigned INDEX_W = scaled_log2(EM_LOG2, TABLE_SHIFT);
  localparam int unsigned SEQ_W = 5;
  localparam int unsigned LOCK_DEPTH = 2 * MAX_WAVE;
  localparam int unsigned LOCK_COUNT_W = $clog2(LOCK_DEPTH) + 1;
  localparam int unsigned PEND_PTR_W = $clog2(MAX_WAVE);
  localparam int unsigned PEND_COUNT_W = PEND_PTR_W + 1;
  localparam int unsigned PATH_PTR_W = $clog2(MAX_KICK);
  localparam int unsigned TABLE_IDX_W = $clog2(NUM_EM_TABLES);
  // most list entries one message adds: four table slots and a stash entry
  localparam int unsigned MESSAGE_WRITES_MAX = NUM_EM_TABLES + 1;
  localparam int unsigned PLAN_SLOTS = NUM_EM_TABLES + 2;
  localparam int unsigned PLAN_PTR_W = $clog2(PLAN_SLOTS);

  typedef logic [NUM_EM_TABLES-1:0][EM_LOG2-1:0] slot_index_t;

  typedef enum logic [4:0] {
    S_IDLE,
    S_HASH,
    S_HOME_READ,
    S_HOME_WAIT,
    S_HOME_EVAL,
    S_PARTNER,
    S_PARTNER_CHECK,
    S_DECIDE,
    S_WALK_HASH,
    S_WALK_READ,
    S_WALK_WAIT,
    S_WALK_NEXT,
    S_MOVE,
    S_STASH,
    S_APPLY,
    S_FLUSH,
    S_CLEANUP,
    S_ROOM
  } state_e;

  state_e state_q;

  // Message
  em_req_e req_kind_q;
  logic [KEY_W-1:0] req_key_q;
  logic req_wide_q;
  logic [EM_CLASS_W-1:0] req_class_q;
  leaf_res_t req_result_q;
  logic [EM_TABLE_W-1:0] req_table_q;
  logic req_take;
  logic room;
  slot_index_t hash_slots;
  slot_index_t home_q;

  // Operation register
  logic op_valid_q;
  logic op_free;
  logic op_load;
  logic [NUM_LANES-1:0] op_lanes_d;
  op_t op_d;

  // Quad read returns
  logic ret_valid_q;
  em_entry_t [NUM_EM_TABLES-1:0] ret_entry_q;
  logic [NUM_EM_TABLES-1:0] ret_dbe_q;

  // Queries of the pending list and the locks
  logic [NUM_EM_TABLES-1:0] listed_hit;
  logic [NUM_EM_TABLES-1:0] lock_hit;
  logic [NUM_EM_TABLES-1:0] home_listed_q;
  em_entry_t [NUM_EM_TABLES-1:0] home_entry_q;
  logic [NUM_EM_TABLES-1:0] home_locked_q;

  // Home evaluation
  em_entry_t [NUM_EM_TABLES-1:0] eff_q;
  em_entry_t [NUM_EM_TABLES-1:0] raw_q;
  logic [NUM_EM_TABLES-1:0] single_q;
  logic [NUM_EM_TABLES-1:0] pair_q;
  logic [NUM_EM_TABLES-1:0] movable_q;
  logic [NUM_EM_TABLES-1:0] lowest_free;
  logic [NUM_EM_TABLES-1:0] second_free;
  logic [2:0] free_count;
  logic [TABLE_IDX_W-1:0] first_free_table;
  logic [TABLE_IDX_W-1:0] second_free_table;

  // Repair
  logic partner_wanted;
  logic partner_round;
  em_entry_t repair_entry;
  logic repair_clean;
  logic repair_partner;
  logic repair_unjudged;

  // Walk
  logic walking;
  logic [TABLE_IDX_W-1:0] rotate_q;
  logic [PATH_PTR_W:0] bound_q;
  slot_index_t walk_query_index, partner_slots;
  logic [NUM_EM_TABLES-1:0] issue_pending, ret_dbe_mask;
  logic [KEY_W-1:0] issue_key;
  logic step_done;
  logic end_found_q;
  logic [NUM_EM_TABLES-1:0] next_valid_q;
  logic [PATH_PTR_W+1:0] walk_len, walk_bound;
  logic second_q, need_two_q, second_start, phase_switch, partner_phase, reserved_valid_q;
  logic [EM_TABLE_W-1:0] reserved_table;

  // Path and moves
  logic move_last;
  em_entry_t move_entry;
  logic [EM_TABLE_W-1:0] path_table;
  logic [EM_LOG2-1:0] path_index;
  logic [EM_TABLE_W-1:0] move_table;
  logic [EM_LOG2-1:0] move_index;

  // Planned list writes of one message
  logic [PLAN_PTR_W-1:0] apply_ptr_q;
  logic apply_write;
  logic apply_stash;
  logic [EM_TABLE_W-1:0] apply_table;
  logic [EM_LOG2-1:0] apply_index;
  em_entry_t apply_entry;
  logic apply_abort;

  // Pending list
  logic pend_write;
  logic pend_write_stash;
  logic [EM_TABLE_W-1:0] pend_write_table;
  logic [EM_LOG2-1:0] pend_write_index;
  em_entry_t pend_write_entry;
  logic pend_write_abort;
  logic pend_clear;
  logic [STASH_DEPTH-1:0] stash_listed_bit;
  logic [PEND_PTR_W-1:0] list_ptr_q;
  logic read_stash;
  logic [EM_TABLE_W-1:0] read_table;
  logic [EM_LOG2-1:0] read_index;
  logic read_abort_clear;
  logic [PEND_COUNT_W-1:0] pend_count;
  logic list_clear_late;
  logic [PEND_COUNT_W-1:0] list_count;
  logic [STASH_DEPTH-1:0] list_stash;

  // List room of a message
  state_e room_next_q;
  logic [EM_TABLE_W-1:0] start_table;
  logic room_fit;
  logic confirm;
  logic doomed_q;

  // Locks and commits
  logic [LOCK_COUNT_W-1:0] lock_count;
  logic [SEQ_W-1:0] commit_seq_q;
  logic [SEQ_W-1:0] landed_seq_q;
  logic batch_publish;

  // Stash view
  logic stash_match;
  logic [STASH_INDEX_W-1:0] stash_match_index;
  logic stash_match_listed;
  logic stash_free;
  logic [STASH_INDEX_W-1:0] stash_free_index;

  // Classes and outcomes
  logic class_full;
  logic outcome_ok;
  logic outcome_fail;
  logic outcome_delete;
  logic class_add;
  logic class_sub;
  logic [EM_CLASS_W-1:0] class_sub_class;
  logic dbe_now;
  logic alone_now;

  // Message intake
  assign room = LOCK_COUNT_W'(lock_count) + LOCK_COUNT_W'(list_count) +
      LOCK_COUNT_W'(MESSAGE_WRITES_MAX) <= LOCK_COUNT_W'(LOCK_DEPTH);
  // A batch end or flush never meets a message, because both come from a commit
  assign req.ready = state_q == S_IDLE && room;
  assign req_take = req.valid && req.ready;
  assign req.idle = state_q == S_IDLE && !op_valid_q;
  assign req.parts = WAVE_CNT_W'(list_count);
  assign req.overflow = doomed_q;

  ar_cuckoo_intake #(
      .INDEX_W(INDEX_W),
      .SEQ_W  (SEQ_W)
  ) u_intake (
      .clk               (clk),
      .rst_n             (rst_n),
      .take              (req_take),
      .kind              (req.kind),
      .key               (req.key),
      .wide              (req.wide),
      .key_class         (req.key_class),
      .result            (req.result),
      .table_sel         (req.table_sel),
      .addr              (req.addr),
      .limit_last        (req.limit_last),
      .limit             (req.limit),
      .kick_bound        (kick_bound),
      .msg_kind          (req_kind_q),
      .msg_key           (req_key_q),
      .msg_wide          (req_wide_q),
      .msg_class         (req_class_q),
      .msg_result        (req_result_q),
      .msg_table         (req_table_q),
      .msg_bound         (bound_q),
      .hashing           (state_q == S_HASH),
      .issue_key         (issue_key),
      .partner_phase     (partner_phase),
      .partner_slots     (partner_slots),
      .hash_slots        (hash_slots),
      .home              (home_q),
      .evaluate          (state_q == S_HOME_EVAL),
      .ret_entry         (ret_entry_q),
      .ret_dbe           (ret_dbe_q),
      .home_listed       (home_listed_q),
      .home_entry        (home_entry_q),
      .home_locked       (home_locked_q),
      .effective         (eff_q),
      .raw               (raw_q),
      .single            (single_q),
      .pair              (pair_q),
      .movable           (movable_q),
      .free_count        (free_count),
      .first_free_table  (first_free_table),
      .second_free_table (second_free_table),
      .lowest_free       (lowest_free),
      .second_free       (second_free),
      .partner_load      (state_q == S_PARTNER),
      .pair_check        (state_q == S_PARTNER_CHECK),
      .partner_wanted    (partner_wanted),
      .partner_round     (partner_round),
      .repair_entry      (repair_entry),
      .repair_clean      (repair_clean),
      .repair_partner    (repair_partner),
      .repair_unjudged   (repair_unjudged),
      .stash             (stash),
      .stashing          (state_q == S_STASH),
      .room_check        (state_q == S_ROOM),
      .list_stash        (list_stash),
      .stash_listed_bit  (stash_listed_bit),
      .publish           (batch_publish),
      .publish_seq       (commit_seq_q),
      .landed            (landed),
      .landed_seq        (landed_seq_q),
      .stash_match       (stash_match),
      .stash_match_index (stash_match_index),
      .stash_match_listed(stash_match_listed),
      .stash_free        (stash_free),
      .stash_free_index  (stash_free_index),
      .stash_used        (stash_used),
      .batch_end         (req.batch_end),
      .aborted           (req.aborted),
      .outcome_ok        (outcome_ok),
      .outcome_fail      (outcome_fail),
      .outcome_delete    (outcome_delete),
      .class_add         (class_add),
      .class_sub         (class_sub),
      .class_sub_class   (class_sub_class),
      .dbe_now           (dbe_now),
      .alone_now         (alone_now),
      .class_full        (class_full),
      .insert_ok_count   (insert_ok_count),
      .insert_fail_count (insert_fail_count),
      .delete_count      (delete_count),
      .dbe_count         (dbe_count),
      .alone_count       (repair_alone),
      .em_insert_ok      (em_insert_ok),
      .em_insert_fail    (em_insert_fail),
      .em_delete         (em_delete)
  );

  // Operation register
  assign op_free  = !op_valid_q || op_ready;
  assign op_valid = op_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_valid_q <= 1'b0;
    end else if (op_load) begin
      op_valid_q <= 1'b1;
    end else if (op_ready) begin
      op_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (op_load) begin
      op       <= op_d;
      op_lanes <= op_lanes_d;
    end
  end

  function automatic op_t quad_op(slot_index_t slots);
    quad_op = '0;
    quad_op.kind = OP_EMQUAD;
    quad_op.table_id = TBL_EM;
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      quad_op.data[HASH_W*t+:HASH_W] = HASH_W'(slots[t]);
    end
  endfunction

  function automatic op_t write_op(logic [EM_TABLE_W-1:0] table_sel, logic [EM_LOG2-1:0] index,
                                   em_entry_t entry);
    write_op = '0;
    write_op.kind = OP_WRITE;
    write_op.table_id = TBL_EM;
    write_op.addr = ADDR_W'({table_sel, index});
    write_op.data = NODE_W'(entry);
  endfunction

  assign walking = state_q inside {S_WALK_HASH, S_WALK_READ, S_WALK_WAIT};

  ar_cuckoo_batch #(
      .SEQ_W(SEQ_W)
  ) u_batch (
      .clk              (clk),
      .rst_n            (rst_n),
      .write            (pend_write),
      .write_stash      (pend_write_stash),
      .write_table      (pend_write_table),
      .write_index      (pend_write_index),
      .write_entry      (pend_write_entry),
      .write_abort_clear(pend_write_abort),
      .clear            (pend_clear),
      .query_index      (walk_query_index),
      .listed_hit       (listed_hit),
      .lock_hit         (lock_hit),
      .home_index       (home_q),
      .home_listed_q    (home_listed_q),
      .home_entry_q     (home_entry_q),
      .home_locked_q    (home_locked_q),
      .read_ptr         (list_ptr_q),
      .read_stash       (read_stash),
      .read_table       (read_table),
      .read_index       (read_index),
      .read_abort_clear (read_abort_clear),
      .idle             (state_q == S_IDLE),
      .batch_end        (req.batch_end),
      .aborted          (req.aborted),
      .landed           (landed),
      .flush            (state_q == S_FLUSH),
      .publish          (batch_publish),
      .clear_late       (list_clear_late),
      .commit_seq       (commit_seq_q),
      .landed_seq       (landed_seq_q),
      .pend_count       (pend_count),
      .list_count       (list_count),
      .list_stash       (list_stash),
      .stash_bit        (stash_listed_bit),
      .lock_count       (lock_count),
      .part_valid       (part_valid),
      .part_index       (part_index),
      .part_table       (part_table),
      .part_addr        (part_addr),
      .part_data        (part_data),
      .part_stage       (part_stage)
  );

  // Main sequence
  always_comb begin
    op_load = 1'b0;
    op_d = '0;
    op_lanes_d = '0;
    pend_write = 1'b0;
    pend_write_stash = 1'b0;
    pend_write_table = '0;
    pend_write_index = '0;
    pend_write_entry = '0;
    pend_write_abort = 1'b0;
    pend_clear = 1'b0;

    case (state_q)
      S_HOME_READ: begin
        op_load = op_free;
        op_d = quad_op(home_q);
        op_lanes_d = '1;
      end
      S_WALK_READ: begin
        op_load = op_free;
        op_d = quad_op(hash_slots);
        op_lanes_d = '1;
      end
      S_MOVE: begin
        op_load = op_free;
        op_d = write_op(move_table, move_index, move_entry);
        op_lanes_d = '1;
      end
      S_APPLY: begin
        pend_write = apply_write;
        pend_write_stash = apply_stash;
        pend_write_table = apply_table;
        pend_write_index = apply_index;
        pend_write_entry = apply_entry;
        pend_write_abort = apply_abort;
      end
      S_CLEANUP: begin
        if (pend_count != '0 && !read_stash && read_abort_clear) begin
          op_load = op_free;
          op_d = write_op(read_table, read_index, '0);
          op_lanes_d = '1;
        end
        pend_clear = pend_count == '0 ||
            (PEND_COUNT_W'(list_ptr_q) == pend_count - 1'b1 && (op_free || read_stash ||
            !read_abort_clear));
      end
      S_IDLE:  pend_clear = list_clear_late;
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
      room_next_q <= S_IDLE;
      list_ptr_q <= '0;
      apply_ptr_q <= '0;
      rotate_q <= '0;
    end else begin
      case (state_q)
        S_IDLE: begin
          list_ptr_q <= '0;
          if (req.batch_end && req.aborted) state_q <= S_CLEANUP;
          else if (req.flush) state_q <= S_FLUSH;
          else if (req_take && req.kind != EMR_LIMIT && !doomed_q) state_q <= S_HASH;
        end
        S_HASH: state_q <= S_HOME_READ;
        S_HOME_READ: if (op_free) state_q <= S_HOME_WAIT;
        S_HOME_WAIT: if (ret_valid_q) state_q <= S_HOME_EVAL;
        S_HOME_EVAL: begin
          if (partner_wanted) state_q <= S_PARTNER;
          else if (partner_round) state_q <= S_PARTNER_CHECK;
          else state_q <= S_DECIDE;
        end
        S_PARTNER: state_q <= S_HOME_READ;
        S_PARTNER_CHECK: state_q <= S_DECIDE;
        S_DECIDE: begin
          apply_ptr_q <= '0;
          state_q <= S_ROOM;
          room_next_q <= S_APPLY;
          if (req_kind_q == EMR_INSERT) begin
            if (single_q != '0 || pair_q != '0) begin
              room_next_q <= S_APPLY;
            end else if (stash_match) begin
              room_next_q <= S_STASH;
            end else if (class_full) begin
              room_next_q <= S_IDLE;
            end else if ((!req_wide_q && free_count != '0) || (req_wide_q && free_count > 3'd1)) begin
              room_next_q <= S_APPLY;
            end else if (movable_q != '0 && bound_q > (PATH_PTR_W + 1)'(req_wide_q && free_count == '0)) begin
              state_q <= S_WALK_HASH;
            end else begin
              room_next_q <= S_STASH;
            end
          end
        end
        S_ROOM: begin
          state_q <= room_fit ? room_next_q : S_IDLE;
        end
        S_WALK_HASH: begin
          if (issue_pending == '0) state_q <= S_WALK_WAIT;
          else state_q <= S_WALK_READ;
        end
        S_WALK_READ: if (op_free) state_q <= S_WALK_HASH;
        S_WALK_WAIT: if (step_done) state_q <= partner_phase ? S_WALK_HASH : S_WALK_NEXT;
        S_WALK_NEXT: begin
          if (end_found_q && second_start) begin
            state_q <= S_WALK_HASH;
          end else if (end_found_q) begin
            state_q <= S_ROOM;
            room_next_q <= S_MOVE;
          end else if (32'(walk_len) + 2 <= 32'(walk_bound) && next_valid_q != '0 &&
                       32'(walk_len) + 1 < MAX_KICK) begin
            state_q  <= S_WALK_HASH;
            rotate_q <= rotate_q + 1'b1;
          end else begin
            state_q <= S_ROOM;
            room_next_q <= S_STASH;
          end
        end
        S_MOVE: begin
          if (op_free && move_last) begin
            apply_ptr_q <= '0;
            state_q <= S_APPLY;
          end
        end
        S_STASH: begin
          apply_ptr_q <= '0;
          if (stash_match && stash_match_listed) state_q <= S_IDLE;
          else if (stash_free) state_q <= S_APPLY;
          else state_q <= S_IDLE;
        end
        S_APPLY: begin
          apply_ptr_q <= apply_ptr_q + 1'b1;
          if (32'(apply_ptr_q) == PLAN_SLOTS - 1) state_q <= S_IDLE;
        end
        S_FLUSH: begin
          list_ptr_q <= list_ptr_q + 1'b1;
          if (PEND_COUNT_W'(list_ptr_q) == pend_count - 1'b1) state_q <= S_IDLE;
        end
        S_CLEANUP: begin
          if (pend_clear) begin
            state_q <= S_IDLE;
          end else if (op_free || read_stash || !read_abort_clear) begin
            list_ptr_q <= list_ptr_q + 1'b1;
          end
        end
        default: state_q <= S_IDLE;
      endcase
    end
  end

  assign confirm = state_q == S_ROOM && room_fit && room_next_q inside {S_APPLY, S_IDLE};

  // A doomed batch lists nothing more, and its commit is malformed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      doomed_q <= 1'b0;
    end else if (req.batch_end) begin
      doomed_q <= 1'b0;
    end else if (state_q == S_ROOM && !room_fit) begin
      doomed_q <= 1'b1;
    end
  end

  ar_cuckoo_frontier u_frontier (
      .clk             (clk),
      .rst_n           (rst_n),
      .decide          (state_q == S_DECIDE),
      .second_start    (second_start),
      .walk_hash       (state_q == S_WALK_HASH),
      .walk_read       (state_q == S_WALK_READ),
      .walking         (walking),
      .walk_next       (state_q == S_WALK_NEXT),
      .phase_switch    (phase_switch),
      .move            (state_q == S_MOVE),
      .capture_clear   (state_q inside {S_HOME_READ, S_DECIDE, S_WALK_NEXT} || phase_switch),
      .op_free         (op_free),
      .emq_valid       (emq.valid),
      .emq_entry       (emq.entry),
      .emq_dbe         (emq.dbe),
      .ret_valid_q     (ret_valid_q),
      .ret_entry_q     (ret_entry_q),
      .ret_dbe_q       (ret_dbe_q),
      .ret_dbe_mask    (ret_dbe_mask),
      .home            (home_q),
      .movable         (movable_q),
      .raw             (raw_q),
      .rotate          (rotate_q),
      .wide            (req_wide_q),
      .first_free_table(first_free_table),
      .hash_slots      (hash_slots),
      .partner_phase   (partner_phase),
      .partner_slots   (partner_slots),
      .query_index     (walk_query_index),
      .listed_hit      (listed_hit),
      .lock_hit        (lock_hit),
      .issue_pending   (issue_pending),
      .issue_key       (issue_key),
      .step_done       (step_done),
      .end_found_q     (end_found_q),
      .next_valid_q    (next_valid_q),
      .walk_len        (walk_len),
      .second_q        (second_q),
      .move_last       (move_last),
      .path_table      (path_table),
      .path_index      (path_index),
      .move_table      (move_table),
      .move_index      (move_index),
      .move_entry      (move_entry),
      .reserved_valid_q(reserved_valid_q),
      .reserved_table  (reserved_table),
      .start_table     (start_table)
  );

  ar_cuckoo_plan u_plan (
      .clk               (clk),
      .rst_n             (rst_n),
      .decide            (state_q == S_DECIDE),
      .confirm           (confirm),
      .publish           (state_q == S_MOVE && op_free && move_last),
      .stashing          (state_q == S_STASH),
      .msg_kind          (req_kind_q),
      .msg_key           (req_key_q),
      .msg_wide          (req_wide_q),
      .msg_class         (req_class_q),
      .msg_result        (req_result_q),
      .msg_table         (req_table_q),
      .class_full        (class_full),
      .home              (home_q),
      .effective         (eff_q),
      .single            (single_q),
      .pair              (pair_q),
      .free_count        (free_count),
      .first_free_table  (first_free_table),
      .second_free_table (second_free_table),
      .lowest_free       (lowest_free),
      .second_free       (second_free),
      .path_table        (path_table),
      .path_index        (path_index),
      .reserved_valid    (reserved_valid_q),
      .reserved_table    (reserved_table),
      .reserved_abort    (second_q),
      .repair_entry      (repair_entry),
      .repair_clean      (repair_clean),
      .repair_partner    (repair_partner),
      .repair_unjudged   (repair_unjudged),
      .stash_match       (stash_match),
      .stash_match_index (stash_match_index),
      .stash_match_listed(stash_match_listed),
      .stash_free        (stash_free),
      .stash_free_index  (stash_free_index),
      .apply_ptr         (apply_ptr_q),
      .apply_write       (apply_write),
      .apply_stash       (apply_stash),
      .apply_table       (apply_table),
      .apply_index       (apply_index),
      .apply_entry       (apply_entry),
      .apply_abort       (apply_abort),
      .outcome_ok        (outcome_ok),
      .outcome_fail      (outcome_fail),
      .outcome_delete    (outcome_delete),
      .class_add         (class_add),
      .class_sub         (class_sub),
      .class_sub_class   (class_sub_class),
      .repair_alone      (alone_now),
      .room_move         (room_next_q == S_MOVE),
      .room_stash        (room_next_q == S_STASH),
      .start_table       (start_table),
      .home_listed       (home_listed_q),
      .list_count        (list_count),
      .room_fit          (room_fit)
  );

  // A double-width key with none of its slots free walks twice. The first
  // walk leaves one move to the second, so the second
  // always has room when the first has found its end
  assign walk_bound = (need_two_q && !second_q) ? (PATH_PTR_W + 2)'(bound_q) - 1'b1 :
      (PATH_PTR_W + 2)'(bound_q);
  assign second_start = state_q == S_WALK_NEXT && end_found_q && need_two_q && !second_q;

  always_ff @(posedge clk) begin
    if (!rst_n) need_two_q <= 1'b0;
    else if (state_q == S_DECIDE) need_two_q <= req_wide_q && free_count == '0;
  end

  // The partner reads of a step are all back and checked
  assign phase_switch = state_q == S_WALK_WAIT && step_done && partner_phase;

  // A partner read counts only the partner's slot
  assign dbe_now = ret_valid_q && ((walking && (ret_dbe_q & ret_dbe_mask) != '0) ||
      (state_q == S_HOME_WAIT && ret_dbe_q != '0));

endmodule
