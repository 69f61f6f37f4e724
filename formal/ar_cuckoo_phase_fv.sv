// Insert engine harness: the walk phase is loaded before a walk uses it
module ar_cuckoo_phase_fv
  import ar_pkg::*;
  import ar_upd_pkg::*;
#(
    parameter int unsigned TABLE_SHIFT = 10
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
    input logic                                           landed
);

  ar_em_req_if req ();
  ar_emq_if emq ();
  ar_stash_if stash ();

  logic op_valid;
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

  // Every input is free, the batch handshake included
  assign req.valid = req_valid;
  assign req.kind = req_kind;
  assign req.key = req_key;
  assign req.wide = req_wide;
  assign req.key_class = req_class;
  assign req.result = req_result;
  assign req.table_sel = req_table;
  assign req.addr = req_addr;
  assign req.limit_last = req_limit_last;
  assign req.limit = req_limit;
  assign req.flush = req_flush;
  assign req.batch_end = req_batch_end;
  assign req.aborted = req_aborted;
  assign emq.valid = emq_valid;
  assign emq.entry = emq_entry;
  assign emq.dbe = emq_dbe;
  assign stash.valid = stash_valid;
  for (genvar index = 0; index < STASH_DEPTH; index++) begin : g_stash
    assign stash.entry[index] = '0;
  end

  ar_cuckoo_insert #(
      .TABLE_SHIFT(TABLE_SHIFT)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .req              (req),
      .kick_bound       (kick_bound),
      .op_valid         (op_valid),
      .op_ready         (op_ready),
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
      .landed           (landed),
      .insert_ok_count  (insert_ok_count),
      .insert_fail_count(insert_fail_count),
      .delete_count     (delete_count),
      .dbe_count        (dbe_count),
      .em_insert_ok     (em_insert_ok),
      .em_insert_fail   (em_insert_fail),
      .em_delete        (em_delete),
      .stash_used       (stash_used)
  );

  // Reset in the first cycle, and free after it
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;

  a_reset_first :
  assume property (@(posedge clk) !first || !rst_n);

  // The decision step loads the phase, and only a walk step reads it: the
  // walk states, the next-step state and the evaluation register behind them
  logic loaded_q;

  always_ff @(posedge clk) begin
    if (!rst_n) loaded_q <= 1'b0;
    else if (u_dut.u_frontier.decide) loaded_q <= 1'b1;
  end

  f_phase_loaded :
  assert property (@(posedge clk) first || !(u_dut.walking || u_dut.u_frontier.walk_next)
      || loaded_q);

  f_evaluation_loaded :
  assert property (@(posedge clk) first || !u_dut.u_frontier.u_walk.eval_valid_q || loaded_q);

endmodule
