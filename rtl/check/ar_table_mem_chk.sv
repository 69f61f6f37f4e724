// Table memory assertions, bound into every ar_table_mem
module ar_table_mem_chk
  import ar_pkg::*;
  import ar_tmem_pkg::*;
#(
    parameter int unsigned LANE = 0,
    parameter int unsigned TABLE_SHIFT = 0
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      init_done,
    input logic                      op_valid,
    input logic                      op_ready,
    input op_t                       op_data,
    input slot_e                     slot_kind,
    input logic                      wave_ready,
    input logic     [WAVE_CNT_W-1:0] wave_size,
    input logic                      wave_slot,
    input logic     [WAVE_CNT_W-2:0] wave_index,
    input logic                      wave_last,
    input logic                      rdret_valid,
    input logic                      read_dispatch,
    input targets_t                  load,
    input targets_t                  pending,
    input targets_t                  key_busy,
    input targets_t                  op_write,
    input targets_t                  op_read,
    input targets_t                  wave_deliver,
    input targets_t                  wave_hold,
    input logic                      quad_reading,
    input logic                      emq_valid,
    input logic                      count_req,
    input logic                      count_ret,
    input logic     [  NUM_RAMS-1:0] scrub_go,
    input logic     [  NUM_RAMS-1:0] scrub_load,
    input logic     [    ADDR_W-1:0] scrub_addr
);

  // Where a write to a table lands, worked out again from the package
  function automatic targets_t write_targets(table_e table_id, logic [ADDR_W-1:0] addr);
    targets_t targets;
    int unsigned rows;
    targets = '0;
    case (table_id)
      TBL_VRF_BIND: targets[TGT_VRF_BIND] = 1'b1;
      TBL_ROOT4: targets[TGT_ROOT4] = 1'b1;
      TBL_ROOT6: targets[TGT_ROOT6] = 1'b1;
      TBL_PATH: targets[TGT_PATH] = 1'b1;
      TBL_GROUP: targets[TGT_GROUP] = 1'b1;
      TBL_ADJ: targets[TGT_ADJ] = 1'b1;
      TBL_RPF_ROOT4: targets[TGT_RPF_ROOT4] = 1'b1;
      TBL_RPF_ROOT6: targets[TGT_RPF_ROOT6] = 1'b1;
      TBL_RPF_MAP: targets[TGT_RPF_MAP] = 1'b1;
      TBL_RPF_SET: targets[TGT_RPF_SET] = 1'b1;
      TBL_MEMBER:
      for (int copy = 0; copy < MEMBER_COPIES; copy++) targets[TGT_MEMBER_FIRST+copy] = 1'b1;
      TBL_PAIR: for (int copy = 0; copy < PAIR_COPIES; copy++) targets[TGT_PAIR_FIRST+copy] = 1'b1;
      TBL_ACL_RULE:
      for (int copy = 0; copy < ACL_RULE_COPIES; copy++) targets[TGT_RULE_FIRST+copy] = 1'b1;
      TBL_EM: targets[TGT_EM_FIRST+int'(addr[EM_LOG2+:EM_TABLE_W])] = 1'b1;
      TBL_STASH: targets[NUM_RAMS+CFG_STASH] = 1'b1;
      TBL_ACL_ROOT: targets[NUM_RAMS+CFG_ACL_ROOT] = 1'b1;
      TBL_PORT_BIND: targets[NUM_RAMS+CFG_PORT_BIND] = 1'b1;
      TBL_PROFILE: targets[NUM_RAMS+CFG_PROFILE] = 1'b1;
      TBL_CARVE: targets[NUM_RAMS+CFG_CARVE] = 1'b1;
      TBL_RESULT_CFG: targets[NUM_RAMS+CFG_RESULT] = 1'b1;
      TBL_FRR_CFG: targets[NUM_RAMS+CFG_FRR] = 1'b1;
      default: begin
        for (int col = 0; col < NUM_COLS; col++) begin
          if (int'(table_id) == int'(TBL_COL1) + col) begin
            rows = scaled_log2(COL_ROWS_LOG2[col], TABLE_SHIFT);
            targets[TGT_COL_FIRST+NUM_BANKS*col+int'((32'(addr)>>rows)&3)] = 1'b1;
          end
        end
      end
    endcase
    return targets;
  endfunction

  function automatic int unsigned read_stage(table_e table_id, logic [ADDR_W-1:0] addr);
    case (table_id)
      TBL_PROFILE:    return ST_PROFILE;
      TBL_CARVE:      return ST_COL_FIRST + COL_SPACING * int'(32'(addr) % NUM_COLS);
      TBL_RESULT_CFG: return ST_RESULT_CFG;
      TBL_PATH:       return ST_PATH;
      TBL_GROUP:      return ST_GROUP;
      TBL_MEMBER:     return ST_MEMBER;
      TBL_PAIR:       return ST_PAIR;
      TBL_ADJ:        return ST_ADJ;
      TBL_FRR_CFG:    return ST_FRR_CFG;
      TBL_EM:         return ST_EM;
      TBL_STASH:      return ST_STASH;
      TBL_ACL_ROOT:   return ST_ACL_ROOT;
      TBL_ACL_RULE:   return ST_ACL_RULE;
      TBL_RPF_MAP:    return ST_RPF_MAP;
      TBL_RPF_SET:    return ST_RPF_SET;
      default: begin
        if (int'(table_id) >= int'(TBL_COL1) && int'(table_id) <= int'(TBL_COL8))
          return ST_COL_FIRST + COL_SPACING * (int'(table_id) - int'(TBL_COL1));
        return 0;
      end
    endcase
  endfunction

  // Wave groups as they arrive on the op stream, in a ring since later groups can be taken in
  // while one is still in delivery
  localparam int unsigned GROUPS = 4;

  longint unsigned cycle;
  targets_t        entry_targets[GROUPS] [MAX_WAVE];
  int unsigned     entry_stage  [GROUPS] [MAX_WAVE];
  longint unsigned entry_due    [GROUPS] [MAX_WAVE];
  logic            entry_booked [GROUPS] [MAX_WAVE];
  int unsigned     group_size   [GROUPS];
  int unsigned     accept_group;
  int unsigned     accept_count;
  int unsigned     issue_group;
  int unsigned     issued;
  longint unsigned last_due;
  int unsigned     reads_open;
  int unsigned     counts_open;
  targets_t        due_targets;

  always_comb begin
    due_targets = '0;
    for (int group = 0; group < GROUPS; group++) begin
      for (int entry = 0; entry < MAX_WAVE; entry++) begin
        if (entry_booked[group][entry] && entry_due[group][entry] == cycle)
          due_targets |= entry_targets[group][entry];
      end
    end

    // A stage-0 write lands in the cycle of its own slot
    if (wave_slot && entry_stage[issue_group][wave_index] == 0)
      due_targets |= entry_targets[issue_group][wave_index];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle        <= 0;
      accept_group <= 0;
      accept_count <= 0;
      issue_group  <= 0;
      issued       <= 0;
      last_due     <= 0;
      reads_open   <= 0;
      counts_open  <= 0;
      for (int group = 0; group < GROUPS; group++) begin
        group_size[group] <= 0;
        for (int entry = 0; entry < MAX_WAVE; entry++) entry_booked[group][entry] <= 1'b0;
      end
    end else begin
      cycle <= cycle + 1;

      if (op_valid && op_ready && op_data.wave) begin
        if (accept_count < MAX_WAVE) begin
          entry_targets[accept_group][accept_count] <= (op_data.kind == OP_WRITE) ? write_targets(
              op_data.table_id, op_data.addr
          ) : '0;
          entry_stage[accept_group][accept_count] <= read_stage(op_data.table_id, op_data.addr);
          entry_booked[accept_group][accept_count] <= 1'b0;
        end
        if (op_data.wave_last) begin
          group_size[accept_group] <= accept_count + 1;
          accept_group <= (accept_group + 1) % GROUPS;
          accept_count <= 0;
        end else begin
          accept_count <= accept_count + 1;
        end
      end

      if (wave_slot) begin
        entry_due[issue_group][wave_index] <= cycle + longint'(entry_stage[issue_group][wave_index]);
        entry_booked[issue_group][wave_index] <= 1'b1;
        last_due <= cycle + longint'(entry_stage[issue_group][wave_index]);
        if (wave_last) begin
          issued      <= 0;
          issue_group <= (issue_group + 1) % GROUPS;
        end else begin
          issued <= issued + 1;
        end
      end

      if (count_req && !count_ret) counts_open <= counts_open + 1;
      else if (count_ret && !count_req && counts_open > 0) counts_open <= counts_open - 1;

      if (read_dispatch && !rdret_valid) reads_open <= reads_open + 1;
      else if (rdret_valid && !read_dispatch) reads_open <= reads_open - 1;
    end
  end

  // RAM and register service
  a_free_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) (key_busy & (op_write | op_read)) == '0)
  else
    $error(
        "lane %0d: operations on targets %h that a key reads", LANE, key_busy & (op_write | op_read)
    );

  // The carve group's busy bit follows its pending address, so waves are checked on RAMs only
  a_wave_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (key_busy[NUM_RAMS-1:0] & wave_deliver[NUM_RAMS-1:0]) == '0)
  else
    $error(
        "lane %0d: wave writes on RAMs %h that a key reads",
        LANE,
        key_busy[NUM_RAMS-1:0] & wave_deliver[NUM_RAMS-1:0]
    );

  a_load_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (load & pending) == '0)
  else $error("lane %0d: a pending register was loaded while full", LANE);

  a_no_op_in_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> (op_write | op_read | wave_deliver) == '0)
  else $error("lane %0d: an operation was performed during initialisation", LANE);

  // Operation handshake
  a_op_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && !op_ready |=> op_valid && $stable(
      op_data
  ))
  else $error("lane %0d: op changed or dropped before it was taken", LANE);

  a_op_ready_init :
  assert property (@(posedge clk) disable iff (!rst_n) op_ready |-> init_done)
  else $error("lane %0d: op ready before init done", LANE);

  a_quad_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && op_data.kind == OP_EMQUAD |-> op_data.table_id == TBL_EM && !op_data.wave)
  else $error("lane %0d: quad operation outside the exact-match tables", LANE);

  // The four reads of a quad are made in one cycle, on the cycle no key reads those tables
  a_quad_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      quad_reading |-> op_read[TGT_EM_FIRST+:NUM_EM_TABLES] == '1
      && key_busy[TGT_EM_FIRST+:NUM_EM_TABLES] == '0)
  else $error("lane %0d: quad read split over cycles or under a key", LANE);

  a_quad_result :
  assert property (@(posedge clk) disable iff (!rst_n) quad_reading |-> ##3 emq_valid)
  else $error("lane %0d: quad read without its result", LANE);

  // Counter requests: one open at a time, each answered once
  a_count_one :
  assert property (@(posedge clk) disable iff (!rst_n) count_req |-> counts_open == 0)
  else $error("lane %0d: counter request while another is open", LANE);

  a_count_answer :
  assert property (@(posedge clk) disable iff (!rst_n) count_ret |-> counts_open == 1)
  else $error("lane %0d: counter answer with no request open", LANE);

  // Scrub write-backs go only into an empty pending register, never beside an op or a wave write
  a_scrub_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      (scrub_load & (load[NUM_RAMS-1:0] | pending[NUM_RAMS-1:0] | wave_hold[NUM_RAMS-1:0]
      | wave_deliver[NUM_RAMS-1:0])) == '0)
  else $error("lane %0d: scrub write-back beside an operation or a wave write", LANE);

  // Each RAM's write-back guard compares its writes with scrub_addr, so the walk must stay on
  // the word from its read until the check is done
  a_scrub_hold :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_go != '0 |=> $stable(scrub_addr) [* 4])
  else $error("lane %0d: scrub address moved while its word was checked", LANE);

  a_scrub_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(scrub_load))
  else $error("lane %0d: scrub write-back to several RAMs", LANE);

  a_scrub_read_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (scrub_go & (key_busy[NUM_RAMS-1:0] | pending[NUM_RAMS-1:0] | wave_deliver[NUM_RAMS-1:0]))
      == '0)
  else $error("lane %0d: scrub read in a cycle that was not free", LANE);

  // Read operations
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open <= 1)
  else $error("lane %0d: more than one read outstanding", LANE);

  a_read_return :
  assert property (@(posedge clk) disable iff (!rst_n) rdret_valid |-> reads_open == 1)
  else $error("lane %0d: read data returned with no read outstanding", LANE);

  // Waves
  a_wave_exact :
  assert property (@(posedge clk) disable iff (!rst_n) wave_deliver == due_targets)
  else
    $error(
        "lane %0d: wave writes %h performed, %h due in this cycle", LANE, wave_deliver, due_targets
    );

  a_wave_ready_clear :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(wave_ready) |-> last_due < cycle)
  else $error("lane %0d: wave ready raised while the previous wave is in delivery", LANE);

  a_wave_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      wave_ready |-> wave_size == WAVE_CNT_W'(group_size[issue_group]))
  else
    $error("lane %0d: wave size %0d for a group of %0d", LANE, wave_size, group_size[issue_group]);

  a_wave_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      wave_slot |-> wave_ready && slot_kind == SLOT_WAVE && wave_index == (WAVE_CNT_W - 1)'(issued))
  else $error("lane %0d: wave slot %0d out of order or without a ready wave", LANE, wave_index);

  a_wave_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      wave_slot && wave_last |-> 32'(wave_index) + 1 == group_size[issue_group])
  else $error("lane %0d: wave ended at slot %0d of %0d", LANE, wave_index, group_size[issue_group]);

  a_wave_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && op_ready && op_data.wave |-> accept_count < MAX_WAVE)
  else $error("lane %0d: wave group longer than %0d", LANE, MAX_WAVE);

  a_wave_sorted :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && op_ready && op_data.wave && op_data.kind == OP_WRITE && accept_count > 0
      && accept_count < MAX_WAVE && entry_targets[accept_group][accept_count-1] != '0
      |-> read_stage(
      op_data.table_id, op_data.addr
  ) >= entry_stage[accept_group][accept_count-1])
  else $error("lane %0d: wave writes not sorted by stage", LANE);

  // The configuration groups merge their read data by OR
  a_cfg_read_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(op_read[NUM_RAMS+:NUM_CFG]))
  else $error("lane %0d: configuration reads %h in one cycle", LANE, op_read[NUM_RAMS+:NUM_CFG]);

  // An ordinary operation never overtakes a wave write still held for its target
  a_wave_not_overtaken :
  assert property (@(posedge clk) disable iff (!rst_n) ((op_write | op_read) & wave_hold) == '0)
  else $error("lane %0d: ordinary operation on a target with a wave write held", LANE);

endmodule

bind ar_table_mem ar_table_mem_chk #(
    .LANE       (LANE),
    .TABLE_SHIFT(TABLE_SHIFT)
) u_table_mem_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .init_done    (init_done),
    .op_valid     (op.valid),
    .op_ready     (op.ready),
    .op_data      (op.op),
    .slot_kind    (slot.slot.kind),
    .wave_ready   (wave.ready),
    .wave_size    (wave.size),
    .wave_slot    (wave.slot),
    .wave_index   (wave.index),
    .wave_last    (wave.last),
    .rdret_valid  (rdret.valid),
    .read_dispatch(read_start),
    .load         (load),
    .pending      (pending),
    .key_busy     (key_busy),
    .op_write     (op_write),
    .op_read      (op_read),
    .wave_deliver (wave_deliver),
    .wave_hold    (wave_hold),
    .quad_reading (quad_reading),
    .emq_valid    (emq.valid),
    .count_req    (count.req),
    .count_ret    (count.ret),
    .scrub_go     (scrub_go),
    .scrub_load   (scrub_load),
    .scrub_addr   (ADDR_W'(scrub_addr))
);
