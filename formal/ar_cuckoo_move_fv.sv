// Insert engine proof harness: one watched slot, free messages and
// backpressure, and quad reads answered with free entries or from a filled
// table model
module ar_cuckoo_move_fv
  import ar_pkg::*;
  import ar_upd_pkg::*;
#(
    parameter  int unsigned TABLE_SHIFT = 10,
    // Small-size knobs: significant key bits, largest kick-out bound, double-width keys
    parameter  int unsigned KEY_BITS    = KEY_W,
    parameter  int unsigned KICK_MAX    = 255,
    parameter  bit          WIDE_KEYS   = 1'b1,
    // Lanes without key traffic: every operation is taken at once and every
    // quad read is answered in the next cycle
    parameter  bit          IDLE_LANES  = 1'b0,
    // Quad reads answered from a table model that starts filled with a free
    // but consistent content, and an empty stash
    parameter  bit          FILLED      = 1'b0,
    // Covers of a run: 1 for the listing and the completed single-width move,
    // 2 for the walk of two moves and the replace, and 3 for both moves
    parameter  int unsigned COVERS      = 1,
    localparam int unsigned INDEX_W     = scaled_log2(EM_LOG2, TABLE_SHIFT),
    localparam int unsigned SLOTS       = 1 << INDEX_W,
    // Key bits kept by the table model, and the width of one of its slots
    localparam int unsigned FILL_KEY_W  = KEY_BITS < 8 ? KEY_BITS : 8,
    localparam int unsigned FILL_KEYS   = 1 << FILL_KEY_W,
    localparam int unsigned FILL_W      = $bits(leaf_res_t) + INDEX_W + EM_TABLE_W + 3
        + EM_CLASS_W + FILL_KEY_W,
    localparam int unsigned READS_MAX   = 4,
    localparam int unsigned READS_W     = $clog2(READS_MAX + 1),
    localparam int unsigned SHADOWS     = 2
) (
    input logic clk,

    input logic                                           req_valid,
    input logic      [        KEY_W-1:0]                  req_key,
    input logic                                           req_wide,
    input logic      [   EM_CLASS_W-1:0]                  req_class,
    input leaf_res_t                                      req_result,
    input logic      [   EM_TABLE_W-1:0]                  req_table,
    input logic      [      EM_LOG2-1:0]                  req_addr,
    input logic      [   EM_CLASS_W-1:0]                  req_limit_last,
    input em_limit_t                                      req_limit,
    input logic      [              7:0]                  kick_bound,
    input logic                                           op_ready,
    input logic                                           emq_return,
    input em_entry_t [NUM_EM_TABLES-1:0]                  emq_entry,
    input logic      [NUM_EM_TABLES-1:0]                  emq_dbe,
    input logic      [    NUM_LANES-1:0][STASH_DEPTH-1:0] stash_valid,
    input logic      [   EM_TABLE_W-1:0]                  pick_table,
    input logic      [      INDEX_W-1:0]                  pick_index,
    input em_entry_t                                      pick_content,
    input logic      [   EM_TABLE_W-1:0]                  pick_other_table,
    input logic      [      INDEX_W-1:0]                  pick_other_index,
    input em_entry_t                                      pick_other_content,
    input logic      [NUM_EM_TABLES*SLOTS*FILL_W-1:0]     fill_slots,
    input logic      [NUM_EM_TABLES*FILL_KEYS*INDEX_W-1:0] fill_hash
);

  // Reset in the first cycle only
  logic first = 1'b1;
  logic checking = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    first <= 1'b0;
    checking <= first || checking;
  end

  assign rst_n = !first;

  // Shadowed slots and what the lanes hold in them. Slot 0 is the watched
  // slot and slot 1 is where its entry is copied to.
  logic [SHADOWS-1:0][EM_TABLE_W-1:0] shadow_table_q;
  logic [SHADOWS-1:0][INDEX_W-1:0] shadow_index_q;
  em_entry_t [SHADOWS-1:0] shadow_q;
  logic [EM_TABLE_W-1:0] watched_table;
  logic [INDEX_W-1:0] watched_index;
  em_entry_t content_q;

  assign watched_table = shadow_table_q[0];
  assign watched_index = shadow_index_q[0];
  assign content_q = shadow_q[0];

  // A slot of the table model keeps the key and index bits that the small
  // sizes leave. Every slot write must fit (f_write_fits), so nothing is lost.
  typedef struct packed {
    leaf_res_t             result;
    logic [INDEX_W-1:0]    partner_index;
    logic [EM_TABLE_W-1:0] partner_table;
    logic                  half;
    logic                  wide;
    logic [EM_CLASS_W-1:0] key_class;
    logic                  valid;
    logic [FILL_KEY_W-1:0] key;
  } slot_t;

  function automatic em_entry_t widen(slot_t slot);
    widen = '0;
    widen.key = EM_HALF_W'(slot.key);
    widen.side.valid = slot.valid;
    widen.side.key_class = slot.key_class;
    widen.side.wide = slot.wide;
    widen.side.half = slot.half;
    widen.side.partner_table = slot.partner_table;
    widen.side.partner_index = EM_LOG2'(slot.partner_index);
    widen.side.result = slot.result;
  endfunction

  function automatic slot_t shrink(em_entry_t entry);
    shrink.key = entry.key[FILL_KEY_W-1:0];
    shrink.valid = entry.side.valid;
    shrink.key_class = entry.side.key_class;
    shrink.wide = entry.side.wide;
    shrink.half = entry.side.half;
    shrink.partner_table = entry.side.partner_table;
    shrink.partner_index = entry.side.partner_index[INDEX_W-1:0];
    shrink.result = entry.side.result;
  endfunction

  if (FILLED && (WIDE_KEYS || KEY_BITS > FILL_KEY_W)) begin : g_filled_sizes
    $error("the table model takes single-width messages of at most 8 key bits");
  end

  // Design under test
  ar_em_req_if req ();
  ar_emq_if emq ();
  ar_stash_if stash ();

  logic op_valid;
  logic lanes_ready;
  logic [NUM_LANES-1:0] op_lanes;
  op_t op;

  logic part_valid;
  logic [PART_W-1:0] part_index;
  table_e part_table;
  logic [ADDR_W-1:0] part_addr;
  logic [NODE_W-1:0] part_data;
  logic [STAGE_W-1:0] part_stage;
  logic [7:0] insert_ok_count;
  logic [7:0] insert_fail_count;
  logic [7:0] delete_count;
  logic dbe_count;
  logic em_insert_ok;
  logic em_insert_fail;
  logic em_delete;
  logic [STASH_INDEX_W:0] stash_used;
  logic unused_outputs;

  assign unused_outputs = ^{part_valid, part_index, part_table, part_addr, part_data, part_stage,
      insert_ok_count, insert_fail_count, delete_count, dbe_count, em_insert_ok, em_insert_fail,
      em_delete, stash_used, req.idle, req.parts, req.overflow, stash.wr_en, stash.wr_index,
      stash.wr_entry};

  // Message sizes
  a_key_small :
  assume property (@(posedge clk) KEY_BITS >= EM_HALF_W
      || (req_key >> (EM_SINGLE_LSB + KEY_BITS)) == '0);

  a_kick_small :
  assume property (@(posedge clk) kick_bound <= 8'(KICK_MAX));

  a_wide_keys :
  assume property (@(posedge clk) WIDE_KEYS || !req_wide);

  // Inserts only, in one batch that never ends
  assign req.valid = req_valid;
  assign req.kind = EMR_INSERT;
  assign req.key = req_key;
  assign req.wide = req_wide;
  assign req.key_class = req_class;
  assign req.result = req_result;
  assign req.table_sel = req_table;
  assign req.addr = req_addr;
  assign req.limit_last = req_limit_last;
  assign req.limit = req_limit;
  assign req.flush = 1'b0;
  assign req.batch_end = 1'b0;
  assign req.aborted = 1'b0;

  assign lanes_ready = IDLE_LANES || op_ready;

  ar_cuckoo_insert #(
      .TABLE_SHIFT(TABLE_SHIFT)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .req              (req),
      .kick_bound       (kick_bound),
      .op_valid         (op_valid),
      .op_ready         (lanes_ready),
      .op_lanes         (op_lanes),
      .op               (op),
      .emq              (emq),
      .stash            (stash),
      .part_valid       (part_valid),
      .part_index       (part_index),
      .part_table       (part_table),
      .part_addr        (part_addr),
      .part_data        (part_data),
      .part_stage       (part_stage),
      .landed           (1'b0),
      .insert_ok_count  (insert_ok_count),
      .insert_fail_count(insert_fail_count),
      .delete_count     (delete_count),
      .dbe_count        (dbe_count),
      .em_insert_ok     (em_insert_ok),
      .em_insert_fail   (em_insert_fail),
      .em_delete        (em_delete),
      .stash_used       (stash_used)
  );

  // Operations as the lanes perform them, in acceptance order
  logic op_accept;
  logic slot_write;
  logic [SHADOWS-1:0] shadow_write;
  logic watched_write;
  logic quad_read;
  logic [SHADOWS-1:0] shadow_read;
  em_entry_t write_entry;

  assign op_accept   = rst_n && op_valid && lanes_ready;
  assign write_entry = em_entry_t'(op.data[EM_ENTRY_W-1:0]);
  assign slot_write  = op_accept && op.kind == OP_WRITE && op.table_id == TBL_EM;
  assign quad_read   = op_accept && op.kind == OP_EMQUAD;

  for (genvar slot = 0; slot < SHADOWS; slot++) begin : g_shadow_op
    assign shadow_write[slot] = slot_write && op.addr[EM_LOG2+:EM_TABLE_W] == shadow_table_q[slot]
        && op.addr[INDEX_W-1:0] == shadow_index_q[slot];
    assign shadow_read[slot] = op.data[HASH_W*shadow_table_q[slot]+:HASH_W]
        == HASH_W'(shadow_index_q[slot]);
  end

  assign watched_write = shadow_write[0];

  always_ff @(posedge clk) begin
    if (first) begin
      shadow_table_q <= {pick_other_table, pick_table};
      shadow_index_q <= {pick_other_index, pick_index};
      shadow_q <= {pick_other_content, pick_content};
    end else begin
      for (int slot = 0; slot < SHADOWS; slot++) begin
        if (shadow_write[slot]) shadow_q[slot] <= write_entry;
      end
    end
  end

  a_shadow_distinct :
  assume property (@(posedge clk) shadow_table_q[0] != shadow_table_q[1]
      || shadow_index_q[0] != shadow_index_q[1]);

  // Table model. It is loaded in the first cycle with a free content that
  // keeps the table's invariants, and takes every slot write as the lanes
  // perform it. The hashes are a free function of the key's low bits, the
  // same in every cycle, and a valid entry sits at its key's slot.
  slot_t [NUM_EM_TABLES-1:0][SLOTS-1:0] fill;
  logic [NUM_EM_TABLES-1:0][FILL_KEYS-1:0][INDEX_W-1:0] fill_index;
  slot_t [NUM_EM_TABLES-1:0][SLOTS-1:0] table_q;
  logic [NUM_EM_TABLES-1:0][FILL_KEYS-1:0][INDEX_W-1:0] hash_q;
  slot_t [NUM_EM_TABLES-1:0] table_answer;

  assign fill = fill_slots;
  assign fill_index = fill_hash;

  always_ff @(posedge clk) begin
    if (first) begin
      table_q <= fill;
      hash_q  <= fill_index;
    end else if (slot_write) begin
      table_q[op.addr[EM_LOG2+:EM_TABLE_W]][op.addr[INDEX_W-1:0]] <= shrink(write_entry);
    end
  end

  for (genvar t = 0; t < NUM_EM_TABLES; t++) begin : g_answer
    assign table_answer[t] = table_q[t][op.data[HASH_W*t+:INDEX_W]];
  end

  if (FILLED) begin : g_filled
    for (genvar t = 0; t < NUM_EM_TABLES; t++) begin : g_hash
      a_hash :
      assume property (@(posedge clk) first || u_dut.u_intake.hash_out[t]
          == hash_q[t][u_dut.u_intake.hash_key[EM_SINGLE_LSB+:FILL_KEY_W]]);
    end

    // Invariants of the first content
    for (genvar t = 0; t < NUM_EM_TABLES; t++) begin : g_fill_table
      for (genvar i = 0; i < SLOTS; i++) begin : g_fill_slot
        slot_t entry;
        slot_t partner;
        logic [FILL_KEY_W-1:0] high_key;
        logic pair_good;
        logic [NUM_EM_TABLES-1:0] twin;

        assign entry = fill[t][i];
        assign partner = fill[entry.partner_table][entry.partner_index];
        assign high_key = entry.wide && entry.half ? partner.key : entry.key;

        // A half's partner names it back, with the same class and the other half
        assign pair_good = entry.partner_table != EM_TABLE_W'(t) && partner.valid
            && partner.wide && partner.half != entry.half
            && partner.key_class == entry.key_class
            && partner.partner_table == EM_TABLE_W'(t) && partner.partner_index == INDEX_W'(i);

        // The same key in another table: a single, or a pair found at its half 0
        for (genvar u = 0; u < NUM_EM_TABLES; u++) begin : g_twin
          slot_t other;
          slot_t other_partner;

          assign other = fill[u][fill_index[u][entry.key]];
          assign other_partner = fill[other.partner_table][other.partner_index];
          assign twin[u] = u != t && other.valid && other.wide == entry.wide
              && (!other.wide || !other.half) && other.key_class == entry.key_class
              && other.key == entry.key && (!entry.wide || other_partner.key == partner.key);
        end

        a_fill_placed :
        assume property (@(posedge clk) !first || !entry.valid
            || (fill_index[t][high_key] == INDEX_W'(i) && (!entry.wide || pair_good)));

        a_fill_unique :
        assume property (@(posedge clk) !first || !entry.valid || (entry.wide && entry.half)
            || twin == '0);
      end
    end

    // The shadowed slots start as the table does
    a_fill_shadow :
    assume property (@(posedge clk) !first
        || (pick_content == widen(fill[pick_table][pick_index])
        && pick_other_content == widen(fill[pick_other_table][pick_other_index])));

    // Nothing is stashed after reset, and only the engine's own stash writes
    // are kept, with the bits that single-width keys of this size use
    logic [STASH_DEPTH-1:0][FILL_KEY_W-1:0] stash_key_q;
    logic [STASH_DEPTH-1:0][EM_CLASS_W-1:0] stash_class_q;

    always_ff @(posedge clk) begin
      if (stash.wr_en) begin
        stash_key_q[stash.wr_index] <= stash.wr_entry.key[EM_SINGLE_LSB+:FILL_KEY_W];
        stash_class_q[stash.wr_index] <= stash.wr_entry.key_class;
      end
    end

    assign stash.valid = '0;
    for (genvar index = 0; index < STASH_DEPTH; index++) begin : g_stash
      assign stash.entry[index] = '{
          result: '0,
          key_class: stash_class_q[index],
          wide: 1'b0,
          key: KEY_W'(stash_key_q[index]) << EM_SINGLE_LSB
      };
    end

    // The table model keeps every write whole
    f_write_fits :
    assert property (@(posedge clk) !checking || !slot_write
        || ((write_entry.key >> FILL_KEY_W) == '0
        && (write_entry.side.partner_index >> INDEX_W) == '0));
  end else begin : g_free_reads
    assign stash.valid = stash_valid;
    for (genvar index = 0; index < STASH_DEPTH; index++) begin : g_stash
      assign stash.entry[index] = '0;
    end
  end

  // Quad reads answer in order with the slots as they were when the read was
  // accepted. Without the table model only the shadowed slots are kept, and
  // every other slot reads as a free entry.
  logic [READS_W-1:0] reads_q;
  logic [READS_MAX-1:0][SHADOWS-1:0] read_hit_q;
  em_entry_t [READS_MAX-1:0][SHADOWS-1:0] read_content_q;
  logic [READS_W-1:0] reads_kept;
  slot_t [READS_MAX-1:0][NUM_EM_TABLES-1:0] answer_q;

  assign emq.valid  = rst_n && (IDLE_LANES || emq_return) && reads_q != '0;
  assign reads_kept = reads_q - READS_W'(emq.valid);

  always_comb begin
    emq.entry = emq_entry;
    emq.dbe   = emq_dbe;
    if (FILLED) begin
      for (int t = 0; t < NUM_EM_TABLES; t++) emq.entry[t] = widen(answer_q[0][t]);
    end else begin
      for (int slot = 0; slot < SHADOWS; slot++) begin
        if (read_hit_q[0][slot]) emq.entry[shadow_table_q[slot]] = read_content_q[0][slot];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_q <= '0;
    end else begin
      reads_q <= reads_kept + READS_W'(quad_read);
    end
    for (int index = 0; index < READS_MAX; index++) begin
      if (quad_read && READS_W'(index) == reads_kept) begin
        read_hit_q[index] <= shadow_read;
        read_content_q[index] <= shadow_q;
        answer_q[index] <= table_answer;
      end else if (emq.valid && index + 1 < READS_MAX) begin
        read_hit_q[index] <= read_hit_q[index+1];
        read_content_q[index] <= read_content_q[index+1];
        answer_q[index] <= answer_q[index+1];
      end
    end
  end

  a_reads_room :
  assume property (@(posedge clk) !quad_read || reads_q < READS_W'(READS_MAX));

  // Copy of the watched entry and the watched slot's lock. The solver picks
  // the second shadowed slot, so we let the first copy land only there; a
  // copy to any other slot is the same trace with the other pick.
  logic copy_write;
  logic copy_elsewhere;
  logic copied_q;
  logic copied_now;
  logic copy_waiting;
  logic locked_q;
  logic watched_listing;

  assign copy_elsewhere = slot_write && !watched_write && content_q.side.valid
      && write_entry == content_q;
  assign copy_write = copy_elsewhere && shadow_write[1];
  assign copied_now = copied_q || copy_write;

  a_copy_at_pick :
  assume property (@(posedge clk) !copy_elsewhere || copied_q || shadow_write[1]);

  // The copy can still wait in the operation register while the publish is
  // listed. The commit that sends the publish starts only on req.idle, which
  // needs that register empty (f_idle_drained).
  assign copy_waiting = op_valid && op.kind == OP_WRITE && op.table_id == TBL_EM
      && (op.addr[EM_LOG2+:EM_TABLE_W] != watched_table || op.addr[INDEX_W-1:0] != watched_index)
      && write_entry == content_q;

  assign watched_listing = u_dut.pend_write && !u_dut.pend_write_stash
      && u_dut.pend_write_table == watched_table
      && u_dut.pend_write_index == EM_LOG2'(watched_index);

  // The partner of a moved half is rewritten in place with a link to the
  // half's new slot, which keeps its key present through the new pair
  logic relink_write;
  logic relink_only;
  logic relinked_q;

  assign relink_write = slot_write && content_q.side.wide
      && op.addr[EM_LOG2+:EM_TABLE_W] == content_q.side.partner_table
      && op.addr[EM_LOG2-1:0] == content_q.side.partner_index
      && write_entry.side.partner_table == shadow_table_q[1]
      && write_entry.side.partner_index == EM_LOG2'(shadow_index_q[1]);

  assign relink_only = write_entry.key == content_q.key
      && write_entry.side.valid && write_entry.side.wide && content_q.side.wide
      && write_entry.side.half == content_q.side.half
      && write_entry.side.key_class == content_q.side.key_class
      && write_entry.side.result == content_q.side.result;

  always_ff @(posedge clk) begin
    if (first) begin
      copied_q <= 1'b0;
      locked_q <= 1'b0;
      relinked_q <= 1'b0;
    end else begin
      if (relink_write && copied_now) relinked_q <= 1'b1;
      if (watched_write && write_entry != content_q) copied_q <= 1'b0;
      else if (copy_write) copied_q <= 1'b1;
      else if (shadow_write[1] && write_entry != content_q) copied_q <= 1'b0;
      if (watched_listing) locked_q <= 1'b1;
    end
  end

  // An entry is written at its new slot before its old slot is overwritten
  f_move_before_break :
  assert property (@(posedge clk) !checking || !watched_write || !content_q.side.valid
      || write_entry == content_q || copied_now || relink_only);

  // A publish into a slot that holds another key waits for that key's copy
  f_move_one_owner :
  assert property (@(posedge clk) !checking || !watched_listing
      || !u_dut.pend_write_entry.side.valid || !content_q.side.valid
      || u_dut.pend_write_entry.key == content_q.key || copied_now || copy_waiting);

  f_idle_drained :
  assert property (@(posedge clk) !checking || !req.idle || !op_valid);

  // A locked slot is neither written nor copied elsewhere
  f_move_locked_kept :
  assert property (@(posedge clk) !checking || !locked_q || !watched_write);

  // Without aborts every slot write of an insert is a move, and the path
  // names the slot it moves from. Checked where the move is loaded, because
  // the move that empties a slot may still wait when its publish is listed.
  f_move_locked_unmoved :
  assert property (@(posedge clk) !checking || !locked_q || !u_dut.op_load
      || u_dut.op_d.kind != OP_WRITE || u_dut.path_table != watched_table
      || u_dut.path_index != EM_LOG2'(watched_index));

  // Reachability
  if (COVERS != 2) begin : g_cover_move
    c_move_publish :
    cover property (@(posedge clk) checking && watched_listing
        && u_dut.pend_write_entry.side.valid && content_q.side.valid
        && u_dut.pend_write_entry.key != content_q.key);

    // A whole move: the watched slot is listed and its entry has been
    // accepted at the other shadowed slot. The copy can be accepted after the
    // listing, so both are sticky here.
    c_move_complete :
    cover property (@(posedge clk) checking && locked_q && copied_q && content_q.side.valid);
  end else begin : g_cover_replace
    // A move of a path of two entries
    c_move_two :
    cover property (@(posedge clk) checking && slot_write
        && u_dut.u_frontier.u_path.length_q == 2);

    // The watched entry, already copied, is replaced by the next move. A
    // partner relink rewrites its slot too, so it is left out here.
    c_move_replace :
    cover property (@(posedge clk) checking && watched_write && content_q.side.valid
        && write_entry != content_q && !relink_only && copied_now);
  end

  // The same for a double-width half, whose partner has also been relinked
  // to the new slot
  if (COVERS == 3) begin : g_cover_half
    c_move_half :
    cover property (@(posedge clk) checking && locked_q && copied_q && relinked_q
        && content_q.side.valid && content_q.side.wide);
  end

  f_inv_reset :
  assert property (@(posedge clk) !(checking && first));

endmodule
