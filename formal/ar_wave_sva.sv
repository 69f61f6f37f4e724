// Commit wave atomicity at the key reads, bound into every ar_table_mem
module ar_wave_sva
  import ar_pkg::*;
  import ar_tmem_pkg::*;
#(
    parameter int unsigned LANE = 0,
    parameter int unsigned TABLE_SHIFT = 0
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      op_valid,
    input logic                      op_ready,
    input op_t                       op_data,
    input slot_e                     slot_kind,
    input logic                      wave_slot,
    input logic     [WAVE_CNT_W-2:0] wave_index,
    input logic                      wave_last,
    input logic     [   EPOCH_W-1:0] wave_epoch,
    input targets_t                  key_busy,
    input targets_t                  wave_deliver,
    input logic     [    ADDR_W-1:0] wave_addr
);

  localparam int unsigned GROUPS = 4;
  localparam int unsigned HISTORY = ST_LAST_READ + 1;

  // Configuration registers are written by waves too, but no key read is seen for them here
  logic unused_inputs;

  assign unused_inputs = ^{op_data.data, op_data.count_m1, op_data.rtag,
      key_busy[NUM_TARGETS-1:NUM_RAMS], wave_deliver[NUM_TARGETS-1:NUM_RAMS]};

  // RAMs that a write to this table lands in
  function automatic targets_t ram_targets(table_e table_id, logic [ADDR_W-1:0] addr);
    targets_t targets;
    int unsigned rows;
    targets = '0;
    case (table_id)
      TBL_VRF_BIND:  targets[TGT_VRF_BIND] = 1'b1;
      TBL_ROOT4:     targets[TGT_ROOT4] = 1'b1;
      TBL_ROOT6:     targets[TGT_ROOT6] = 1'b1;
      TBL_PATH:      targets[TGT_PATH] = 1'b1;
      TBL_GROUP:     targets[TGT_GROUP] = 1'b1;
      TBL_MEMBER: begin
        for (int copy = 0; copy < MEMBER_COPIES; copy++) targets[TGT_MEMBER_FIRST+copy] = 1'b1;
      end
      TBL_ACL_RULE: begin
        for (int copy = 0; copy < ACL_RULE_COPIES; copy++) targets[TGT_RULE_FIRST+copy] = 1'b1;
      end
      TBL_EM:        targets[TGT_EM_FIRST+int'(addr[EM_LOG2+:EM_TABLE_W])] = 1'b1;
      TBL_ADJ:       targets[TGT_ADJ] = 1'b1;
      TBL_RPF_ROOT4: targets[TGT_RPF_ROOT4] = 1'b1;
      TBL_RPF_ROOT6: targets[TGT_RPF_ROOT6] = 1'b1;
      TBL_RPF_MAP:   targets[TGT_RPF_MAP] = 1'b1;
      TBL_RPF_SET:   targets[TGT_RPF_SET] = 1'b1;
      TBL_PAIR: begin
        for (int copy = 0; copy < PAIR_COPIES; copy++) targets[TGT_PAIR_FIRST+copy] = 1'b1;
      end
      default: begin
        for (int col = 0; col < NUM_COLS; col++) begin
          if (int'(table_id) == int'(TBL_COL1) + col) begin
            rows = scaled_log2(COL_ROWS_LOG2[col], TABLE_SHIFT);
            targets[TGT_COL_FIRST+NUM_BANKS*col+int'((32'(addr)>>rows)&(NUM_BANKS-1))] = 1'b1;
          end
        end
      end
    endcase
    return targets;
  endfunction

  // Stage at which keys read each RAM
  function automatic int unsigned ram_stage(int unsigned target);
    if (target >= TGT_COL_FIRST && target < TGT_PATH)
      return ST_COL_FIRST + COL_SPACING * ((target - TGT_COL_FIRST) >> BANK_W);
    if (target == TGT_PATH) return ST_PATH;
    if (target == TGT_GROUP) return ST_GROUP;
    if (target >= TGT_MEMBER_FIRST && target < TGT_PAIR_FIRST) return ST_MEMBER;
    if (target >= TGT_PAIR_FIRST && target < TGT_ADJ) return ST_PAIR;
    if (target == TGT_ADJ) return ST_ADJ;
    if (target >= TGT_EM_FIRST && target < TGT_RULE_FIRST) return ST_EM;
    if (target >= TGT_RULE_FIRST && target < TGT_RPF_ROOT4) return ST_ACL_RULE;
    if (target == TGT_RPF_MAP) return ST_RPF_MAP;
    if (target == TGT_RPF_SET) return ST_RPF_SET;
    return ST_ROOT;
  endfunction

  function automatic int unsigned entry_stage(targets_t targets);
    for (int target = 0; target < NUM_RAMS; target++) begin
      if (targets[target]) return ram_stage(target);
    end
    return 0;
  endfunction

  // Checks pause in the first cycle after reset, as in the unit checkers
  logic out_of_reset;
  logic live;

  always_ff @(posedge clk) out_of_reset <= rst_n;
  assign live = rst_n && out_of_reset;

  // Wave groups from the op stream, and each write's booked cycle
  longint unsigned cycle;
  targets_t entry_targets[GROUPS][MAX_WAVE];
  logic [ADDR_W-1:0] entry_addr[GROUPS][MAX_WAVE];
  longint unsigned entry_due[GROUPS][MAX_WAVE];
  logic entry_booked[GROUPS][MAX_WAVE];
  int unsigned group_size[GROUPS];
  int unsigned accept_group;
  int unsigned accept_count;
  int unsigned issue_group;
  logic wave_first;

  assign wave_first = wave_slot && wave_index == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      accept_group <= 0;
      accept_count <= 0;
      issue_group <= 0;
      for (int group = 0; group < GROUPS; group++) begin
        group_size[group] <= 0;
        for (int entry = 0; entry < MAX_WAVE; entry++) entry_booked[group][entry] <= 1'b0;
      end
    end else begin
      cycle <= cycle + 1;

      if (op_valid && op_ready && op_data.wave) begin
        if (accept_count < MAX_WAVE) begin
          entry_targets[accept_group][accept_count] <= (op_data.kind == OP_WRITE) ? ram_targets(
              op_data.table_id, op_data.addr
          ) : '0;
          entry_addr[accept_group][accept_count] <= op_data.addr;
          entry_booked[accept_group][accept_count] <= 1'b0;
        end
        if (op_data.wave_last) begin
          group_size[accept_group] <= accept_count + 1;
          accept_group <= (accept_group == GROUPS - 1) ? 0 : accept_group + 1;
          accept_count <= 0;
        end else begin
          accept_count <= accept_count + 1;
        end
      end

      if (wave_slot) begin
        entry_due[issue_group][wave_index] <= cycle + longint'(entry_stage(
            entry_targets[issue_group][wave_index]
        ));
        entry_booked[issue_group][wave_index] <= 1'b1;
        if (wave_last) issue_group <= (issue_group == GROUPS - 1) ? 0 : issue_group + 1;
      end
    end
  end

  // Address of the RAM write due in this cycle
  logic due_found;
  logic [ADDR_W-1:0] due_addr;

  always_comb begin
    due_found = 1'b0;
    due_addr  = '0;
    for (int group = 0; group < GROUPS; group++) begin
      for (int entry = 0; entry < MAX_WAVE; entry++) begin
        if (entry_booked[group][entry] && entry_due[group][entry] == cycle
            && entry_targets[group][entry] != '0) begin
          due_found = 1'b1;
          due_addr  = entry_addr[group][entry];
        end
      end
    end

    // A stage-0 write lands in the cycle of its own slot
    if (wave_slot && entry_targets[issue_group][wave_index] != '0 && entry_stage(
            entry_targets[issue_group][wave_index]
        ) == 0) begin
      due_found = 1'b1;
      due_addr  = entry_addr[issue_group][wave_index];
    end
  end

  a_wave_address :
  assert property (@(posedge clk) disable iff (!live)
      wave_deliver[NUM_RAMS-1:0] != '0 |-> due_found && wave_addr == due_addr)
  else
    $error(
        "lane %0d: wave write to %h performed at address %h, %h was due",
        LANE,
        wave_deliver[NUM_RAMS-1:0],
        wave_addr,
        due_addr
    );

  // Per RAM: the epoch of the wave being delivered, its writes to this RAM,
  // and the epoch of the latest wave that wrote it
  logic [EPOCH_W-1:0] wave_epoch_q;
  logic [EPOCH_W-1:0] new_epoch;
  logic wave_seen_q;

  // The lane epoch moves on as the last slot is shown, which is also the first slot of a
  // one-write wave
  assign new_epoch = wave_last ? wave_epoch : wave_epoch + 1'b1;

  // Slot kind and epoch of the last HISTORY slots, newest first
  logic [HISTORY-1:0] key_history;
  logic [EPOCH_W-1:0] epoch_history[HISTORY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      key_history <= '0;
    end else begin
      key_history <= {key_history[HISTORY-2:0], slot_kind == SLOT_KEY};
    end
    epoch_history[0] <= wave_epoch;
    for (int stage = 1; stage < HISTORY; stage++) epoch_history[stage] <= epoch_history[stage-1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wave_seen_q <= 1'b0;
    end else if (wave_first) begin
      wave_epoch_q <= new_epoch;
      wave_seen_q  <= 1'b1;
    end
  end

  for (genvar target = 0; target < NUM_RAMS; target++) begin : g_ram
    localparam int unsigned STAGE = ram_stage(target);

    int unsigned expected;
    int unsigned done;
    int unsigned group_writes;
    logic [EPOCH_W-1:0] written_epoch;
    logic written;
    logic [EPOCH_W-1:0] reader_epoch;
    logic reader_key;
    logic [EPOCH_W-1:0] ahead;

    always_comb begin
      group_writes = 0;
      for (int entry = 0; entry < MAX_WAVE; entry++) begin
        if (entry < group_size[issue_group] && entry_targets[issue_group][entry][target])
          group_writes++;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        expected <= 0;
        done <= 0;
        written <= 1'b0;
      end else begin
        if (wave_first) begin
          expected <= group_writes;
          done <= int'(wave_deliver[target]);
        end else if (wave_deliver[target]) begin
          done <= done + 1;
        end
        if (wave_deliver[target]) begin
          written_epoch <= wave_first ? new_epoch : wave_epoch_q;
          written <= 1'b1;
        end
      end
    end

    // The key that reads this RAM now was issued STAGE cycles ago
    if (STAGE == 0) begin : g_now
      assign reader_epoch = wave_epoch;
      assign reader_key   = slot_kind == SLOT_KEY;
    end else begin : g_past
      assign reader_epoch = epoch_history[STAGE-1];
      assign reader_key   = key_history[STAGE-1];
    end

    assign ahead = written_epoch - reader_epoch;

    a_key_read_stage :
    assert property (@(posedge clk) disable iff (!live) key_busy[target] |-> reader_key)
    else $error("lane %0d: RAM %0d read outside stage %0d of a key", LANE, target, STAGE);

    a_wave_older_first :
    assert property (@(posedge clk) disable iff (!live)
        key_busy[target] && written |-> ahead == '0 || ahead[EPOCH_W-1])
    else
      $error(
          "lane %0d: key of epoch %0d read RAM %0d after a write of epoch %0d",
          LANE,
          reader_epoch,
          target,
          written_epoch
      );

    a_wave_newer_last :
    assert property (@(posedge clk) disable iff (!live)
        key_busy[target] && wave_seen_q && reader_epoch == wave_epoch_q |->
        done == expected && !wave_deliver[target])
    else
      $error(
          "lane %0d: key of epoch %0d read RAM %0d with %0d of %0d wave writes done",
          LANE,
          reader_epoch,
          target,
          done,
          expected
      );
  end

endmodule

bind ar_table_mem ar_wave_sva #(
    .LANE       (LANE),
    .TABLE_SHIFT(TABLE_SHIFT)
) u_wave_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .op_valid    (op.valid),
    .op_ready    (op.ready),
    .op_data     (op.op),
    .slot_kind   (slot.slot.kind),
    .wave_slot   (wave.slot),
    .wave_index  (wave.index),
    .wave_last   (wave.last),
    .wave_epoch  (wave.epoch),
    .key_busy    (key_busy),
    .wave_deliver(wave_deliver),
    .wave_addr   (wave_addr)
);
