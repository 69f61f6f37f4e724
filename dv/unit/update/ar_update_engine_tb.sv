// Unit test of the update engine
module ar_update_engine_tb;
  import ar_pkg::*;
  import ar_upd_tb_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned MIN_CHECKS = 10_000;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned NODE_BURST_WORDS = 64;
  localparam int unsigned NODE_BEATS = 4;
  localparam int unsigned SHORT_BURST_WORDS = 200;

  typedef struct {
    int unsigned table_id;
    int unsigned addr;
    int unsigned lower;
    int unsigned upper;
    bit          clear;
  } pending_read_t;

  logic clk = 1'b0;
  logic rst_n;
  logic init_done;
  logic upd_tvalid;
  logic upd_tready;
  logic [UPD_W-1:0] upd_tdata;
  logic upd_tlast;

  ar_op_if op[NUM_LANES] ();
  ar_wave_if wave[NUM_LANES] ();
  ar_stat_if stat ();
  ar_emq_if emq ();
  ar_stash_if stash ();

  logic [NUM_LANES-1:0] lane_valid;
  logic [NUM_LANES-1:0] lane_ready;
  op_t  [NUM_LANES-1:0] lane_op;
  logic [NUM_LANES-1:0] lane_retire;

  always #5 clk = !clk;

  // Exact-match messages stay unsupported here. The insert engine has its own
  // unit test, and the exact-match test of this folder drives the messages.
  ar_update_engine #(
      .TABLE_SHIFT(TB_TABLE_SHIFT),
      .EM_ENABLE  (1'b0)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_done (init_done),
      .upd_tvalid(upd_tvalid),
      .upd_tready(upd_tready),
      .upd_tdata (upd_tdata),
      .upd_tlast (upd_tlast),
      .op        (op),
      .wave      (wave),
      .emq       (emq),
      .stash     (stash),
      .stat      (stat)
  );

  assign emq.valid = 1'b0;
  assign emq.entry = '0;
  assign emq.dbe = '0;
  assign stash.valid = '0;
  for (genvar index = 0; index < STASH_DEPTH; index++) begin : g_stash
    assign stash.entry[index] = '0;
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    assign lane_valid[lane] = op[lane].valid;
    assign lane_op[lane] = op[lane].op;
    assign op[lane].ready = lane_ready[lane];
    assign wave[lane].retire = lane_retire[lane];
    assign wave[lane].epoch = '0;
    assign wave[lane].slot = 1'b0;
    assign wave[lane].last = 1'b0;
  end

  // Status signals that belong to other units
  ar_upd_tb_stat u_stat (
      .init_done(init_done),
      .stat     (stat)
  );

  // Test state
  prng random;
  update_model model;
  beat_t plan[$];
  int unsigned accept_cycle[$];
  int unsigned sent;
  int unsigned matched[NUM_LANES];
  int unsigned take_cycle[NUM_LANES][$];
  int unsigned retire_at[NUM_LANES][$];
  pending_read_t pending_reads[NUM_LANES][$];
  pending_read_t read_request;
  int unsigned records_seen;
  int unsigned errors_seen;
  int unsigned reads_done;
  int unsigned reverse_path_reads;
  int unsigned cycle;
  int unsigned checks;
  int unsigned failures;
  int unsigned full_stall_cycles;
  int unsigned queue_stall_cycles;
  int unsigned record_rises;
  int unsigned read_wait;
  int unsigned read_wait_max;
  logic [4:0] comp_count_q;

  // Controls, changed only on the falling edge
  bit stream_enable;
  bit present_first;
  bit read_enable;
  bit pop_hold;
  bit first_init_cycle;
  int unsigned valid_percent;
  int unsigned ready_percent[NUM_LANES];
  int unsigned pop_percent;
  int unsigned read_percent;
  int unsigned retire_delay_max;

  logic comp_pop_q;
  logic ind_valid_q;
  logic ind_lane_q;
  table_e ind_table_q;
  logic [ADDR_W-1:0] ind_addr_q;
  logic ind_clear_q;

  assign stat.comp_pop  = comp_pop_q;
  assign stat.ind_valid = ind_valid_q;
  assign stat.ind_lane  = ind_lane_q;
  assign stat.ind_table = ind_table_q;
  assign stat.ind_addr  = ind_addr_q;
  assign stat.ind_clear = ind_clear_q;

  // Some simulators stop at the first $error, so the verdict comes first
  function automatic void fail(string message);
    failures++;
    if (failures == 1) $display("TEST FAILED");
    if (failures <= MAX_REPORTS) $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  // Expected operations completed by beats before the given beat count
  function automatic int unsigned ops_before(int unsigned beats);
    int unsigned count = 0;
    foreach (model.ops[index]) if (model.ops[index].beat < beats) count = index + 1;
    return count;
  endfunction

  function automatic void schedule_retire(int unsigned lane);
    int unsigned due = cycle + random.range(1, retire_delay_max);
    if (retire_at[lane].size() != 0 && due <= retire_at[lane][$]) due = retire_at[lane][$] + 1;
    retire_at[lane].push_back(due);
  endfunction

  function automatic void take_op(int unsigned lane, op_t operation);
    if (operation.kind == OP_READ && !operation.wave) begin
      pending_read_t read;
      op_t expected = '0;
      if (pending_reads[lane].size() == 0) begin
        fail($sformatf("lane %0d: read nobody asked for", lane));
        return;
      end
      read = pending_reads[lane].pop_front();
      expected.kind = OP_READ;
      expected.table_id = table_e'(read.table_id);
      expected.addr = ADDR_W'(read.addr);
      expected.data[0] = read.clear;
      check(operation == expected, $sformatf(
            "lane %0d: read op table %0d addr %0h clear %0b, expected table %0d addr %0h clear %0b",
            lane,
            operation.table_id,
            operation.addr,
            operation.data[0],
            expected.table_id,
            expected.addr,
            expected.data[0]
            ));
      check(matched[lane] >= read.lower && matched[lane] <= read.upper, $sformatf(
            "lane %0d: read after %0d ops, expected %0d to %0d",
            lane,
            matched[lane],
            read.lower,
            read.upper
            ));
      reads_done++;
      if (read.table_id >= 27) reverse_path_reads++;
      return;
    end

    if (matched[lane] >= model.ops.size()) begin
      fail($sformatf("lane %0d: op beyond the expected %0d", lane, model.ops.size()));
      return;
    end
    begin
      op_t expected = model.ops[matched[lane]].operation;
      check(operation == expected, $sformatf(
            "lane %0d op %0d: kind %0d wave %0b/%0b table %0d addr %0h count %0d, expected kind %0d wave %0b/%0b table %0d addr %0h count %0d%s",
            lane,
            matched[lane],
            operation.kind,
            operation.wave,
            operation.wave_last,
            operation.table_id,
            operation.addr,
            operation.count_m1,
            expected.kind,
            expected.wave,
            expected.wave_last,
            expected.table_id,
            expected.addr,
            expected.count_m1,
            operation.data == expected.data ? "" : " (data differs)"
            ));
    end
    matched[lane]++;
    take_cycle[lane].push_back(cycle);
    if (operation.wave_last) schedule_retire(lane);
  endfunction

  function automatic void take_record(completion_t record);
    expected_record_t expected;
    completion_t want = '0;
    if (records_seen >= model.records.size()) begin
      fail("completion record beyond the expected");
      return;
    end
    expected = model.records[records_seen];
    want.epoch = EPOCH_W'(expected.epoch);
    want.error_count = 4'(expected.errors);
    want.status = commit_status_e'(expected.status);
    want.writes = 5'(expected.writes);
    want.unsupported = 8'(expected.unsupported);
    check(record == want, $sformatf("record %0d: %h, expected %h", records_seen, record, want));
    records_seen++;
  endfunction

  function automatic void take_error(logic [3:0] code, logic [63:0] header_word);
    if (errors_seen >= model.errors.size()) begin
      fail($sformatf("error code %0d beyond the expected", code));
      return;
    end
    check(code == model.errors[errors_seen].code && header_word == model.errors[errors_seen].header,
          $sformatf(
          "error %0d: code %0d header %h, expected code %0d header %h",
          errors_seen,
          code,
          header_word,
          model.errors[errors_seen].code,
          model.errors[errors_seen].header
          ));
    errors_seen++;
  endfunction

  // Monitors and drivers, all on the rising edge
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog");
      $finish;
    end

    if (upd_tready && !(rst_n && init_done)) fail("tready outside init done");

    // Update stream
    if (first_init_cycle && rst_n && init_done) begin
      check(upd_tvalid && upd_tready, "beat not taken in the first cycle of init done");
      first_init_cycle <= 1'b0;
    end
    if (upd_tvalid && init_done && !upd_tready && stat.comp_count == 5'd16) full_stall_cycles++;
    if (upd_tvalid && init_done && !upd_tready && dut.queue_room != '1) queue_stall_cycles++;

    if (upd_tvalid && upd_tready) begin
      check(sent < plan.size() && upd_tdata == plan[sent].data && upd_tlast == plan[sent].last,
            "stream driver out of step");
      accept_cycle.push_back(cycle);
      sent++;
    end
    if (!rst_n || !stream_enable) begin
      upd_tvalid <= 1'b0;
    end else if (!(upd_tvalid && !upd_tready)) begin
      if (sent < plan.size() && (present_first || random.chance(valid_percent))) begin
        upd_tvalid <= 1'b1;
        upd_tdata  <= plan[sent].data;
        upd_tlast  <= plan[sent].last;
      end else begin
        upd_tvalid <= 1'b0;
        upd_tdata  <= random.next();
        upd_tlast  <= random.chance(50);
      end
    end

    // Operation streams and wave retires
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      if (rst_n && lane_valid[lane] && lane_ready[lane]) take_op(lane, lane_op[lane]);
      lane_ready[lane] <= random.chance(ready_percent[lane]);
      if (rst_n && retire_at[lane].size() != 0 && retire_at[lane][0] <= cycle) begin
        void'(retire_at[lane].pop_front());
        lane_retire[lane] <= 1'b1;
      end else begin
        lane_retire[lane] <= 1'b0;
      end
    end

    // Completion records, each push seen as a rise of the count
    if (rst_n && stat.comp_count == comp_count_q + 5'd1) record_rises++;
    else if (rst_n && stat.comp_count != comp_count_q && stat.comp_count != comp_count_q - 5'd1)
      fail($sformatf("record count jumped from %0d to %0d", comp_count_q, stat.comp_count));
    comp_count_q <= stat.comp_count;
    if (rst_n && comp_pop_q && stat.comp_valid) take_record(stat.comp);
    comp_pop_q <= rst_n && !comp_pop_q && !pop_hold && stat.comp_valid && random.chance(
        pop_percent
    );

    // Error reports
    if (rst_n && stat.upd_error) take_error(stat.upd_error_code, stat.upd_error_hdr);

    // Indirect reads
    if (ind_valid_q) read_wait++;
    if (read_wait > read_wait_max) read_wait_max = read_wait;
    if (!rst_n) begin
      ind_valid_q <= 1'b0;
    end else if (ind_valid_q && stat.ind_ready) begin
      read_request.upper = ops_before(sent);
      pending_reads[ind_lane_q].push_back(read_request);
      ind_valid_q <= 1'b0;
    end else if (!ind_valid_q && read_enable && init_done && random.chance(read_percent)) begin
      read_request.table_id = random.range(0, NUM_TABLE_IDS - 1);
      read_request.addr = random.range(0, 32'hfffff);
      read_request.clear = random.chance(50);
      read_request.lower = ops_before(sent);
      ind_valid_q <= 1'b1;
      read_wait = 0;
      ind_lane_q  <= random.chance(50);
      ind_table_q <= table_e'(read_request.table_id);
      ind_addr_q  <= ADDR_W'(read_request.addr);
      ind_clear_q <= read_request.clear;
    end
  end

  bit passed = 1'b0;

  final begin
    if (!passed && failures == 0) $display("TEST FAILED");
  end

  // Segments
  task automatic start_segment(stream_builder builder);
    plan = builder.beats;
    model.run(plan);
    accept_cycle.delete();
    sent = 0;
    records_seen = 0;
    errors_seen = 0;
    record_rises = 0;
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      matched[lane] = 0;
      take_cycle[lane].delete();
      pending_reads[lane].delete();
    end
  endtask

  // Reset with the next segment's beat waiting for the first cycle of init done
  task automatic reset_into(stream_builder builder);
    @(negedge clk);
    stream_enable = 1'b0;
    read_enable = 1'b0;
    rst_n = 1'b0;
    init_done = 1'b0;
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) retire_at[lane].delete();
    repeat (random.range(1, 6)) @(negedge clk);
    rst_n = 1'b1;
    start_segment(builder);
    stream_enable = 1'b1;
    present_first = 1'b1;
    repeat (random.range(2, 40)) @(negedge clk);
    init_done = 1'b1;
    first_init_cycle = 1'b1;
    @(negedge clk);
    present_first = 1'b0;
  endtask

  task automatic finish_segment(string name);
    int unsigned wait_cycles = 0;
    while (!(sent == plan.size() && matched[0] == model.ops.size() &&
             matched[1] == model.ops.size() && records_seen == model.records.size() &&
             errors_seen == model.errors.size() && !ind_valid_q &&
             pending_reads[0].size() == 0 && pending_reads[1].size() == 0)) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 400_000) begin
        fail($sformatf(
             "%s: stuck with %0d of %0d beats, ops %0d/%0d of %0d, records %0d of %0d, errors %0d of %0d",
             name,
             sent,
             plan.size(),
             matched[0],
             matched[1],
             model.ops.size(),
             records_seen,
             model.records.size(),
             errors_seen,
             model.errors.size()
             ));
        return;
      end
    end
    repeat (20) @(negedge clk);
    check(stat.comp_count == '0 && !stat.comp_valid, $sformatf("%s: records left over", name));
    check(record_rises == model.records.size(), $sformatf(
          "%s: the record count rose %0d times for %0d records",
          name,
          record_rises,
          model.records.size()
          ));
    $display("%s: %0d beats, %0d ops, %0d records, %0d errors checked", name, plan.size(),
             model.ops.size(), model.records.size(), model.errors.size());
  endtask

  task automatic run_until_sent(int unsigned beats);
    while (sent < beats) @(negedge clk);
  endtask

  function automatic void set_traffic(int unsigned valid, int unsigned ready, int unsigned pop,
                                      int unsigned read);
    valid_percent = valid;
    ready_percent[0] = ready;
    ready_percent[1] = ready;
    pop_percent = pop;
    read_percent = read;
    read_enable = read != 0;
  endfunction

  // Every malformed case of the error code table, each in a batch of its own
  function automatic void add_malformed(stream_builder builder);
    int unsigned path_depth = depth_of(20);
    int unsigned group_depth = depth_of(21);

    // Unknown kind
    builder.beat(header(9, 3, 0, 0, 0), 1'b1);
    builder.commit(1);
    builder.beat(header(15, 20, 0, 1, 0), 1'b0);
    builder.beat(random.next(), 1'b0);
    builder.beat(random.next(), 1'b1);
    builder.commit(2);

    // Unknown or reserved table
    for (int unsigned table_id = 14; table_id <= 18; table_id++) begin
      if (table_id == 16 || table_id == 17) continue;
      builder.beat(header(random.range(0, 2), table_id, 0, 0, 0), 1'b0);
      builder.beat(random.next(), 1'b1);
    end
    builder.commit(0);
    builder.beat(header(KIND_BURST, 31, 0, 0, 1), 1'b0);
    builder.beat(random.next(), 1'b0);
    builder.beat(random.next(), 1'b1);
    builder.commit(3);
    builder.beat(header(KIND_INSERT, 3, 5, 0, 0), 1'b0);
    repeat (6) builder.beat(random.next(), 1'b0);
    builder.beat(random.next(), 1'b1);
    builder.commit(1);

    // Address out of range
    builder.beat(header(KIND_WRITE, 20, 0, path_depth, 0), 1'b0);
    builder.beat(random.next(), 1'b1);
    builder.commit(1);
    builder.beat(header(KIND_BURST, 21, 0, group_depth - 2, 2), 1'b0);
    repeat (2) builder.beat(random.next(), 1'b0);
    builder.beat(random.next(), 1'b1);
    builder.commit(1);
    builder.beat(header(KIND_WRITE, 2, 7, 7, 0), 1'b0);
    repeat (7) builder.beat(random.next(), 1'b0);
    builder.beat(random.next(), 1'b1);
    builder.commit(1);
    builder.beat(header(KIND_FILL, 2, 0, 1, 2), 1'b0);
    builder.beat(random.next(), 1'b1);
    builder.commit(1);
    builder.beat(header(KIND_WRITE, 25, 0, 1, 0), 1'b0);
    builder.beat(random.next(), 1'b1);
    builder.commit(1);

    // Reverse-path tables past their depth: the map and sets scaled, the roots not
    builder.beat(header(KIND_WRITE, 29, 0, depth_of(29), 0), 1'b0);
    builder.beat(random.next(), 1'b1);
    builder.commit(1);
    builder.beat(header(KIND_BURST, 30, 3, depth_of(30) - 1, 1), 1'b0);
    repeat (7) builder.beat(random.next(), 1'b0);
    builder.beat(random.next(), 1'b1);
    builder.commit(1);
    builder.beat(header(KIND_FILL, 27, 7, 4095, 1), 1'b0);
    repeat (7) builder.beat(random.next(), 1'b0);
    builder.beat(random.next(), 1'b1);
    builder.commit(1);
    builder.beat(header(KIND_WRITE, 28, 0, 4096, 0), 1'b0);
    builder.beat(random.next(), 1'b1);
    builder.commit(1);

    // Bad length or count
    builder.beat(header(KIND_WRITE, 20, 1, 5, 0), 1'b0);
    builder.beat(random.next(), 1'b0);
    builder.beat(random.next(), 1'b1);
    builder.commit(1);
    builder.beat(header(KIND_WRITE, 20, 0, 5, 1), 1'b0);
    builder.beat(random.next(), 1'b1);
    builder.commit(1);

    // Reverse-path words and the carve word longer than their width allows
    builder.beat(header(KIND_WRITE, 30, 4, 1, 0), 1'b0);
    repeat (4) builder.beat(random.next(), 1'b0);
    builder.beat(random.next(), 1'b1);
    builder.commit(1);
    builder.beat(header(KIND_BURST, 30, 7, 0, 0), 1'b0);
    repeat (7) builder.beat(random.next(), 1'b0);
    builder.beat(random.next(), 1'b1);
    builder.commit(1);
    builder.beat(header(KIND_FILL, 29, 1, 2, 3), 1'b0);
    builder.beat(random.next(), 1'b0);
    builder.beat(random.next(), 1'b1);
    builder.commit(1);
    builder.beat(header(KIND_WRITE, 13, 1, 4, 0), 1'b0);
    builder.beat(random.next(), 1'b0);
    builder.beat(random.next(), 1'b1);
    builder.commit(1);
    builder.beat(header(KIND_WRITE, 27, 7, 9, 1), 1'b0);
    repeat (7) builder.beat(random.next(), 1'b0);
    builder.beat(random.next(), 1'b1);
    builder.commit(1);
    builder.beat(header(KIND_INSERT, EM_TABLE, 4, 0, 0), 1'b0);
    repeat (5) builder.beat(random.next(), 1'b0);
    builder.beat(random.next(), 1'b1);
    builder.beat(header(KIND_DELETE, EM_TABLE, 5, 0, 0), 1'b0);
    builder.beat(random.next(), 1'b1);
    builder.beat(header(KIND_REPAIR, EM_TABLE, 1, 0, 0), 1'b0);
    builder.beat(random.next(), 1'b0);
    builder.beat(random.next(), 1'b1);
    builder.commit(1);

    // TLAST before the last beat
    builder.beat(header(KIND_WRITE, 5, 7, 3, 0), 1'b0);
    repeat (3) builder.beat(random.next(), 1'b0);
    builder.beat(random.next(), 1'b1);
    builder.commit(1);
    builder.beat(header(KIND_WRITE, 20, 0, 3, 0), 1'b1);
    builder.commit(1);
    builder.beat(header(KIND_BURST, 21, 0, 4, 3), 1'b0);
    builder.beat(random.next(), 1'b0);
    builder.beat(random.next(), 1'b1);
    builder.commit(1);
    builder.beat(header(KIND_COMMIT, 0, 0, 0, 3), 1'b1);
    builder.commit_header(2);
    builder.part(20, 1, 1'b0);
    builder.beat(header(KIND_WRITE, 21, 0, 1, 0), 1'b1);
    builder.commit_header(2);
    builder.part(22, 1, 1'b0);
    builder.beat(header(KIND_WRITE, 5, 7, 2, 0), 1'b0);
    repeat (2) builder.beat(random.next(), 1'b0);
    builder.beat(random.next(), 1'b1);

    // Last beat without TLAST, the next message goes with the discard
    builder.beat(header(KIND_WRITE, 20, 0, 3, 0), 1'b0);
    builder.beat(random.next(), 1'b0);
    builder.write(21, 4);
    builder.commit(1);
    builder.beat(header(KIND_COMMIT, 0, 0, 0, 0), 1'b0);
    builder.beat(random.next(), 1'b0);
    builder.beat(random.next(), 1'b1);
    builder.commit_header(2);
    builder.part(23, 1, 1'b0);
    builder.part(24, 2, 1'b0);
    builder.beat(random.next(), 1'b1);

    // Commit with more than 16 writes
    builder.beat(header(KIND_COMMIT, 0, 0, 0, 17), 1'b1);
    builder.beat(header(KIND_COMMIT, 0, 0, 0, 100), 1'b0);
    repeat (4) builder.beat(random.next(), 1'b0);
    builder.beat(random.next(), 1'b1);

    // Commit parts that are not valid writes
    builder.commit_header(3);
    builder.part(20, 1, 1'b0);
    builder.burst(21, 1, 2);
    builder.commit_header(2);
    builder.beat(header(KIND_WRITE, 16, 0, 0, 0), 1'b0);
    builder.beat(random.next(), 1'b0);
    builder.part(20, 1, 1'b1);
    builder.commit_header(1);
    builder.beat(header(KIND_WRITE, 24, 0, depth_of(24), 0), 1'b0);
    builder.beat(random.next(), 1'b1);
    builder.commit_header(1);
    builder.beat(header(11, 24, 0, 0, 0), 1'b1);
    builder.commit(1);
    builder.commit_header(1);
    builder.fill(20, 3, 1);
    builder.commit(1);
    builder.commit_header(2);
    builder.part(29, 1, 1'b0);
    builder.beat(header(KIND_WRITE, 30, 0, depth_of(30), 0), 1'b0);
    builder.beat(random.next(), 1'b1);
    builder.commit(1);
    builder.commit_header(1);
    builder.beat(header(KIND_WRITE, 29, 1, 0, 0), 1'b0);
    builder.beat(random.next(), 1'b0);
    builder.beat(random.next(), 1'b1);
    builder.commit(1);

    // Several faults in one batch, the count saturating at 15
    for (int unsigned index = 0; index < 17; index++) builder.beat(header(12, 0, 0, 0, 0), 1'b1);
    builder.exact_match(KIND_INSERT);
    builder.commit(2);
  endfunction

  // Shadow messages of the reverse-path tables: ends of each range, whole words, short words
  function automatic void add_reverse_path(stream_builder builder);
    builder.write(27, 0);
    builder.write(28, 4095);
    builder.burst(27, 4093, 3);
    builder.burst(28, 100, 2, 3);
    builder.fill(27, 0, 4096);
    builder.fill(28, 17, 9);
    builder.write(29, depth_of(29) - 1);
    builder.burst(29, 0, 12);
    builder.fill(29, 0, depth_of(29));
    builder.write(30, 0);
    builder.burst(30, depth_of(30) - 5, 5);
    builder.burst(30, 7, 3, 2);
    builder.fill(30, 1, depth_of(30) - 1);
    for (int unsigned column = 0; column < 8; column++) builder.write(13, column);
    builder.commit(0);
  endfunction

  function automatic void add_commits(stream_builder builder);
    int unsigned table_ids[$];
    int unsigned addrs[$];

    builder.commit(0);
    builder.commit(16);

    // Carve words in falling column order come out reversed
    for (int unsigned column = 8; column > 0; column--) begin
      table_ids.push_back(13);
      addrs.push_back(column - 1);
    end
    table_ids.push_back(20);
    addrs.push_back(3);
    table_ids.push_back(0);
    addrs.push_back(3);
    builder.commit_parts(table_ids, addrs);

    // Equal stages and one word written twice keep their order
    table_ids.delete();
    addrs.delete();
    for (int unsigned index = 0; index < 16; index++) begin
      table_ids.push_back(index % 2 == 0 ? 24 : 3);
      addrs.push_back(index % 4);
    end
    builder.commit_parts(table_ids, addrs);

    // Reverse-path words among the others, stages 0, 30 and 33 beside 2, 3, 26, 29, 34 and 35,
    // and a map entry written twice
    table_ids.delete();
    addrs.delete();
    table_ids = {30, 24, 29, 27, 17, 13, 19, 28, 3, 20, 29, 30, 16, 2, 29, 27};
    addrs = {1, 2, 5, 4095, 3, 7, 0, 0, 5, 9, 5, depth_of(30) - 1, 2, 0, depth_of(29) - 1, 6};
    builder.commit_parts(table_ids, addrs);

    // Exact-match messages are counted, the count saturating at 255
    builder.exact_match(KIND_INSERT);
    builder.exact_match(KIND_DELETE);
    builder.exact_match(KIND_REPAIR);
    builder.commit(1);
    for (int unsigned index = 0; index < 260; index++) builder.exact_match(KIND_REPAIR);
    builder.commit(0);
  endfunction

  // Random messages. A malformed pick copies three TLAST-ended pieces of the
  // directed list from a random TLAST on, so faults meet random neighbours.
  function automatic void add_random(stream_builder builder, int unsigned messages,
                                     int unsigned malformed_percent);
    for (int unsigned index = 0; index < messages; index++) begin
      int unsigned pick = random.range(0, 99);
      if (pick < malformed_percent) begin
        stream_builder directed = new(random);
        int unsigned   skip = random.range(0, 30);
        int unsigned   position = 0;
        int unsigned   pieces = 0;
        add_malformed(directed);
        while (position < directed.beats.size() && skip > 0) begin
          if (directed.beats[position].last) skip--;
          position++;
        end
        while (position < directed.beats.size() && pieces < 3) begin
          builder.beats.push_back(directed.beats[position]);
          if (directed.beats[position].last) pieces++;
          position++;
        end
      end else if (pick < malformed_percent + 15) begin
        builder.commit(random.range(0, MAX_WAVE));
      end else if (pick < malformed_percent + 20) begin
        case (random.range(
            0, 2
        ))
          0: builder.exact_match(KIND_INSERT);
          1: builder.exact_match(KIND_DELETE);
          default: builder.exact_match(KIND_REPAIR);
        endcase
      end else begin
        builder.shadow();
      end
    end
    builder.commit(random.range(0, 4));
  endfunction

  // Scenario
  initial begin
    int unsigned seed;
    stream_builder builder;
    int unsigned fib_tables[$];
    int unsigned fib_addrs[$];
    int unsigned one_table[$];
    int unsigned one_addr[$];
    int unsigned commits_first;
    int unsigned commits_last;

    if (!$value$plusargs("seed=%d", seed)) seed = $urandom();
    $display("seed %0d", seed);
    random = new(seed);
    model = new();

    rst_n = 1'b0;
    init_done = 1'b0;
    upd_tvalid = 1'b0;
    upd_tdata = '0;
    upd_tlast = 1'b0;
    lane_ready = '0;
    lane_retire = '0;
    comp_pop_q = 1'b0;
    ind_valid_q = 1'b0;
    ind_lane_q = 1'b0;
    ind_table_q = TBL_VRF_BIND;
    ind_addr_q = '0;
    ind_clear_q = 1'b0;
    stream_enable = 1'b0;
    present_first = 1'b0;
    read_enable = 1'b0;
    pop_hold = 1'b0;
    first_init_cycle = 1'b0;
    retire_delay_max = 40;
    set_traffic(70, 70, 30, 0);
    for (int unsigned index = 0; index < MAX_WAVE; index++) begin
      fib_tables.push_back(20 + index % 5);
      fib_addrs.push_back(index);
    end
    one_table.push_back(21);
    one_addr.push_back(7);

    // Directed messages, then random ones, with backpressure and indirect reads
    builder = new(random);
    builder.shadow();
    add_reverse_path(builder);
    add_commits(builder);
    add_malformed(builder);
    add_random(builder, 150, 5);
    set_traffic(60, 60, 20, 2);
    reset_into(builder);
    read_enable = 1'b1;
    finish_segment("directed");

    // Reset in the middle of a batch
    builder = new(random);
    add_random(builder, 40, 0);
    builder.burst(20, 0, 50);
    begin
      automatic int unsigned cut = builder.beats.size() - 20;
      builder.commit(3);
      reset_into(builder);
      read_enable = 1'b1;
      run_until_sent(cut);
      repeat (random.range(0, 3)) @(negedge clk);
      check(sent < cut + 20, "reset missed the inside of the batch");
    end

    // Reset in the middle of a commit
    builder = new(random);
    add_random(builder, 30, 0);
    begin
      automatic int unsigned commit_start = builder.beats.size();
      automatic int unsigned commit_end;
      builder.commit(16);
      commit_end = builder.beats.size() - 1;
      builder.commit(2);
      reset_into(builder);
      run_until_sent(commit_end - 29);
      repeat (random.range(0, 3)) @(negedge clk);
      check(sent > commit_start && sent < commit_end, "reset missed the inside of the commit");
    end

    // Throughput with no gaps and no backpressure
    builder = new(random);
    builder.burst(12, 0, NODE_BURST_WORDS, NODE_BEATS);
    builder.burst(20, 0, SHORT_BURST_WORDS);
    builder.commit(2);

    // Commits back to back, each parsed while the wave before it is pushed
    builder.exact_match(KIND_REPAIR);
    builder.exact_match(KIND_REPAIR);
    commits_first = builder.beats.size();
    for (int unsigned index = 0; index < 6; index++) builder.commit_parts(one_table, one_addr);
    for (int unsigned index = 0; index < 3; index++) builder.commit_parts(fib_tables, fib_addrs);
    commits_last = builder.beats.size() - 1;

    set_traffic(100, 100, 100, 0);
    reset_into(builder);
    finish_segment("throughput");
    check(accept_cycle[commits_last] - accept_cycle[commits_first] == commits_last - commits_first,
          "back-to-back commits were not taken at one beat per cycle");
    begin
      automatic int unsigned first = 1 + NODE_BURST_WORDS * NODE_BEATS + 1;
      automatic int unsigned last = first + SHORT_BURST_WORDS - 1;
      check(accept_cycle[last] - accept_cycle[first] == SHORT_BURST_WORDS - 1, $sformatf(
            "one-beat words took %0d cycles for %0d beats",
            accept_cycle[last] - accept_cycle[first] + 1,
            SHORT_BURST_WORDS
            ));
      for (int unsigned index = 1; index < NODE_BURST_WORDS; index++) begin
        check(take_cycle[0][index] - take_cycle[0][index-1] == NODE_BEATS, $sformatf(
              "node %0d came %0d cycles after the one before",
              index,
              take_cycle[0][index] - take_cycle[0][index-1]
              ));
      end
    end

    // Indirect reads in a stream without gaps must not wait for its end
    builder = new(random);
    builder.burst(20, 0, 600);
    builder.commit(1);
    set_traffic(100, 100, 100, 5);
    reset_into(builder);
    read_enable   = 1'b1;
    read_wait_max = 0;
    run_until_sent(550);
    check(read_wait_max <= 16, $sformatf("an indirect read waited %0d cycles", read_wait_max));
    finish_segment("reads");

    // Full queues on one lane, then a full completion FIFO
    builder = new(random);
    for (int unsigned index = 0; index < 200; index++) builder.write(20, index % depth_of(20));
    for (int unsigned index = 0; index < 24; index++) begin
      builder.write(21, index);
      builder.commit(random.range(0, 3));
    end
    set_traffic(100, 80, 50, 1);
    reset_into(builder);
    read_enable = 1'b1;
    ready_percent[1] = 0;
    pop_hold = 1'b1;
    repeat (1500) @(negedge clk);
    check(queue_stall_cycles > 0, "the stream never waited for queue room");

    // Drain slower than the stream fills, so commits end behind a held write
    ready_percent[1] = 10;
    repeat (3000) @(negedge clk);
    ready_percent[1] = 100;
    repeat (500) @(negedge clk);
    check(full_stall_cycles > 0, "the stream never waited for a completion record");
    check(records_seen == 0 && stat.comp_count == 5'd16, "completion FIFO did not fill");
    pop_hold = 1'b0;
    finish_segment("full queues");

    // Long random run
    builder = new(random);
    add_random(builder, 1500, 3);
    set_traffic(50, 50, 30, 2);
    retire_delay_max = 120;
    reset_into(builder);
    read_enable = 1'b1;
    fork
      begin
        repeat (4) begin
          repeat (random.range(300, 2000)) @(negedge clk);
          ready_percent[random.range(0, 1)] = random.range(10, 100);
          valid_percent = random.range(10, 100);
        end
      end
    join_none
    finish_segment("random");

    $display("%0d checks, %0d reads (%0d of reverse-path tables), %0d failures", checks,
             reads_done, reverse_path_reads, failures);
    check(reverse_path_reads > 0, "no indirect read of a reverse-path table");
    if (failures == 0 && checks >= MIN_CHECKS) begin
      passed = 1'b1;
      $display("TEST PASSED");
    end else begin
      if (checks < MIN_CHECKS)
        $error("only %0d checks ran, at least %0d needed", checks, MIN_CHECKS);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
