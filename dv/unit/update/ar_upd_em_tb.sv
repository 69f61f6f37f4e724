// Exact-match messages through the update engine: parser, insert engine,
// lane queues, commit buffer and completion records, with behavioural lanes
module ar_upd_em_tb;
  import ar_pkg::*;
  import ar_cuckoo_tb_pkg::*;
  import ar_upd_tb_pkg::header;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned MAX_KEYS = 1024;
  localparam int unsigned BATCHES = 120;
  localparam int unsigned PATH_TABLE = 20;

  typedef struct {
    int unsigned                   due;
    em_entry_t [NUM_EM_TABLES-1:0] entry;
  } quad_return_t;

  typedef struct {
    bit          aborted;
    bit          merged;
    int unsigned writes;
    int unsigned inserts;
    int unsigned deletes;
  } expected_record_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic upd_tvalid;
  logic upd_tready;
  logic [UPD_W-1:0] upd_tdata;
  logic upd_tlast;
  logic init_done = 1'b0;

  ar_op_if op[NUM_LANES] ();
  ar_wave_if wave[NUM_LANES] ();
  ar_stat_if stat ();
  ar_emq_if emq ();
  ar_stash_if stash ();

  always #5 clk = !clk;

  ar_update_engine #(
      .TABLE_SHIFT(TB_TABLE_SHIFT),
      .EM_ENABLE  (1'b1)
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

  // Lanes
  em_entry_t mem[NUM_LANES][NUM_EM_TABLES][TB_DEPTH];
  logic [NUM_LANES-1:0][STASH_DEPTH-1:0] stash_valid;
  stash_entry_t stash_data[STASH_DEPTH];
  op_t wave_ops[NUM_LANES][$];
  int unsigned retire_due[NUM_LANES][$];
  quad_return_t returns[$];
  logic [NUM_LANES-1:0] lane_ready;
  logic [NUM_LANES-1:0] lane_retire;
  logic [NUM_LANES-1:0] lane_valid;
  op_t [NUM_LANES-1:0] lane_op;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    assign op[lane].ready = lane_ready[lane];
    assign lane_valid[lane] = op[lane].valid;
    assign lane_op[lane] = op[lane].op;
    assign wave[lane].retire = lane_retire[lane];
    assign wave[lane].epoch = '0;
    assign wave[lane].slot = 1'b0;
    assign wave[lane].last = 1'b0;
  end

  for (genvar index = 0; index < STASH_DEPTH; index++) begin : g_stash
    assign stash.entry[index] = stash_data[index];
  end
  assign stash.valid = stash_valid;

  ar_upd_tb_stat u_stat (
      .init_done(init_done),
      .stat     (stat)
  );

  assign stat.ind_valid = 1'b0;
  assign stat.ind_lane = 1'b0;
  assign stat.ind_table = TBL_VRF_BIND;
  assign stat.ind_addr = '0;
  assign stat.ind_clear = 1'b0;

  logic comp_pop_q;
  assign stat.comp_pop = comp_pop_q;

  // Keys and the model
  logic [KEY_W-1:0] pool_key[MAX_KEYS];
  int unsigned pool_slot[MAX_KEYS][NUM_EM_TABLES];
  int unsigned pool_size;
  bit done_present[MAX_KEYS];
  leaf_res_t done_result[MAX_KEYS];
  bit batch_present[MAX_KEYS];
  leaf_res_t batch_result[MAX_KEYS];

  prng random;
  int unsigned seed;
  int unsigned cycle;
  int unsigned checks;
  int unsigned failures;
  logic [UPD_W:0] beats[$];
  expected_record_t expected[$];
  bit touched[MAX_KEYS];
  bit beat_taken;
  bit presenting;
  int unsigned records_seen;
  int unsigned inserts_ok;
  int unsigned inserts_failed;
  int unsigned aborted_seen;
  int unsigned lane_quads[NUM_LANES];
  int unsigned lane_quads_first[NUM_LANES];

  function automatic void fail(string message);
    failures++;
    if (failures == 1) $display("TEST FAILED");
    if (failures <= MAX_REPORTS) $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  function automatic void beat(logic [63:0] data, bit last);
    beats.push_back({last, data});
  endfunction

  function automatic void key_beats(int unsigned id, bit last);
    for (int unsigned part = 0; part < 5; part++) begin
      beat(64'(pool_key[id] >> (64 * part)), last && part == 4);
    end
  endfunction

  function automatic void lookup(int unsigned lane, int unsigned id, output bit hit,
                                 output leaf_res_t result);
    hit = 1'b0;
    result = '0;
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      em_entry_t entry = mem[lane][t][pool_slot[id][t]];
      if (!hit && entry.side.valid && !entry.side.wide && entry.side.key_class == '0 &&
          entry.key == pool_key[id][KEY_W-1-:EM_HALF_W]) begin
        hit = 1'b1;
        result = entry.side.result;
      end
    end
    for (int unsigned index = 0; index < STASH_DEPTH; index++) begin
      if (!hit && stash_valid[lane][index] && stash_data[index].key == pool_key[id] &&
          !stash_data[index].wide && stash_data[index].key_class == '0) begin
        hit = 1'b1;
        result = stash_data[index].result;
      end
    end
  endfunction

  // Lanes take operations at random, apply a wave group at its last write
  // and retire it a few cycles later
  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        fail("watchdog");
        $finish;
      end
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        bit  ready_next;
        op_t operation;
        ready_next = random.chance(lane == 0 ? 70 : 40);
        operation  = lane_op[lane];
        if (lane_valid[lane] && ready_next) begin
          if (operation.wave) begin
            wave_ops[lane].push_back(operation);
            if (operation.wave_last) begin
              for (int unsigned k = 0; k < wave_ops[lane].size(); k++) begin
                op_t part;
                part = wave_ops[lane][k];
                if (part.kind == OP_WRITE && part.table_id == TBL_EM) begin
                  mem[lane][part.addr[15:14]][part.addr[13:0]%TB_DEPTH] =
                      em_entry_t'(part.data[EM_ENTRY_W-1:0]);
                end else if (part.kind == OP_WRITE && part.table_id == TBL_STASH) begin
                  stash_valid[lane][part.addr[STASH_INDEX_W-1:0]] = part.data[0];
                end
              end
              wave_ops[lane].delete();
              retire_due[lane].push_back(cycle + random.range(1, 5));
            end
          end else if (operation.kind == OP_EMQUAD) begin
            quad_return_t ret;
            // The first lane to perform a quad read answers it, the other lane's copy is dropped
            lane_quads[lane]++;
            if (lane_quads[lane] > lane_quads[NUM_LANES-1-lane]) begin
              lane_quads_first[lane]++;
              ret.due = cycle + random.range(2, 6);
              if (returns.size() != 0 && ret.due <= returns[$].due) ret.due = returns[$].due + 1;
              for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
                ret.entry[t] = mem[lane][t][operation.data[HASH_W*t+:HASH_W]%TB_DEPTH];
              end
              returns.push_back(ret);
            end
          end else if (operation.kind == OP_WRITE && operation.table_id == TBL_EM) begin
            mem[lane][operation.addr[15:14]][operation.addr[13:0]%TB_DEPTH] =
                em_entry_t'(operation.data[EM_ENTRY_W-1:0]);
          end
        end
        lane_ready[lane]  <= ready_next;
        lane_retire[lane] <= 1'b0;
        if (retire_due[lane].size() != 0 && retire_due[lane][0] <= cycle) begin
          void'(retire_due[lane].pop_front());
          lane_retire[lane] <= 1'b1;
        end
      end

      emq.valid <= 1'b0;
      if (returns.size() != 0 && returns[0].due <= cycle) begin
        quad_return_t ret;
        ret = returns.pop_front();
        emq.valid <= 1'b1;
        emq.entry <= ret.entry;
      end

      if (stash.wr_en) begin
        check(!stash_valid[0][stash.wr_index] && !stash_valid[1][stash.wr_index],
              "stash data written into a valid entry");
        stash_data[stash.wr_index] = stash.wr_entry;
      end

      inserts_ok += int'(stat.em_insert_ok);
      inserts_failed += int'(stat.em_insert_fail);

      // Completion records, checked against the batch and the lanes
      comp_pop_q <= 1'b0;
      if (stat.comp_valid && !comp_pop_q) begin
        completion_t record;
        record = stat.comp;
        if (records_seen >= expected.size()) begin
          fail("record beyond the expected");
        end else begin
          expected_record_t want;
          want = expected[records_seen];
          check(record.status == (want.aborted ? CMP_ABORTED : CMP_OK), $sformatf(
                "record %0d status %0d", records_seen, record.status));
          // An insert may take the slot of a delete in the same batch, and
          // the two writes then merge
          check(
              want.aborted ? record.writes == '0 : want.merged ?
                (int'(record.writes) <= want.writes && 2 * int'(record.writes) >= want.writes) :
                int'(record.writes) == want.writes,
              $sformatf(
              "record %0d: %0d writes, expected %0d",
              records_seen,
              record.writes,
              want.aborted ? 0 : want.writes
              ));
          check(int'(record.insert_ok) + int'(record.insert_fail) == want.inserts, $sformatf(
                "record %0d: inserts %0d + %0d, expected %0d",
                records_seen,
                record.insert_ok,
                record.insert_fail,
                want.inserts
                ));
          check(
              int'(record.delete_ok) == want.deletes, $sformatf(
              "record %0d: deletes %0d, expected %0d", records_seen, record.delete_ok, want.deletes
              ));
          check(record.unsupported == '0, "unsupported count");
          aborted_seen += int'(want.aborted);
        end
        records_seen++;
        comp_pop_q <= 1'b1;
      end
    end
  end

  // Update stream driver. A beat is taken on the rising edge and replaced on
  // the falling edge after it.
  always @(posedge clk) begin
    if (upd_tvalid && upd_tready) beat_taken = 1'b1;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      upd_tvalid <= 1'b0;
      beat_taken = 1'b0;
      presenting = 1'b0;
    end else begin
      if (beat_taken) begin
        void'(beats.pop_front());
        beat_taken = 1'b0;
        presenting = 1'b0;
      end
      if (!presenting && beats.size() != 0 && random.chance(80)) begin
        presenting = 1'b1;
        upd_tdata <= beats[0][UPD_W-1:0];
        upd_tlast <= beats[0][UPD_W];
      end
      upd_tvalid <= presenting;
    end
  end

  function automatic int unsigned new_key();
    int unsigned id = pool_size;
    logic [KEY_W-1:0] key = random.key();
    key[EM_SINGLE_LSB-1:0] = '0;
    pool_key[id] = key;
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) pool_slot[id][t] = slot_of(key, t);
    done_present[id]  = 1'b0;
    batch_present[id] = 1'b0;
    pool_size++;
    return id;
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed) && !$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    $display("seed %0d", seed);
    random = new(seed);
    lane_ready = '0;
    lane_retire = '0;
    comp_pop_q = 1'b0;
    emq.valid = 1'b0;
    emq.entry = '0;
    emq.dbe = '0;
    lane_quads = '{default: 0};
    lane_quads_first = '{default: 0};
    stash_valid = '0;
    upd_tvalid = 1'b0;
    upd_tdata = '0;
    upd_tlast = 1'b0;
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
        for (int unsigned index = 0; index < TB_DEPTH; index++) mem[lane][t][index] = '0;
      end
    end
    for (int unsigned index = 0; index < STASH_DEPTH; index++) stash_data[index] = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    init_done = 1'b1;

    for (int unsigned number = 0; number < BATCHES; number++) begin
      automatic expected_record_t want;
      automatic int unsigned messages = random.range(0, 8);
      automatic
      int unsigned
      stream_writes = random.chance(
          20
      ) ? random.range(
          12, 16
      ) : random.range(
          0, 4
      );
      automatic int unsigned em_writes = 0;
      automatic bit overflow;
      want.inserts = 0;
      want.deletes = 0;
      want.merged  = 1'b0;
      for (int unsigned id = 0; id < pool_size; id++) touched[id] = 1'b0;
      // Each key at most once per batch, so every message costs exactly one
      // in-place write, or none for a delete of an absent key
      for (int unsigned message = 0; message < messages; message++) begin
        if (pool_size == 0 || stream_writes > 4 || random.chance(65)) begin
          automatic int unsigned id = new_key();
          automatic leaf_res_t   result;
          if (pool_size > 1 && stream_writes <= 4 && random.chance(20)) begin
            automatic int unsigned other = random.range(0, pool_size - 2);
            if (!touched[other]) id = other;
          end
          touched[id]  = 1'b1;
          result.kind  = LEAF_PATH;
          result.value = 16'(random.next());
          beat(header(MSG_EM_INSERT, TBL_EM, 5, 0, 0, 0), 1'b0);
          key_beats(id, 1'b0);
          beat(64'(result), 1'b1);
          em_writes++;
          batch_present[id] = 1'b1;
          batch_result[id]  = result;
          want.inserts++;
        end else begin
          automatic int unsigned id = random.range(0, pool_size - 1);
          if (touched[id]) continue;
          touched[id] = 1'b1;
          beat(header(MSG_EM_DELETE, TBL_EM, 4, 0, 0, 0), 1'b0);
          key_beats(id, 1'b1);
          if (batch_present[id]) begin
            want.deletes++;
            em_writes++;
            want.merged = 1'b1;
          end
          batch_present[id] = 1'b0;
        end
      end
      // A commit that cannot hold every write is malformed and aborts the batch
      overflow = em_writes + stream_writes > MAX_WAVE;
      beat(header(MSG_COMMIT, 0, 0, 0, stream_writes, 0), stream_writes == 0);
      for (int unsigned write = 0; write < stream_writes; write++) begin
        beat(header(MSG_WRITE, PATH_TABLE, 0, random.range(0, 255), 0, 0), 1'b0);
        beat(random.next(), write == stream_writes - 1);
      end
      want.aborted = overflow;
      want.writes  = em_writes + stream_writes;
      expected.push_back(want);
      // Wait for the batch, so the model knows which inserts took effect
      while (beats.size() != 0 || records_seen != expected.size()) @(negedge clk);
      repeat (8) @(negedge clk);
      for (int unsigned id = 0; id < pool_size; id++) begin
        if (!overflow) begin
          done_present[id] = batch_present[id];
          done_result[id]  = batch_result[id];
        end else begin
          batch_present[id] = done_present[id];
          batch_result[id]  = done_result[id];
        end
        for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
          bit hit;
          leaf_res_t result;
          lookup(lane, id, hit, result);
          check(hit == done_present[id], $sformatf(
                "batch %0d lane %0d key %0d: hit %0b, expected %0b",
                number,
                lane,
                id,
                hit,
                done_present[id]
                ));
          if (hit && done_present[id]) check(result == done_result[id], "result");
        end
      end
    end

    $display("%0d checks, %0d batches, %0d aborted, %0d inserts, %0d failed inserts, %0d failures",
             checks, BATCHES, aborted_seen, inserts_ok + inserts_failed, inserts_failed, failures);
    $display("quad reads answered first by lane 0: %0d, by lane 1: %0d", lane_quads_first[0],
             lane_quads_first[1]);
    if (failures == 0 && aborted_seen != 0 && inserts_ok > 100 && inserts_failed == 0 &&
        lane_quads_first[1] != 0) begin
      $display("TEST PASSED");
    end else if (failures == 0) begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
