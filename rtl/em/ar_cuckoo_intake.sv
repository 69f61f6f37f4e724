// Message side of the insert engine. We register the message with its kick-out
// bound, hash its key (or the walk member being issued) into its four slots, and
// evaluate the home read of those slots against the batch view. The stash lookup,
// the class check and the batch's counts for the completion record sit here too.
module ar_cuckoo_intake
  import ar_pkg::*;
#(
    parameter  int unsigned INDEX_W     = EM_LOG2,
    parameter  int unsigned SEQ_W       = 5,
    localparam int unsigned PATH_PTR_W  = $clog2(MAX_KICK),
    localparam int unsigned TABLE_IDX_W = $clog2(NUM_EM_TABLES)
) (
    input logic clk,
    input logic rst_n,

    // message handshake
    input logic                       take,
    input em_req_e                    kind,
    input logic      [     KEY_W-1:0] key,
    input logic                       wide,
    input logic      [EM_CLASS_W-1:0] key_class,
    input leaf_res_t                  result,
    input logic      [EM_TABLE_W-1:0] table_sel,
    input logic      [   EM_LOG2-1:0] addr,
    input logic      [EM_CLASS_W-1:0] limit_last,
    input em_limit_t                  limit,
    input logic      [           7:0] kick_bound,

    output em_req_e                    msg_kind,
    output logic      [     KEY_W-1:0] msg_key,
    output logic                       msg_wide,
    output logic      [EM_CLASS_W-1:0] msg_class,
    output leaf_res_t                  msg_result,
    output logic      [EM_TABLE_W-1:0] msg_table,
    output logic      [  PATH_PTR_W:0] msg_bound,

    // hashes and slots
    input  logic                                  hashing,
    input  logic [        KEY_W-1:0]              issue_key,
    input  logic                                  partner_phase,
    input  logic [NUM_EM_TABLES-1:0][EM_LOG2-1:0] partner_slots,
    output logic [NUM_EM_TABLES-1:0][EM_LOG2-1:0] hash_slots,
    output logic [NUM_EM_TABLES-1:0][EM_LOG2-1:0] home,

    // home read, evaluated in the batch view
    input  logic                          evaluate,
    input  em_entry_t [NUM_EM_TABLES-1:0] ret_entry,
    input  logic      [NUM_EM_TABLES-1:0] ret_dbe,
    input  logic      [NUM_EM_TABLES-1:0] home_listed,
    input  em_entry_t [NUM_EM_TABLES-1:0] home_entry,
    input  logic      [NUM_EM_TABLES-1:0] home_locked,
    output em_entry_t [NUM_EM_TABLES-1:0] effective,
    output em_entry_t [NUM_EM_TABLES-1:0] raw,
    output logic      [NUM_EM_TABLES-1:0] single,
    output logic      [NUM_EM_TABLES-1:0] pair,
    output logic      [NUM_EM_TABLES-1:0] movable,
    output logic      [              2:0] free_count,
    output logic      [  TABLE_IDX_W-1:0] first_free_table,
    output logic      [  TABLE_IDX_W-1:0] second_free_table,
    output logic      [NUM_EM_TABLES-1:0] lowest_free,
    output logic      [NUM_EM_TABLES-1:0] second_free,

    // repair of a double-width half and the check of its partner
    input  logic      partner_load,
    input  logic      pair_check,
    output logic      partner_wanted,
    output logic      partner_round,
    output em_entry_t repair_entry,
    output logic      repair_clean,
    output logic      repair_partner,
    output logic      repair_unjudged,

    // stash view
           ar_stash_if.insert                     stash,
    input  logic                                  stashing,
    input  logic                                  room_check,
    input  logic              [  STASH_DEPTH-1:0] list_stash,
    input  logic              [  STASH_DEPTH-1:0] stash_listed_bit,
    input  logic                                  publish,
    input  logic              [        SEQ_W-1:0] publish_seq,
    input  logic                                  landed,
    input  logic              [        SEQ_W-1:0] landed_seq,
    output logic                                  stash_match,
    output logic              [STASH_INDEX_W-1:0] stash_match_index,
    output logic                                  stash_match_listed,
    output logic                                  stash_free,
    output logic              [STASH_INDEX_W-1:0] stash_free_index,
    output logic              [  STASH_INDEX_W:0] stash_used,

    // outcomes and counts
    input  logic                  batch_end,
    input  logic                  aborted,
    input  logic                  outcome_ok,
    input  logic                  outcome_fail,
    input  logic                  outcome_delete,
    input  logic                  class_add,
    input  logic                  class_sub,
    input  logic [EM_CLASS_W-1:0] class_sub_class,
    input  logic                  dbe_now,
    input  logic                  alone_now,
    output logic                  class_full,
    output logic [           7:0] insert_ok_count,
    output logic [           7:0] insert_fail_count,
    output logic [           7:0] delete_count,
    output logic                  dbe_count,
    output logic                  alone_count,
    output logic                  em_insert_ok,
    output logic                  em_insert_fail,
    output logic                  em_delete
);

  logic [EM_LOG2-1:0] msg_index;
  logic [PATH_PTR_W:0] bound;
  logic [KEY_W-1:0] hash_key;
  logic [NUM_EM_TABLES-1:0][INDEX_W-1:0] hash_out;
  logic stash_write;
  logic [STASH_INDEX_W-1:0] stash_write_index;
  em_entry_t [NUM_EM_TABLES-1:0] home_effective;
  logic [NUM_EM_TABLES-1:0] home_single;
  logic [NUM_EM_TABLES-1:0] home_pair;
  logic [NUM_EM_TABLES-1:0] home_free;
  logic [NUM_EM_TABLES-1:0] home_movable;
  logic [NUM_EM_TABLES-1:0] free_q;
  logic [NUM_EM_TABLES-1:0] flagged;
  logic [EM_TABLE_W-1:0] partner_table;
  logic [EM_LOG2-1:0] partner_index;
  em_entry_t partner_entry_q;
  logic partner_clean_q;
  logic [EM_HALF_W-1:0] high_key;
  logic [EM_HALF_W-1:0] low_key;
  logic [KEY_W-1:0] pair_key;
  logic pair_good;

  // The kick-out bound counts moved entries, halves included, and the path holds at most MAX_KICK.
  // It is taken with the message, so that a write of the bound during a double-width key's two
  // walks cannot leave the second walk a negative share.
  assign bound = kick_bound > 8'(MAX_KICK) ? (PATH_PTR_W + 1)'(MAX_KICK) :
      (PATH_PTR_W + 1)'(kick_bound);

  // Message registers
  always_ff @(posedge clk) begin
    if (take) begin
      msg_kind   <= kind;
      msg_wide   <= wide;
      msg_class  <= key_class;
      msg_result <= result;
      msg_table  <= table_sel;
      msg_index  <= EM_LOG2'(addr[INDEX_W-1:0]);
      msg_bound  <= bound;
      // A single-width key is its top 160 bits
      msg_key    <= wide ? key : {key[KEY_W-1-:EM_HALF_W], EM_SINGLE_LSB'(0)};
    end
  end

  // Hashes of the message key, of a repaired pair, or of the walk member being issued
  assign hash_key = hashing ? msg_key : pair_check ? pair_key : issue_key;

  ar_cuckoo_hash #(
      .INDEX_W(INDEX_W)
  ) u_hash (
      .key  (hash_key),
      .index(hash_out)
  );

  for (genvar t = 0; t < NUM_EM_TABLES; t++) begin : g_hash_slot
    assign hash_slots[t] = partner_phase ? partner_slots[t] : EM_LOG2'(hash_out[t]);
  end

  // Key slots. The partner read of a repair reads the partner's slot in its own table.
  always_ff @(posedge clk) begin
    if (hashing) begin
      for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
        home[t] <= msg_kind == EMR_REPAIR ? msg_index : hash_slots[t];
      end
    end else if (partner_load) begin
      home[partner_table] <= partner_index;
    end
  end

  // The list and the locks answer for the key's own slots from registers.
  // Nothing is listed or locked between the hash and the decision, and lock
  // releases are applied before the register, so the answer is current.
  ar_cuckoo_home u_home (
      .key         (msg_key),
      .wide        (msg_wide),
      .key_class   (msg_class),
      .index       (home),
      .entry       (ret_entry),
      .dbe         (ret_dbe),
      .listed      (home_listed),
      .listed_entry(home_entry),
      .locked      (home_locked),
      .effective   (home_effective),
      .single_match(home_single),
      .pair_match  (home_pair),
      .free        (home_free),
      .movable     (home_movable)
  );

  always_ff @(posedge clk) begin
    if (evaluate) begin
      effective <= home_effective;
      raw       <= ret_entry;
      single    <= home_single;
      pair      <= home_pair;
      free_q    <= home_free;
      movable   <= home_movable;
    end
  end

  // Repair. A slot that the batch lists is judged by its listed word, which
  // carries no error.
  assign flagged = ret_dbe & ~home_listed;
  assign partner_table = repair_entry.side.partner_table;
  assign partner_index = EM_LOG2'(repair_entry.side.partner_index[INDEX_W-1:0]);

  assign partner_wanted = msg_kind == EMR_REPAIR && !partner_round && !flagged[msg_table] &&
      home_effective[msg_table].side.valid && home_effective[msg_table].side.wide &&
      home_effective[msg_table].side.partner_table != msg_table;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      partner_round   <= 1'b0;
      repair_partner  <= 1'b0;
      repair_unjudged <= 1'b0;
    end else if (hashing) begin
      partner_round   <= 1'b0;
      repair_partner  <= 1'b0;
      repair_unjudged <= 1'b0;
    end else begin
      if (partner_load) partner_round <= 1'b1;
      if (pair_check) begin
        repair_partner  <= pair_good;
        repair_unjudged <= !partner_clean_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (evaluate && !partner_round) begin
      repair_entry <= home_effective[msg_table];
      repair_clean <= !flagged[msg_table];
    end
    if (evaluate && partner_round) begin
      partner_entry_q <= home_effective[partner_table];
      partner_clean_q <= !flagged[partner_table];
    end
  end

  // The partner must name the repaired slot back, and both halves must sit at
  // the slots that their joined key hashes to
  assign high_key = repair_entry.side.half ? partner_entry_q.key : repair_entry.key;
  assign low_key = repair_entry.side.half ? repair_entry.key : partner_entry_q.key;
  assign pair_key = {high_key, low_key[EM_SINGLE_LSB-1:0]};

  assign pair_good = partner_clean_q && partner_entry_q.side.valid &&
      partner_entry_q.side.wide && partner_entry_q.side.half != repair_entry.side.half &&
      partner_entry_q.side.key_class == repair_entry.side.key_class &&
      partner_entry_q.side.partner_table == msg_table &&
      partner_entry_q.side.partner_index == msg_index &&
      low_key[EM_HALF_W-1:EM_SINGLE_LSB] == '0 &&
      hash_out[msg_table] == msg_index[INDEX_W-1:0] &&
      hash_out[partner_table] == partner_index[INDEX_W-1:0];

  // Free slots, lowest table first
  always_comb begin
    free_count = '0;
    first_free_table = '0;
    second_free_table = '0;
    for (int t = NUM_EM_TABLES - 1; t >= 0; t--) begin
      free_count += 3'(free_q[t]);
      if (free_q[t]) begin
        second_free_table = first_free_table;
        first_free_table  = TABLE_IDX_W'(t);
      end
    end
    lowest_free = '0;
    second_free = '0;
    lowest_free[first_free_table] = free_count != '0;
    second_free[second_free_table] = free_count > 3'd1;
  end

  // Stash view
  ar_cuckoo_stash #(
      .SEQ_W(SEQ_W)
  ) u_stash (
      .clk         (clk),
      .rst_n       (rst_n),
      .lane_valid  (stash.valid),
      .entry       (stash.entry),
      .listed      (list_stash),
      .listed_bit  (stash_listed_bit),
      .publish     (publish),
      .publish_seq (publish_seq),
      .landed      (landed),
      .landed_seq  (landed_seq),
      .lookup      (hashing),
      .lookup_key  (msg_key),
      .lookup_wide (msg_wide),
      .lookup_class(msg_class),
      .match       (stash_match),
      .match_index (stash_match_index),
      .match_listed(stash_match_listed),
      .free_hold   (room_check),
      .free        (stash_free),
      .free_index  (stash_free_index),
      .used        (stash_used)
  );

  // Stash data, written only into an entry that neither lane holds
  assign stash_write = stashing && (stash_free || (stash_match && stash_match_listed));
  assign stash_write_index = (stash_match && stash_match_listed) ? stash_match_index :
      stash_free_index;

  always_comb begin
    stash.wr_en = stash_write;
    stash.wr_index = stash_write_index;
    stash.wr_entry = '0;
    stash.wr_entry.key = msg_key;
    stash.wr_entry.wide = msg_wide;
    stash.wr_entry.key_class = msg_class;
    stash.wr_entry.result = msg_result;
  end

  ar_cuckoo_counts u_counts (
      .clk              (clk),
      .rst_n            (rst_n),
      .limit_write      (take && kind == EMR_LIMIT),
      .limit_first      (addr[EM_CLASS_W-1:0]),
      .limit_last       (limit_last),
      .limit            (limit),
      .key_class        (msg_class),
      .class_full       (class_full),
      .batch_end        (batch_end),
      .aborted          (aborted),
      .outcome_ok       (outcome_ok),
      .outcome_fail     (outcome_fail),
      .outcome_delete   (outcome_delete),
      .class_add        (class_add),
      .class_sub        (class_sub),
      .class_sub_class  (class_sub_class),
      .dbe_now          (dbe_now),
      .alone_now        (alone_now),
      .insert_ok_count  (insert_ok_count),
      .insert_fail_count(insert_fail_count),
      .delete_count     (delete_count),
      .dbe_count        (dbe_count),
      .alone_count      (alone_count),
      .em_insert_ok     (em_insert_ok),
      .em_insert_fail   (em_insert_fail),
      .em_delete        (em_delete)
  );

endmodule
