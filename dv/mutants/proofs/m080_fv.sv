// Miter of the insert engine against its m080 copy
module m080_fv
  import ar_pkg::*;
  import ar_upd_pkg::*;
#(
    parameter int unsigned TABLE_SHIFT = 10,
    parameter int unsigned KEY_BITS    = KEY_W,
    parameter int unsigned KICK_MAX    = 255,
    parameter bit          WIDE_KEYS   = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input logic                                           req_valid,
    input em_req_e                                        req_kind,
    input logic      [        KEY_W-1:0]                  req_key,
    input logic                                           req_wide,
    input logic      [   EM_CLASS_W-1:0]                  req_class,
    input leaf_res_t                                      req_result,
    input logic      [   EM_TABLE_W-1:0]                  req_table,
    input logic      [      EM_LOG2-1:0]                  req_addr,
    input logic      [   EM_CLASS_W-1:0]                  req_limit_last,
    input em_limit_t                                      req_limit,
    input logic                                           req_flush,
    input logic                                           req_batch_end,
    input logic                                           req_aborted,
    input logic      [              7:0]                  kick_bound,
    input logic                                           op_ready,
    input logic                                           emq_valid,
    input em_entry_t [NUM_EM_TABLES-1:0]                  emq_entry,
    input logic      [NUM_EM_TABLES-1:0]                  emq_dbe,
    input logic      [    NUM_LANES-1:0][STASH_DEPTH-1:0] stash_valid,
    input stash_entry_t                                   stash_entry [STASH_DEPTH],
    input logic                                           landed
);

  ar_em_req_if req[2] ();
  ar_emq_if emq[2] ();
  ar_stash_if stash[2] ();

  logic [1:0] op_valid;
  logic [1:0][NUM_LANES-1:0] op_lanes;
  op_t [1:0] op;
  logic [1:0] part_valid;
  logic [1:0][PART_W-1:0] part_index;
  table_e [1:0] part_table;
  logic [1:0][ADDR_W-1:0] part_addr;
  logic [1:0][NODE_W-1:0] part_data;
  logic [1:0][STAGE_W-1:0] part_stage;
  logic [1:0][7:0] insert_ok_count;
  logic [1:0][7:0] insert_fail_count;
  logic [1:0][7:0] delete_count;
  logic [1:0] dbe_count;
  logic [1:0] repair_alone;
  logic [1:0] em_insert_ok;
  logic [1:0] em_insert_fail;
  logic [1:0] em_delete;
  logic [1:0][STASH_INDEX_W:0] stash_used;

  // Shared inputs
  for (genvar copy = 0; copy < 2; copy++) begin : g_inputs
    assign req[copy].valid = req_valid;
    assign req[copy].kind = req_kind;
    assign req[copy].key = req_key;
    assign req[copy].wide = req_wide;
    assign req[copy].key_class = req_class;
    assign req[copy].result = req_result;
    assign req[copy].table_sel = req_table;
    assign req[copy].addr = req_addr;
    assign req[copy].limit_last = req_limit_last;
    assign req[copy].limit = req_limit;
    assign req[copy].flush = req_flush;
    assign req[copy].batch_end = req_batch_end;
    assign req[copy].aborted = req_aborted;
    assign emq[copy].valid = emq_valid;
    assign emq[copy].entry = emq_entry;
    assign emq[copy].dbe = emq_dbe;
    assign stash[copy].valid = stash_valid;
    assign stash[copy].entry = stash_entry;
  end

  ar_cuckoo_insert #(
      .TABLE_SHIFT(TABLE_SHIFT)
  ) u_gold (
      .clk              (clk),
      .rst_n            (rst_n),
      .req              (req[0]),
      .kick_bound       (kick_bound),
      .op_valid         (op_valid[0]),
      .op_ready         (op_ready),
      .op_lanes         (op_lanes[0]),
      .op               (op[0]),
      .emq              (emq[0]),
      .stash            (stash[0]),
      .part_valid       (part_valid[0]),
      .part_index       (part_index[0]),
      .part_table       (part_table[0]),
      .part_addr        (part_addr[0]),
      .part_data        (part_data[0]),
      .part_stage       (part_stage[0]),
      .landed           (landed),
      .insert_ok_count  (insert_ok_count[0]),
      .insert_fail_count(insert_fail_count[0]),
      .delete_count     (delete_count[0]),
      .dbe_count        (dbe_count[0]),
      .repair_alone     (repair_alone[0]),
      .em_insert_ok     (em_insert_ok[0]),
      .em_insert_fail   (em_insert_fail[0]),
      .em_delete        (em_delete[0]),
      .stash_used       (stash_used[0])
  );

  gate_ar_cuckoo_insert #(
      .TABLE_SHIFT(TABLE_SHIFT)
  ) u_gate (
      .clk              (clk),
      .rst_n            (rst_n),
      .req              (req[1]),
      .kick_bound       (kick_bound),
      .op_valid         (op_valid[1]),
      .op_ready         (op_ready),
      .op_lanes         (op_lanes[1]),
      .op               (op[1]),
      .emq              (emq[1]),
      .stash            (stash[1]),
      .part_valid       (part_valid[1]),
      .part_index       (part_index[1]),
      .part_table       (part_table[1]),
      .part_addr        (part_addr[1]),
      .part_data        (part_data[1]),
      .part_stage       (part_stage[1]),
      .landed           (landed),
      .insert_ok_count  (insert_ok_count[1]),
      .insert_fail_count(insert_fail_count[1]),
      .delete_count     (delete_count[1]),
      .dbe_count        (dbe_count[1]),
      .repair_alone     (repair_alone[1]),
      .em_insert_ok     (em_insert_ok[1]),
      .em_insert_fail   (em_insert_fail[1]),
      .em_delete        (em_delete[1]),
      .stash_used       (stash_used[1])
  );

  // Reset in the first cycle
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;

  // Reset and small sizes
  always_comb begin
    if (first) a_reset_first : assume (!rst_n);
    a_key_bits : assume (KEY_BITS >= EM_HALF_W || (req_key >> (EM_SINGLE_LSB + KEY_BITS)) == '0);
    a_kick_bound : assume (kick_bound <= 8'(KICK_MAX));
    a_wide_keys : assume (WIDE_KEYS || !req_wide);
  end

  // Outputs
  logic outputs_equal;

  assign outputs_equal = op_valid[0] == op_valid[1] && op_lanes[0] == op_lanes[1] &&
      op[0] == op[1] && part_valid[0] == part_valid[1] && part_index[0] == part_index[1] &&
      part_table[0] == part_table[1] && part_addr[0] == part_addr[1] &&
      part_data[0] == part_data[1] && part_stage[0] == part_stage[1] &&
      insert_ok_count[0] == insert_ok_count[1] &&
      insert_fail_count[0] == insert_fail_count[1] && delete_count[0] == delete_count[1] &&
      dbe_count[0] == dbe_count[1] && repair_alone[0] == repair_alone[1] &&
      em_insert_ok[0] == em_insert_ok[1] && em_insert_fail[0] == em_insert_fail[1] &&
      em_delete[0] == em_delete[1] && stash_used[0] == stash_used[1] &&
      req[0].ready == req[1].ready && req[0].idle == req[1].idle &&
      req[0].parts == req[1].parts && req[0].overflow == req[1].overflow &&
      stash[0].wr_en == stash[1].wr_en && stash[0].wr_index == stash[1].wr_index &&
      stash[0].wr_entry == stash[1].wr_entry;

  always_comb f_outputs : assert (outputs_equal);

`ifndef MITER_NO_PAIRS
  // Every register but the phase is the same in both copies
  `include "m080_pairs.svh"
`endif

  // The walk phase may differ only while the walk does not read it, which is
  // before the first decision step. The evaluation takes a copy of it with
  // every return but uses it only in a walk.
  logic phase_differs;
  logic eval_phase_differs;

  assign phase_differs = u_gold.u_frontier.phase_q != u_gate.u_frontier.phase_q;
  assign eval_phase_differs =
      u_gold.u_frontier.u_walk.eval_phase_q != u_gate.u_frontier.u_walk.eval_phase_q;

  // The assertions hold in the first cycle too, so that the solver can take
  // them as plain equalities in the induction step.
  always_comb begin
    if (first) a_same_phase_start : assume (!phase_differs && !eval_phase_differs);
    f_phase_unread :
    assert (!phase_differs ||
        !(u_gold.walking || u_gold.u_frontier.walk_next || u_gold.u_frontier.eval_valid_q));
    f_eval_phase_unread : assert (!eval_phase_differs || !u_gold.u_frontier.u_walk.eval_valid_q);
  end

endmodule
