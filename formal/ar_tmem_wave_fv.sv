// Wave buffer proof harness: one watched RAM, one watched wave, one watched write
module ar_tmem_wave_fv
  import ar_pkg::*;
  import ar_tmem_pkg::*;
#(
    localparam int unsigned TGT_W = $clog2(NUM_TARGETS),
    localparam int unsigned PTR_W = $clog2(MAX_WAVE)
) (
    input logic                      clk,
    input logic                      load_request,
    input logic                      load_last,
    input targets_t                  load_targets,
    input logic     [    ADDR_W-1:0] load_addr,
    input logic     [   STAGE_W-1:0] load_stage,
    input logic     [CODE_MAX_W-1:0] load_code,
    input logic                      start,
    input logic                      key,
    input logic                      pick,
    input logic     [     TGT_W-1:0] pick_ram,
    input logic     [   STAGE_W-1:0] pick_stage,
    input logic     [     PTR_W-1:0] pick_entry
);

  localparam int unsigned LINE_W = 1 << STAGE_W;

  typedef enum logic [1:0] {
    WATCH_IDLE   = 2'd0,
    WATCH_ACTIVE = 2'd1,
    WATCH_ENDED  = 2'd2,
    WATCH_NEXT   = 2'd3
  } watch_e;

  // Reset in the first cycle only
  logic first = 1'b1;
  logic checking = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    first <= 1'b0;
    checking <= first || checking;
  end

  assign rst_n = !first;

  // Watched RAM, its stage, and the watched entry of the watched wave
  logic [  TGT_W-1:0] ram;
  logic [STAGE_W-1:0] ram_stage;
  logic [  PTR_W-1:0] entry;

  always_ff @(posedge clk) begin
    if (first) begin
      ram <= pick_ram;
      ram_stage <= pick_stage;
      entry <= pick_entry;
    end
  end

  a_ram_exists :
  assume property (@(posedge clk) 32'(ram) < NUM_TARGETS);

  // Design under test
  logic load;
  logic loading;
  logic idle;
  targets_t deliver;
  logic [ADDR_W-1:0] deliver_addr;
  logic [CODE_MAX_W-1:0] deliver_code;
  targets_t hold;

  ar_wave_if wave ();

  logic unused_outputs;

  assign unused_outputs = ^{deliver_code, hold};

  ar_tmem_wave u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .load        (load),
      .load_last   (load_last),
      .load_targets(load_targets),
      .load_addr   (load_addr),
      .load_stage  (load_stage),
      .load_code   (load_code),
      .loading     (loading),
      .idle        (idle),
      .wave        (wave),
      .deliver     (deliver),
      .deliver_addr(deliver_addr),
      .deliver_code(deliver_code),
      .hold        (hold)
  );

  // Group loads: behind the barrier, at most MAX_WAVE, writes sorted by stage,
  // and a RAM is always written at its own read stage
  logic [WAVE_CNT_W-1:0] loaded_q;
  logic [STAGE_W-1:0] sort_stage_q;
  logic sort_valid_q;
  logic load_write;

  assign load = load_request && (loading || idle);
  assign load_write = load && load_targets != '0;

  a_group_size :
  assume property (@(posedge clk) !load || !loading || loaded_q < WAVE_CNT_W'(MAX_WAVE));

  a_group_sorted :
  assume property (@(posedge clk) !load_write || !loading || !sort_valid_q
      || load_stage >= sort_stage_q);

  a_ram_stage :
  assume property (@(posedge clk) !load || !load_targets[ram] || load_stage == ram_stage);

  // Lane side: a wave of exactly the offered size after ready, keys in other cycles
  logic slot_q;
  logic last_q;
  logic [WAVE_CNT_W-1:0] left_q;
  logic wave_start;

  assign wave_start = rst_n && start && wave.ready && !slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_q <= 1'b0;
      last_q <= 1'b0;
      left_q <= '0;
    end else if (slot_q && !last_q) begin
      last_q <= left_q == WAVE_CNT_W'(1);
      left_q <= left_q - 1'b1;
    end else begin
      slot_q <= wave_start;
      last_q <= wave_start && wave.size == WAVE_CNT_W'(1);
      left_q <= wave.size - 1'b1;
    end
  end

  logic key_slot;

  assign wave.slot = slot_q;
  assign wave.last = last_q;
  assign wave.index = '0;
  assign wave.retire = 1'b0;
  assign wave.epoch = '0;
  assign key_slot = key && !slot_q;

  // Reference group: which entries write the watched RAM, and the watched entry
  logic [MAX_WAVE-1:0] entry_ram_q;
  logic [WAVE_CNT_W-1:0] issued_q;
  logic [PTR_W-1:0] load_index;
  logic [PTR_W-1:0] slot_index;
  logic slot_ram;

  assign load_index = loading ? PTR_W'(loaded_q) : '0;
  assign slot_index = PTR_W'(issued_q);
  assign slot_ram   = slot_q && entry_ram_q[slot_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded_q <= '0;
      issued_q <= '0;
    end else begin
      if (load) begin
        loaded_q <= WAVE_CNT_W'(load_index) + 1'b1;
        entry_ram_q[load_index] <= load_targets[ram];
        if (load_write) sort_stage_q <= load_stage;
        sort_valid_q <= load_write || (loading && sort_valid_q);
        if (!loading) issued_q <= '0;
      end
      if (slot_q) issued_q <= issued_q + 1'b1;
    end
  end

  // Every write to the watched RAM is due exactly its stage after its slot
  logic [LINE_W-1:0] write_line_q;
  logic [LINE_W-1:0] key_line_q;
  logic [LINE_W-1:0] after_line_q;
  logic write_due;
  logic key_read;
  logic reader_after;
  watch_e watch_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_line_q <= '0;
      key_line_q   <= '0;
      after_line_q <= '0;
    end else begin
      write_line_q <= {write_line_q[LINE_W-2:0], slot_ram};
      key_line_q   <= {key_line_q[LINE_W-2:0], key_slot};
      after_line_q <= {after_line_q[LINE_W-2:0], key_slot && watch_q != WATCH_IDLE};
    end
  end

  assign write_due = (ram_stage == '0) ? slot_ram : write_line_q[ram_stage-1'b1];
  assign key_read = (ram_stage == '0) ? key_slot : key_line_q[ram_stage-1'b1];
  assign reader_after = (ram_stage == '0) ? key_slot && watch_q != WATCH_IDLE :
      after_line_q[ram_stage-1'b1];

  f_wave_exact :
  assert property (@(posedge clk) !checking || deliver[ram] == write_due);

  f_wave_free :
  assert property (@(posedge clk) !checking || !(deliver[ram] && key_read));

  // Watched wave: writes to the RAM counted at their slots and at delivery
  logic [WAVE_CNT_W-1:0] ram_writes_q;
  logic [WAVE_CNT_W-1:0] ram_done_q;
  logic watch_start;

  assign watch_start = watch_q == WATCH_IDLE && pick && slot_q && issued_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_q <= WATCH_IDLE;
      ram_writes_q <= '0;
      ram_done_q <= '0;
    end else begin
      if (watch_start || watch_q == WATCH_ACTIVE) begin
        ram_writes_q <= ram_writes_q + WAVE_CNT_W'(slot_ram);
        if (last_q) watch_q <= WATCH_ENDED;
        else watch_q <= WATCH_ACTIVE;
      end
      if (watch_q == WATCH_ENDED && slot_q) watch_q <= WATCH_NEXT;
      if (watch_start || watch_q == WATCH_ACTIVE || (watch_q == WATCH_ENDED && !slot_q)) begin
        ram_done_q <= ram_done_q + WAVE_CNT_W'(deliver[ram]);
      end
    end
  end

  f_older_keys_first :
  assert property (@(posedge clk) !checking || !key_read || reader_after
      || (watch_q == WATCH_IDLE && !watch_start) || (ram_done_q == '0 && !deliver[ram]));

  f_newer_keys_last :
  assert property (@(posedge clk) !checking || !key_read || !reader_after
      || (ram_done_q == ram_writes_q && !deliver[ram]));

  // Watched write: its own address at its delivery
  logic [ADDR_W-1:0] entry_addr_q;
  logic [STAGE_W:0] countdown_q;
  logic entry_due;

  always_ff @(posedge clk) begin
    if (load && load_index == entry) entry_addr_q <= load_addr;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) countdown_q <= '0;
    else if (slot_ram && slot_index == entry && (watch_start || watch_q == WATCH_ACTIVE))
      countdown_q <= {1'b0, ram_stage};
    else if (countdown_q != '0) countdown_q <= countdown_q - 1'b1;
  end

  assign entry_due = (ram_stage == '0) ?
      slot_ram && slot_index == entry && (watch_start || watch_q == WATCH_ACTIVE) :
      countdown_q == (STAGE_W + 1)'(1);

  f_wave_address :
  assert property (@(posedge clk) !checking || !entry_due
      || (deliver[ram] && deliver_addr == entry_addr_q));

  // Offer and barrier
  f_wave_size :
  assert property (@(posedge clk) !checking || !wave.ready || wave.size == loaded_q);

  f_idle_clean :
  assert property (@(posedge clk) !checking || !idle
      || ((write_line_q & ((LINE_W'(1) << ram_stage) - 1'b1)) == '0
      && issued_q == loaded_q && !slot_q));


  // Inductive invariants
  f_inv_reset :
  assert property (@(posedge clk) !(checking && first));

  localparam int unsigned AGE_W = 7;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  function automatic logic [WAVE_CNT_W-1:0] count_below(logic [MAX_WAVE-1:0] mask,
                                                        logic [WAVE_CNT_W-1:0] limit);
    logic [WAVE_CNT_W-1:0] total;
    total = '0;
    for (int index = 0; index < MAX_WAVE; index++) begin
      if (mask[index] && WAVE_CNT_W'(index) < limit) total = total + 1'b1;
    end
    return total;
  endfunction

  logic [MAX_WAVE-1:0][AGE_W-1:0] slot_age_q;

  // Buffer contents through the bound view
  targets_t [MAX_WAVE-1:0] buffer_targets;
  logic [MAX_WAVE-1:0][STAGE_W-1:0] buffer_stage;
  logic [MAX_WAVE-1:0][STAGE_W:0] buffer_due;
  logic [MAX_WAVE-1:0][ADDR_W-1:0] buffer_addr;

  assign buffer_targets = u_dut.u_view.targets;
  assign buffer_stage = u_dut.u_view.stage;
  assign buffer_due = u_dut.u_view.due;
  assign buffer_addr = u_dut.u_view.addr;
  logic [AGE_W-1:0] since_start_q;
  logic [AGE_W-1:0] since_end_q;
  logic [WAVE_CNT_W-1:0] delivered_q;
  logic replaced_q;

  always_ff @(posedge clk) begin
    for (int index = 0; index < MAX_WAVE; index++) begin
      if (slot_q && slot_index == PTR_W'(index)) slot_age_q[index] <= AGE_W'(1);
      else if (slot_age_q[index] != AGE_MAX) slot_age_q[index] <= slot_age_q[index] + 1'b1;
    end
    if (watch_start) since_start_q <= AGE_W'(1);
    else if (since_start_q != AGE_MAX) since_start_q <= since_start_q + 1'b1;
    if ((watch_start || watch_q == WATCH_ACTIVE) && last_q) since_end_q <= AGE_W'(1);
    else if (since_end_q != AGE_MAX) since_end_q <= since_end_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delivered_q <= '0;
      replaced_q  <= 1'b0;
    end else begin
      if (load && !loading) delivered_q <= '0;
      else if (u_dut.fire) delivered_q <= delivered_q + 1'b1;
      if (watch_q == WATCH_ENDED && load) replaced_q <= 1'b1;
    end
  end

  logic group_watched;
  logic [MAX_WAVE-1:0] issued_mask;

  assign group_watched = (watch_q == WATCH_ACTIVE || watch_q == WATCH_ENDED) && !replaced_q;

  for (genvar index = 0; index < MAX_WAVE; index++) begin : g_mask
    assign issued_mask[index] = WAVE_CNT_W'(index) < issued_q;
  end

  f_inv_counts :
  assert property (@(posedge clk) !checking || (u_dut.count_q == loaded_q
      && loaded_q <= WAVE_CNT_W'(MAX_WAVE) && delivered_q <= issued_q && issued_q <= loaded_q
      && u_dut.issue_ptr_q == PTR_W'(issued_q) && u_dut.deliver_ptr_q == PTR_W'(delivered_q)
      && u_dut.issued_q == issued_mask));

  f_inv_lane :
  assert property (@(posedge clk) !checking || (slot_q ?
      u_dut.ready_q && !loading && issued_q < loaded_q
      && issued_q + left_q + 1'b1 == loaded_q && last_q == (left_q == '0) :
      !last_q && (!loading || (!u_dut.ready_q && issued_q == '0 && delivered_q == '0 && loaded_q != '0))
      && (!u_dut.ready_q || (issued_q == '0 && loaded_q != '0))
      && (loading || u_dut.ready_q || issued_q == loaded_q)));

  f_inv_sort :
  assert property (@(posedge clk) !checking || !loading
      || u_dut.last_stage_q == (sort_valid_q ? sort_stage_q : '0));

  f_inv_last_stage :
  assert property (@(posedge clk) !checking || !loading
      || buffer_stage[PTR_W'(loaded_q-1'b1)] == u_dut.last_stage_q);

  f_inv_recent :
  assert property (@(posedge clk) !checking || !slot_q || issued_q == '0
      || slot_age_q[PTR_W'(issued_q-1'b1)] == AGE_W'(1));

  f_inv_entry_address :
  assert property (@(posedge clk) !checking || WAVE_CNT_W'(entry) >= loaded_q
      || buffer_addr[entry] == entry_addr_q);

  for (genvar index = 0; index < MAX_WAVE; index++) begin : g_entry
    localparam logic [WAVE_CNT_W-1:0] INDEX = WAVE_CNT_W'(index);

    f_inv_live :
    assert property (@(posedge clk) !checking
        || u_dut.live_q[index] == (INDEX >= delivered_q && INDEX < loaded_q));

    f_inv_ram :
    assert property (@(posedge clk) !checking || INDEX >= loaded_q
        || (buffer_targets[index][ram] == entry_ram_q[index]
        && (!entry_ram_q[index] || buffer_stage[index] == ram_stage)));

    f_inv_delivered :
    assert property (@(posedge clk) !checking || INDEX >= issued_q
        || (slot_age_q[index] != '0 && (INDEX < delivered_q) == (slot_age_q[index] > AGE_W'(buffer_stage[index]))));

    f_inv_due :
    assert property (@(posedge clk) !checking || INDEX >= issued_q || INDEX < delivered_q
        || buffer_due[index] == u_dut.now_q + (STAGE_W + 1)'(buffer_stage[index])
        - (STAGE_W + 1)'(slot_age_q[index]));

    if (index + 1 < MAX_WAVE) begin : g_next
      f_inv_sorted :
      assert property (@(posedge clk) !checking || INDEX + 1'b1 >= loaded_q
          || buffer_stage[index] <= buffer_stage[index+1]);

      f_inv_age :
      assert property (@(posedge clk) !checking || INDEX + 1'b1 >= issued_q
          || slot_age_q[index+1] == AGE_MAX || slot_age_q[index] == slot_age_q[index+1] + 1'b1);
    end
  end

  // The last line bit is history only, since stages stop at LINE_W - 1
  for (genvar position = 0; position < LINE_W - 1; position++) begin : g_line
    localparam logic [AGE_W-1:0] AGE = AGE_W'(position + 1);

    logic pending_write;
    logic pending_slot;

    always_comb begin
      pending_write = 1'b0;
      pending_slot  = 1'b0;
      for (int index = 0; index < MAX_WAVE; index++) begin
        if (issued_mask[index] && slot_age_q[index] == AGE) begin
          pending_slot = 1'b1;
          if (entry_ram_q[index]) pending_write = 1'b1;
        end
      end
    end

    f_inv_key_line :
    assert property (@(posedge clk) !checking || position >= ram_stage
        || !key_line_q[position] || !pending_slot);

    f_inv_write_line :
    assert property (@(posedge clk) !checking || position >= ram_stage
        || write_line_q[position] == pending_write);

    f_inv_newer_reader :
    assert property (@(posedge clk) !checking || position >= ram_stage
        || !after_line_q[position] || (watch_q != WATCH_IDLE && watch_q != WATCH_ACTIVE
        && since_end_q > AGE && (!group_watched || slot_age_q[PTR_W'(issued_q-1'b1)] == since_end_q)));

    f_inv_older_reader :
    assert property (@(posedge clk) !checking || position >= ram_stage
        || !key_line_q[position] || after_line_q[position] || watch_q == WATCH_IDLE
        || since_start_q <= AGE - 1'b1);
  end

  f_inv_watch :
  assert property (@(posedge clk) !checking || (watch_q == WATCH_IDLE ?
      ram_writes_q == '0 && ram_done_q == '0 : group_watched ?
      ram_writes_q == count_below(
      entry_ram_q, issued_q
  ) && ram_done_q == count_below(
      entry_ram_q, delivered_q
  ) : ram_done_q == ram_writes_q));

  f_inv_replaced :
  assert property (@(posedge clk) !checking || !replaced_q || watch_q == WATCH_NEXT
      || (watch_q == WATCH_ENDED && issued_q == '0 && delivered_q == '0));

  f_inv_watch_ended :
  assert property (@(posedge clk) !checking || watch_q == WATCH_IDLE || watch_q == WATCH_ACTIVE
      || since_end_q != '0);

  f_inv_watch_active :
  assert property (@(posedge clk) !checking || watch_q != WATCH_ACTIVE
      || (slot_q && issued_q != '0 && since_start_q == AGE_W'(issued_q)));

  f_inv_watch_start :
  assert property (@(posedge clk) !checking || !group_watched
      || (slot_age_q[0] == since_start_q && (watch_q != WATCH_ENDED
      || (issued_q == loaded_q && slot_age_q[PTR_W'(issued_q-1'b1)] == since_end_q))));

  f_inv_watch_old :
  assert property (@(posedge clk) !checking || watch_q == WATCH_IDLE
      || since_start_q > AGE_W'(ram_stage) || ram_done_q == '0);

  f_inv_countdown :
  assert property (@(posedge clk) !checking || countdown_q == '0
      || (group_watched && WAVE_CNT_W'(entry) < issued_q && WAVE_CNT_W'(entry) >= delivered_q
      && entry_ram_q[entry]
      && AGE_W'(countdown_q) + slot_age_q[entry] == AGE_W'(ram_stage) + 1'b1));

endmodule
