// Decides what one message writes into the pending list, from its four
// slots as the batch sees them, and reports the outcome. A walk or a stash
// entry adds its writes when it ends. The outcome of a decision is reported
// only once the engine has confirmed that its writes fit in the list.
module ar_cuckoo_plan
  import ar_pkg::*;
#(
    localparam int unsigned TABLE_IDX_W  = $clog2(NUM_EM_TABLES),
    localparam int unsigned PLAN_STASH   = 2,
    localparam int unsigned PLAN_PTR_W   = $clog2(NUM_EM_TABLES + PLAN_STASH),
    localparam int unsigned LIST_COUNT_W = $clog2(MAX_WAVE) + 1
) (
    input logic clk,
    input logic rst_n,

    // steps of the main sequence
    input logic decide,
    input logic confirm,
    input logic publish,
    input logic stashing,

    // message
    input em_req_e                    msg_kind,
    input logic      [     KEY_W-1:0] msg_key,
    input logic                       msg_wide,
    input logic      [EM_CLASS_W-1:0] msg_class,
    input leaf_res_t                  msg_result,
    input logic      [EM_TABLE_W-1:0] msg_table,
    input logic                       class_full,

    // the message's slots
    input logic      [NUM_EM_TABLES-1:0][EM_LOG2-1:0] home,
    input em_entry_t [NUM_EM_TABLES-1:0]              effective,
    input logic      [NUM_EM_TABLES-1:0]              single,
    input logic      [NUM_EM_TABLES-1:0]              pair,
    input logic      [              2:0]              free_count,
    input logic      [  TABLE_IDX_W-1:0]              first_free_table,
    input logic      [  TABLE_IDX_W-1:0]              second_free_table,
    input logic      [NUM_EM_TABLES-1:0]              lowest_free,
    input logic      [NUM_EM_TABLES-1:0]              second_free,

    // end of a walk, and a double-width key's second slot: free, or where a second walk began
    input logic [EM_TABLE_W-1:0] path_table,
    input logic [   EM_LOG2-1:0] path_index,
    input logic                  reserved_valid,
    input logic [EM_TABLE_W-1:0] reserved_table,
    input logic                  reserved_abort,

    // repaired slot in the batch view, and what its partner read showed
    input em_entry_t repair_entry,
    input logic      repair_clean,
    input logic      repair_partner,
    input logic      repair_unjudged,

    // stash
    input logic                     stash_match,
    input logic [STASH_INDEX_W-1:0] stash_match_index,
    input logic                     stash_match_listed,
    input logic                     stash_free,
    input logic [STASH_INDEX_W-1:0] stash_free_index,

    // list writes of the plan, one slot after the other
    input  logic      [PLAN_PTR_W-1:0] apply_ptr,
    output logic                       apply_write,
    output logic                       apply_stash,
    output logic      [EM_TABLE_W-1:0] apply_table,
    output logic      [   EM_LOG2-1:0] apply_index,
    output em_entry_t                  apply_entry,
    output logic                       apply_abort,

    output logic                  outcome_ok,
    output logic                  outcome_fail,
    output logic                  outcome_delete,
    output logic                  class_add,
    output logic                  class_sub,
    output logic [EM_CLASS_W-1:0] class_sub_class,
    output logic                  repair_alone,

    // list room for the writes of a decision, a walk or a stash entry
    input  logic                     room_move,
    input  logic                     room_stash,
    input  logic [   EM_TABLE_W-1:0] start_table,
    input  logic [NUM_EM_TABLES-1:0] home_listed,
    input  logic [ LIST_COUNT_W-1:0] list_count,
    output logic                     room_fit
);

  logic      [NUM_EM_TABLES-1:0]                    plan_valid_q;
  logic      [NUM_EM_TABLES-1:0][      EM_LOG2-1:0] plan_index_q;
  em_entry_t [NUM_EM_TABLES-1:0]                    plan_entry_q;
  logic      [NUM_EM_TABLES-1:0]                    plan_abort_q;
  logic      [   PLAN_STASH-1:0]                    plan_stash_valid_q;
  logic      [   PLAN_STASH-1:0][STASH_INDEX_W-1:0] plan_stash_index_q;
  logic      [   PLAN_STASH-1:0]                    plan_stash_bit_q;
  logic                                             repair_keep;
  logic                                             repair_orphan;

  // Entries for a new key
  function automatic em_entry_t new_half(
      logic [KEY_W-1:0] key, logic wide, logic high, logic [EM_CLASS_W-1:0] key_class,
      leaf_res_t result, logic [EM_TABLE_W-1:0] partner_table, logic [EM_LOG2-1:0] partner_index);
    new_half = '0;
    new_half.key = high ? key[KEY_W-1-:EM_HALF_W] : EM_HALF_W'(key[EM_SINGLE_LSB-1:0]);
    new_half.side.valid = 1'b1;
    new_half.side.key_class = key_class;
    new_half.side.result = result;
    if (wide) begin
      new_half.side.wide = 1'b1;
      new_half.side.half = !high;
      new_half.side.partner_table = partner_table;
      new_half.side.partner_index = partner_index;
    end
  endfunction

  function automatic em_entry_t with_result(em_entry_t entry, leaf_res_t result);
    with_result = entry;
    with_result.side.result = result;
  endfunction

  // Repair outcome. A half whose partner read is uncorrectable cannot be
  // judged, so it is kept until software has repaired the partner.
  assign repair_keep = repair_clean && repair_entry.side.valid &&
      (!repair_entry.side.wide || repair_partner || repair_unjudged);
  assign repair_orphan = repair_clean && repair_entry.side.valid && !repair_keep;

  // Planned list writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_valid_q <= '0;
      plan_stash_valid_q <= '0;
    end else begin
      case (1'b1)
        decide: begin
          plan_valid_q <= '0;
          plan_stash_valid_q <= '0;
          plan_index_q <= home;
          plan_abort_q <= '0;
          case (msg_kind)
            EMR_INSERT: begin
              if (single != '0) begin
                plan_valid_q <= single;
                for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
                  plan_entry_q[t] <= with_result(effective[t], msg_result);
                end
              end else if (pair != '0) begin
                for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
                  if (pair[t]) begin
                    plan_valid_q[t] <= 1'b1;
                    plan_valid_q[effective[t].side.partner_table] <= 1'b1;
                    plan_entry_q[t] <= with_result(effective[t], msg_result);
                    plan_entry_q[effective[t].side.partner_table] <= with_result(
                        effective[effective[t].side.partner_table], msg_result
                    );
                  end
                end
              end else if (!stash_match && !class_full) begin
                if (!msg_wide && free_count != '0) begin
                  plan_valid_q <= lowest_free;
                  plan_entry_q[first_free_table] <= new_half(
                      msg_key, 1'b0, 1'b1, msg_class, msg_result, '0, '0
                  );
                end else if (msg_wide && free_count > 3'd1) begin
                  plan_valid_q <= lowest_free | second_free;
                  plan_entry_q[first_free_table] <= new_half(
                      msg_key,
                      1'b1,
                      1'b1,
                      msg_class,
                      msg_result,
                      second_free_table,
                      home[second_free_table]
                  );
                  plan_entry_q[second_free_table] <= new_half(
                      msg_key,
                      1'b1,
                      1'b0,
                      msg_class,
                      msg_result,
                      first_free_table,
                      home[first_free_table]
                  );
                end
              end
            end
            EMR_DELETE: begin
              plan_valid_q <= single;
              for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
                plan_entry_q[t] <= '0;
                if (pair[t]) begin
                  plan_valid_q[t] <= 1'b1;
                  plan_valid_q[effective[t].side.partner_table] <= 1'b1;
                end
              end
              if (stash_match) begin
                plan_stash_valid_q[0] <= 1'b1;
                plan_stash_index_q[0] <= stash_match_index;
                plan_stash_bit_q[0]   <= 1'b0;
              end
            end
            EMR_REPAIR: begin
              for (int unsigned t = 0; t < NUM_EM_TABLES; t++) plan_entry_q[t] <= '0;
              plan_valid_q[msg_table] <= 1'b1;
              if (repair_keep) plan_entry_q[msg_table] <= repair_entry;
            end
            default: ;
          endcase
        end
        publish: begin
          // Publish the key in the slot its first mover left. The old copy
          // stays there until the commit, so an abort must clear it.
          begin
            plan_valid_q[path_table] <= 1'b1;
            plan_index_q[path_table] <= path_index;
            plan_abort_q[path_table] <= 1'b1;
            if (reserved_valid) begin
              plan_valid_q[reserved_table] <= 1'b1;
              plan_index_q[reserved_table] <= home[reserved_table];
              plan_abort_q[reserved_table] <= reserved_abort;
              if (path_table < reserved_table) begin
                plan_entry_q[path_table] <= new_half(
                    msg_key, 1'b1, 1'b1, msg_class, msg_result, reserved_table, home[reserved_table]
                );
                plan_entry_q[reserved_table] <= new_half(
                    msg_key, 1'b1, 1'b0, msg_class, msg_result, path_table, path_index
                );
              end else begin
                plan_entry_q[reserved_table] <= new_half(
                    msg_key, 1'b1, 1'b1, msg_class, msg_result, path_table, path_index
                );
                plan_entry_q[path_table] <= new_half(
                    msg_key, 1'b1, 1'b0, msg_class, msg_result, reserved_table, home[reserved_table]
                );
              end
            end else begin
              plan_entry_q[path_table] <=
                  new_half(msg_key, 1'b0, 1'b1, msg_class, msg_result, '0, '0);
            end
          end
        end
        stashing: begin
          // A stash key moves to a fresh entry, because entry data may only be
          // written while neither lane holds the entry
          plan_stash_valid_q[0] <= stash_free && !(stash_match && stash_match_listed);
          plan_stash_index_q[0] <= stash_free_index;
          plan_stash_bit_q[0]   <= 1'b1;
          plan_stash_valid_q[1] <= stash_free && stash_match && !stash_match_listed;
          plan_stash_index_q[1] <= stash_match_index;
          plan_stash_bit_q[1]   <= 1'b0;
        end
        default: ;
      endcase
    end
  end

  // Table slots first, then the stash entries
  always_comb begin
    apply_write = 1'b0;
    apply_stash = 1'b0;
    apply_table = '0;
    apply_index = '0;
    apply_entry = '0;
    apply_abort = 1'b0;
    if (32'(apply_ptr) < NUM_EM_TABLES) begin
      apply_write = plan_valid_q[apply_ptr[TABLE_IDX_W-1:0]];
      apply_table = EM_TABLE_W'(apply_ptr);
      apply_index = plan_index_q[apply_ptr[TABLE_IDX_W-1:0]];
      apply_entry = plan_entry_q[apply_ptr[TABLE_IDX_W-1:0]];
      apply_abort = plan_abort_q[apply_ptr[TABLE_IDX_W-1:0]];
    end else begin
      apply_write = plan_stash_valid_q[apply_ptr[0]];
      apply_stash = 1'b1;
      apply_index = EM_LOG2'(plan_stash_index_q[apply_ptr[0]]);
      apply_entry.key[0] = plan_stash_bit_q[apply_ptr[0]];
    end
  end

  // List room. A walk publishes where it started and, for a double-width key,
  // in its reserved slot. A stash insert lists its new entry and, for a key
  // already in the stash, the clear of the old one. Slots that the batch
  // writes already merge and take no room.
  logic [NUM_EM_TABLES-1:0] room_tables;
  logic [1:0] room_entries;
  logic [LIST_COUNT_W-1:0] room_need;

  always_comb begin
    room_tables  = '0;
    room_entries = '0;
    if (room_move) begin
      room_tables[start_table] = 1'b1;
      if (reserved_valid) room_tables[reserved_table] = 1'b1;
    end else if (room_stash) begin
      if (stash_free && !(stash_match && stash_match_listed)) begin
        room_entries = 2'd1 + 2'(stash_match);
      end
    end else begin
      room_tables  = plan_valid_q;
      room_entries = 2'(msg_kind == EMR_DELETE && stash_match && !stash_match_listed);
    end
  end

  always_comb begin
    room_need = LIST_COUNT_W'(room_entries);
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      room_need += LIST_COUNT_W'(room_tables[t] && !home_listed[t]);
    end
  end

  assign room_fit = ($clog2(
      MAX_WAVE
  ) + 2)'(list_count) + ($clog2(
      MAX_WAVE
  ) + 2)'(room_need) <= ($clog2(
      MAX_WAVE
  ) + 2)'(MAX_WAVE);

  // Outcomes. The slots, the stash view and the class limit that a decision
  // reads are registers that hold until the next message, so the outcome can
  // be taken a cycle after the decision.
  always_comb begin
    outcome_ok = 1'b0;
    outcome_fail = 1'b0;
    outcome_delete = 1'b0;
    class_add = 1'b0;
    class_sub = 1'b0;
    class_sub_class = msg_class;
    repair_alone = 1'b0;
    case (1'b1)
      confirm: begin
        case (msg_kind)
          EMR_INSERT: begin
            if (single != '0 || pair != '0) begin
              outcome_ok = 1'b1;
            end else if (!stash_match && class_full) begin
              outcome_fail = 1'b1;
            end else if (!stash_match && ((!msg_wide && free_count != '0) ||
                                          (msg_wide && free_count > 3'd1))) begin
              outcome_ok = 1'b1;
              class_add  = 1'b1;
            end
          end
          EMR_DELETE: begin
            outcome_delete = single != '0 || pair != '0 || stash_match;
            class_sub = outcome_delete;
          end
          EMR_REPAIR: begin
            class_sub = repair_orphan;
            class_sub_class = repair_entry.side.key_class;
            repair_alone = !repair_clean || repair_orphan;
          end
          default: ;
        endcase
      end
      publish: begin
        outcome_ok = 1'b1;
        class_add  = outcome_ok;
      end
      stashing: begin
        outcome_ok   = stash_free || (stash_match && stash_match_listed);
        outcome_fail = !outcome_ok;
        class_add    = outcome_ok && !stash_match;
      end
      default: ;
    endcase
  end

endmodule
