// Unit test of the exact-match insert engine with two behavioural lanes
module ar_cuckoo_tb;
  import ar_pkg::*;
  import ar_upd_pkg::*;
  import ar_cuckoo_tb_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned MAX_KEYS = 4096;
  localparam int unsigned MAX_BATCHES = 8192;
  localparam int unsigned SAMPLES_PER_CYCLE = 2;
  localparam int unsigned CHURN_BATCHES = 150;
  localparam int unsigned EPOCHS = 64;
  localparam int unsigned EPOCH_KEYS = 32;
  localparam int unsigned HOLD_CYCLES = 5000;
  // Fill at the first failed insert that the double-width and mixed runs
  // must reach, in percent of the table slots
  localparam int unsigned DOUBLE_FILL_MIN = 45;
  localparam int unsigned MIXED_FILL_MIN = 70;

  typedef struct {
    bit          wave;
    int unsigned batch;
    op_t         operation;
  } item_t;

  typedef struct {
    int unsigned                   due;
    em_entry_t [NUM_EM_TABLES-1:0] entry;
    logic [NUM_EM_TABLES-1:0]      dbe;
  } quad_return_t;

  typedef struct packed {
    logic        stash;
    logic [1:0]  table_sel;
    logic [13:0] index;
    em_entry_t   data;
  } part_rec_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  ar_em_req_if req ();
  ar_emq_if emq ();
  ar_stash_if stash ();

  logic [7:0] kick_bound;
  logic op_valid;
  logic op_ready;
  logic [NUM_LANES-1:0] op_lanes;
  op_t op;
  logic part_valid;
  logic [PART_W-1:0] part_index;
  table_e part_table;
  logic [ADDR_W-1:0] part_addr;
  logic [NODE_W-1:0] part_data;
  logic [STAGE_W-1:0] part_stage;
  logic landed;
  logic [7:0] insert_ok_count;
  logic [7:0] insert_fail_count;
  logic [7:0] delete_count;
  logic dbe_count;
  logic repair_alone;
  logic em_insert_ok;
  logic em_insert_fail;
  logic em_delete;
  logic [STASH_INDEX_W:0] stash_used;

  always #5 clk = !clk;

  ar_cuckoo_insert #(
      .TABLE_SHIFT(TB_TABLE_SHIFT)
  ) dut (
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
      .repair_alone     (repair_alone),
      .em_insert_ok     (em_insert_ok),
      .em_insert_fail   (em_insert_fail),
      .em_delete        (em_delete),
      .stash_used       (stash_used)
  );

  // Lane state
  em_entry_t mem[NUM_LANES][NUM_EM_TABLES][TB_DEPTH];
  logic [NUM_LANES-1:0][STASH_DEPTH-1:0] stash_valid;
  stash_entry_t stash_data[STASH_DEPTH];
  item_t lane_queue[NUM_LANES][$];
  quad_return_t returns[$];
  int unsigned lane_applied[NUM_LANES];
  int unsigned landed_count;
  int unsigned land_wait;
  bit land_hold;
  bit dbe_flag[NUM_EM_TABLES][TB_DEPTH];
  // Check bits damaged in one lane's copy alone. The merge then passes on the
  // other lane's copy, and a write to the slot in that lane heals it.
  bit lane_dbe[NUM_LANES][NUM_EM_TABLES][TB_DEPTH];
  int unsigned lane_dbe_reads;

  for (genvar index = 0; index < STASH_DEPTH; index++) begin : g_stash
    assign stash.entry[index] = stash_data[index];
  end
  assign stash.valid = stash_valid;

  // Commit parts by batch
  part_rec_t batch_parts[MAX_BATCHES][MAX_WAVE];
  int unsigned batch_part_count[MAX_BATCHES];

  // Key pool and the reference model: which keys each committed state holds
  logic [KEY_W-1:0] pool_key[MAX_KEYS];
  bit pool_wide[MAX_KEYS];
  logic [EM_CLASS_W-1:0] pool_class[MAX_KEYS];
  int unsigned pool_slot[MAX_KEYS][NUM_EM_TABLES];
  int unsigned pool_size;
  bit done_present[MAX_KEYS];
  leaf_res_t done_result[MAX_KEYS];
  bit batch_present[MAX_KEYS];
  leaf_res_t batch_result[MAX_KEYS];
  int last_touch[MAX_KEYS];
  int unsigned done_class[NUM_EM_CLASSES];
  int unsigned batch_class[NUM_EM_CLASSES];
  em_limit_t limit_model[NUM_EM_CLASSES];

  // Test state
  prng random;
  int unsigned seed;
  int unsigned cycle;
  int unsigned checks;
  int unsigned failures;
  int unsigned batch;
  int unsigned ok_seen;
  int unsigned fail_seen;
  int unsigned delete_seen;
  int unsigned moves_seen;
  int unsigned moves_total;
  int unsigned stash_full_recent;
  int unsigned batch_inserts;
  int unsigned batch_deletes;
  bit batch_dbe;
  bit batch_alone;
  int unsigned walk_count;
  int unsigned ready_percent;
  int unsigned pop_percent[NUM_LANES];
  em_entry_t dbe_entries[$];
  int unsigned half_moves_seen;
  // Random runs write the kick-out bound while a message is in the engine
  int unsigned bound_writes;

  // Directed cases: lane holds and the key set of every epoch
  string case_name;
  bit setup_done = 1'b0;
  int unsigned case_group = 0;
  bit trace;
  // Run mode: single-width keys first (the default), double-width, or mixed
  string mode;
  int unsigned fill_double_percent;
  int unsigned churn_double_percent;
  int unsigned hold_until[NUM_LANES];
  int unsigned quad_extra;
  int unsigned quad_returned;
  int unsigned lane_quads[NUM_LANES];
  int unsigned lane_quads_first[NUM_LANES];
  bit epoch_present[EPOCHS][EPOCH_KEYS];
  leaf_res_t epoch_result[EPOCHS][EPOCH_KEYS];
  // Operation port held from the next offered write, and what it took
  int unsigned write_hold;
  int unsigned port_hold_until;
  bit record_ops;
  op_t accepted_ops[$];
  // Cycles in which the engine's home read found the port busy
  int unsigned home_read_waits;

  // Some simulators stop at the first $error, so the verdict comes first
  function automatic void fail(string message);
    failures++;
    if (failures == 1) $display("TEST FAILED");
    if (failures <= MAX_REPORTS) $error("cycle %0d: %s", cycle, message);
    // A failed run has nothing more to show, so it ends here
    if (failures == MAX_REPORTS) $finish;
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  // Independent lookup of one pool key in one lane, as the specification states it
  function automatic void lookup(int unsigned lane, int unsigned id, output bit hit,
                                 output leaf_res_t result, output int unsigned copies,
                                 output bit in_stash);
    logic [EM_HALF_W-1:0] high;
    logic [EM_HALF_W-1:0] low;
    high = pool_key[id][KEY_W-1-:EM_HALF_W];
    low = EM_HALF_W'(pool_key[id][EM_SINGLE_LSB-1:0]);
    hit = 1'b0;
    result = '0;
    copies = 0;
    in_stash = 1'b0;
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      em_entry_t entry = mem[lane][t][pool_slot[id][t]];
      if (!pool_wide[id]) begin
        if (entry.side.valid && !entry.side.wide && entry.side.key_class == pool_class[id] &&
            entry.key == high) begin
          copies++;
          if (!hit) result = entry.side.result;
          hit = 1'b1;
        end
      end else if (entry.side.valid && entry.side.wide && !entry.side.half &&
                   entry.side.key_class == pool_class[id] && entry.key == high) begin
        int unsigned u = entry.side.partner_table;
        if (u != t && entry.side.partner_index == 14'(pool_slot[id][u])) begin
          em_entry_t other = mem[lane][u][pool_slot[id][u]];
          if (other.side.valid && other.side.wide && other.side.half &&
              other.side.key_class == pool_class[id] && other.key == low &&
              other.side.partner_table == 2'(t) && other.side.partner_index == 14'(pool_slot[id][t])) begin
            copies++;
            if (!hit) result = entry.side.result;
            hit = 1'b1;
          end
        end
      end
    end
    for (int unsigned index = 0; index < STASH_DEPTH; index++) begin
      if (stash_valid[lane][index] && stash_data[index].key == pool_key[id] &&
          stash_data[index].wide == pool_wide[id] && stash_data[index].key_class == pool_class[id]) begin
        copies++;
        if (!hit) begin
          result   = stash_data[index].result;
          in_stash = 1'b1;
        end
        hit = 1'b1;
      end
    end
  endfunction

  // A key whose last change this lane has applied must answer as committed
  function automatic void check_key(int unsigned lane, int unsigned id);
    bit hit;
    bit in_stash;
    leaf_res_t result;
    int unsigned copies;
    if (last_touch[id] >= int'(lane_applied[lane])) return;
    lookup(lane, id, hit, result, copies, in_stash);
    check(hit == done_present[id], $sformatf(
          "lane %0d key %0d: hit %0b, expected %0b (last change in batch %0d, lane at %0d)",
          lane,
          id,
          hit,
          done_present[id],
          last_touch[id],
          lane_applied[lane]
          ));
    if (hit && done_present[id]) begin
      check(result == done_result[id], $sformatf(
            "lane %0d key %0d: result %h, expected %h", lane, id, result, done_result[id]));
    end
  endfunction

  // A lane that has just applied a wave must hold the key set of that epoch,
  // also for keys that later batches change
  function automatic void check_epoch(int unsigned lane, int unsigned number);
    for (int unsigned id = 0; id < pool_size && id < EPOCH_KEYS; id++) begin
      bit hit;
      bit in_stash;
      leaf_res_t result;
      int unsigned copies;
      lookup(lane, id, hit, result, copies, in_stash);
      check(hit == epoch_present[number][id], $sformatf(
            "lane %0d at epoch %0d: key %0d hit %0b, expected %0b",
            lane,
            number + 1,
            id,
            hit,
            epoch_present[number][id]
            ));
      if (hit && epoch_present[number][id]) begin
        check(result == epoch_result[number][id], $sformatf(
              "lane %0d at epoch %0d: key %0d result %h, expected %h",
              lane,
              number + 1,
              id,
              result,
              epoch_result[number][id]
              ));
      end
    end
  endfunction

  function automatic string describe(em_entry_t entry);
    if (!entry.side.valid) return "empty";
    if (!entry.side.wide) return $sformatf("single %h", entry.key[EM_HALF_W-1-:32]);
    return $sformatf("half %0d %h linked to table %0d slot %0d", entry.side.half,
                     entry.key[EM_HALF_W-1-:32], entry.side.partner_table,
                     entry.side.partner_index);
  endfunction

  function automatic void apply_wave(int unsigned lane, int unsigned number);
    for (int unsigned part = 0; part < batch_part_count[number]; part++) begin
      part_rec_t rec = batch_parts[number][part];
      if (rec.stash) begin
        stash_valid[lane][rec.index[STASH_INDEX_W-1:0]] = rec.data.key[0];
      end else begin
        mem[lane][rec.table_sel][rec.index] = rec.data;
        lane_dbe[lane][rec.table_sel][rec.index] = 1'b0;
      end
    end
    lane_applied[lane]++;
    for (int unsigned id = 0; id < pool_size; id++) check_key(lane, id);
    if (case_name != "" && number < EPOCHS) check_epoch(lane, number);
  endfunction

  // One operation leaves a lane queue
  function automatic void perform(int unsigned lane, item_t item);
    op_t operation = item.operation;
    if (item.wave) begin
      apply_wave(lane, item.batch);
      return;
    end
    check(operation.table_id == TBL_EM && !operation.wave,
          "operation is not an ordinary exact-match op");
    if (operation.kind == OP_EMQUAD) begin
      quad_return_t ret;
      // Both lanes get every quad read. The first lane to perform one answers it and the
      // other lane's copy is dropped, as the merge of the two answer streams does.
      lane_quads[lane]++;
      if (lane_quads[lane] <= lane_quads[NUM_LANES-1-lane]) return;
      lane_quads_first[lane]++;
      ret.due = cycle + random.range(2, 8) + quad_extra;
      if (returns.size() != 0 && ret.due <= returns[$].due) ret.due = returns[$].due + 1;
      for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
        int unsigned index = operation.data[HASH_W*t+:HASH_W];
        check(index < TB_DEPTH, "quad read index past the table");
        ret.entry[t] = mem[lane][t][index%TB_DEPTH];
        ret.dbe[t]   = dbe_flag[t][index%TB_DEPTH];
        if (lane_dbe[lane][t][index%TB_DEPTH] && !ret.dbe[t]) begin
          ret.entry[t] = mem[NUM_LANES-1-lane][t][index%TB_DEPTH];
          lane_dbe_reads++;
        end
        // An uncorrectable read returns garbage
        if (ret.dbe[t]) ret.entry[t] = em_entry_t'(random.key());
      end
      if (ret.dbe != '0) batch_dbe = 1'b1;
      returns.push_back(ret);
    end else if (operation.kind == OP_WRITE) begin
      int unsigned t = operation.addr[15:14];
      int unsigned index = operation.addr[13:0];
      em_entry_t   data = em_entry_t'(operation.data[EM_ENTRY_W-1:0]);
      em_entry_t   old;
      int unsigned touched[$];
      bit          hit_before[$];
      leaf_res_t   result_before[$];
      check(index < TB_DEPTH, "write index past the table");
      old = mem[lane][t][index%TB_DEPTH];
      check(!dbe_flag[t][index%TB_DEPTH], $sformatf(
            "lane %0d: ordinary write to table %0d slot %0d, which reads uncorrectable", lane, t,
            index));
      // Every key that reads this slot must answer alike before and after:
      // a move or a link rewrite never changes a lookup
      for (int unsigned id = 0; id < pool_size; id++) begin
        if (pool_slot[id][t] == index) begin
          bit hit;
          bit in_stash;
          leaf_res_t result;
          int unsigned copies;
          lookup(lane, id, hit, result, copies, in_stash);
          touched.push_back(id);
          hit_before.push_back(hit);
          result_before.push_back(result);
        end
      end
      if (data.side.valid) begin
        foreach (dbe_entries[k]) begin
          check(!(data.key == dbe_entries[k].key && data.side.wide == dbe_entries[k].side.wide &&
                  data.side.half == dbe_entries[k].side.half),
                "an entry in an uncorrectable slot was moved");
        end
        // A half's partner gets its link rewritten in place, which is not a move
        if (lane == 0 && !(old.side.valid && old.key == data.key &&
                           old.side.wide && data.side.wide && old.side.half == data.side.half)) begin
          moves_seen++;
          if (data.side.wide) half_moves_seen++;
        end
      end
      mem[lane][t][index%TB_DEPTH] = data;
      lane_dbe[lane][t][index%TB_DEPTH] = 1'b0;
      foreach (touched[k]) begin
        bit hit;
        bit in_stash;
        leaf_res_t result;
        int unsigned copies;
        lookup(lane, touched[k], hit, result, copies, in_stash);
        check(hit == hit_before[k] && (!hit || result == result_before[k]), $sformatf(
              "lane %0d: write to table %0d slot %0d (%s) changes key %0d%s from hit %0b result %h to hit %0b result %h",
              lane, t, index, describe(data), touched[k], pool_wide[touched[k]] ? " (double)" : "",
              hit_before[k], result_before[k], hit, result));
      end
    end else begin
      fail($sformatf("unexpected operation kind %0d", operation.kind));
    end
  endfunction

  // Every clock counts, reset included, so a run that never leaves its
  // start-up wait ends here as well
  int unsigned clocks;
  always @(negedge clk) begin
    clocks++;
    if (clocks > WATCHDOG_CYCLES) begin
      fail("watchdog");
      $finish;
    end
  end

  // Slots that a committed batch writes stay locked until its completion
  function automatic void check_unlocked(op_t operation);
    int unsigned t = operation.addr[15:14];
    int unsigned index = operation.addr[13:0];
    for (int unsigned number = landed_count; number < batch && number < MAX_BATCHES; number++) begin
      for (int unsigned part = 0; part < batch_part_count[number]; part++) begin
        part_rec_t rec = batch_parts[number][part];
        if (!rec.stash && rec.table_sel == t && rec.index == index) begin
          fail($sformatf("write to table %0d slot %0d, which batch %0d locks until it lands", t,
                         index, number));
        end
      end
    end
  endfunction

  // Lanes, quad read returns and completions, all on the falling edge
  always @(negedge clk) begin
    if (rst_n) begin
      bit ready_next;
      cycle++;

      // Operation port
      ready_next = random.chance(ready_percent);
      if (write_hold != 0 && op_valid && op.kind == OP_WRITE) begin
        port_hold_until = cycle + write_hold;
        write_hold = 0;
      end
      if (cycle < port_hold_until) ready_next = 1'b0;
      if (op_valid && !ready_next && dut.state_q.name() == "S_HOME_READ") home_read_waits++;
      if (op_valid && ready_next && record_ops) accepted_ops.push_back(op);
      if (op_valid && ready_next) begin
        check(op_lanes == 2'b01 || op_lanes == 2'b11, "operation lane mask");
        if (op.kind == OP_WRITE) check_unlocked(op);
        if (trace) begin
          if (op.kind == OP_EMQUAD)
            $display("trace %0d: quad read %0d %0d %0d %0d", cycle, op.data[15:0], op.data[31:16],
                     op.data[47:32], op.data[63:48]);
          else
            $display("trace %0d: write table %0d slot %0d: %s", cycle, op.addr[15:14],
                     op.addr[13:0], describe(em_entry_t'(op.data[EM_ENTRY_W-1:0])));
        end
        for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
          item_t item;
          item.wave = 1'b0;
          item.batch = 0;
          item.operation = op;
          if (op_lanes[lane]) lane_queue[lane].push_back(item);
        end
      end
      op_ready <= ready_next;

      // Lanes
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        if (lane_queue[lane].size() != 0 && cycle >= hold_until[lane] && random.chance(
                pop_percent[lane]
            )) begin
          perform(lane, lane_queue[lane].pop_front());
        end
      end

      // Quad read returns, at most one per cycle
      emq.valid <= 1'b0;
      if (returns.size() != 0 && returns[0].due <= cycle) begin
        quad_return_t ret;
        ret = returns.pop_front();
        quad_returned++;
        emq.valid <= 1'b1;
        emq.entry <= ret.entry;
        emq.dbe   <= ret.dbe;
      end

      // Completion of a commit once both lanes applied it
      landed <= 1'b0;
      if (lane_applied[0] > landed_count && lane_applied[1] > landed_count && !land_hold) begin
        if (land_wait == 0) begin
          landed <= 1'b1;
          landed_count++;
          land_wait = random.range(0, 6);
        end else begin
          land_wait--;
        end
      end

      // Stash data goes only into an entry that neither lane holds
      if (stash.wr_en) begin
        check(!stash_valid[0][stash.wr_index] && !stash_valid[1][stash.wr_index],
              "stash data written into a valid entry");
        stash_data[stash.wr_index] = stash.wr_entry;
      end

      // Outcome pulses and a short history of a full stash
      ok_seen += int'(em_insert_ok);
      fail_seen += int'(em_insert_fail);
      delete_seen += int'(em_delete);
      stash_full_recent = ((stash_full_recent << 1) | int'(stash_used == 7'(STASH_DEPTH))) & 'hff;

      // Sampled lookups of settled keys
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        for (int unsigned sample = 0; sample < SAMPLES_PER_CYCLE; sample ++) begin
          if (pool_size != 0) check_key(lane, random.range(0, pool_size - 1));
        end
      end
    end
  end

  // Keys
  function automatic int unsigned new_key(bit wide, int unsigned key_class);
    int unsigned id = pool_size;
    logic [KEY_W-1:0] key = random.key();
    if (!wide) key[EM_SINGLE_LSB-1:0] = '0;
    pool_key[id]   = key;
    pool_wide[id]  = wide;
    pool_class[id] = EM_CLASS_W'(key_class);
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) pool_slot[id][t] = slot_of(key, t);
    done_present[id] = 1'b0;
    batch_present[id] = 1'b0;
    last_touch[id] = -1;
    pool_size++;
    return id;
  endfunction

  function automatic leaf_res_t new_result();
    leaf_res_t result;
    result.kind  = leaf_e'(random.range(1, 3));
    result.value = 16'(random.next());
    return result;
  endfunction

  // One message to the engine, waiting until it is done
  task automatic send(em_req_e kind, int unsigned id, leaf_res_t result, int unsigned table_sel,
                      int unsigned addr);
    int unsigned moves_start = moves_seen;
    logic [7:0] bound_taken;
    bit bound_written = 1'b0;
    if (trace)
      $display("trace %0d: message %s key %0d%s slots %0d %0d %0d %0d", cycle, kind.name(), id,
               pool_wide[id] ? " (double)" : "", pool_slot[id][0], pool_slot[id][1],
               pool_slot[id][2], pool_slot[id][3]);
    req.kind      <= kind;
    req.key       <= pool_key[id];
    req.wide      <= pool_wide[id];
    req.key_class <= pool_class[id];
    req.result    <= result;
    req.table_sel <= EM_TABLE_W'(table_sel);
    req.addr      <= EM_LOG2'(addr);
    req.valid     <= 1'b1;
    // Ready comes from a register, so it is settled on the falling edge
    while (!req.ready) @(negedge clk);
    bound_taken = kick_bound;
    @(negedge clk);
    req.valid <= 1'b0;
    // A bound written after the message was taken applies to the next one
    if (case_name == "" && random.range(0, 7) == 0) begin
      kick_bound <= 8'(random.range(0, 3));
      bound_written = 1'b1;
      bound_writes++;
    end
    @(negedge clk);
    while (!req.idle) @(negedge clk);
    if (bound_written) kick_bound <= bound_taken;
    repeat (2) @(negedge clk);
    // Moves are counted when lane 0 performs them, so wait for its queue
    while (lane_queue[0].size() != 0) @(negedge clk);
    if (moves_seen != moves_start) walk_count++;
    check(moves_seen - moves_start <= (bound_taken > 16 ? 16 : bound_taken), $sformatf(
          "%0d moves with kick-out bound %0d", moves_seen - moves_start, bound_taken));
    moves_total += moves_seen - moves_start;
  endtask

  function automatic bit class_full(int unsigned key_class);
    return limit_model[key_class].enable && batch_class[key_class] >= limit_model[key_class].limit;
  endfunction

  task automatic insert(int unsigned id, leaf_res_t result, output bit ok);
    int unsigned ok_start = ok_seen;
    int unsigned fail_start = fail_seen;
    int unsigned parts_before = req.parts;
    bit doomed_before = req.overflow;
    bit is_new = !batch_present[id];
    bit full = class_full(pool_class[id]);
    send(EMR_INSERT, id, result, 0, 0);
    ok = ok_seen != ok_start;
    if (req.overflow) begin
      not_performed(doomed_before, parts_before, is_new && !pool_wide[id] ? 1 : 2, ok_start,
                    fail_start, delete_seen, $sformatf("insert of key %0d", id));
      ok = 1'b0;
      return;
    end
    check((ok_seen - ok_start) + (fail_seen - fail_start) == 1, $sformatf(
          "insert of key %0d (present %0b): %0d successes and %0d failures",
          id,
          !is_new,
          ok_seen - ok_start,
          fail_seen - fail_start
          ));
    if (ok) begin
      check(!(is_new && full), $sformatf("insert of key %0d past its class limit", id));
      batch_present[id] = 1'b1;
      batch_result[id]  = result;
      if (is_new) batch_class[pool_class[id]]++;
    end else begin
      check((is_new && full) || stash_full_recent != 0, $sformatf(
            "insert of key %0d failed with room in the stash (used %0d)", id, stash_used));
    end
    last_touch[id] = int'(batch);
    batch_inserts++;
  endtask

  task automatic delete(int unsigned id);
    int unsigned deletes_start = delete_seen;
    int unsigned parts_before = req.parts;
    bit doomed_before = req.overflow;
    send(EMR_DELETE, id, '0, 0, 0);
    if (req.overflow) begin
      // a present key may have left copies behind a walk, so up to four writes
      not_performed(doomed_before, parts_before, batch_present[id] ? NUM_EM_TABLES + 1 : 0,
                    ok_seen, fail_seen, deletes_start, $sformatf("delete of key %0d", id));
      return;
    end
    check((delete_seen - deletes_start) == int'(batch_present[id]), $sformatf(
          "delete of key %0d: %0d pulses, key present %0b",
          id,
          delete_seen - deletes_start,
          batch_present[id]
          ));
    if (batch_present[id]) begin
      batch_deletes++;
      if (batch_class[pool_class[id]] != 0) batch_class[pool_class[id]]--;
    end
    batch_present[id] = 1'b0;
    last_touch[id] = int'(batch);
  endtask

  // A message that finds the batch doomed, or whose writes do not fit in the
  // 16 of the batch, is not performed and gives no outcome. Its writes could
  // not fit only if the list held more than 16 less the most it can write.
  int unsigned dropped_messages;

  task automatic not_performed(bit doomed_before, int unsigned parts_before,
                               int unsigned writes_max, int unsigned ok_start,
                               int unsigned fail_start, int unsigned delete_start, string what);
    check(ok_seen == ok_start && fail_seen == fail_start && delete_seen == delete_start,
          $sformatf("%s in a doomed batch gave an outcome", what));
    check(doomed_before || parts_before + writes_max > MAX_WAVE, $sformatf(
          "%s doomed the batch with %0d writes listed", what, parts_before));
    check(req.parts == WAVE_CNT_W'(parts_before), $sformatf(
          "%s in a doomed batch listed %0d writes", what, req.parts - parts_before));
    dropped_messages++;
  endtask

  task automatic set_limit(int unsigned key_class, em_limit_t limit);
    req.kind       <= EMR_LIMIT;
    req.addr       <= EM_LOG2'(key_class);
    req.limit_last <= EM_CLASS_W'(key_class);
    req.limit      <= limit;
    req.valid      <= 1'b1;
    while (!req.ready) @(negedge clk);
    @(negedge clk);
    req.valid <= 1'b0;
    @(negedge clk);
    limit_model[key_class] = limit;
  endtask

  // The parser's side of a commit: wait for the engine, check the wave size,
  // flush, end the batch and hand the wave to both lanes
  task automatic commit(int unsigned stream_writes, bit abort_after_flush);
    int unsigned parts;
    bit over;
    bit aborted;
    int unsigned seen = 0;
    while (!req.idle) @(negedge clk);
    parts = req.parts;
    check(parts <= MAX_WAVE, $sformatf("%0d writes listed", parts));
    over = req.overflow || stream_writes + parts > MAX_WAVE;
    aborted = over || abort_after_flush;
    batch_part_count[batch] = 0;
    if (!over && parts != 0) begin
      req.flush <= 1'b1;
      @(negedge clk);
      req.flush <= 1'b0;
      forever begin
        if (req.idle) break;
        if (part_valid) begin
          part_rec_t rec;
          check(32'(part_index) == seen, "commit part out of order");
          rec.stash = part_table == TBL_STASH;
          check(part_table == TBL_STASH || part_table == TBL_EM, "commit part table");
          check(part_stage == STAGE_W'(rec.stash ? ST_STASH : ST_EM), "commit part stage");
          rec.table_sel = rec.stash ? 2'd0 : part_addr[15:14];
          rec.index = rec.stash ? 14'(part_addr[STASH_INDEX_W-1:0]) : part_addr[13:0];
          rec.data = em_entry_t'(part_data[EM_ENTRY_W-1:0]);
          if (seen < MAX_WAVE) batch_parts[batch][seen] = rec;
          if (trace)
            $display("trace %0d: part %0d table %0d slot %0d: %s", cycle, seen, rec.table_sel,
                     rec.index, rec.stash ? "stash" : describe(rec.data));
          seen++;
        end
        @(negedge clk);
      end
      check(seen == parts, $sformatf("flush gave %0d parts, expected %0d", seen, parts));
      // Writes to one slot merge
      for (int unsigned first = 0; first < seen && first < MAX_WAVE; first++) begin
        for (int unsigned second = first + 1; second < seen && second < MAX_WAVE; second++) begin
          part_rec_t a = batch_parts[batch][first];
          part_rec_t b = batch_parts[batch][second];
          check(a.stash != b.stash || a.index != b.index || (!a.stash && a.table_sel != b.table_sel),
                $sformatf("commit parts %0d and %0d write the same slot", first, second));
        end
      end
      if (!aborted) batch_part_count[batch] = seen;
    end

    // Counts of the batch, checked against the messages sent
    check(
        int'(insert_ok_count) + int'(insert_fail_count) == (batch_inserts > 255 ? 255 : batch_inserts),
        "insert counts do not add up to the inserts of the batch");
    check(int'(delete_count) == batch_deletes, $sformatf(
          "delete count %0d, expected %0d", delete_count, batch_deletes));
    check(dbe_count == batch_dbe, "uncorrectable flag of the batch");
    check(repair_alone == batch_alone, $sformatf(
          "repair flag of the batch %0b, expected %0b", repair_alone, batch_alone));

    req.batch_end <= 1'b1;
    req.aborted   <= aborted;
    @(negedge clk);
    req.batch_end <= 1'b0;
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      item_t item;
      item.wave = 1'b1;
      item.batch = batch;
      item.operation = '0;
      lane_queue[lane].push_back(item);
    end
    for (int unsigned id = 0; id < pool_size; id++) begin
      if (!aborted) begin
        done_present[id] = batch_present[id];
        done_result[id]  = batch_result[id];
      end else begin
        batch_present[id] = done_present[id];
        batch_result[id]  = done_result[id];
      end
    end
    for (int unsigned c = 0; c < NUM_EM_CLASSES; c++) begin
      if (!aborted) done_class[c] = batch_class[c];
      else batch_class[c] = done_class[c];
    end
    if (batch < EPOCHS) begin
      for (int unsigned id = 0; id < EPOCH_KEYS; id++) begin
        epoch_present[batch][id] = id < pool_size && done_present[id];
        epoch_result[batch][id]  = done_result[id];
      end
    end
    batch++;
    batch_inserts = 0;
    batch_deletes = 0;
    batch_dbe = 1'b0;
    batch_alone = 1'b0;
  endtask

  // Wait until both lanes and the engine are idle, then check that every key
  // has exactly one placement and no entry is left without a key
  task automatic settle(string phase);
    int unsigned table_entries = 0;
    int unsigned stash_entries = 0;
    while (!req.idle || lane_queue[0].size() != 0 || lane_queue[1].size() != 0 ||
           returns.size() != 0 || landed_count != batch) begin
      @(negedge clk);
    end
    repeat (4) @(negedge clk);
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      int unsigned used_slots = 0;
      int unsigned used_stash = 0;
      int unsigned want_slots = 0;
      int unsigned want_stash = 0;
      for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
        for (int unsigned index = 0; index < TB_DEPTH; index++) begin
          used_slots += int'(mem[lane][t][index].side.valid);
        end
      end
      for (int unsigned index = 0; index < STASH_DEPTH; index++)
      used_stash += int'(stash_valid[lane][index]);
      for (int unsigned id = 0; id < pool_size; id++) begin
        bit hit;
        bit in_stash;
        leaf_res_t result;
        int unsigned copies;
        lookup(lane, id, hit, result, copies, in_stash);
        check(copies == int'(done_present[id]), $sformatf(
              "%s: lane %0d key %0d has %0d copies, present %0b",
              phase,
              lane,
              id,
              copies,
              done_present[id]
              ));
        if (done_present[id] && hit) begin
          check(result == done_result[id], $sformatf("%s: lane %0d key %0d result", phase, lane, id
                ));
          if (in_stash) want_stash++;
          else want_slots += pool_wide[id] ? 2 : 1;
        end
      end
      check(used_slots == want_slots && used_stash == want_stash, $sformatf(
            "%s: lane %0d holds %0d slots and %0d stash entries, keys need %0d and %0d",
            phase,
            lane,
            used_slots,
            used_stash,
            want_slots,
            want_stash
            ));
      if (lane == 0) begin
        table_entries = used_slots;
        stash_entries = used_stash;
      end
    end
    $display("%s: %0d of %0d slots used (%0d%%), stash %0d, used level %0d, %0d batches, %0d moves",
             phase, table_entries, TB_SLOTS, 100 * table_entries / TB_SLOTS, stash_entries,
             stash_used, batch, moves_total);
  endtask

  function automatic int unsigned present_count();
    int unsigned count = 0;
    for (int unsigned id = 0; id < pool_size; id++) count += int'(batch_present[id]);
    return count;
  endfunction

  function automatic int unsigned random_present();
    int unsigned start = random.range(0, pool_size - 1);
    for (int unsigned step = 0; step < pool_size; step++) begin
      int unsigned id = (start + step) % pool_size;
      if (batch_present[id]) return id;
    end
    return start;
  endfunction

  // Fraction of the table slots that hold keys, in percent
  function automatic int unsigned fill_percent();
    int unsigned slots = 0;
    for (int unsigned id = 0; id < pool_size; id++) begin
      if (batch_present[id]) slots += pool_wide[id] ? 2 : 1;
    end
    return 100 * slots / TB_SLOTS;
  endfunction

  function automatic bit fill_wide();
    return random.chance(fill_double_percent);
  endfunction

  // Phases
  task automatic fill_to_failure();
    bit ok = 1'b1;
    bit reported = 1'b0;
    while (ok) begin
      int unsigned count = random.range(1, 8);
      for (int unsigned message = 0; message < count && ok; message++) begin
        insert(new_key(fill_wide(), 0), new_result(), ok);
      end
      if (!reported && fill_percent() >= 90) begin
        $display("fill: keys reach 90%% of the table slots with %0d stash entries used",
                 stash_used);
        reported = 1'b1;
      end
      commit(random.range(0, 4), 1'b0);
    end
    settle("fill to first failure");
  endtask

  task automatic churn(int unsigned batches, int unsigned low, int unsigned high, bit doubles);
    for (int unsigned round = 0; round < batches; round++) begin
      int unsigned count = random.range(1, 5);
      bit ok;
      for (int unsigned message = 0; message < count; message++) begin
        int unsigned choice = random.range(0, 99);
        int unsigned fill = fill_percent();
        if (choice < 15) begin
          // delete then insert of one key
          int unsigned id = random_present();
          delete(id);
          insert(id, new_result(), ok);
        end else if (choice < 30) begin
          // insert then delete of one new key
          int unsigned id = new_key(doubles && random.chance(churn_double_percent), random.range(0, 1));
          insert(id, new_result(), ok);
          delete(id);
        end else if (choice < 40) begin
          insert(random_present(), new_result(), ok);
        end else if (fill < low || (fill <= high && choice < 70)) begin
          insert(new_key(doubles && random.chance(churn_double_percent), random.range(0, 1)),
                 new_result(), ok);
        end else begin
          delete(random_present());
        end
      end
      commit(random.range(0, 6), random.chance(12));
    end
    settle("churn");
  endtask

  task automatic doubles_sharing_half();
    int unsigned first = new_key(1'b1, 1);
    int unsigned second = new_key(1'b1, 1);
    bit ok;
    pool_key[second][KEY_W-1-:EM_HALF_W] = pool_key[first][KEY_W-1-:EM_HALF_W];
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++)
      pool_slot[second][t] = slot_of(pool_key[second], t);
    insert(first, new_result(), ok);
    insert(second, new_result(), ok);
    commit(0, 1'b0);
    settle("two doubles sharing a half");
    delete(first);
    commit(0, 1'b0);
    settle("one of two doubles deleted");
  endtask

  task automatic uncorrectable_on_path();
    int unsigned flagged = 0;
    bit ok;
    // Flag occupied slots of lane 0, halves too but never both of one key
    for (int unsigned t = 0; t < NUM_EM_TABLES && flagged < 6; t++) begin
      for (int unsigned index = 0; index < TB_DEPTH && flagged < 6; index += 7) begin
        em_entry_t entry = mem[0][t][index];
        if (entry.side.valid && (!entry.side.wide ||
                                 !dbe_flag[entry.side.partner_table][entry.side.partner_index])) begin
          dbe_flag[t][index] = 1'b1;
          dbe_entries.push_back(mem[0][t][index]);
          flagged++;
        end
      end
    end
    for (int unsigned round = 0; round < 20; round++) begin
      insert(new_key(fill_wide(), 0), new_result(), ok);
      commit(0, 1'b0);
    end
    settle("uncorrectable slots on the walk");

    // Repair every flagged slot in a batch of its own. A flagged half's link
    // cannot be trusted, so its partner takes a second repair, which reads
    // clean and takes the key off its class count.
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      for (int unsigned index = 0; index < TB_DEPTH; index++) begin
        if (dbe_flag[t][index]) begin
          em_entry_t entry = mem[0][t][index];
          for (int unsigned id = 0; id < pool_size; id++) begin
            if (batch_present[id] && pool_wide[id] == entry.side.wide &&
                pool_slot[id][t] == index && pool_class[id] == entry.side.key_class &&
                (entry.side.wide && entry.side.half ?
                 EM_HALF_W'(pool_key[id][EM_SINGLE_LSB-1:0]) == entry.key :
                 pool_key[id][KEY_W-1-:EM_HALF_W] == entry.key)) begin
              batch_present[id] = 1'b0;
              last_touch[id] = int'(batch);
              if (entry.side.wide && batch_class[pool_class[id]] != 0) batch_class[pool_class[id]]--;
            end
          end
          batch_dbe = 1'b1;
          // The flagged slot is cleared unread, and a half's partner then finds
          // the pending clear where its link points
          batch_alone = 1'b1;
          send(EMR_REPAIR, 0, '0, t, index);
          if (entry.side.wide) begin
            send(EMR_REPAIR, 0, '0, entry.side.partner_table, entry.side.partner_index);
          end
          commit(0, 1'b0);
          dbe_flag[t][index] = 1'b0;
        end
      end
    end
    dbe_entries.delete();
    settle("repaired");
  endtask

  task automatic stash_full();
    bit ok;
    int unsigned failed = 0;
    kick_bound <= 8'd0;
    for (int unsigned round = 0; round < 40 && failed < 4; round++) begin
      for (int unsigned message = 0; message < 4; message++) begin
        insert(new_key(fill_wide(), 0), new_result(), ok);
        failed += int'(!ok);
      end
      commit(0, 1'b0);
    end
    check(failed != 0, "the stash never filled with the kick-out bound at 0");
    settle("stash full");
    kick_bound <= 8'd10;
  endtask

  task automatic class_limit();
    em_limit_t limit;
    bit ok;
    int unsigned start;
    // Make room first, so only the limit can fail an insert
    for (int unsigned round = 0; round < 12; round++) begin
      delete(random_present());
      if (round % 4 == 3) commit(0, 1'b0);
    end
    commit(0, 1'b0);
    start = batch_class[2];
    limit.enable = 1'b1;
    limit.limit = EM_LIMIT_W'(start + 2);
    set_limit(2, limit);
    for (int unsigned message = 0; message < 4; message++) begin
      insert(new_key(1'b0, 2), new_result(), ok);
      if (message >= 2) check(!ok, "insert past the class limit succeeded");
    end
    commit(0, 1'b0);
    set_limit(2, '0);
    settle("class limit");
  endtask

  task automatic abort_after_moves();
    bit ok;
    for (int unsigned round = 0; round < 10; round++) begin
      int unsigned moves_start = moves_total;
      for (int unsigned message = 0; message < 4; message++) begin
        insert(new_key(fill_wide(), 0), new_result(), ok);
      end
      commit(0, moves_total != moves_start || random.chance(30));
    end
    settle("abort after moves");
  endtask


  // Directed cases of the cuckoo move model

  // A new single-width key of class 0 whose slot in one table is the given row
  function automatic int unsigned key_in_slot(int unsigned table_id, int unsigned row);
    int unsigned id;
    logic [KEY_W-1:0] key;
    forever begin
      key = random.key();
      key[EM_SINGLE_LSB-1:0] = '0;
      if (slot_of(key, table_id) == row) break;
    end
    id = new_key(1'b0, 0);
    pool_key[id] = key;
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) pool_slot[id][t] = slot_of(key, t);
    return id;
  endfunction

  function automatic bit slot_free(int unsigned table_id, int unsigned row);
    return !mem[0][table_id][row].side.valid && !mem[1][table_id][row].side.valid;
  endfunction

  // A key that is already committed in both lanes, written straight into the
  // lane memories before any batch
  function automatic void preload(int unsigned id, int unsigned table_id);
    em_entry_t   entry = '0;
    int unsigned row = pool_slot[id][table_id];
    check(slot_free(table_id, row), $sformatf("preload of key %0d into a taken slot", id));
    entry.key = pool_key[id][KEY_W-1-:EM_HALF_W];
    entry.side.valid = 1'b1;
    entry.side.key_class = pool_class[id];
    entry.side.result = new_result();
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) mem[lane][table_id][row] = entry;
    done_present[id]  = 1'b1;
    done_result[id]   = entry.side.result;
    batch_present[id] = 1'b1;
    batch_result[id]  = entry.side.result;
    done_class[pool_class[id]]++;
    batch_class[pool_class[id]]++;
    for (int unsigned number = 0; number < batch && number < EPOCHS; number++) begin
      if (id < EPOCH_KEYS) begin
        epoch_present[number][id] = 1'b1;
        epoch_result[number][id]  = entry.side.result;
      end
    end
  endfunction

  // A new key whose four slots hold preloaded keys, returned in occupant
  task automatic crowded_key(output int unsigned id, output int unsigned occupant[NUM_EM_TABLES]);
    bit free;
    do begin
      id   = new_key(1'b0, 0);
      free = 1'b1;
      for (int unsigned t = 0; t < NUM_EM_TABLES; t++) free &= slot_free(t, pool_slot[id][t]);
    end while (!free);
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      occupant[t] = key_in_slot(t, pool_slot[id][t]);
      preload(occupant[t], t);
    end
  endtask

  task automatic wait_applied(int unsigned lane, int unsigned count);
    int unsigned start = cycle;
    while (lane_applied[lane] < count && cycle < start + HOLD_CYCLES) @(negedge clk);
    check(lane_applied[lane] >= count, $sformatf("lane %0d never applied batch %0d", lane, count));
  endtask

  // Insert X walks and moves an occupant out of a slot that X's publish will
  // take, then a rewrite, a delete or a second insert of the same batch
  task automatic case_batch_view();
    int unsigned x;
    int unsigned occupant[NUM_EM_TABLES];
    int unsigned walks;
    bit ok;

    crowded_key(x, occupant);
    walks = walk_count;
    insert(x, new_result(), ok);
    check(ok && walk_count == walks + 1, "insert into four taken slots did not walk");
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) insert(occupant[t], new_result(), ok);
    commit(0, 1'b0);
    settle("rewrite of a moved key");

    crowded_key(x, occupant);
    insert(x, new_result(), ok);
    delete(x);
    commit(0, 1'b0);
    settle("insert then delete of a walking key");

    crowded_key(x, occupant);
    insert(x, new_result(), ok);
    insert(x, new_result(), ok);
    commit(0, 1'b0);
    settle("insert twice of a walking key");
  endtask

  // The occupant of x's slots that x's walk moved, found by its two copies in
  // lane 0, and the slot of its old copy
  task automatic moved_occupant(int unsigned occupant[NUM_EM_TABLES], output int unsigned id,
                                output int unsigned table_id, output int unsigned row);
    bit found = 1'b0;
    for (int unsigned t = 0; t < NUM_EM_TABLES && !found; t++) begin
      bit hit;
      bit in_stash;
      leaf_res_t result;
      int unsigned copies;
      lookup(0, occupant[t], hit, result, copies, in_stash);
      if (copies == 2) begin
        id = occupant[t];
        table_id = t;
        row = pool_slot[id][t];
        found = 1'b1;
      end
    end
    check(found, "the walk left no moved key in two slots");
  endtask

  // Fill the free slots of a key, except in one table
  function automatic void crowd_slots(int unsigned id, int unsigned skip_table);
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      if (t != skip_table && slot_free(t, pool_slot[id][t])) preload(key_in_slot(t, pool_slot[id][t]), t);
    end
  endfunction

  // An aborted walk leaves the old copy of its moved key v until the clean-up
  // write. Lane 1 holds that write while the next batch reads v's old slot,
  // in even rounds as a home slot of a new key whose other slots are taken,
  // and in odd rounds as the only free alternative of an occupant p of the new
  // key. Rounds 0 and 1 abort after the flush, which locks the slot until the
  // aborted commit lands. Rounds 2 and 3 abort a commit with too many writes,
  // which is never flushed, so nothing locks the slot. Every key must end
  // with one copy.
  task automatic case_abort_reuse();
    for (int unsigned round = 0; round < 4; round++) begin
      int unsigned x;
      int unsigned occupant[NUM_EM_TABLES];
      int unsigned v;
      int unsigned table_id;
      int unsigned row;
      int unsigned fresh;
      bit ok;

      crowded_key(x, occupant);
      insert(x, new_result(), ok);
      check(ok, "insert into four taken slots failed");
      moved_occupant(occupant, v, table_id, row);
      while (lane_queue[1].size() != 0) @(negedge clk);
      hold_until[1] = cycle + HOLD_CYCLES;
      if (round < 2) commit(0, 1'b1);
      else commit(MAX_WAVE, 1'b0);

      if (round % 2 == 0) begin
        fresh = key_in_slot(table_id, row);
        crowd_slots(fresh, table_id);
      end else begin
        int unsigned p = key_in_slot(table_id, row);
        int unsigned home = (table_id + 1) % NUM_EM_TABLES;
        while (!slot_free(home, pool_slot[p][home])) begin
          p = key_in_slot(table_id, row);
        end
        preload(p, home);
        fresh = key_in_slot(home, pool_slot[p][home]);
        crowd_slots(fresh, home);
        crowd_slots(p, table_id);
        for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
          em_entry_t entry = mem[0][t][pool_slot[fresh][t]];
          for (int unsigned id = 0; id < pool_size; id++) begin
            if (t != home && batch_present[id] && !pool_wide[id] && pool_slot[id][t] == pool_slot[fresh][t] &&
                entry.key == pool_key[id][KEY_W-1-:EM_HALF_W]) begin
              crowd_slots(id, t);
            end
          end
        end
      end

      insert(fresh, new_result(), ok);
      check(ok, $sformatf("insert of key %0d next to an aborted walk failed", fresh));
      commit(0, 1'b0);
      check(mem[1][table_id][row].side.valid && mem[1][table_id][row].key == pool_key[v][KEY_W-1-:EM_HALF_W],
            "lane 1 performed the clean-up write before the next batch");
      hold_until[1] = cycle;
      case (round)
        0: settle("home slot behind the clean-up of a flushed abort");
        1: settle("walk into a slot behind the clean-up of a flushed abort");
        2: settle("home slot behind the clean-up of a malformed commit");
        default: settle("walk into a slot behind the clean-up of a malformed commit");
      endcase
    end
  endtask

  // x's walk moves v out of a slot that x's publish takes. A later message of
  // the batch deletes v, rewrites x or deletes x. The batch view shows x in
  // v's old slot, so a delete of v clears only v's new slot, and a merge into
  // x's listed write keeps the clean-up of v's old copy for an abort.
  task automatic case_view_merge();
    for (int unsigned round = 0; round < 6; round++) begin
      int unsigned x;
      int unsigned occupant[NUM_EM_TABLES];
      int unsigned v;
      int unsigned table_id;
      int unsigned row;
      bit ok;

      crowded_key(x, occupant);
      insert(x, new_result(), ok);
      check(ok, "insert into four taken slots failed");
      moved_occupant(occupant, v, table_id, row);
      case (round)
        0, 1: delete(v);
        2: insert(x, new_result(), ok);
        3: delete(x);
        default: begin
          delete(x);
          insert(x, new_result(), ok);
        end
      endcase
      commit(0, round != 0 && round != 5);
      case (round)
        0: settle("delete of a moved key");
        1: settle("delete of a moved key, aborted");
        2: settle("rewrite of a walking key, aborted");
        3: settle("insert and delete of a walking key, aborted");
        4: settle("insert, delete and insert of a walking key, aborted");
        default: settle("insert, delete and insert of a walking key");
      endcase
    end
  endtask

  // A walk that reaches its own path once a lock has gone. The new key X has
  // one movable occupant P, whose alternatives are Q (which can only move back
  // into P's slot), a slot locked by a clear of the last batch, and a flagged
  // slot. The lock goes while the walk reads Q's slots, so a walk that expands
  // P a second time finds the unlocked slot and plans P's old slot twice.
  task automatic case_walk_path();
    int unsigned x;
    int unsigned p;
    int unsigned q;
    int unsigned cleared;
    int unsigned reads_start;
    int unsigned landed_start;
    bit lock_gone;
    bit ok;
    logic [KEY_W-1:0] key;

    x = new_key(1'b0, 0);
    do
      p = key_in_slot(3, pool_slot[x][3]);
    while (pool_slot[p][0] == pool_slot[x][0] || pool_slot[p][1] == pool_slot[x][1] ||
           pool_slot[p][2] == pool_slot[x][2]);
    q = new_key(1'b0, 0);
    forever begin
      key = random.key();
      key[EM_SINGLE_LSB-1:0] = '0;
      if (slot_of(
              key, 3
          ) == pool_slot[x][3] && slot_of(
              key, 0
          ) == pool_slot[p][0] && slot_of(
              key, 1
          ) != pool_slot[p][1]) begin
        break;
      end
    end
    pool_key[q] = key;
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) pool_slot[q][t] = slot_of(key, t);
    cleared = key_in_slot(1, pool_slot[p][1]);
    preload(p, 3);
    preload(q, 0);
    preload(cleared, 1);

    // Lane 0 reads every other slot of X, P and Q as uncorrectable
    for (int unsigned t = 0; t < 3; t++) dbe_flag[t][pool_slot[x][t]] = 1'b1;
    dbe_flag[2][pool_slot[p][2]] = 1'b1;
    dbe_flag[1][pool_slot[q][1]] = 1'b1;
    dbe_flag[2][pool_slot[q][2]] = 1'b1;

    hold_until[1] = cycle + HOLD_CYCLES;
    delete(cleared);
    commit(0, 1'b0);
    wait_applied(0, batch);

    // Release lane 1 once P's slots are back, and slow the reads so that the
    // commit lands before the next step is evaluated
    quad_extra   = 40;
    reads_start  = quad_returned;
    landed_start = landed_count;
    fork
      begin
        while (quad_returned < reads_start + 2) @(negedge clk);
        hold_until[1] = cycle;
      end
    join_none
    insert(x, new_result(), ok);
    lock_gone = landed_count > landed_start;
    check(quad_returned - reads_start >= 3, $sformatf(
          "the walk read %0d times, the case needs P and Q expanded", quad_returned - reads_start));
    check(lock_gone, "the lock was still held when the walk ended");
    check(ok, "insert with free stash entries failed");
    commit(0, 1'b0);
    quad_extra = 0;
    settle("walk back onto its own path");
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      for (int unsigned index = 0; index < TB_DEPTH; index++) dbe_flag[t][index] = 1'b0;
    end
  endtask

  // A delete of a key published by the previous batch, which one lane has
  // not applied yet
  task automatic case_s4_batch();
    int unsigned key;
    bit ok;
    bit reached;

    do
      key = new_key(1'b0, 0);
    while (!slot_free(
        0, pool_slot[key][0]
    ) || !slot_free(
        1, pool_slot[key][1]
    ));
    preload(key, 1);

    hold_until[1] = cycle + HOLD_CYCLES;
    delete(key);
    insert(key, new_result(), ok);
    check(ok, "reinsert after a delete failed");
    commit(0, 1'b0);
    wait_applied(0, batch);
    delete(key);
    reached = lane_applied[1] < batch;
    commit(0, 1'b0);
    settle("delete across batches");
    if (!reached) $display("note: lane 1 applied the first batch before the delete");
  endtask

  // A stash result changed while one lane is still at the epoch before the
  // entry was set
  task automatic case_stash_rewrite();
    int unsigned x;
    int unsigned occupant[NUM_EM_TABLES];
    bit ok;

    kick_bound <= 8'd0;
    crowded_key(x, occupant);
    hold_until[1] = cycle + HOLD_CYCLES;
    insert(x, new_result(), ok);
    check(ok && stash_used != 0, "insert with the kick-out bound at 0 did not go to the stash");
    commit(0, 1'b0);
    wait_applied(0, batch);
    insert(x, new_result(), ok);
    check(ok, "stash rewrite failed with free stash entries");
    commit(0, 1'b0);
    wait_applied(0, batch);
    hold_until[1] = cycle;
    settle("stash rewrite across epochs");
    kick_bound <= 8'd10;
  endtask

  // Moves of a walk queued behind a wave that lane 1 holds
  task automatic case_em_hold();
    int unsigned x;
    int unsigned occupant[NUM_EM_TABLES];
    int unsigned walks;
    bit ok;

    crowded_key(x, occupant);
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      for (int unsigned u = 0; u < NUM_EM_TABLES; u++) begin
        int unsigned row = pool_slot[occupant[t]][u];
        if (u != t && slot_free(u, row)) preload(key_in_slot(u, row), u);
      end
    end

    hold_until[1] = cycle + HOLD_CYCLES;
    insert(occupant[1], new_result(), ok);
    commit(0, 1'b0);
    wait_applied(0, batch);
    walks = walk_count;
    insert(x, new_result(), ok);
    check(ok && walk_count == walks + 1, "insert into a crowded neighbourhood did not walk");
    commit(0, 1'b0);
    settle("moves behind a held wave");
  endtask

  // Inserts of a class whose limit was just lifted go to the stash while it
  // has free entries
  task automatic case_limit_lift();
    em_limit_t limit;
    bit ok;
    int unsigned x;
    int unsigned occupant[NUM_EM_TABLES];

    limit.enable = 1'b1;
    limit.limit  = EM_LIMIT_W'(batch_class[3] + 1);
    set_limit(3, limit);
    for (int unsigned message = 0; message < 3; message++) begin
      insert(new_key(1'b0, 3), new_result(), ok);
      check(ok == (message == 0), $sformatf("insert %0d against the limit: ok %0b", message, ok));
    end
    commit(0, 1'b0);
    set_limit(3, '0);

    kick_bound <= 8'd0;
    for (int unsigned message = 0; message < 4; message++) begin
      crowded_key(x, occupant);
      pool_class[x] = 3;
      insert(x, new_result(), ok);
      check(ok, $sformatf(
            "stash insert %0d after the lift failed with %0d entries used", message, stash_used));
      commit(0, 1'b0);
    end
    settle("inserts after a lifted class limit");
    kick_bound <= 8'd10;
  endtask

  // Directed cases of double-width moves

  // A new double-width key of class 0 whose slot in one table is the given row
  function automatic int unsigned double_in_slot(int unsigned table_id, int unsigned row);
    int unsigned id;
    logic [KEY_W-1:0] key;
    forever begin
      key = random.key();
      if (slot_of(key, table_id) == row) break;
    end
    id = new_key(1'b1, 0);
    pool_key[id] = key;
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) pool_slot[id][t] = slot_of(key, t);
    return id;
  endfunction

  // Both halves of a double-width key, already committed in both lanes: half
  // `first_half` in table t and the other in table u
  function automatic void preload_double(int unsigned id, int unsigned t, int unsigned u,
                                         bit first_half);
    em_entry_t entry[2];
    leaf_res_t result = new_result();
    int unsigned tables[2] = '{t, u};
    check(slot_free(t, pool_slot[id][t]) && slot_free(u, pool_slot[id][u]) && t != u,
          $sformatf("preload of double key %0d into a taken slot", id));
    for (int unsigned k = 0; k < 2; k++) begin
      bit half = k == 0 ? first_half : !first_half;
      int unsigned other = tables[1-k];
      entry[k] = '0;
      entry[k].key = half ? EM_HALF_W'(pool_key[id][EM_SINGLE_LSB-1:0]) :
          pool_key[id][KEY_W-1-:EM_HALF_W];
      entry[k].side.valid = 1'b1;
      entry[k].side.wide = 1'b1;
      entry[k].side.half = half;
      entry[k].side.key_class = pool_class[id];
      entry[k].side.result = result;
      entry[k].side.partner_table = EM_TABLE_W'(other);
      entry[k].side.partner_index = EM_LOG2'(pool_slot[id][other]);
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        mem[lane][tables[k]][pool_slot[id][tables[k]]] = entry[k];
      end
    end
    done_present[id]  = 1'b1;
    done_result[id]   = result;
    batch_present[id] = 1'b1;
    batch_result[id]  = result;
    done_class[pool_class[id]]++;
    batch_class[pool_class[id]]++;
    for (int unsigned number = 0; number < batch && number < EPOCHS; number++) begin
      if (id < EPOCH_KEYS) begin
        epoch_present[number][id] = 1'b1;
        epoch_result[number][id]  = result;
      end
    end
  endfunction

  function automatic bit is_home(int unsigned x, int unsigned t, int unsigned row);
    return pool_slot[x][t] == row;
  endfunction

  // A double-width key whose slot in table t is `row`, preloaded with one
  // half there and the other in a free slot that is not one of key x's
  task automatic half_occupant(int unsigned x, int unsigned t, int unsigned row,
                               output int unsigned id);
    forever begin
      int unsigned u;
      id = double_in_slot(t, row);
      u  = random.range(0, NUM_EM_TABLES - 1);
      if (u != t && slot_free(u, pool_slot[id][u]) && !is_home(x, u, pool_slot[id][u])) begin
        preload_double(id, t, u, random.chance(50));
        break;
      end
      pool_size--;
    end
  endtask

  // A new key whose slots hold halves of preloaded double-width keys, except
  // in the tables of `free_mask`. With `walls`, the other slots of each half
  // hold further halves, so that a walk needs two steps.
  task automatic crowded_by_halves(bit wide, logic [NUM_EM_TABLES-1:0] free_mask, bit walls,
                                   output int unsigned id,
                                   output int unsigned occupant[NUM_EM_TABLES]);
    bit free;
    do begin
      id   = new_key(wide, 0);
      free = 1'b1;
      for (int unsigned t = 0; t < NUM_EM_TABLES; t++) free &= slot_free(t, pool_slot[id][t]);
      if (!free) pool_size--;
    end while (!free);
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      occupant[t] = 0;
      if (!free_mask[t]) half_occupant(id, t, pool_slot[id][t], occupant[t]);
    end
    if (walls) begin
      for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
        if (!free_mask[t]) begin
          for (int unsigned v = 0; v < NUM_EM_TABLES; v++) begin
            int unsigned row = pool_slot[occupant[t]][v];
            int unsigned wall;
            if (slot_free(v, row) && !is_home(id, v, row)) half_occupant(id, v, row, wall);
          end
        end
      end
    end
  endtask

  // Halves moved by one insert, each checked against the key set as it goes
  task automatic insert_moving_halves(int unsigned id, string what);
    int unsigned halves = half_moves_seen;
    bit ok;
    insert(id, new_result(), ok);
    check(ok, $sformatf("%s: insert failed", what));
    check(half_moves_seen > halves, $sformatf("%s: no half was moved", what));
  endtask

  // Walks that move halves: one free slot of a double-width key, none, none
  // with a second step, and a single-width key among halves; each once with
  // lane 1 holding the previous batch
  task automatic case_half_walk();
    int unsigned x;
    int unsigned occupant[NUM_EM_TABLES];
    bit ok;
    for (int unsigned held = 0; held < 2; held++) begin
      if (held != 0) begin
        hold_until[1] = cycle + HOLD_CYCLES;
        crowded_key(x, occupant);
        insert(occupant[0], new_result(), ok);
        commit(0, 1'b0);
        wait_applied(0, batch);
      end
      crowded_by_halves(1'b1, 4'b0100, 1'b0, x, occupant);
      insert_moving_halves(x, "double-width key with one free slot");
      commit(0, 1'b0);
      crowded_by_halves(1'b1, 4'b0000, 1'b0, x, occupant);
      insert_moving_halves(x, "double-width key with no free slot");
      commit(0, 1'b0);
      crowded_by_halves(1'b1, 4'b0000, 1'b1, x, occupant);
      insert_moving_halves(x, "double-width key behind walls of halves");
      commit(0, 1'b0);
      crowded_by_halves(1'b0, 4'b0000, 1'b1, x, occupant);
      insert_moving_halves(x, "single-width key among halves");
      commit(0, 1'b0);
      hold_until[1] = cycle;
      settle("walks that move halves");
    end
  endtask

  // A batch whose insert moves halves, followed in the same batch by
  // rewrites or deletes of the moved keys or of the new key, or aborted
  task automatic case_half_batch();
    int unsigned x;
    int unsigned occupant[NUM_EM_TABLES];
    bit ok;
    for (int unsigned variant = 0; variant < 5; variant++) begin
      crowded_by_halves(1'b1, variant[0] ? 4'b0000 : 4'b0010, variant >= 3, x, occupant);
      insert_moving_halves(x, $sformatf("variant %0d", variant));
      case (variant)
        0, 3: for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
          if (occupant[t] != 0) insert(occupant[t], new_result(), ok);
        end
        1: delete(x);
        2: for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
          if (occupant[t] != 0) delete(occupant[t]);
        end
        default: insert(x, new_result(), ok);
      endcase
      commit(0, 1'b0);
      settle($sformatf("halves moved, then variant %0d in the batch", variant));
      crowded_by_halves(1'b1, variant[0] ? 4'b0000 : 4'b0001, variant >= 3, x, occupant);
      insert_moving_halves(x, $sformatf("aborted variant %0d", variant));
      commit(0, 1'b1);
      settle($sformatf("halves moved in an aborted batch, variant %0d", variant));
    end
  endtask

  // The only half that could move has its partner locked by a pending delete,
  // by a commit that lane 1 holds, or flagged uncorrectable: the key goes to
  // the stash, or after the delete into the slot being cleared. Without any of
  // them the half moves.
  task automatic case_half_locks();
    for (int unsigned variant = 0; variant < 5; variant++) begin
      int unsigned x;
      int unsigned a;
      int unsigned partner_table;
      int unsigned partner_row;
      int unsigned halves;
      int unsigned stash_before;
      int unsigned other;
      bit ok;
      // x's slots: a half of a in table 0, flagged singles elsewhere
      x = new_key(1'b0, 0);
      while (!slot_free(0, pool_slot[x][0]) || !slot_free(1, pool_slot[x][1]) ||
             !slot_free(2, pool_slot[x][2]) || !slot_free(3, pool_slot[x][3])) begin
        pool_size--;
        x = new_key(1'b0, 0);
      end
      half_occupant(x, 0, pool_slot[x][0], a);
      for (int unsigned t = 1; t < NUM_EM_TABLES; t++) begin
        int unsigned single = key_in_slot(t, pool_slot[x][t]);
        preload(single, t);
        dbe_flag[t][pool_slot[x][t]] = 1'b1;
        dbe_entries.push_back(mem[0][t][pool_slot[x][t]]);
      end
      partner_table = mem[0][0][pool_slot[x][0]].side.partner_table;
      partner_row = mem[0][0][pool_slot[x][0]].side.partner_index;
      case (variant)
        // a delete of the partner's key in the same batch lists both halves
        1: delete(a);
        // a rewrite of the key, still landing while lane 1 holds its commit
        2: begin
          hold_until[1] = cycle + HOLD_CYCLES;
          insert(a, new_result(), ok);
          commit(0, 1'b0);
          wait_applied(0, batch);
        end
        // the partner reads uncorrectable in lane 0
        3: begin
          dbe_flag[partner_table][partner_row] = 1'b1;
          dbe_entries.push_back(mem[0][partner_table][partner_row]);
          batch_dbe = 1'b1;
        end
        // a rewrite of the key earlier in the batch lists both halves
        4: insert(a, new_result(), ok);
        default: ;
      endcase
      halves = half_moves_seen;
      stash_before = stash_used;
      batch_dbe = 1'b1;
      insert(x, new_result(), ok);
      check(ok, $sformatf("variant %0d: insert failed", variant));
      if (variant == 0) begin
        check(half_moves_seen > halves, "an unlocked half was not moved");
      end else begin
        check(half_moves_seen == halves, $sformatf(
              "variant %0d: a half with a locked or flagged partner was moved", variant));
        // After a delete, the key takes the slot whose clear is pending
        check(variant == 1 || stash_used > stash_before, $sformatf(
              "variant %0d: the key did not go to the stash", variant));
      end
      commit(0, 1'b0);
      hold_until[1] = cycle;
      settle($sformatf("locked partner, variant %0d", variant));
      // Clear the flags and take x's neighbours out
      for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
        for (int unsigned index = 0; index < TB_DEPTH; index++) dbe_flag[t][index] = 1'b0;
      end
      dbe_entries.delete();
      other = 0;
      for (int unsigned id = 0; id < pool_size; id++) begin
        if (batch_present[id]) begin
          delete(id);
          other++;
          if (other % 4 == 0) commit(0, 1'b0);
        end
      end
      commit(0, 1'b0);
      settle($sformatf("cleared after variant %0d", variant));
    end
  endtask

  // A new double-width key of class 0 at the given rows of two tables
  function automatic int unsigned double_in_slots(int unsigned t, int unsigned row_t,
                                                  int unsigned u, int unsigned row_u);
    int unsigned id;
    logic [KEY_W-1:0] key;
    forever begin
      key = random.key();
      if (slot_of(key, t) == row_t && slot_of(key, u) == row_u) break;
    end
    id = new_key(1'b1, 0);
    pool_key[id] = key;
    for (int unsigned v = 0; v < NUM_EM_TABLES; v++) pool_slot[id][v] = slot_of(key, v);
    return id;
  endfunction

  // The walker's slots in tables 0 and 1 hold the halves of `low`, whose
  // other slots hold the halves of `block`, with a single under each of
  // block's slots in tables 0 and 1. Its slots in tables 2 and 3 hold the
  // halves of `high`, with a single under each of high's slots in tables 0
  // and 1. Every single has a free slot of its own. The cheapest path moves
  // a single under `high` and then a half of `high`, and a path through
  // `low` moves three entries.
  task automatic half_scene(output int unsigned walker, output int unsigned under[2]);
    int unsigned start = pool_size;
    forever begin
      int unsigned low;
      int unsigned high;
      int unsigned block;
      int unsigned block_under[2];
      int unsigned singles[$];
      int unsigned taken[$];
      bit fits = 1'b1;

      walker = new_key(1'b0, 0);
      low = double_in_slots(0, pool_slot[walker][0], 1, pool_slot[walker][1]);
      high = double_in_slots(2, pool_slot[walker][2], 3, pool_slot[walker][3]);
      block = double_in_slots(2, pool_slot[low][2], 3, pool_slot[low][3]);
      for (int unsigned t = 0; t < 2; t++) begin
        under[t] = key_in_slot(t, pool_slot[high][t]);
        block_under[t] = key_in_slot(t, pool_slot[block][t]);
      end

      // Slots as table * TB_DEPTH + row, each taken once and free now
      for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
        taken.push_back(t * TB_DEPTH + pool_slot[walker][t]);
      end
      for (int unsigned t = 0; t < 2; t++) begin
        taken.push_back(t * TB_DEPTH + pool_slot[under[t]][t]);
        taken.push_back(t * TB_DEPTH + pool_slot[block_under[t]][t]);
        taken.push_back((t + 2) * TB_DEPTH + pool_slot[block][t+2]);
      end
      foreach (taken[k]) begin
        fits &= slot_free(taken[k] / TB_DEPTH, taken[k] % TB_DEPTH);
        for (int j = 0; j < k; j++) fits &= taken[j] != taken[k];
      end
      singles = '{under[0], under[1], block_under[0], block_under[1]};
      foreach (singles[k]) begin
        bit free_end = 1'b0;
        for (int unsigned v = 0; v < NUM_EM_TABLES; v++) begin
          int unsigned slot = v * TB_DEPTH + pool_slot[singles[k]][v];
          free_end |= slot_free(v, pool_slot[singles[k]][v]) && !(slot inside {taken});
        end
        fits &= free_end;
      end
      if (!fits) begin
        pool_size = start;
        continue;
      end

      preload_double(low, 0, 1, 1'b0);
      preload_double(high, 2, 3, 1'b0);
      preload_double(block, 2, 3, 1'b0);
      for (int unsigned t = 0; t < 2; t++) begin
        preload(under[t], t);
        preload(block_under[t], t);
      end
      break;
    end
  endtask

  // One insert of the walker at a bound: whether it must go to the stash,
  // and otherwise how many entries and halves it must move
  task automatic walker_insert(int unsigned walker, int unsigned bound, bit stashed,
                               int unsigned moves, int unsigned halves);
    int unsigned moves_start = moves_total;
    int unsigned halves_start = half_moves_seen;
    int unsigned stash_before = stash_used;
    bit ok;
    kick_bound <= 8'(bound);
    @(negedge clk);
    insert(walker, new_result(), ok);
    check(ok, $sformatf("bound %0d: insert failed", bound));
    check(stash_used == 7'(stash_before + int'(stashed)), $sformatf(
          "bound %0d: stash level %0d, expected %0d", bound, stash_used,
          stash_before + int'(stashed)));
    check(moves_total - moves_start == moves && half_moves_seen - halves_start == halves,
          $sformatf("bound %0d: %0d moves and %0d halves, expected %0d and %0d", bound,
                    moves_total - moves_start, half_moves_seen - halves_start, moves, halves));
    commit(0, 1'b0);
  endtask

  // A walker whose cheapest path moves a single and then a half of `high`.
  // The walk goes on from the occupant at or after its pointer, which is at
  // table 0 after reset and moves on by one table with every step the walk
  // goes on from, so it finds that path only from `high`'s half in table 2
  // or 3.
  task automatic case_half_after_single();
    int unsigned walker;
    int unsigned under[2];

    // Bound 1 allows no second step
    half_scene(walker, under);
    walker_insert(walker, 1, 1'b1, 0, 0);
    delete(walker);
    commit(0, 1'b0);
    settle("walker at bound 1");

    // Pointer at 0: low's half in table 0, whose paths move three entries
    walker_insert(walker, 2, 1'b1, 0, 0);
    delete(walker);
    commit(0, 1'b0);
    settle("walker at bound 2 from low");

    // Pointer at 1: low's half in table 1, then block's half in table 2,
    // then a single under block
    walker_insert(walker, 3, 1'b0, 3, 2);
    settle("walker at bound 3");

    // Pointer at 3: high's half in table 3, then a single under high, whose
    // slot the half takes
    half_scene(walker, under);
    walker_insert(walker, 2, 1'b0, 2, 1);
    settle("walker at bound 2 from high");
    check(mem[0][0][pool_slot[under[0]][0]].side.wide ||
          mem[0][1][pool_slot[under[1]][1]].side.wide,
          "bound 2: no half of high took the slot of a single under it");
    check(mem[0][3][pool_slot[walker][3]].side.valid &&
          !mem[0][3][pool_slot[walker][3]].side.wide &&
          mem[0][3][pool_slot[walker][3]].key == pool_key[walker][KEY_W-1-:EM_HALF_W],
          "bound 2: the walker is not in table 3");
    kick_bound <= 8'd10;
  endtask

  // Double-width or mixed keys: fill to the first failure, then churn below
  // that fill with aborts, uncorrectable slots and a full stash
  task automatic wide_flow();
    int unsigned fill;
    int unsigned minimum = mode == "double" ? DOUBLE_FILL_MIN : MIXED_FILL_MIN;
    fill_to_failure();
    fill = fill_percent();
    $display("%s fill: first failed insert at %0d%% of the table slots, %0d halves moved", mode,
             fill, half_moves_seen);
    check(fill >= minimum, $sformatf("%s fill %0d%% below %0d%%", mode, fill, minimum));
    while (fill_percent() > fill - 5) begin
      for (int unsigned message = 0; message < 6; message++) delete(random_present());
      commit(0, 1'b0);
    end
    settle("after deletes");
    churn(CHURN_BATCHES, fill - 8, fill - 2, 1'b1);
    abort_after_moves();
    uncorrectable_on_path();
    kick_bound <= 8'd1;
    churn(CHURN_BATCHES / 4, fill - 8, fill - 2, 1'b1);
    kick_bound <= 8'd10;
    stash_full();
    $display("%0d checks, %0d batches, %0d moves, %0d of them halves, %0d inserts that moved entries, %0d failures",
             checks, batch, moves_total, half_moves_seen, walk_count, failures);
    if (failures == 0 && checks > 10_000 && half_moves_seen > 0) $display("TEST PASSED");
    else if (failures == 0) $display("TEST FAILED");
  endtask

  // A double-width key written straight into tables t (half 0) and u (half 1)
  // of both lanes before any batch
  function automatic void preload_wide(int unsigned id, int unsigned t, int unsigned u);
    em_entry_t entry;
    leaf_res_t result = new_result();
    for (int unsigned half = 0; half < 2; half++) begin
      int unsigned home = half == 0 ? t : u;
      int unsigned other = half == 0 ? u : t;
      int unsigned row = pool_slot[id][home];
      check(slot_free(home, row), $sformatf("preload of key %0d into a taken slot", id));
      entry = '0;
      entry.key = half == 0 ? pool_key[id][KEY_W-1-:EM_HALF_W]
                            : EM_HALF_W'(pool_key[id][EM_SINGLE_LSB-1:0]);
      entry.side.valid = 1'b1;
      entry.side.wide = 1'b1;
      entry.side.half = half[0];
      entry.side.key_class = pool_class[id];
      entry.side.partner_table = EM_TABLE_W'(other);
      entry.side.partner_index = EM_LOG2'(pool_slot[id][other]);
      entry.side.result = result;
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) mem[lane][home][row] = entry;
    end
    done_present[id]  = 1'b1;
    done_result[id]   = result;
    batch_present[id] = 1'b1;
    batch_result[id]  = result;
    done_class[pool_class[id]]++;
    batch_class[pool_class[id]]++;
  endfunction

  // Every alternative slot of a preloaded single gets a preloaded single of
  // its own, unless it is one of the slots to keep free
  task automatic crowd_around(int unsigned id, int unsigned home, int unsigned keep_table[2],
                              int unsigned keep_row[2]);
    for (int unsigned u = 0; u < NUM_EM_TABLES; u++) begin
      int unsigned row = pool_slot[id][u];
      bit kept = (u == keep_table[0] && row == keep_row[0]) ||
          (u == keep_table[1] && row == keep_row[1]);
      if (u != home && !kept && slot_free(u, row)) preload(key_in_slot(u, row), u);
    end
  endtask

  // A double-width key D in tables 0 and 1 whose slots in tables 2 and 3 are
  // free, and a new single X that shares D's slot in table 0 and whose other
  // occupants cannot move in one step, so a walk that moves halves takes D's
  function automatic int unsigned spare_double();
    int unsigned d;
    bit free;
    do begin
      d = new_key(1'b1, 0);
      free = 1'b1;
      for (int unsigned t = 0; t < NUM_EM_TABLES; t++) free &= slot_free(t, pool_slot[d][t]);
    end while (!free);
    preload_wide(d, 0, 1);
    return d;
  endfunction

  task automatic half_in_path(output int unsigned d, output int unsigned x);
    int unsigned keep_table[2] = '{2, 3};
    int unsigned keep_row[2];
    d = spare_double();
    keep_row = '{pool_slot[d][2], pool_slot[d][3]};
    do
      x = key_in_slot(0, pool_slot[d][0]);
    while (pool_slot[x][2] == keep_row[0] || pool_slot[x][3] == keep_row[1]);
    for (int unsigned t = 1; t < NUM_EM_TABLES; t++) begin
      int unsigned row = pool_slot[x][t];
      if (slot_free(t, row)) begin
        int unsigned occupant = key_in_slot(t, row);
        preload(occupant, t);
        crowd_around(occupant, t, keep_table, keep_row);
      end
    end
  endtask

  // A walk moves a half of D, then the batch is aborted, and then the same
  // insert is committed. The abort must clear the half's new copy, because
  // the slot it left still holds the half that its partner names.
  task automatic case_half_abort();
    int unsigned d;
    int unsigned x;
    bit ok;

    half_in_path(d, x);
    insert(x, new_result(), ok);
    check(ok, "insert next to a double-width key failed");
    commit(0, 1'b1);
    settle("abort after a half move");
    insert(x, new_result(), ok);
    check(ok, "insert next to a double-width key failed");
    commit(0, 1'b0);
    settle("half move");
  endtask

  // A half move followed, in the same batch, by a rewrite of its key, and
  // in a second batch by a delete of that key after another half move. The
  // rewrite must keep the partner link that the move changed.
  task automatic case_half_view();
    int unsigned d;
    int unsigned x;
    bit ok;

    half_in_path(d, x);
    insert(x, new_result(), ok);
    insert(d, new_result(), ok);
    check(ok, "rewrite of a double-width key failed");
    commit(0, 1'b0);
    settle("rewrite after a half move");

    half_in_path(d, x);
    insert(x, new_result(), ok);
    delete(d);
    commit(0, 1'b0);
    settle("delete after a half move");
  endtask

  // A double-width key whose four slots all hold singles, so it needs two
  // slots freed, once committed and once aborted
  task automatic case_wide_walks();
    int unsigned w;
    int unsigned occupant[NUM_EM_TABLES];
    bit ok;

    for (int unsigned round = 0; round < 2; round++) begin
      bit free;
      do begin
        w = new_key(1'b1, 0);
        free = 1'b1;
        for (int unsigned t = 0; t < NUM_EM_TABLES; t++) free &= slot_free(t, pool_slot[w][t]);
      end while (!free);
      for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
        occupant[t] = key_in_slot(t, pool_slot[w][t]);
        preload(occupant[t], t);
      end
      insert(w, new_result(), ok);
      check(ok, "double-width insert into four taken slots failed");
      commit(0, round == 0);
      settle(round == 0 ? "double-width walks aborted" : "double-width walks");
    end
  endtask

  // A walk next to a slot that a batch still landing has cleared. Lane 1
  // applies the batch before it and holds it, so only the earlier batch lands,
  // and the cleared slot must stay locked for the walk.
  task automatic case_lock_landing();
    int unsigned x;
    int unsigned occupant[NUM_EM_TABLES];
    int unsigned table_id;
    int unsigned row;
    int unsigned cleared;
    int unsigned first;
    bit found;
    bit ok;

    crowded_key(x, occupant);
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      for (int unsigned u = 0; u < NUM_EM_TABLES; u++) begin
        row = pool_slot[occupant[t]][u];
        if (u != t && slot_free(u, row)) preload(key_in_slot(u, row), u);
      end
    end

    // The key to clear sits in an alternative slot of an occupant, not in one of x's
    found = 1'b0;
    for (int unsigned t = 0; t < NUM_EM_TABLES && !found; t++) begin
      for (int unsigned u = 0; u < NUM_EM_TABLES && !found; u++) begin
        if (u != t && pool_slot[occupant[t]][u] != pool_slot[x][u]) begin
          table_id = u;
          row = pool_slot[occupant[t]][u];
          found = 1'b1;
        end
      end
    end
    cleared = pool_size;
    for (int unsigned id = 0; id < pool_size; id++) begin
      if (batch_present[id] && !pool_wide[id] && pool_slot[id][table_id] == row &&
          mem[0][table_id][row].key == pool_key[id][KEY_W-1-:EM_HALF_W]) begin
        cleared = id;
      end
    end
    check(found && cleared < pool_size, "no key to clear beside the walk");

    hold_until[1] = cycle + HOLD_CYCLES;
    first = batch;
    commit(0, 1'b0);
    delete(cleared);
    commit(0, 1'b0);
    wait_applied(0, batch);
    hold_until[1] = cycle;
    wait (lane_applied[1] > first);
    hold_until[1] = cycle + HOLD_CYCLES;
    while (landed_count <= first) @(negedge clk);
    repeat (4) @(negedge clk);
    check(landed_count == first + 1 && lane_applied[1] == first + 1,
          "the clearing batch landed before the walk");

    insert(x, new_result(), ok);
    check(ok, "insert beside a locked slot failed");
    commit(0, 1'b0);
    hold_until[1] = cycle;
    settle("walk beside a slot cleared by a landing batch");
  endtask

  // Keys rewritten more often in one batch than the pending list has
  // entries: a single, a double-width key and a stash key. The rewrites merge
  // into each key's own writes, and the batch commits with the last result.
  task automatic case_rewrite_many();
    int unsigned keys[3];
    int unsigned writes[3] = '{1, 2, 2};
    int unsigned occupant[NUM_EM_TABLES];
    bit ok;

    keys[0] = new_key(1'b0, 0);
    keys[1] = new_key(1'b1, 0);
    insert(keys[0], new_result(), ok);
    insert(keys[1], new_result(), ok);
    kick_bound <= 8'd0;
    crowded_key(keys[2], occupant);
    insert(keys[2], new_result(), ok);
    check(ok && stash_used != 0, "insert with the kick-out bound at 0 did not go to the stash");
    commit(0, 1'b0);
    settle("keys to rewrite");
    kick_bound <= 8'd10;

    for (int unsigned k = 0; k < 3; k++) begin
      for (int unsigned round = 0; round < MAX_WAVE + 4; round++) begin
        insert(keys[k], new_result(), ok);
        check(ok, $sformatf("rewrite %0d of key %0d failed", round, keys[k]));
      end
      check(!req.overflow && req.parts == WAVE_CNT_W'(writes[k]), $sformatf(
            "key %0d rewritten %0d times: %0d writes listed, overflow %0b, expected %0d writes",
            keys[k], MAX_WAVE + 4, req.parts, req.overflow, writes[k]));
      commit(0, 1'b0);
      settle($sformatf("key %0d rewritten in one batch", keys[k]));
    end
  endtask


  // A stash rewrite at 15 listed writes needs two more, a new entry and the
  // clear of the old one. It is not performed, nor is a second rewrite, and
  // the batch aborts with the key still in its old entry.
  task automatic case_stash_overflow();
    int unsigned gone;
    int unsigned kept;
    int unsigned occupant[NUM_EM_TABLES];
    bit ok;

    // The kept key in stash entry 1, entry 0 free again
    kick_bound <= 8'd0;
    crowded_key(gone, occupant);
    insert(gone, new_result(), ok);
    crowded_key(kept, occupant);
    insert(kept, new_result(), ok);
    check(ok && stash_used == 2, "the two keys did not go to the stash");
    commit(0, 1'b0);
    settle("two stash keys");
    delete(gone);
    commit(0, 1'b0);
    settle("first stash entry cleared");
    kick_bound <= 8'd10;

    // Fifteen listed writes, then the rewrite takes the last list entry
    while (req.parts < WAVE_CNT_W'(MAX_WAVE - 1)) insert(new_key(1'b0, 0), new_result(), ok);
    insert(kept, new_result(), ok);
    check(!ok && req.overflow && req.parts == WAVE_CNT_W'(MAX_WAVE - 1), $sformatf(
          "stash rewrite at %0d listed writes: ok %0b, doomed %0b, %0d listed", MAX_WAVE - 1, ok,
          req.overflow, req.parts));
    insert(kept, new_result(), ok);
    check(!ok, "second stash rewrite performed in a doomed batch");
    commit(0, 1'b0);
    settle("stash rewrites in a doomed batch");
  endtask

  // A full stash whose first entry was cleared by a commit that has not
  // completed yet, so the entry stays taken until the completion is let go
  task automatic stash_held_full(output int unsigned held[STASH_DEPTH]);
    int unsigned occupant[NUM_EM_TABLES];
    int unsigned cleared;
    bit ok;

    kick_bound <= 8'd0;
    for (int unsigned n = 0; n < STASH_DEPTH; n++) begin
      crowded_key(held[n], occupant);
      insert(held[n], new_result(), ok);
      check(ok, $sformatf("stash insert %0d of key %0d failed", n, held[n]));
      if (n % 8 == 7 || n == STASH_DEPTH - 1) commit(0, 1'b0);
    end
    settle("stash full");
    check(stash_used == 7'(STASH_DEPTH), $sformatf("stash used %0d after the fill", stash_used));

    land_hold = 1'b1;
    delete(held[0]);
    commit(0, 1'b0);
    cleared = batch - 1;
    while (lane_applied[0] <= cleared || lane_applied[1] <= cleared) @(negedge clk);
    kick_bound <= 8'd10;
  endtask

  // Send an insert and let the held completion go in the cycle of its
  // decision, so the entry it frees turns free between the list room check
  // and the stash step
  task automatic insert_landing(int unsigned id, output bit ok);
    bit released = 1'b0;
    fork
      insert(id, new_result(), ok);
      begin
        do begin
          @(posedge clk);
          #1;
        end while (dut.state_q.name() != "S_DECIDE");
        check(stash_used == 7'(STASH_DEPTH), $sformatf(
              "stash used %0d at the decision, expected full", stash_used));
        land_wait = 0;
        land_hold = 1'b0;
        released  = 1'b1;
      end
    join
    check(released, "the held completion was never let go");
  endtask

  // A stash rewrite needs two list entries, the new entry and the clear of
  // the old one. With 15 listed it either finds the stash full and fails, or
  // dooms the batch. The key must keep exactly one entry.
  task automatic case_stash_race();
    int unsigned held[STASH_DEPTH];
    bit ok;

    stash_held_full(held);
    while (req.parts < WAVE_CNT_W'(MAX_WAVE - 1)) insert(new_key(1'b0, 0), new_result(), ok);
    check(!req.overflow && req.parts == WAVE_CNT_W'(MAX_WAVE - 1), $sformatf(
          "%0d writes listed before the rewrite, doomed %0b", req.parts, req.overflow));
    insert_landing(held[STASH_DEPTH-1], ok);
    check(!ok, $sformatf("stash rewrite performed with %0d writes listed", MAX_WAVE - 1));
    check(req.overflow || req.parts == WAVE_CNT_W'(MAX_WAVE - 1), $sformatf(
          "failed stash rewrite listed %0d writes", req.parts - (MAX_WAVE - 1)));
    commit(0, 1'b0);
    settle("stash rewrite as an entry is freed");
    insert(held[STASH_DEPTH-1], new_result(), ok);
    check(ok, "stash rewrite in an empty batch failed");
    commit(0, 1'b0);
    settle("stash rewrite after the race");
  endtask

  // A new key for the stash with 16 writes listed either finds the stash full
  // and fails, or dooms the batch. It is never counted as inserted.
  task automatic case_stash_race_new();
    int unsigned held[STASH_DEPTH];
    int unsigned occupant[NUM_EM_TABLES];
    int unsigned late;
    bit ok;

    stash_held_full(held);
    crowded_key(late, occupant);
    while (req.parts < WAVE_CNT_W'(MAX_WAVE)) insert(new_key(1'b0, 0), new_result(), ok);
    check(!req.overflow, "batch doomed before the stash insert");
    kick_bound <= 8'd0;
    insert_landing(late, ok);
    check(!ok, $sformatf("stash insert performed with %0d writes listed", MAX_WAVE));
    commit(0, 1'b0);
    settle("stash insert as an entry is freed");
    insert(late, new_result(), ok);
    check(ok, "stash insert in an empty batch failed");
    commit(0, 1'b0);
    settle("stash insert after the race");
  endtask

  // Batches past 16 writes. A batch of new single-width keys writes one slot
  // per key and merges nothing, so the first 16 inserts are performed and
  // every later message of the batch is not. Into an empty table nothing
  // walks. Into a table about 80% full many inserts walk, and the abort must
  // leave every key in one slot.
  task automatic long_batch(int unsigned inserts, int unsigned old_deletes, string phase);
    int unsigned fresh[$];
    int unsigned dropped_start = dropped_messages;
    int unsigned ok_count = 0;
    bit ok;

    for (int unsigned message = 0; message < inserts; message++) begin
      fresh.push_back(new_key(1'b0, 0));
      insert(fresh[message], new_result(), ok);
      ok_count += int'(ok);
    end
    delete(fresh[0]);
    delete(fresh[inserts/2]);
    for (int unsigned message = 0; message < old_deletes; message++) delete(random_present());
    check(ok_count == MAX_WAVE && req.overflow && req.parts == WAVE_CNT_W'(MAX_WAVE), $sformatf(
          "%s: %0d inserts performed, doomed %0b, %0d writes listed", phase, ok_count,
          req.overflow, req.parts));
    check(dropped_messages - dropped_start == inserts - MAX_WAVE + 2 + old_deletes, $sformatf(
          "%s: %0d messages not performed", phase, dropped_messages - dropped_start));
    commit(0, 1'b0);
    settle(phase);
  endtask

  // Settled table slots of lane 0 that hold a single-width key
  function automatic int unsigned copies_of(int unsigned id);
    int unsigned copies = 0;
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      em_entry_t entry = mem[0][t][pool_slot[id][t]];
      if (entry.side.valid && !entry.side.wide && entry.side.key_class == pool_class[id] &&
          entry.key == pool_key[id][KEY_W-1-:EM_HALF_W])
        copies++;
    end
    return copies;
  endfunction

  task automatic case_long_batch();
    int unsigned lengths[5] = '{17, 20, 32, 40, 70};
    int unsigned keys[8];
    int unsigned walks_start;
    bit ok;

    long_batch(100, 0, "100 inserts into an empty table");

    // Many messages within 16 writes: deletes of keys the batch publishes merge
    foreach (keys[k]) begin
      keys[k] = new_key(1'b0, 0);
      insert(keys[k], new_result(), ok);
    end
    for (int unsigned message = 0; message < 66; message++) delete(keys[message % 8]);
    check(!req.overflow && req.parts == WAVE_CNT_W'(8), $sformatf(
          "8 inserts and 66 deletes: doomed %0b, %0d writes listed", req.overflow, req.parts));
    commit(0, 1'b0);
    settle("8 inserts and 66 deletes");

    while (fill_percent() < 80) begin
      for (int unsigned message = 0; message < MAX_WAVE; message++) begin
        insert(new_key(1'b0, 0), new_result(), ok);
      end
      commit(0, 1'b0);
    end
    settle("table about 80% full");
    walks_start = walk_count;
    foreach (lengths[l]) begin
      int unsigned chosen[$];
      long_batch(lengths[l], 1, $sformatf("%0d inserts that walk, aborted", lengths[l]));
      // Eight keys held in one table slot each, so each message writes one slot
      while (chosen.size() < 8) begin
        int unsigned id = random_present();
        if (pool_wide[id] || id inside {chosen}) continue;
        check(copies_of(id) <= 1, $sformatf("key %0d in %0d slots after an abort", id,
                                            copies_of(id)));
        if (copies_of(id) == 1) chosen.push_back(id);
      end
      foreach (chosen[message]) begin
        if (message % 2 == 0) insert(chosen[message], new_result(), ok);
        else delete(chosen[message]);
      end
      check(!req.overflow && req.parts == WAVE_CNT_W'(8), $sformatf(
            "8 rewrites and deletes after %0d inserts: %0d writes listed", lengths[l], req.parts));
      commit(0, 1'b0);
      settle($sformatf("8 rewrites and deletes after %0d inserts", lengths[l]));
    end
    check(walk_count - walks_start >= 10, $sformatf(
          "only %0d inserts walked in the long batches", walk_count - walks_start));
  endtask

  // Directed cases of repairs

  // Class counts of the engine against the model. Preloaded keys never went
  // through the engine, so only changes from the marked point are compared.
  int class_offset[NUM_EM_CLASSES];

  function automatic void mark_classes();
    for (int unsigned c = 0; c < NUM_EM_CLASSES; c++) begin
      class_offset[c] = int'(batch_class[c]) - int'(dut.u_intake.u_counts.class_live_q[c]);
    end
  endfunction

  function automatic void check_classes(string phase);
    for (int unsigned c = 0; c < NUM_EM_CLASSES; c++) begin
      int engine = int'(dut.u_intake.u_counts.class_live_q[c]);
      check(int'(batch_class[c]) - engine == class_offset[c], $sformatf(
            "%s: class %0d counts %0d keys, expected %0d", phase, c, engine,
            int'(batch_class[c]) - class_offset[c]));
    end
  endfunction

  // A new double-width key inserted through the engine into free slots, so
  // that the engine counts it. It takes the two lowest tables, 0 and 1.
  task automatic inserted_double(output int unsigned b);
    bit free;
    bit ok;
    do begin
      b = new_key(1'b1, 0);
      free = 1'b1;
      for (int unsigned t = 0; t < NUM_EM_TABLES; t++) free &= slot_free(t, pool_slot[b][t]);
    end while (!free);
    insert(b, new_result(), ok);
    check(ok, "insert of a double-width key into free slots failed");
    commit(0, 1'b0);
    settle("double-width key inserted");
    check(mem[0][0][pool_slot[b][0]].side.wide && mem[0][1][pool_slot[b][1]].side.wide,
          "the double-width key is not in tables 0 and 1");
  endtask

  // Both lanes hold the same word in a slot, and neither copy is damaged
  function automatic void check_healed(int unsigned table_id, int unsigned row, string phase);
    check(mem[0][table_id][row] == mem[1][table_id][row] && !lane_dbe[0][table_id][row] &&
          !lane_dbe[1][table_id][row], $sformatf(
          "%s: table %0d slot %0d differs between the lanes or is still damaged", phase, table_id,
          row));
  endfunction

  // The table that holds single K, or NUM_EM_TABLES
  function automatic int unsigned table_of(int unsigned k);
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      em_entry_t entry = mem[0][t][pool_slot[k][t]];
      if (entry.side.valid && !entry.side.wide && entry.key == pool_key[k][KEY_W-1-:EM_HALF_W])
        return t;
    end
    return NUM_EM_TABLES;
  endfunction

  // One repair message. The caller sets the key model, and `alone` says
  // whether the repair clears its slot without a partner it may have had.
  task automatic repair(int unsigned table_id, int unsigned row, bit alone);
    send(EMR_REPAIR, 0, '0, table_id, row);
    if (alone) batch_alone = 1'b1;
  endtask

  // A double-width key B with half 0 in table 0 and half 1 in table 2, all of
  // its slots free before
  function automatic int unsigned spread_double();
    int unsigned b;
    bit free;
    do begin
      b = new_key(1'b1, 0);
      free = 1'b1;
      for (int unsigned t = 0; t < NUM_EM_TABLES; t++) free &= slot_free(t, pool_slot[b][t]);
    end while (!free);
    preload_wide(b, 0, 2);
    return b;
  endfunction

  // Until every batch has completed. Unlike settle, this allows a half without
  // a partner in the tables.
  task automatic wait_landed();
    wait_applied(0, batch);
    wait_applied(1, batch);
    while (!req.idle || landed_count != batch) @(negedge clk);
  endtask

  // Both lanes' copies of B's half in table `damaged` read uncorrectable, and
  // its repair clears that slot alone. The half in the other table stays,
  // and B no longer hits.
  task automatic repair_unread(int unsigned b, int unsigned damaged);
    int unsigned row = pool_slot[b][damaged];
    dbe_flag[damaged][row] = 1'b1;
    batch_present[b] = 1'b0;
    last_touch[b] = int'(batch);
    repair(damaged, row, 1'b1);
    commit(0, 1'b0);
    wait_landed();
    // The wave rewrote the slot in both lanes with fresh check bits
    dbe_flag[damaged][row] = 1'b0;
  endtask

  // A new single whose lowest free slot is row `row` of table `table_id`
  function automatic int unsigned single_into(int unsigned table_id, int unsigned row);
    int unsigned x = key_in_slot(table_id, row);
    for (int unsigned t = 0; t < table_id; t++) begin
      if (slot_free(t, pool_slot[x][t])) preload(key_in_slot(t, pool_slot[x][t]), t);
    end
    return x;
  endfunction

  // B's half in one table is repaired unread, key X takes the cleared slot,
  // and then B's other half is repaired. Its link names X's slot, which holds
  // a single, so only B's half is cleared and X stays. In the first round X's
  // publish is pending in the same batch as the repair. In the second it is in
  // the batch before, which lane 1 holds, so X's slot is still locked when the
  // repair reads it.
  task automatic case_repair_order(int unsigned damaged);
    int unsigned kept = damaged == 0 ? 2 : 0;
    bit ok;

    for (int unsigned round = 0; round < 2; round++) begin
      int unsigned b = spread_double();
      int unsigned x;
      bit held = 1'b0;
      repair_unread(b, damaged);

      x = single_into(damaged, pool_slot[b][damaged]);
      if (round == 1) hold_until[1] = cycle + HOLD_CYCLES;
      insert(x, new_result(), ok);
      check(ok, "insert into the slot of a repaired half failed");
      if (round == 1) begin
        commit(0, 1'b0);
        wait_applied(0, batch);
        held = lane_applied[1] < batch;
      end

      // B's class count drops with the clean repair of its last half
      batch_class[pool_class[b]]--;
      last_touch[b] = int'(batch);
      repair(kept, pool_slot[b][kept], 1'b1);
      commit(0, 1'b0);
      if (round == 1) check(held, "lane 1 applied the insert before the repair was sent");
      settle(round == 0 ? "repair beside a pending publish" : "repair after a held publish");
      check(done_present[x] && !done_present[b], "key X or B after the repairs");
    end
  endtask

  // A walk moves a half of D and relinks the other, then a repair in the
  // same batch names D's unmoved half. Its link leads to the moved half,
  // which names it back, so the pair is kept. Then a walk moves a half again,
  // and a repair names the slot that the half left. The batch shows X's
  // publish there, a single, which the repair keeps as well.
  task automatic case_repair_moved();
    int unsigned d;
    int unsigned x;
    bit ok;

    half_in_path(d, x);
    mark_classes();
    insert(x, new_result(), ok);
    check(ok, "insert next to a double-width key failed");
    repair(1, pool_slot[d][1], 1'b0);
    commit(0, 1'b0);
    settle("repair of a half whose partner moved");
    check(done_present[x] && done_present[d], "key X or D after the repair");
    check_classes("repair of a half whose partner moved");

    half_in_path(d, x);
    mark_classes();
    insert(x, new_result(), ok);
    check(ok, "insert next to a double-width key failed");
    repair(0, pool_slot[d][0], 1'b0);
    commit(0, 1'b0);
    settle("repair of the slot a half left");
    check(done_present[x] && done_present[d], "key X or D after the repair");
    check_classes("repair of the slot a half left");
  endtask

  // B's table 0 half is repaired unread and single S takes its slot. X's
  // walk then moves S and publishes X there, and lane 1 holds that batch, so
  // X's publish locks the slot that B's table 2 half still names. The repair
  // of that half reads while the lock is held and must find X there.
  task automatic case_repair_locked();
    int unsigned b = spread_double();
    int unsigned row = pool_slot[b][0];
    int unsigned keep_table[2] = '{0, NUM_EM_TABLES};
    int unsigned keep_row[2] = '{row, 0};
    int unsigned x;
    int unsigned single;
    int unsigned moves_start;
    bit free_alternative;
    bit held;
    bit ok;

    repair_unread(b, 0);

    // X's other occupants cannot move, and S can
    x = key_in_slot(0, row);
    for (int unsigned t = 1; t < NUM_EM_TABLES; t++) begin
      int unsigned slot = pool_slot[x][t];
      if (slot_free(t, slot)) begin
        int unsigned occupant = key_in_slot(t, slot);
        preload(occupant, t);
        crowd_around(occupant, t, keep_table, keep_row);
      end
    end
    do begin
      single = key_in_slot(0, row);
      free_alternative = 1'b0;
      for (int unsigned t = 1; t < NUM_EM_TABLES; t++) begin
        free_alternative |= slot_free(t, pool_slot[single][t]) &&
            pool_slot[single][t] != pool_slot[x][t];
      end
    end while (!free_alternative);
    insert(single, new_result(), ok);
    check(ok, "insert of S failed");
    commit(0, 1'b0);
    wait_landed();

    hold_until[1] = cycle + HOLD_CYCLES;
    moves_start = moves_total;
    insert(x, new_result(), ok);
    check(ok && moves_total != moves_start, "X did not walk");
    commit(0, 1'b0);
    wait_applied(0, batch);
    held = lane_applied[1] < batch;

    batch_class[pool_class[b]]--;
    last_touch[b] = int'(batch);
    repair(2, pool_slot[b][2], 1'b1);
    commit(0, 1'b0);
    check(held, "lane 1 applied X's batch before the repair was sent");
    settle("repair after a walk's publish");
    check(done_present[x] && done_present[single] && !done_present[b],
          "keys X, S or B after the repair");
  endtask

  // Lane 0's copies of K's four slots are damaged. K walks, moves an
  // occupant out of one of them and is published there with fresh check bits.
  // A repair of that slot in the next batch must keep K, and repairs of the
  // other three keep their occupants and heal lane 0's copies.
  task automatic case_repair_keep();
    int unsigned k;
    int unsigned occupant[NUM_EM_TABLES];
    int unsigned moves_start;
    int unsigned reads_start;
    int unsigned k_table;
    bit ok;

    crowded_key(k, occupant);
    mark_classes();
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) lane_dbe[0][t][pool_slot[k][t]] = 1'b1;
    moves_start = moves_total;
    reads_start = lane_dbe_reads;
    insert(k, new_result(), ok);
    check(ok && moves_total != moves_start, "K did not walk");
    commit(0, 1'b0);
    settle("walk out of damaged slots");
    check(lane_dbe_reads != reads_start, "no read met a copy damaged in one lane");
    k_table = table_of(k);
    check(k_table < NUM_EM_TABLES, "K is not in one of its slots");
    if (k_table == NUM_EM_TABLES) return;
    check_healed(k_table, pool_slot[k][k_table], "publish of K");

    repair(k_table, pool_slot[k][k_table], 1'b0);
    commit(0, 1'b0);
    settle("repair of the slot K took");
    check(done_present[k], "the repair removed K");
    check_classes("repair of the slot K took");

    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      if (t != k_table) repair(t, pool_slot[k][t], 1'b0);
    end
    commit(0, 1'b0);
    settle("repairs of singles damaged in lane 0");
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      check(done_present[occupant[t]], $sformatf("a repair removed the occupant of table %0d", t));
      check_healed(t, pool_slot[k][t], "repairs of singles damaged in lane 0");
    end
    check_classes("repairs of singles damaged in lane 0");

    // In one batch: Y is published, then its slot is repaired, and an empty
    // slot is repaired before Z takes it. Both keys stay.
    begin
      int unsigned y = new_key(1'b0, 0);
      int unsigned z = new_key(1'b0, 0);
      int unsigned y_table;
      int unsigned z_table;
      insert(y, new_result(), ok);
      check(ok, "insert of Y failed");
      y_table = 0;
      while (y_table < NUM_EM_TABLES && !slot_free(y_table, pool_slot[y][y_table])) y_table++;
      repair(y_table, pool_slot[y][y_table], 1'b0);
      z_table = 0;
      while (z_table < NUM_EM_TABLES && !slot_free(z_table, pool_slot[z][z_table])) z_table++;
      if (z_table == y_table && pool_slot[z][z_table] == pool_slot[y][y_table]) z_table++;
      repair(z_table, pool_slot[z][z_table], 1'b0);
      insert(z, new_result(), ok);
      check(ok, "insert of Z failed");
      commit(0, 1'b0);
      settle("repairs beside publishes of the same batch");
      check(done_present[y] && done_present[z], "a repair in the batch removed Y or Z");
      check(table_of(y) == y_table, "Y is not in the slot that was repaired");
      check_classes("repairs beside publishes of the same batch");
    end
  endtask

  // Repairs of both halves of a clean pair keep the pair, and a repair of a
  // half damaged in lane 1 alone keeps it and heals that copy
  task automatic case_repair_pair();
    int unsigned b;
    int unsigned row0;
    int unsigned row1;

    inserted_double(b);
    row0 = pool_slot[b][0];
    row1 = pool_slot[b][1];
    mark_classes();
    repair(0, row0, 1'b0);
    repair(1, row1, 1'b0);
    commit(0, 1'b0);
    settle("repairs of a clean pair");
    check(done_present[b], "a repair removed a clean pair");
    check_classes("repairs of a clean pair");

    lane_dbe[1][1][row1] = 1'b1;
    repair(1, row1, 1'b0);
    commit(0, 1'b0);
    settle("repair of a half damaged in lane 1");
    check(done_present[b], "a repair removed a pair damaged in one lane");
    check_healed(1, row1, "repair of a half damaged in lane 1");
    check_healed(0, row0, "repair of a half damaged in lane 1");
    check_classes("repair of a half damaged in lane 1");
  endtask

  // Both lanes' copies of B's table 0 half are damaged. A repair of the table
  // 1 half cannot judge the pair and keeps its half, the repair of table 0
  // clears that slot alone, and a second repair of table 1 then finds an
  // orphan and clears it, taking B off its class count.
  task automatic case_repair_orphan();
    int unsigned b;
    int unsigned row0;
    int unsigned row1;
    em_entry_t kept;

    inserted_double(b);
    row0 = pool_slot[b][0];
    row1 = pool_slot[b][1];
    kept = mem[0][1][row1];
    mark_classes();
    dbe_flag[0][row0] = 1'b1;
    repair(1, row1, 1'b0);
    commit(0, 1'b0);
    wait_landed();
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      check(mem[lane][1][row1] == kept, $sformatf(
            "lane %0d: the half whose partner reads uncorrectable was not kept", lane));
    end
    check_classes("repair beside an uncorrectable partner");

    dbe_flag[0][row0] = 1'b0;
    repair_unread(b, 0);
    check_classes("repair of the uncorrectable half");
    check(mem[0][1][row1] == kept, "the repair of table 0 touched its partner");

    // The second repair of the orphan in the batch finds the pending clear
    batch_class[pool_class[b]]--;
    repair(1, row1, 1'b1);
    repair(1, row1, 1'b1);
    commit(0, 1'b0);
    settle("repair of an orphan half");
    check(!done_present[b], "key B after the orphan's repair");
    check_classes("repair of an orphan half");
  endtask

  // Y is taken while the last move of X's walk waits for the operation port,
  // so Y's home read waits behind that write. The move goes into one of Y's
  // slots and Y's other slots are taken, so a home read that went ahead of the
  // write would find that slot free and publish Y over the moved key.
  task automatic case_home_wait();
    int unsigned x;
    int unsigned y;
    int unsigned occupant[NUM_EM_TABLES];
    int unsigned mover;
    int unsigned from_table;
    int unsigned to_table;
    int unsigned row;
    int unsigned ids[2];
    leaf_res_t results[2];
    int unsigned ok_start;
    int unsigned fail_start;
    int unsigned moves_start;
    int write_at;
    int read_at;
    bit found;

    // One occupant of X's slots with one free slot elsewhere, all others taken
    crowded_key(x, occupant);
    found = 1'b0;
    for (int unsigned t = 0; t < NUM_EM_TABLES && !found; t++) begin
      for (int unsigned u = 0; u < NUM_EM_TABLES && !found; u++) begin
        if (u != t && slot_free(u, pool_slot[occupant[t]][u])) begin
          found = 1'b1;
          from_table = t;
          to_table = u;
        end
      end
    end
    check(found, "no occupant of the crowded key can move");
    mover = occupant[from_table];
    row = pool_slot[mover][to_table];
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      for (int unsigned u = 0; u < NUM_EM_TABLES; u++) begin
        int unsigned other = pool_slot[occupant[t]][u];
        if (u != t && slot_free(u, other) && !(u == to_table && other == row)) begin
          preload(key_in_slot(u, other), u);
        end
      end
    end

    y = key_in_slot(to_table, row);
    for (int unsigned u = 0; u < NUM_EM_TABLES; u++) begin
      if (u != to_table && slot_free(u, pool_slot[y][u])) preload(key_in_slot(u, pool_slot[y][u]), u);
    end

    // X, then Y as soon as X is taken, with the port held at X's move
    ids = '{x, y};
    results = '{new_result(), new_result()};
    ok_start = ok_seen;
    fail_start = fail_seen;
    moves_start = moves_seen;
    home_read_waits = 0;
    accepted_ops.delete();
    record_ops = 1'b1;
    write_hold = 40;
    req.kind <= EMR_INSERT;
    req.table_sel <= '0;
    req.addr <= '0;
    for (int unsigned message = 0; message < 2; message++) begin
      req.key       <= pool_key[ids[message]];
      req.wide      <= 1'b0;
      req.key_class <= pool_class[ids[message]];
      req.result    <= results[message];
      req.valid     <= 1'b1;
      while (!req.ready) @(negedge clk);
      @(negedge clk);
    end
    req.valid <= 1'b0;
    @(negedge clk);
    while (!req.idle) @(negedge clk);
    repeat (2) @(negedge clk);
    while (lane_queue[0].size() != 0) @(negedge clk);
    record_ops = 1'b0;
    write_hold = 0;
    moves_total += moves_seen - moves_start;

    // Both inserts succeed, and the move reaches the lanes before Y's home read
    check(ok_seen - ok_start == 2 && fail_seen == fail_start, $sformatf(
          "two inserts gave %0d successes and %0d failures", ok_seen - ok_start,
          fail_seen - fail_start));
    write_at = -1;
    read_at = -1;
    foreach (accepted_ops[k]) begin
      op_t operation = accepted_ops[k];
      em_entry_t entry = em_entry_t'(operation.data[EM_ENTRY_W-1:0]);
      bit home = operation.kind == OP_EMQUAD;
      for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
        home &= operation.data[HASH_W*t+:HASH_W] == HASH_W'(pool_slot[y][t]);
      end
      if (write_at < 0 && operation.kind == OP_WRITE && operation.addr[15:14] == to_table &&
          operation.addr[13:0] == row && entry.key == pool_key[mover][KEY_W-1-:EM_HALF_W]) begin
        write_at = k;
      end
      if (read_at < 0 && home) read_at = k;
    end
    check(write_at >= 0, $sformatf("no move of key %0d into table %0d slot %0d", mover, to_table,
                                   row));
    check(read_at > write_at, $sformatf(
          "home read of key %0d accepted as operation %0d, the move into its slot as %0d", y,
          read_at, write_at));
    $display("home read waited %0d cycles for the operation port", home_read_waits);
    check(home_read_waits > 0, "the home read never waited for the operation port");

    foreach (ids[message]) begin
      batch_present[ids[message]] = 1'b1;
      batch_result[ids[message]] = results[message];
      batch_class[pool_class[ids[message]]]++;
      last_touch[ids[message]] = int'(batch);
      batch_inserts++;
    end
    commit(0, 1'b0);
    settle("home read behind a held move");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed) && !$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    $display("seed %0d", seed);
    if (!$value$plusargs("case=%s", case_name)) case_name = "";
    trace = $test$plusargs("trace");
    if (!$value$plusargs("mode=%s", mode)) mode = "single";
    fill_double_percent = mode == "double" ? 100 : mode == "mixed" ? 50 : 0;
    churn_double_percent = mode == "double" ? 100 : mode == "mixed" ? 50 : 30;
    random = new(seed);
    ready_percent = 80;
    pop_percent[0] = 70;
    pop_percent[1] = 40;
    kick_bound = 8'd10;
    op_ready = 1'b0;
    landed = 1'b0;
    emq.valid = 1'b0;
    emq.entry = '0;
    emq.dbe = '0;
    req.valid = 1'b0;
    req.flush = 1'b0;
    req.batch_end = 1'b0;
    req.aborted = 1'b0;
    req.kind = EMR_INSERT;
    req.key = '0;
    req.wide = 1'b0;
    req.key_class = '0;
    req.result = '0;
    req.table_sel = '0;
    req.addr = '0;
    req.limit_last = '0;
    req.limit = '0;
    stash_valid = '0;
    hold_until = '{default: 0};
    write_hold = 0;
    port_hold_until = 0;
    record_ops = 1'b0;
    home_read_waits = 0;
    quad_extra = 0;
    quad_returned = 0;
    lane_quads = '{default: 0};
    lane_quads_first = '{default: 0};
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
        for (int unsigned index = 0; index < TB_DEPTH; index++) mem[lane][t][index] = '0;
      end
    end
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      for (int unsigned index = 0; index < TB_DEPTH; index++) begin
        dbe_flag[t][index] = 1'b0;
        for (int unsigned lane = 0; lane < NUM_LANES; lane++) lane_dbe[lane][t][index] = 1'b0;
      end
    end
    lane_dbe_reads = 0;
    for (int unsigned index = 0; index < STASH_DEPTH; index++) stash_data[index] = '0;
    for (int unsigned c = 0; c < NUM_EM_CLASSES; c++) begin
      limit_model[c] = '0;
      done_class[c]  = 0;
      batch_class[c] = 0;
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    setup_done = 1'b1;
    if (case_name != "") begin
      @(negedge clk);
      if (case_group == 0) begin
        fail($sformatf("unknown case %s", case_name));
        $finish;
      end
      wait (0);
    end

    if (mode != "single") begin
      wide_flow();
      $finish;
    end

    fill_to_failure();
    // Back to about 90% of the slots and the stash, then churn between 85 and 95%
    while (fill_percent() > 90) begin
      for (int unsigned message = 0; message < 6; message++) delete(random_present());
      commit(0, 1'b0);
    end
    settle("after deletes");
    churn(CHURN_BATCHES, 85, 95, 1'b0);
    abort_after_moves();
    doubles_sharing_half();
    churn(CHURN_BATCHES / 2, 85, 95, 1'b1);
    uncorrectable_on_path();
    class_limit();
    kick_bound <= 8'd1;
    churn(CHURN_BATCHES / 4, 85, 95, 1'b0);
    kick_bound <= 8'd10;
    stash_full();

    $display("%0d checks, %0d batches, %0d moves, %0d inserts that moved entries, %0d failures",
             checks, batch, moves_total, walk_count, failures);
    $display("quad reads answered first by lane 0: %0d, by lane 1: %0d", lane_quads_first[0],
             lane_quads_first[1]);
    $display("kick-out bound written during %0d messages", bound_writes);
    if (failures == 0 && checks > 10_000 && walk_count > 0 && lane_quads_first[1] > 0 &&
        bound_writes > 0)
      $display("TEST PASSED");
    else if (failures == 0) $display("TEST FAILED");
    $finish;
  end

  // Directed cases run from initial blocks of their own, a group each, so the
  // simulator builds each group as a separate routine. One routine holding every
  // case took the C++ compiler most of an hour.
  function automatic void finish_case();
    $display("%0d checks, %0d batches, %0d moves, %0d failures", checks, batch, moves_total,
             failures);
    if (failures == 0 && checks > 100) $display("TEST PASSED");
    else if (failures == 0) $display("TEST FAILED");
    $finish;
  endfunction

  initial begin
    wait (setup_done);
    case (case_name)
      "batch_view": begin
        case_group = 1;
        case_batch_view();
      end
      "abort_reuse": begin
        case_group = 1;
        case_abort_reuse();
      end
      "view_merge": begin
        case_group = 1;
        case_view_merge();
      end
      "walk_path": begin
        case_group = 1;
        case_walk_path();
      end
      "s4_batch": begin
        case_group = 1;
        case_s4_batch();
      end
      "stash_rewrite": begin
        case_group = 1;
        case_stash_rewrite();
      end
      "em_hold": begin
        case_group = 1;
        case_em_hold();
      end
      "limit_lift": begin
        case_group = 1;
        case_limit_lift();
      end
      default: ;
    endcase
    if (case_group == 1) finish_case();
  end

  initial begin
    wait (setup_done);
    case (case_name)
      "half_walk": begin
        case_group = 2;
        case_half_walk();
      end
      "half_batch": begin
        case_group = 2;
        case_half_batch();
      end
      "half_locks": begin
        case_group = 2;
        case_half_locks();
      end
      "half_abort": begin
        case_group = 2;
        case_half_abort();
      end
      "half_view": begin
        case_group = 2;
        case_half_view();
      end
      "wide_walks": begin
        case_group = 2;
        case_wide_walks();
      end
      "half_after_single": begin
        case_group = 2;
        case_half_after_single();
      end
      default: ;
    endcase
    if (case_group == 2) finish_case();
  end

  initial begin
    wait (setup_done);
    case (case_name)
      "lock_landing": begin
        case_group = 3;
        case_lock_landing();
      end
      "rewrite_many": begin
        case_group = 3;
        case_rewrite_many();
      end
      "stash_overflow": begin
        case_group = 3;
        case_stash_overflow();
      end
      "stash_race": begin
        case_group = 3;
        case_stash_race();
      end
      "stash_race_new": begin
        case_group = 3;
        case_stash_race_new();
      end
      "long_batch": begin
        case_group = 3;
        case_long_batch();
      end
      default: ;
    endcase
    if (case_group == 3) finish_case();
  end

  initial begin
    wait (setup_done);
    case (case_name)
      "repair_order": begin
        case_group = 4;
        case_repair_order(0);
      end
      "repair_reverse": begin
        case_group = 4;
        case_repair_order(2);
      end
      "repair_moved": begin
        case_group = 4;
        case_repair_moved();
      end
      "repair_locked": begin
        case_group = 4;
        case_repair_locked();
      end
      "repair_keep": begin
        case_group = 4;
        case_repair_keep();
      end
      "repair_pair": begin
        case_group = 4;
        case_repair_pair();
      end
      "repair_orphan": begin
        case_group = 4;
        case_repair_orphan();
      end
      "home_wait": begin
        case_group = 4;
        case_home_wait();
      end
      default: ;
    endcase
    if (case_group == 4) finish_case();
  end

endmodule
