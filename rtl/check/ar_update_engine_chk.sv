// Assertions of the update engine
module ar_update_engine_chk
  import ar_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input logic upd_tready,

    input logic [NUM_LANES-1:0] lane_valid,
    input logic [NUM_LANES-1:0] lane_ready,
    input op_t  [NUM_LANES-1:0] lane_op,
    input logic [NUM_LANES-1:0] queue_push,
    input logic [NUM_LANES-1:0] queue_room,

    input logic              comp_valid,
    input completion_t       comp,
    input logic        [4:0] comp_count,
    input logic              comp_pop,
    input logic              upd_error,
    input logic        [3:0] upd_error_code,
    input logic              ind_valid,
    input logic              ind_ready,

    input logic [NUM_LANES-1:0][4:0] retired,
    input logic [          4:0]      records_allocated,
    input logic [          4:0]      records_in_flight,
    input logic                      commit_done,
    input logic                      wave_active
);

  localparam int unsigned RECORD_DEPTH = 16;

  function automatic int unsigned stage_of(table_e table_id, logic [2:0] column);
    case (table_id)
      TBL_VRF_BIND, TBL_PORT_BIND, TBL_ROOT4, TBL_ROOT6: return 0;
      TBL_PROFILE: return ST_PROFILE;
      TBL_CARVE: return col_stage(32'(column));
      TBL_RESULT_CFG: return ST_RESULT_CFG;
      TBL_PATH: return ST_PATH;
      TBL_GROUP: return ST_GROUP;
      TBL_MEMBER: return ST_MEMBER;
      TBL_PAIR: return ST_PAIR;
      TBL_ADJ: return ST_ADJ;
      TBL_FRR_CFG: return ST_FRR_CFG;
      TBL_EM: return ST_EM;
      TBL_STASH: return ST_STASH;
      TBL_ACL_ROOT: return ST_ACL_ROOT;
      TBL_ACL_RULE: return ST_ACL_RULE;
      TBL_RPF_ROOT4, TBL_RPF_ROOT6: return ST_ROOT;
      TBL_RPF_MAP: return ST_RPF_MAP;
      TBL_RPF_SET: return ST_RPF_SET;
      TBL_COL1, TBL_COL2, TBL_COL3, TBL_COL4, TBL_COL5, TBL_COL6, TBL_COL7, TBL_COL8:
      return col_stage(32'(table_id) - 32'(TBL_COL1));
      default: return 0;
    endcase
  endfunction

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Update stream ready
  a_tready_in_reset :
  assert property (disable iff (1'b0) !rst_n |=> !upd_tready);

  a_tready_after_init :
  assert property (upd_tready |-> init_done);

  // Completion FIFO
  a_comp_count :
  assert property (comp_count <= 5'(RECORD_DEPTH) && comp_valid == (comp_count != '0));

  a_comp_head_stable :
  assert property (comp_valid && !comp_pop |=> comp_valid && $stable(comp));

  a_error_code :
  assert property (upd_error |-> upd_error_code inside {[4'd1 : 4'd8]});

  a_read_handshake :
  assert property (ind_ready |-> ind_valid);

  a_one_wave_pending :
  assert property (commit_done |-> !wave_active);

  a_records_bounded :
  assert property (records_allocated <= 5'(RECORD_DEPTH) && records_in_flight <= records_allocated);

  // Records leave in commit order, the first after reset with epoch 1
  logic [EPOCH_W-1:0] next_epoch;

  always_ff @(posedge clk) begin
    if (!rst_n) next_epoch <= 16'd1;
    else if (comp_pop && comp_valid) next_epoch <= next_epoch + 1'b1;
  end

  a_record_order :
  assert property (comp_valid |-> comp.epoch == next_epoch);

  // Operation streams
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    logic in_group;
    logic [4:0] group_size;
    int unsigned group_stage;
    logic take;

    assign take = lane_valid[lane] && lane_ready[lane];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_group <= 1'b0;
        group_size <= '0;
        group_stage <= 0;
      end else if (take) begin
        in_group <= lane_op[lane].wave && !lane_op[lane].wave_last;
        group_size <= lane_op[lane].wave && !lane_op[lane].wave_last ? group_size + 1'b1 : '0;
        group_stage <= stage_of(lane_op[lane].table_id, lane_op[lane].addr[2:0]);
      end
    end

    a_op_held :
    assert property (lane_valid[lane] && !lane_ready[lane] |=> lane_valid[lane] && $stable(
        lane_op[lane]
    ));

    a_queue_room :
    assert property (queue_push[lane] |-> queue_room[lane]);

    a_retire_known :
    assert property (retired[lane] <= records_in_flight);

    a_group_contiguous :
    assert property (take && in_group |-> lane_op[lane].wave);

    a_group_size :
    assert property (take && lane_op[lane].wave |-> group_size < 5'(MAX_WAVE));

    a_last_in_group :
    assert property (take && lane_op[lane].wave_last |-> lane_op[lane].wave);

    a_group_sorted :
    assert property (take && in_group && lane_op[lane].kind == OP_WRITE |-> stage_of(
        lane_op[lane].table_id, lane_op[lane].addr[2:0]
    ) >= group_stage);

    a_wave_kind :
    assert property (take && lane_op[lane].wave |-> lane_op[lane].kind == OP_WRITE ||
                     (lane_op[lane].kind == OP_NOP && !in_group && lane_op[lane].wave_last));

    a_op_kind :
    assert property (take |-> lane_op[lane].kind inside {OP_WRITE, OP_FILL, OP_READ, OP_NOP,
                                                         OP_EMQUAD});
  end

endmodule

bind ar_update_engine ar_update_engine_chk u_update_engine_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .init_done        (init_done),
    .upd_tready       (upd_tready),
    .lane_valid       (lane_valid),
    .lane_ready       (lane_ready),
    .lane_op          (lane_op),
    .queue_push       (queue_push),
    .queue_room       (queue_room),
    .comp_valid       (stat.comp_valid),
    .comp             (stat.comp),
    .comp_count       (stat.comp_count),
    .comp_pop         (stat.comp_pop),
    .upd_error        (stat.upd_error),
    .upd_error_code   (stat.upd_error_code),
    .ind_valid        (stat.ind_valid),
    .ind_ready        (stat.ind_ready),
    .retired          (u_completion.retired_q),
    .records_allocated(u_completion.allocated),
    .records_in_flight(u_completion.tail_q - u_completion.done_q),
    .commit_done      (commit_done),
    .wave_active      (wave_active_q)
);
