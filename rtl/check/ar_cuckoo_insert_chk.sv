// Assertions of the exact-match insert engine
module ar_cuckoo_insert_chk
  import ar_pkg::*;
#(
    parameter int unsigned INDEX_W = EM_LOG2
) (
    input logic clk,
    input logic rst_n,

    input logic                  op_valid,
    input logic                  op_ready,
    input logic [ NUM_LANES-1:0] op_lanes,
    input op_t                   op,
    input logic                  op_load,
    input logic [    ADDR_W-1:0] move_addr,
    input logic [EM_ENTRY_W-1:0] move_data,
    input logic                  moving,
    // the move is a partner's link rewrite after a half's write
    input logic                  move_partner,
    // the second of two walks, which ends where the first walk's free end takes over
    input logic                  second_walk,
    input logic [    ADDR_W-1:0] first_end_addr,
    input logic                  idle,
    input logic [           7:0] kick_bound,

    input logic                                           emq_valid,
    input em_entry_t [NUM_EM_TABLES-1:0]                  emq_entry,
    input logic      [NUM_EM_TABLES-1:0]                  emq_dbe,
    input logic                                           stash_write,
    input logic      [STASH_INDEX_W-1:0]                  stash_index,
    input logic      [    NUM_LANES-1:0][STASH_DEPTH-1:0] stash_valid,

    input logic                  move_source_valid,
    input logic [EM_TABLE_W-1:0] move_source_table,
    input logic [   EM_LOG2-1:0] move_source_index,

    // listed and landing slots, as the engine's own bookkeeping sees them
    input logic                  list_write,
    input logic                  list_write_stash,
    input logic [EM_TABLE_W-1:0] list_write_table,
    input logic [   EM_LOG2-1:0] list_write_index,
    input logic                  list_clear,
    input logic                  list_clear_late,
    input logic                  list_merge,
    input logic [           4:0] list_count,
    input logic                  doomed,
    input logic                  batch_end,
    input logic                  aborted,
    input logic                  flush,
    input logic                  landed,

    input logic       part_valid,
    input logic [4:0] parts,
    input logic       req_valid,
    input logic       req_ready,
    input logic       end_found,

    // list writes of a repair, and the entries it read
    input logic                       repairing,
    input logic      [EM_ENTRY_W-1:0] list_write_data,
    input logic      [EM_TABLE_W-1:0] repair_table,
    input logic      [   EM_LOG2-1:0] repair_index,
    input em_entry_t                  repair_entry,
    input logic                       repair_clean,
    input logic                       partner_round,
    input logic                       partner_clean,
    input em_entry_t                  partner_entry
);

  logic [EM_HALF_W-1:0] pair_high;
  logic [EM_HALF_W-1:0] pair_low;
  logic [NUM_EM_TABLES-1:0][INDEX_W-1:0] pair_hash;
  logic pair_consistent;
  logic repair_readable;

  // The open batch's listed slots and the landing commits' locked slots share
  // the room of the engine's lock ring
  localparam int unsigned SHADOW_DEPTH = 2 * MAX_WAVE;
  localparam int unsigned SEQ_W = 8;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Operation port
  a_op_held :
  assert property (op_valid && !op_ready |=> op_valid && $stable(op) && $stable(op_lanes));

  a_quad_both_lanes :
  assert property (op_valid && op.kind == OP_EMQUAD |-> op_lanes == '1);

  a_write_both_lanes :
  assert property (op_valid && op.kind == OP_WRITE |-> op_lanes == '1 && !op.wave &&
                   op.table_id == TBL_EM);

  a_op_kind :
  assert property (op_valid |-> op.kind inside {OP_EMQUAD, OP_WRITE});

  // Every quad read return answers a quad read sent
  int unsigned quads_sent;
  int unsigned quads_back;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quads_sent <= 0;
      quads_back <= 0;
    end else begin
      if (op_valid && op_ready && op.kind == OP_EMQUAD) quads_sent <= quads_sent + 1;
      if (emq_valid) quads_back <= quads_back + 1;
    end
  end

  a_return_asked :
  assert property (emq_valid |-> quads_back < quads_sent);

  // The answer merge keeps at most four answers, so a walk step never has more reads open
  a_quads_open :
  assert property (quads_sent - quads_back <= NUM_EM_TABLES);

  // Messages and commit parts
  a_message_when_idle :
  assert property (req_valid && req_ready |-> idle);

  a_parts_bounded :
  assert property (parts <= 5'(MAX_WAVE));

  a_part_not_idle :
  assert property (part_valid |-> !idle);

  // Stash data only into an entry that neither lane holds
  a_stash_write_invalid :
  assert property (stash_write |-> !stash_valid[0][stash_index] && !stash_valid[1][stash_index]);

  // Moves of one message stay within the kick-out bound, every moved half
  // counted and the partners' link rewrites not
  logic entry_move;
  int unsigned moves;

  assign entry_move = moving && !move_partner;

  // The bound in force is the one written when the message was taken
  int unsigned message_bound;

  always_ff @(posedge clk) begin
    if (!rst_n || idle) moves <= 0;
    else if (op_load && entry_move) moves <= moves + 1;
  end

  always_ff @(posedge clk) begin
    if (req_valid && req_ready) begin
      message_bound <= kick_bound > 8'(MAX_KICK) ? MAX_KICK : int'(kick_bound);
    end
  end

  a_bound :
  assert property (op_load && entry_move |-> moves < message_bound);

  // Make-before-break: each move after the first writes the slot that the
  // entry moved just before it came from. Where two walks' chains meet, the
  // next move goes to the first walk's free end instead.
  logic                      chain_valid;
  logic     [EM_TABLE_W-1:0] chain_table;
  logic     [   EM_LOG2-1:0] chain_index;
  logic                      last_half;
  logic     [    ADDR_W-1:0] last_dest;
  logic     [EM_TABLE_W-1:0] last_partner_table;
  logic     [   EM_LOG2-1:0] last_partner_index;
  // only the width and the link are checked
  /* verilator lint_off UNUSEDSIGNAL */
  em_side_t                  move_side;
  /* verilator lint_on UNUSEDSIGNAL */

  assign move_side = em_side_t'(move_data[EM_ENTRY_W-1:EM_HALF_W]);

  always_ff @(posedge clk) begin
    if (!rst_n || idle) begin
      chain_valid <= 1'b0;
      last_half   <= 1'b0;
    end else if (op_load && entry_move) begin
      chain_valid <= 1'b1;
      chain_table <= move_source_table;
      chain_index <= move_source_index;
      last_half <= move_side.wide;
      last_dest <= move_addr;
      last_partner_table <= move_side.partner_table;
      last_partner_index <= move_side.partner_index;
    end else if (op_load && moving) begin
      last_half <= 1'b0;
    end
  end

  a_move_chain :
  assert property (op_load && entry_move && chain_valid |->
                   move_addr == ADDR_W'({chain_table, chain_index}) ||
                   (second_walk && move_addr == first_end_addr));

  // A moved half is followed at once by its partner's rewrite, at the slot its
  // link names, linked back to the half's new slot. A single is not.
  a_partner_after_half :
  assert property (op_load && moving |-> move_partner == last_half);

  a_partner_slot :
  assert property (op_load && move_partner |->
                   move_addr == ADDR_W'({last_partner_table, last_partner_index}) &&
                   ADDR_W'({move_side.partner_table, move_side.partner_index}) ==
                   last_dest && move_side.valid && move_side.wide);

  a_half_keeps_link :
  assert property (op_load && entry_move && move_side.wide |->
                   move_side.partner_table != move_addr[EM_LOG2+:EM_TABLE_W]);

  // Make-before-break against the lanes' contents. We keep what the lanes
  // hold in every slot that the message has read or written, tagged with the
  // message's number so that nothing has to be cleared between messages. A
  // write that replaces a valid entry must find that entry already written to
  // another slot that still holds it, unless it only relinks a partner half.
  localparam int unsigned SLOTS = 1 << (EM_TABLE_W + EM_LOG2);
  localparam int unsigned READS_MAX = 8;
  localparam int unsigned WRITES_MAX = 2 * MAX_KICK;

  typedef logic [EM_TABLE_W+EM_LOG2-1:0] slot_addr_t;
  typedef logic [NUM_EM_TABLES-1:0][EM_LOG2-1:0] quad_slots_t;

  int unsigned message_q;
  em_entry_t   lane_entry     [     SLOTS];
  int unsigned lane_tag       [     SLOTS];
  logic        lane_clean     [     SLOTS];
  int unsigned write_tag      [     SLOTS];
  quad_slots_t quad_slots     [ READS_MAX];
  int unsigned quad_count;
  slot_addr_t  written_slot   [WRITES_MAX];
  int unsigned written_count;
  logic        slot_write;
  logic        quad_send;
  slot_addr_t  write_slot;
  em_entry_t   new_entry;
  logic        old_known;
  em_entry_t   old_entry;
  logic        kept_elsewhere;
  logic        relink_only;

  assign slot_write = op_valid && op_ready && op.kind == OP_WRITE && op.table_id == TBL_EM;
  assign quad_send  = op_valid && op_ready && op.kind == OP_EMQUAD;
  assign write_slot = slot_addr_t'(op.addr);
  assign new_entry  = em_entry_t'(op.data[EM_ENTRY_W-1:0]);
  assign old_known  = lane_tag[write_slot] == message_q && lane_clean[write_slot];
  assign old_entry  = lane_entry[write_slot];

  always_comb begin
    kept_elsewhere = 1'b0;
    for (int unsigned index = 0; index < WRITES_MAX; index++) begin
      if (index < written_count && written_slot[index] != write_slot
          && lane_entry[written_slot[index]] == old_entry) begin
        kept_elsewhere = 1'b1;
      end
    end
  end

  assign relink_only = new_entry.key == old_entry.key && new_entry.side.valid
      && new_entry.side.wide && old_entry.side.wide
      && new_entry.side.half == old_entry.side.half
      && new_entry.side.key_class == old_entry.side.key_class
      && new_entry.side.result == old_entry.side.result;

  always_ff @(posedge clk) begin
    if (!rst_n || (idle && !op_valid)) begin
      message_q <= message_q + 1;
      quad_count <= 0;
      written_count <= 0;
    end else begin
      quad_count <= quad_count + (quad_send ? 1 : 0) - (emq_valid && quad_count != 0 ? 1 : 0);
      // A read returns the slots as they were when it was queued, so a slot
      // written since keeps the written entry
      if (emq_valid && quad_count != 0) begin
        for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
          if (write_tag[{EM_TABLE_W'(t), quad_slots[0][t]}] != message_q) begin
            lane_entry[{EM_TABLE_W'(t), quad_slots[0][t]}] <= emq_entry[t];
            lane_tag[{EM_TABLE_W'(t), quad_slots[0][t]}]   <= message_q;
            lane_clean[{EM_TABLE_W'(t), quad_slots[0][t]}] <= !emq_dbe[t];
          end
        end
        for (int unsigned index = 0; index + 1 < READS_MAX; index++) begin
          quad_slots[index] <= quad_slots[index+1];
        end
      end

      // Queued behind the shift, so that a read sent in the cycle of a return lands last
      if (quad_send) begin
        for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
          quad_slots[quad_count-(emq_valid&&quad_count!=0?1 : 0)][t] <= op.data[HASH_W*t+:EM_LOG2];
        end
      end

      if (slot_write) begin
        lane_entry[write_slot] <= new_entry;
        lane_tag[write_slot]   <= message_q;
        lane_clean[write_slot] <= 1'b1;
        write_tag[write_slot]  <= message_q;
        if (written_count < WRITES_MAX) written_slot[written_count] <= write_slot;
        written_count <= written_count + 1;
      end
    end
  end

  a_move_reads_room :
  assert property (quad_send |-> quad_count < READS_MAX);

  a_move_writes_room :
  assert property (slot_write |-> written_count < WRITES_MAX);

  a_move_before_break :
  assert property (slot_write && old_known && old_entry.side.valid && new_entry != old_entry
                   |-> kept_elsewhere || relink_only);

  // Slots with a pending or landing in-place write, kept here apart from the
  // engine's own tables. Commits land in order, so a sequence number per
  // slot is enough to release them.
  logic [SHADOW_DEPTH-1:0]                 shadow_valid;
  logic [SHADOW_DEPTH-1:0]                 shadow_listed;
  logic [SHADOW_DEPTH-1:0][EM_TABLE_W-1:0] shadow_table;
  logic [SHADOW_DEPTH-1:0][   EM_LOG2-1:0] shadow_index;
  logic [SHADOW_DEPTH-1:0][     SEQ_W-1:0] shadow_seq;
  logic [       SEQ_W-1:0]                 flush_seq;
  logic [       SEQ_W-1:0]                 land_seq;
  logic                                    flushing;
  logic                                    source_locked;
  logic                                    dest_locked;
  logic                                    already_listed;
  int                                      free_entry;

  always_comb begin
    source_locked = 1'b0;
    dest_locked = 1'b0;
    already_listed = 1'b0;
    free_entry = -1;
    for (int entry = SHADOW_DEPTH - 1; entry >= 0; entry--) begin
      if (!shadow_valid[entry]) free_entry = entry;
      if (shadow_valid[entry] && shadow_table[entry] == move_source_table &&
          shadow_index[entry] == move_source_index) begin
        source_locked = 1'b1;
      end
      if (shadow_valid[entry] && ADDR_W'({shadow_table[entry], shadow_index[entry]}) == move_addr) begin
        dest_locked = 1'b1;
      end
      if (shadow_valid[entry] && shadow_listed[entry] && shadow_table[entry] == list_write_table &&
          shadow_index[entry] == list_write_index) begin
        already_listed = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= '0;
      flush_seq <= '0;
      land_seq <= '0;
      flushing <= 1'b0;
    end else begin
      flushing <= flush;
      // a flush tags the batch's slots with its commit
      if (flush && !flushing) begin
        for (int unsigned entry = 0; entry < SHADOW_DEPTH; entry++) begin
          if (shadow_valid[entry] && shadow_listed[entry]) begin
            shadow_listed[entry] <= 1'b0;
            shadow_seq[entry] <= flush_seq;
          end
        end
      end
      if (list_clear) begin
        for (int unsigned entry = 0; entry < SHADOW_DEPTH; entry++) begin
          if (shadow_listed[entry]) shadow_valid[entry] <= 1'b0;
        end
        flush_seq <= flush_seq + 1'b1;
      end
      if (landed) begin
        for (int unsigned entry = 0; entry < SHADOW_DEPTH; entry++) begin
          if (shadow_valid[entry] && !shadow_listed[entry] && shadow_seq[entry] == land_seq) begin
            shadow_valid[entry] <= 1'b0;
          end
        end
        land_seq <= land_seq + 1'b1;
      end
      if (list_write && !list_write_stash && !already_listed && free_entry >= 0) begin
        shadow_valid[free_entry]  <= 1'b1;
        shadow_listed[free_entry] <= 1'b1;
        shadow_table[free_entry]  <= list_write_table;
        shadow_index[free_entry]  <= list_write_index;
      end
    end
  end

  a_shadow_room :
  assert property (list_write && !list_write_stash && !already_listed |-> free_entry >= 0);

  // A write is listed only when it fits, so no move of the batch goes unlisted
  a_list_room :
  assert property (list_write && !list_merge |-> list_count < 5'(MAX_WAVE));

  // Once the batch is doomed, nothing is read, moved, listed or stashed until its end
  a_doomed_quiet :
  assert property (doomed |-> !op_load && !list_write && !stash_write);

  a_doomed_idle :
  assert property (doomed |-> idle);

  a_doomed_aborted :
  assert property (doomed && batch_end |-> aborted);

  // The late clear after a publish must find the engine idle
  a_list_clear_late_idle :
  assert property (list_clear_late |-> idle && !list_write);

  a_move_source_unlocked :
  assert property (op_load && entry_move && move_source_valid |-> !source_locked);

  a_move_dest_unlocked :
  assert property (op_load && moving && move_data != '0 |-> !dest_locked);

  // Reset leaves no walk end behind, so the first walk starts clean
  a_reset_end_found :
  assert property (disable iff (1'b0) !rst_n |=> !end_found);

  // Repair judgement, redone here from the entries the engine read
  assign pair_high = repair_entry.side.half ? partner_entry.key : repair_entry.key;
  assign pair_low  = repair_entry.side.half ? repair_entry.key : partner_entry.key;

  ar_cuckoo_hash #(
      .INDEX_W(INDEX_W)
  ) u_pair_hash (
      .key  ({pair_high, pair_low[EM_SINGLE_LSB-1:0]}),
      .index(pair_hash)
  );

  assign pair_consistent = partner_round && partner_clean &&
      repair_entry.side.partner_table != repair_table &&
      partner_entry.side.valid && partner_entry.side.wide &&
      partner_entry.side.half != repair_entry.side.half &&
      partner_entry.side.key_class == repair_entry.side.key_class &&
      partner_entry.side.partner_table == repair_table &&
      partner_entry.side.partner_index == repair_index &&
      pair_low[EM_HALF_W-1:EM_SINGLE_LSB] == '0 &&
      pair_hash[repair_table] == repair_index[INDEX_W-1:0] &&
      pair_hash[repair_entry.side.partner_table] ==
      repair_entry.side.partner_index[INDEX_W-1:0];

  assign repair_readable = repair_clean && repair_entry.side.valid &&
      (!repair_entry.side.wide || pair_consistent);

  // A repair writes its own slot alone and never a stash entry
  a_repair_own_slot :
  assert property (list_write && repairing |->
                   !list_write_stash && list_write_table == repair_table &&
                   list_write_index == repair_index);

  // A clean, valid entry that passes the pair check is written back unchanged
  a_repair_keeps_readable :
  assert property (list_write && repairing && repair_readable |-> list_write_data == repair_entry);

  // Whatever is written is either the entry read or an empty slot
  a_repair_back_or_empty :
  assert property (list_write && repairing |->
                   list_write_data == repair_entry || list_write_data == '0);

  // A damaged named slot is cleared, because its contents cannot be trusted
  a_repair_clears_damaged :
  assert property (list_write && repairing && !repair_clean |-> list_write_data == '0);

endmodule

bind ar_cuckoo_insert ar_cuckoo_insert_chk #(
    .INDEX_W(INDEX_W)
) u_cuckoo_insert_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .op_valid         (op_valid),
    .op_ready         (op_ready),
    .op_lanes         (op_lanes),
    .op               (op),
    .op_load          (op_load),
    .move_addr        (op_d.addr),
    .move_data        (op_d.data[ar_pkg::EM_ENTRY_W-1:0]),
    .moving           (state_q == S_MOVE),
    .move_partner     (u_frontier.move_partner_q),
    .second_walk      (second_q),
    .first_end_addr   (ADDR_W'({u_frontier.end1_table_q, u_frontier.end1_index_q})),
    .idle             (state_q == S_IDLE),
    .kick_bound       (kick_bound),
    .emq_valid        (emq.valid),
    .emq_entry        (emq.entry),
    .emq_dbe          (emq.dbe),
    .stash_write      (stash.wr_en),
    .stash_index      (stash.wr_index),
    .stash_valid      (stash.valid),
    .move_source_valid(state_q == S_MOVE),
    .move_source_table(path_table),
    .move_source_index(path_index),
    .list_write       (pend_write),
    .list_write_stash (pend_write_stash),
    .list_write_table (pend_write_table),
    .list_write_index (pend_write_index),
    .list_clear       (pend_clear),
    .list_clear_late  (list_clear_late),
    .list_merge       (u_batch.u_pending.merge),
    .list_count       (pend_count),
    .doomed           (doomed_q),
    .batch_end        (req.batch_end),
    .aborted          (req.aborted),
    .flush            (state_q == S_FLUSH),
    .landed           (landed),
    .part_valid       (part_valid),
    .parts            (req.parts),
    .req_valid        (req.valid),
    .req_ready        (req.ready),
    .end_found        (end_found_q),
    .repairing        (state_q == S_APPLY && req_kind_q == ar_pkg::EMR_REPAIR),
    .list_write_data  (pend_write_entry),
    .repair_table     (req_table_q),
    .repair_index     (u_intake.msg_index),
    .repair_entry     (repair_entry),
    .repair_clean     (repair_clean),
    .partner_round    (u_intake.partner_round),
    .partner_clean    (u_intake.partner_clean_q),
    .partner_entry    (u_intake.partner_entry_q)
);
