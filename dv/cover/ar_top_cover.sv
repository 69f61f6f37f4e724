// Test plan cover points seen at the top level
module ar_top_cover
  import ar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_LANES-1:0] key_valid,
    input logic [NUM_LANES-1:0] key_ready,
    input logic [NUM_LANES-1:0] res_valid,
    input logic [NUM_LANES-1:0] res_ready,
    input logic [NUM_LANES-1:0][3:0] res_reason,

    input logic op_valid,
    input logic op_ready,
    input op_t  op,

    input logic [NUM_LANES-1:0]                 wave_slot,
    input logic [NUM_LANES-1:0]                 wave_last,
    input logic [NUM_LANES-1:0][WAVE_CNT_W-2:0] wave_index,

    input logic              live_valid,
    input logic              live_ready,
    input logic [LIVE_W-1:0] live_index,
    input logic              live_state,

    input logic [  NUM_LANES-1:0] em_hit,
    input logic                   em_insert_ok,
    input logic                   em_insert_fail,
    input logic                   em_delete,
    input logic [STASH_INDEX_W:0] stash_used,
    input logic [            7:0] kick_bound
);

  localparam int unsigned STASH_ENTRIES = 1 << STASH_INDEX_W;
  localparam int unsigned WAVE_MAX = 16;
  localparam logic [2:0] ROWS_LOG2_64 = 3'd4;

  // Operations as lane 0 takes them. Every table write goes to both lanes.
  logic   taken;
  table_e taken_table;
  logic   route_table;

  assign taken = op_valid && op_ready;
  assign taken_table = op.table_id;
  assign route_table = taken_table inside {TBL_ROOT4, TBL_ROOT6, [TBL_COL1 : TBL_COL8], TBL_PATH,
                                           TBL_GROUP, TBL_MEMBER, TBL_PAIR, TBL_ADJ};

  // Reset under traffic
  c_reset_under_traffic :
  cover property (@(posedge clk) rst_n && (|res_valid || |(key_valid & key_ready)) ##1 !rst_n);

  // Primary and backup both down
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    c_both_down :
    cover property (@(posedge clk) disable iff (!rst_n)
        res_valid[lane] && res_ready[lane] && res_reason[lane] == RSN_BOTH_DOWN);

    c_wave_of_16 :
    cover property (@(posedge clk) disable iff (!rst_n)
        wave_slot[lane] && wave_last[lane] && wave_index[lane] == (WAVE_CNT_W - 1)'(WAVE_MAX - 1));
  end

  // Commit open from its first wave operation until lane 0 issues the wave's last slot. A wave
  // operation taken in the cycle of the last slot opens the next commit.
  logic commit_open;

  always_ff @(posedge clk) begin
    if (!rst_n) commit_open <= 1'b0;
    else if (taken && op.wave) commit_open <= 1'b1;
    else if (wave_slot[0] && wave_last[0]) commit_open <= 1'b0;
  end

  // A flap inside a commit: one liveness bit goes both ways while one commit is open. Each bit
  // keeps the states it was set to since the commit opened, so events on other bits in between
  // do not hide a flap.
  logic                event_taken;
  logic [NUM_LIVE-1:0] set_down;
  logic [NUM_LIVE-1:0] set_up;
  logic                flap;

  assign event_taken = live_valid && live_ready;
  assign flap = event_taken && commit_open &&
      (live_state ? set_down[live_index] : set_up[live_index]);

  always_ff @(posedge clk) begin
    if (!rst_n || !commit_open) begin
      set_down <= '0;
      set_up   <= '0;
    end else if (event_taken) begin
      if (live_state) set_up[live_index] <= 1'b1;
      else set_down[live_index] <= 1'b1;
    end
  end

  c_flap_in_commit :
  cover property (@(posedge clk) disable iff (!rst_n) flap);

  // ACL rule and route change in one batch, counted at the batch's last wave operation
  logic acl_in_batch;
  logic route_in_batch;
  logic batch_end;

  assign batch_end = taken && op.wave && op.wave_last;

  always_ff @(posedge clk) begin
    if (!rst_n || batch_end) begin
      acl_in_batch   <= 1'b0;
      route_in_batch <= 1'b0;
    end else if (taken && op.kind inside {OP_WRITE, OP_FILL}) begin
      if (taken_table == TBL_ACL_RULE) acl_in_batch <= 1'b1;
      if (route_table) route_in_batch <= 1'b1;
    end
  end

  c_acl_and_route_batch :
  cover property (@(posedge clk) disable iff (!rst_n)
      batch_end && (acl_in_batch || taken_table == TBL_ACL_RULE) &&
      (route_in_batch || route_table));

  // ECMP group shrinking from 64 members (16 rows) to one row, either rewritten in place or by
  // a path-list entry repointed to a new group. Shadows of the written words are kept here.
  logic   [ 2:0] group_rows[int unsigned];
  logic   [13:0] path_group[int unsigned];
  logic          shrink;
  path_t         new_path;
  group_t        new_group;

  assign new_path  = op.data[$bits(path_t)-1:0];
  assign new_group = op.data[$bits(group_t)-1:0];

  // The shadows are dynamic arrays, so they take blocking updates, after the compare in the
  // same process. The compare result is registered.
  always @(posedge clk) begin
    logic found;
    found = 1'b0;
    if (taken && op.kind == OP_WRITE && taken_table == TBL_GROUP && new_group.valid) begin
      if (new_group.rows_log2 == '0 && group_rows.exists(32'(op.addr)))
        found = group_rows[32'(op.addr)] == ROWS_LOG2_64;
      group_rows[32'(op.addr)] = new_group.rows_log2;
    end
    if (taken && op.kind == OP_WRITE && taken_table == TBL_PATH && new_path.valid) begin
      if (path_group.exists(
              32'(op.addr)
          ) && group_rows.exists(
              32'(new_path.group)
          ) && group_rows.exists(
              32'(path_group[32'(op.addr)])
          ))
        found = group_rows[32'(path_group[32'(op.addr)])] == ROWS_LOG2_64 &&
            group_rows[32'(new_path.group)] == '0;
      path_group[32'(op.addr)] = new_path.group;
    end
    shrink <= found;
  end

  c_ecmp_64_to_1 :
  cover property (@(posedge clk) disable iff (!rst_n) shrink);

  // Tree switched by a commit wave while keys are in flight. This is how the lanes see the
  // delete of a more specific prefix, which they cannot tell from other tree changes.
  c_root_switch_under_keys :
  cover property (@(posedge clk) disable iff (!rst_n)
      taken && op.wave && op.kind == OP_WRITE && taken_table inside {TBL_ROOT4, TBL_ROOT6} &&
      |res_valid);

  // Stash full
  c_stash_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      stash_used == (STASH_INDEX_W + 1)'(STASH_ENTRIES));

  // Insert at the kick-out bound. Ordinary exact-match writes are the walk's moves, counted
  // from the end of the previous insert or delete, while both lanes hit exact-match entries.
  logic [7:0] moves;
  logic [NUM_LANES-1:0] hits;
  logic request_end;

  assign request_end = em_insert_ok || em_insert_fail || em_delete;

  always_ff @(posedge clk) begin
    if (!rst_n || request_end) begin
      moves <= '0;
      hits  <= '0;
    end else begin
      if (taken && op.kind == OP_WRITE && !op.wave && taken_table == TBL_EM && moves != '1)
        moves <= moves + 1'b1;
      hits <= hits | em_hit;
    end
  end

  c_insert_at_bound :
  cover property (@(posedge clk) disable iff (!rst_n)
      em_insert_ok && kick_bound != '0 && moves == kick_bound && (&(hits | em_hit)));

endmodule

// Cover points follow the reset as the units see it, one cycle after the port
bind ar_top ar_top_cover u_top_cover (
    .clk           (clk),
    .rst_n         (top_rst_n),
    .key_valid     (key_valid),
    .key_ready     (key_ready),
    .res_valid     (res_valid),
    .res_ready     (res_ready),
    .res_reason    (res_reason),
    .op_valid      (op[0].valid),
    .op_ready      (op[0].ready),
    .op            (op[0].op),
    .wave_slot     ({wave[1].slot, wave[0].slot}),
    .wave_last     ({wave[1].last, wave[0].last}),
    .wave_index    ({wave[1].index, wave[0].index}),
    .live_valid    (live_valid),
    .live_ready    (live_ready),
    .live_index    (live_index),
    .live_state    (live_state),
    .em_hit        (stat.em_hit),
    .em_insert_ok  (stat.em_insert_ok),
    .em_insert_fail(stat.em_insert_fail),
    .em_delete     (stat.em_delete),
    .stash_used    (stat.stash_used),
    .kick_bound    (stat.kick_bound)
);
