// Unit test of the exact-match engines and the stash
module ar_em_tb;
  import ar_pkg::*;
  import ar_em_tb_pkg::*;

  localparam int unsigned SCENARIO_CYCLES = 10;
  localparam int unsigned FIRST_KEY_PHASE = 2;
  localparam int unsigned LAST_KEY_PHASE = 7;
  localparam int unsigned CLEAR_PHASE = 8;
  localparam int unsigned RANDOM_CYCLES = 12000;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned RESULT_AGE = ST_SRC_RES - ST_EM;
  localparam int unsigned STASH_AGE = ST_STASH - ST_EM;
  localparam int unsigned DRAIN_CYCLES = RESULT_AGE + 4;
  localparam int unsigned HISTORY = 64;
  localparam int unsigned POOL_SIZE = 40;
  localparam int unsigned MIN_CASES = 3;
  localparam int unsigned MIN_CHECKS = 15000;

  typedef enum int unsigned {
    SC_SINGLE,
    SC_COPY,
    SC_PAIR,
    SC_PAIR_COPY,
    SC_HALF_ALONE,
    SC_WRONG_INDEX,
    SC_WRONG_TABLE,
    SC_WRONG_CLASS,
    SC_WRONG_WIDTH,
    SC_NEAR_KEY,
    SC_CLEARED,
    SC_STASH,
    SC_STASH_NEAR,
    SC_STASH_AND_TABLE,
    SC_DBE,
    SC_EM_OFF
  } scenario_e;

  typedef struct {
    scenario_e   kind;
    bit          wide;
    int unsigned first;
    int unsigned second;
    int unsigned lane;
    int unsigned mode;
  } scenario_t;

  typedef struct {
    em_key_t    key;
    bit         wide;
    logic [1:0] key_class;
    hash_set_t  hashes;
    index_set_t indexes;
  } pool_key_t;

  typedef struct {
    lookup_t  lookup;
    verdict_t verdict;
  } record_t;

  logic clk;
  logic rst_n;

  ar_kb_if kb0 ();
  ar_kb_if kb1 ();
  ar_src_if src0 ();
  ar_src_if src1 ();
  ar_stash_if stash ();
  ar_stash_op_if stash_op[NUM_LANES] ();
  ar_rd_if #(
      .ADDR_BITS(EM_LOG2),
      .DATA_BITS(EM_ENTRY_W)
  ) em_rd0[NUM_EM_TABLES] ();
  ar_rd_if #(
      .ADDR_BITS(EM_LOG2),
      .DATA_BITS(EM_ENTRY_W)
  ) em_rd1[NUM_EM_TABLES] ();

  logic [NUM_LANES-1:0] em_hit;
  logic [NUM_LANES-1:0] stash_hit;

  kb_hash_t [NUM_LANES-1:0] lane_hash;
  logic [NUM_LANES-1:0] op_en;
  logic [NUM_LANES-1:0][STASH_INDEX_W-1:0] op_index;
  logic [NUM_LANES-1:0] op_valid;

  // Stash as the testbench wrote it, as seen in the current cycle
  stash_entry_t stash_words[STASH_DEPTH];
  bit stash_written[STASH_DEPTH];
  bit stash_valid[NUM_LANES][STASH_DEPTH];

  record_t history[NUM_LANES][HISTORY];
  pool_key_t pool[POOL_SIZE];
  scenario_t scenarios[$];
  pool_key_t scenario_key;
  pool_key_t previous_key;
  int unsigned scenario_stash;
  longint unsigned now;
  longint unsigned run_end;
  longint unsigned reset_at;
  int unsigned reset_left;
  bit directed;
  int unsigned errors;
  bit fail_printed;

  // Cases seen, as the reference lookup classified them
  int unsigned checks;
  int unsigned single_hits[NUM_EM_TABLES];
  int unsigned pair_hits[NUM_EM_TABLES][NUM_EM_TABLES];
  int unsigned copy_hits;
  int unsigned pair_copy_hits;
  int unsigned stash_hits[NUM_LANES];
  int unsigned other_lane_misses[NUM_LANES];
  int unsigned table_over_stash;
  int unsigned dbe_punts;
  int unsigned em_off_found;
  int unsigned class_misses;
  int unsigned width_misses;
  int unsigned broken_pairs;
  int unsigned near_misses;
  int unsigned misses;
  int unsigned stash_writes;

  // Clock and units under test
  initial clk = 1'b0;
  always #5 clk = ~clk;

  ar_em_tb_dut #(
      .TABLE_SHIFT(TB_TABLE_SHIFT)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .kb0      (kb0),
      .kb1      (kb1),
      .em_rd0   (em_rd0),
      .em_rd1   (em_rd1),
      .stash    (stash),
      .stash_op (stash_op),
      .src0     (src0),
      .src1     (src1),
      .em_hit   (em_hit),
      .stash_hit(stash_hit)
  );

  assign kb0.keys = '0;
  assign kb1.keys = '0;
  assign kb0.hash = lane_hash[0];
  assign kb1.hash = lane_hash[1];
  assign src0.lpm = '0;
  assign src0.acl = '0;
  assign src1.lpm = '0;
  assign src1.acl = '0;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_op
    assign stash_op[lane].en    = op_en[lane];
    assign stash_op[lane].index = op_index[lane];
    assign stash_op[lane].valid = op_valid[lane];
  end

  // Table stand-ins, both lanes reading one set of contents
  for (genvar t = 0; t < NUM_EM_TABLES; t++) begin : g_table
    ar_em_tb_rd #(
        .TABLE_INDEX(t)
    ) u_lane0 (
        .clk(clk),
        .rd (em_rd0[t])
    );

    ar_em_tb_rd #(
        .TABLE_INDEX(t)
    ) u_lane1 (
        .clk(clk),
        .rd (em_rd1[t])
    );
  end

  task automatic fail(string message);
    errors++;
    if (!fail_printed) $display("TEST FAILED");
    fail_printed = 1'b1;
    $error("%s", message);
  endtask

  // Keys and entries
  function automatic pool_key_t random_key(bit wide);
    pool_key_t key;
    for (int unsigned i = 0; i < KEY_W; i += 32) key.key[i+:32] = $urandom;
    key.wide = wide;
    if (!wide) key.key[EM_SINGLE_LSB-1:0] = '0;
    key.key_class = $urandom;
    key.hashes = hashes_of(key.key);
    key.indexes = indexes_of(key.hashes);
    return key;
  endfunction

  function automatic leaf_res_t random_result();
    leaf_res_t result;
    result.kind  = leaf_e'($urandom_range(0, 7) == 0 ? LEAF_MISS : $urandom_range(1, 3));
    result.value = $urandom;
    return result;
  endfunction

  function automatic em_entry_t make_entry(pool_key_t key, bit half, int unsigned partner_table,
                                           int unsigned partner_index);
    em_entry_t entry;
    entry = random_entry();
    entry.key = half ? low_half(key.key) : high_half(key.key);
    entry.side.valid = 1'b1;
    entry.side.key_class = key.key_class;
    entry.side.wide = key.wide;
    entry.side.half = key.wide ? half : 1'($urandom);
    if (key.wide) begin
      entry.side.partner_table = EM_TABLE_W'(partner_table);
      entry.side.partner_index = EM_LOG2'(partner_index);
    end
    entry.side.result = random_result();
    return entry;
  endfunction

  function automatic void put(int unsigned t, int unsigned index, em_entry_t entry);
    table_words[t][index] = entry;
  endfunction

  function automatic void put_single(pool_key_t key, int unsigned t);
    put(t, key.indexes[t], make_entry(key, 1'b0, 0, 0));
  endfunction

  function automatic void put_pair(pool_key_t key, int unsigned t, int unsigned u);
    put(t, key.indexes[t], make_entry(key, 1'b0, u, key.indexes[u]));
    put(u, key.indexes[u], make_entry(key, 1'b1, t, key.indexes[t]));
  endfunction

  function automatic void clear_slots(pool_key_t key);
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      em_entry_t entry;
      entry = random_entry();
      entry.side.valid = 1'b0;
      put(t, key.indexes[t], entry);
      table_bad[t].delete(key.indexes[t]);
    end
  endfunction

  // A key bit to flip: the lowest (mode 0), the highest (mode 1) or any
  function automatic int unsigned near_bit(int unsigned mode, int unsigned low, int unsigned high);
    case (mode % 4)
      0: return low;
      1: return high;
      default: return $urandom_range(low, high);
    endcase
  endfunction

  function automatic int unsigned other_table(int unsigned t, int unsigned u);
    int unsigned v;
    do v = $urandom_range(0, NUM_EM_TABLES - 1); while (v == t || v == u);
    return v;
  endfunction

  // One way of storing a key, good or broken
  function automatic void install(pool_key_t key, scenario_e kind, int unsigned t, int unsigned u,
                                  int unsigned mode);
    em_entry_t entry;
    case (kind)
      SC_SINGLE, SC_DBE, SC_EM_OFF, SC_STASH_AND_TABLE: begin
        if (key.wide) put_pair(key, t, u);
        else put_single(key, t);
        if (kind == SC_DBE) table_bad[u][key.indexes[u]] = 1'b1;
      end
      SC_COPY: begin
        put_single(key, t);
        put_single(key, u);
      end
      SC_PAIR: put_pair(key, t, u);
      SC_PAIR_COPY: begin
        int unsigned v;
        int unsigned w;
        v = other_table(t, u);
        w = other_table(t, v);
        while (w == u) w = other_table(t, v);
        put_pair(key, t, u);
        put_pair(key, v, w);
      end
      SC_HALF_ALONE: put(t, key.indexes[t], make_entry(key, 1'b0, u, key.indexes[u]));
      SC_WRONG_INDEX: begin
        put_pair(key, t, u);
        if ($urandom_range(0, 1) == 0) begin
          entry = table_words[t][key.indexes[t]];
          entry.side.partner_index ^= EM_LOG2'(1 << $urandom_range(0, TB_INDEX_W - 1));
          put(t, key.indexes[t], entry);
        end else begin
          entry = table_words[u][key.indexes[u]];
          entry.side.partner_index ^= EM_LOG2'(1 << $urandom_range(0, TB_INDEX_W - 1));
          put(u, key.indexes[u], entry);
        end
      end
      SC_WRONG_TABLE: begin
        put_pair(key, t, u);
        entry = table_words[t][key.indexes[t]];
        entry.side.partner_table = EM_TABLE_W'(other_table(t, u));
        put(t, key.indexes[t], entry);
      end
      SC_WRONG_CLASS: begin
        if (key.wide) put_pair(key, t, u);
        else put_single(key, t);
        entry = table_words[t][key.indexes[t]];
        entry.side.key_class += 2'($urandom_range(1, 3));
        put(t, key.indexes[t], entry);
      end
      SC_WRONG_WIDTH: begin
        if (key.wide) put_pair(key, t, u);
        else put_single(key, t);
        entry = table_words[t][key.indexes[t]];
        entry.side.wide = !entry.side.wide;
        entry.side.half = 1'b0;
        put(t, key.indexes[t], entry);
      end
      SC_NEAR_KEY: begin
        if (key.wide) put_pair(key, t, u);
        else put_single(key, t);
        // Mode bit 2 moves the flip into the half 1 of a pair
        if (key.wide && mode >= 4) begin
          entry = table_words[u][key.indexes[u]];
          entry.key[near_bit(mode, 0, EM_SINGLE_LSB-1)] ^= 1'b1;
          put(u, key.indexes[u], entry);
        end else begin
          entry = table_words[t][key.indexes[t]];
          entry.key[near_bit(mode, 0, EM_HALF_W-1)] ^= 1'b1;
          put(t, key.indexes[t], entry);
        end
      end
      SC_CLEARED: begin
        int unsigned cleared;
        if (key.wide) put_pair(key, t, u);
        else put_single(key, t);
        cleared = key.wide && $urandom_range(0, 1) == 0 ? u : t;
        entry = table_words[cleared][key.indexes[cleared]];
        entry.side.valid = 1'b0;
        put(cleared, key.indexes[cleared], entry);
      end
      default: ;
    endcase
  endfunction

  // Directed scenarios, one key each. Both lanes look the key up, and a stash
  // scenario sets the valid bit of its lane only.
  function automatic void plan_scenarios();
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      scenarios.push_back('{SC_SINGLE, 1'b0, t, 0, 0, 0});
      scenarios.push_back('{SC_HALF_ALONE, 1'b1, t, (t + 1) % NUM_EM_TABLES, 0, 0});
      scenarios.push_back('{SC_DBE, 1'b0, t, (t + 2) % NUM_EM_TABLES, 0, 0});
      scenarios.push_back('{SC_DBE, 1'b1, t, (t + 1) % NUM_EM_TABLES, 0, 0});
      for (int unsigned u = 0; u < NUM_EM_TABLES; u++) begin
        if (u == t) continue;
        scenarios.push_back('{SC_PAIR, 1'b1, t, u, 0, 0});
        scenarios.push_back('{SC_WRONG_INDEX, 1'b1, t, u, 0, 0});
        scenarios.push_back('{SC_WRONG_TABLE, 1'b1, t, u, 0, 0});
        if (u > t) scenarios.push_back('{SC_COPY, 1'b0, t, u, 0, 0});
        if (u > t) scenarios.push_back('{SC_PAIR_COPY, 1'b1, t, u, 0, 0});
      end
    end
    for (int unsigned wide = 0; wide < 2; wide++) begin
      scenarios.push_back('{SC_WRONG_CLASS, wide, 0, 1, 0, 0});
      scenarios.push_back('{SC_WRONG_CLASS, wide, 3, 2, 0, 0});
      scenarios.push_back('{SC_WRONG_WIDTH, wide, 1, 2, 0, 0});
      scenarios.push_back('{SC_WRONG_WIDTH, wide, 2, 0, 0, 0});
      scenarios.push_back('{SC_EM_OFF, wide, 2, 3, 0, 0});
      for (int unsigned mode = 0; mode < (wide ? 8 : 4); mode++) begin
        if (mode % 4 != 3)
          scenarios.push_back('{SC_NEAR_KEY, wide, mode % 4, 3 - mode % 4, 0, mode});
      end
      scenarios.push_back('{SC_CLEARED, wide, 2, 1, 0, 0});
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        scenarios.push_back('{SC_STASH, wide, 0, 1, lane, 0});
        scenarios.push_back('{SC_STASH_NEAR, wide, 0, 0, lane, lane});
        scenarios.push_back('{SC_STASH_NEAR, wide, 0, 0, lane, 1 - lane});
        scenarios.push_back('{SC_STASH_AND_TABLE, wide, 3, 1, lane, 0});
      end
    end
  endfunction

  // Table changes happen between clock edges, so a read and the reference see the same words
  function automatic void change_tables();
    longint unsigned phase;
    if (directed) begin
      phase = now % SCENARIO_CYCLES;
      if (phase != 0) return;
      clear_slots(previous_key);
      if (now / SCENARIO_CYCLES >= scenarios.size()) return;
      begin
        scenario_t scenario;
        scenario = scenarios[now/SCENARIO_CYCLES];
        install(scenario_key, scenario.kind, scenario.first, scenario.second, scenario.mode);
      end
      return;
    end

    if ($urandom_range(0, 2) != 0) return;
    begin
      pool_key_t   key;
      int unsigned t;
      int unsigned u;
      int unsigned mode;
      key = pool[$urandom_range(0, POOL_SIZE-1)];
      mode = $urandom_range(0, 7);
      t = $urandom_range(0, NUM_EM_TABLES - 1);
      u = other_table(t, t);
      case ($urandom_range(
          0, 22
      ))
        0, 1, 2, 3, 4, 5: install(key, key.wide ? SC_PAIR : SC_SINGLE, t, u, mode);
        6, 7: install(key, key.wide ? SC_PAIR_COPY : SC_COPY, t, u, mode);
        8: install(key, key.wide ? SC_HALF_ALONE : SC_WRONG_WIDTH, t, u, mode);
        9: install(key, key.wide ? SC_WRONG_INDEX : SC_WRONG_CLASS, t, u, mode);
        10: install(key, key.wide ? SC_WRONG_TABLE : SC_WRONG_WIDTH, t, u, mode);
        11: install(key, SC_WRONG_CLASS, t, u, mode);
        17, 18: install(key, SC_NEAR_KEY, t, u, mode);
        19: install(key, SC_CLEARED, t, u, mode);
        12: table_bad[t][key.indexes[t]] = 1'b1;
        13, 14: table_bad[t].delete(key.indexes[t]);
        15, 16: clear_slots(key);
        default: put(t, $urandom_range(0, TB_DEPTH - 1), random_entry());
      endcase
    end
  endfunction

  always @(negedge clk) begin
    if (rst_n) change_tables();
  end

  // Lookups
  function automatic record_t empty_record();
    return '{lookup: no_key(), verdict: empty_verdict()};
  endfunction

  function automatic lookup_t key_lookup(pool_key_t key, bit em_en);
    lookup_t lookup;
    lookup = no_key();
    lookup.key = 1'b1;
    lookup.em_en = em_en;
    lookup.em_double = key.wide;
    lookup.key_class = key.key_class;
    lookup.key_value = key.key;
    lookup.hashes = key.hashes;
    lookup.indexes = key.indexes;
    return lookup;
  endfunction

  function automatic lookup_t random_lookup();
    lookup_t lookup;
    pool_key_t key;
    int unsigned roll;
    roll = $urandom_range(0, 19);
    if (roll < 3) return no_key();
    if (roll < 5) key = random_key(1'($urandom));
    else key = pool[$urandom_range(0, POOL_SIZE-1)];
    lookup = key_lookup(key, $urandom_range(0, 7) != 0);
    // The same key under another class, or under the other width as the key builder would form it
    case ($urandom_range(
        0, 11
    ))
      0: lookup.key_class += 2'($urandom_range(1, 3));
      1: begin
        lookup.em_double = !key.wide;
        if (!lookup.em_double) begin
          lookup.key_value[EM_SINGLE_LSB-1:0] = '0;
          lookup.hashes = hashes_of(lookup.key_value);
          lookup.indexes = indexes_of(lookup.hashes);
        end
      end
      default: ;
    endcase
    return lookup;
  endfunction

  function automatic lookup_t directed_lookup();
    scenario_t scenario;
    longint unsigned phase;
    phase = now % SCENARIO_CYCLES;
    if (now / SCENARIO_CYCLES >= scenarios.size()) return no_key();
    if (phase < FIRST_KEY_PHASE || phase > LAST_KEY_PHASE) return no_key();
    scenario = scenarios[now/SCENARIO_CYCLES];
    return key_lookup(scenario_key, !(scenario.kind == SC_EM_OFF && phase % 2 == 0));
  endfunction

  function automatic kb_hash_t hash_of(lookup_t lookup);
    kb_hash_t hash;
    logic [$bits(kb_hash_t)-1:0] bits;
    for (int unsigned i = 0; i < $bits(kb_hash_t); i += 32) bits[i+:32] = $urandom;
    hash = kb_hash_t'(bits);
    hash.valid = lookup.key;
    if (!lookup.key) return hash;
    hash.em_en = lookup.em_en;
    hash.em_double = lookup.em_double;
    hash.em_class = lookup.key_class;
    hash.em_key = lookup.key_value;
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) hash.em_hash[t] = lookup.hashes[t];
    return hash;
  endfunction

  // Stash traffic for the next cycle, against the stash as it will be then
  function automatic void plan_stash(
      output logic write, output int unsigned write_index, output stash_entry_t write_entry,
      output logic [NUM_LANES-1:0] en, output int unsigned index[NUM_LANES],
      output logic [NUM_LANES-1:0] valid);
    longint unsigned phase;
    write = 1'b0;
    write_index = 0;
    write_entry = '0;
    en = '0;
    valid = '0;
    foreach (index[lane]) index[lane] = 0;

    if (directed) begin
      scenario_t scenario;
      phase = now % SCENARIO_CYCLES;
      if (now / SCENARIO_CYCLES >= scenarios.size()) return;
      scenario = scenarios[now/SCENARIO_CYCLES];
      if (scenario.kind != SC_STASH && scenario.kind != SC_STASH_NEAR &&
          scenario.kind != SC_STASH_AND_TABLE)
        return;
      if (phase == 0) begin
        scenario_stash = $urandom_range(0, STASH_DEPTH - 1);
        write = 1'b1;
        write_index = scenario_stash;
        write_entry.key = scenario_key.key;
        write_entry.wide = scenario_key.wide;
        write_entry.key_class = scenario_key.key_class;
        write_entry.result = random_result();
        if (scenario.kind == SC_STASH_NEAR) begin
          int unsigned low;
          low = scenario_key.wide ? 0 : EM_SINGLE_LSB;
          write_entry.key[near_bit(scenario.mode, low, KEY_W-1)] ^= 1'b1;
        end
      end else if (phase == 1 || phase == CLEAR_PHASE) begin
        en[scenario.lane] = 1'b1;
        index[scenario.lane] = scenario_stash;
        valid[scenario.lane] = phase == 1;
      end
      return;
    end

    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      if ($urandom_range(0, 3) == 0) begin
        en[lane] = 1'b1;
        index[lane] = $urandom_range(0, STASH_DEPTH - 1);
        valid[lane] = stash_written[index[lane]] && $urandom_range(0, 2) != 0;
      end
    end

    if ($urandom_range(0, 5) == 0) begin
      write_index = $urandom_range(0, STASH_DEPTH - 1);
      if (!stash_valid[0][write_index] && !stash_valid[1][write_index]) begin
        pool_key_t key;
        key = $urandom_range(0, 4) == 0 ? random_key(1'($urandom)) :
            pool[$urandom_range(0, POOL_SIZE-1)];
        write = 1'b1;
        write_entry.key = key.key;
        write_entry.wide = key.wide;
        write_entry.key_class = key.key_class;
        write_entry.result = random_result();
        // Now and then one that differs only in class, width or one key bit
        case ($urandom_range(
            0, 11
        ))
          0: write_entry.key_class += 2'($urandom_range(1, 3));
          1: write_entry.wide = !write_entry.wide;
          2: begin
            if (key.wide) write_entry.key[$urandom_range(0, KEY_W-1)] ^= 1'b1;
            else write_entry.key[$urandom_range(EM_SINGLE_LSB, KEY_W-1)] ^= 1'b1;
          end
          default: ;
        endcase
      end
    end
  endfunction

  function automatic void apply_stash();
    if (stash.wr_en) begin
      stash_words[stash.wr_index]   = stash.wr_entry;
      stash_written[stash.wr_index] = 1'b1;
      stash_writes++;
    end
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      if (op_en[lane]) stash_valid[lane][op_index[lane]] = op_valid[lane];
    end
  endfunction

  // Checks
  task automatic check_result(int unsigned lane);
    record_t record;
    em_res_t expected;
    em_res_t got;
    record = now >= RESULT_AGE ? history[lane][(now-RESULT_AGE)%HISTORY] : empty_record();
    got = lane == 0 ? src0.em : src1.em;
    expected = '0;
    expected.valid = record.lookup.key;
    if (record.lookup.key) begin
      expected.hit = record.verdict.hit;
      expected.res = record.verdict.result;
      expected.dbe = record.verdict.dbe;
    end
    if (got !== expected || em_hit[lane] !== expected.hit ||
        stash_hit[lane] !== (expected.hit && record.verdict.stash)) begin
      fail($sformatf(
           "cycle %0d lane %0d: result %h hit %b stash %b, expected %h hit %b stash %b (double %b class %0d en %b key %h tables %0d/%0d stash %0d)",
           now,
           lane,
           got,
           em_hit[lane],
           stash_hit[lane],
           expected,
           expected.hit,
           record.verdict.stash,
           record.lookup.em_double,
           record.lookup.key_class,
           record.lookup.em_en,
           record.lookup.key_value,
           record.verdict.table_index,
           record.verdict.partner,
           record.verdict.stash_index
           ));
    end
    if (!record.lookup.key) return;
    checks++;
    count_case(lane, record);
  endtask

  function automatic void count_case(int unsigned lane, record_t record);
    verdict_t verdict;
    verdict = record.verdict;
    if (!record.lookup.em_en) begin
      if (verdict.table_found || verdict.stash_index >= 0) em_off_found++;
      return;
    end
    if (verdict.dbe) begin
      dbe_punts++;
      return;
    end
    if (verdict.hit && !verdict.stash) begin
      if (!record.lookup.em_double) single_hits[verdict.table_index]++;
      else pair_hits[verdict.table_index][verdict.partner]++;
      if (verdict.candidates > 1 && !record.lookup.em_double) copy_hits++;
      if (verdict.candidates > 1 && record.lookup.em_double) pair_copy_hits++;
      if (verdict.stash_index >= 0) table_over_stash++;
      return;
    end
    if (verdict.hit) begin
      stash_hits[lane]++;
      return;
    end
    misses++;
    if (verdict.other_lane) other_lane_misses[lane]++;
    if (verdict.class_only) class_misses++;
    if (verdict.width_only) width_misses++;
    if (verdict.broken_pair) broken_pairs++;
    if (verdict.near_key) near_misses++;
  endfunction

  // One cycle, run at the clock edge that ends cycle now
  task automatic step();
    lookup_t next[NUM_LANES];
    logic write;
    int unsigned write_index;
    stash_entry_t write_entry;
    logic [NUM_LANES-1:0] en;
    int unsigned index[NUM_LANES];
    logic [NUM_LANES-1:0] valid;

    if (reset_left == 0) begin
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        record_t record;
        check_result(lane);

        // Table part as read at ST_EM in this cycle
        record = history[lane][now%HISTORY];
        if (record.lookup.key) begin
          for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
            table_read(t, record.lookup.indexes[t], record.lookup.entries[t], record.lookup.bad[t]);
          end
          record.verdict = table_verdict(record.lookup);
          history[lane][now%HISTORY] = record;
        end

        // Stash part at ST_STASH in this cycle
        if (now >= STASH_AGE) begin
          record = history[lane][(now-STASH_AGE)%HISTORY];
          if (record.lookup.key) begin
            record.verdict =
                final_verdict(record.lookup, record.verdict, stash_words, stash_valid, lane);
            history[lane][(now-STASH_AGE)%HISTORY] = record;
          end
        end
      end
    end
    apply_stash();

    if (now == reset_at) begin
      reset_left = RESET_CYCLES;
      rst_n <= 1'b0;
    end

    // Inputs of the next cycle
    now++;
    foreach (next[lane]) next[lane] = no_key();
    write = 1'b0;
    write_index = 0;
    write_entry = '0;
    en = '0;
    valid = '0;
    foreach (index[lane]) index[lane] = 0;

    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) rst_n <= 1'b1;
      foreach (stash_valid[lane, i]) stash_valid[lane][i] = 1'b0;
      foreach (history[lane, n]) history[lane][n] = empty_record();
    end else if (now < run_end) begin
      directed = now < SCENARIO_CYCLES * scenarios.size();
      // A scenario's key is drawn here, before its stash write and its table words
      if (directed && now % SCENARIO_CYCLES == 0) begin
        previous_key = scenario_key;
        scenario_key = random_key(scenarios[now/SCENARIO_CYCLES].wide);
      end
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        next[lane] = directed ? directed_lookup() : random_lookup();
      end
      plan_stash(write, write_index, write_entry, en, index, valid);
    end else begin
      directed = 1'b0;
    end

    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      history[lane][now%HISTORY] = '{lookup: next[lane], verdict: empty_verdict()};
      lane_hash[lane] <= hash_of(next[lane]);
    end
    stash.wr_en <= write;
    stash.wr_index <= STASH_INDEX_W'(write_index);
    stash.wr_entry <= write_entry;
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      op_en[lane] <= en[lane];
      op_index[lane] <= STASH_INDEX_W'(index[lane]);
      op_valid[lane] <= valid[lane];
    end
  endtask

  initial begin
    int unsigned seed;
    int unsigned watchdog;
    if ($value$plusargs("seed=%d", seed)) begin
      process::self().srandom(seed);
      $display("seed %0d", seed);
    end else begin
      $display("seed taken from the simulator");
    end
    $display("table depth %0d (TABLE_SHIFT %0d)", TB_DEPTH, TB_TABLE_SHIFT);

    // Reference CRC against the example in the specification
    if (crc16(16'h8005, em_key_t'(8'h01)) !== 16'h8005) fail("reference CRC is wrong");

    plan_scenarios();
    foreach (pool[n]) pool[n] = random_key($urandom_range(0, 2) == 0);
    scenario_key = random_key(1'b0);
    previous_key = scenario_key;
    run_end = SCENARIO_CYCLES * scenarios.size() + RANDOM_CYCLES;
    reset_at = SCENARIO_CYCLES * scenarios.size() + RANDOM_CYCLES / 2;
    directed = 1'b1;
    $display("%0d directed scenarios, then %0d random cycles", scenarios.size(), RANDOM_CYCLES);

    rst_n = 1'b0;
    lane_hash = '0;
    stash.wr_en = 1'b0;
    stash.wr_index = '0;
    stash.wr_entry = '0;
    op_en = '0;
    op_index = '0;
    op_valid = '0;
    foreach (history[lane, n]) history[lane][n] = empty_record();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    now = 0;
    watchdog = 0;
    while (now < run_end + DRAIN_CYCLES) begin
      @(posedge clk);
      step();
      if (++watchdog > 2 * (run_end + DRAIN_CYCLES)) begin
        fail("watchdog: the run did not end");
        break;
      end
    end

    $display("checks: %0d results, %0d stash writes", checks, stash_writes);
    $display("single hits by table: %0d %0d %0d %0d, copies %0d", single_hits[0], single_hits[1],
             single_hits[2], single_hits[3], copy_hits);
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      $display("pair hits with half 0 in table %0d: %0d %0d %0d %0d", t, pair_hits[t][0],
               pair_hits[t][1], pair_hits[t][2], pair_hits[t][3]);
    end
    $display("pair copies %0d, stash hits %0d %0d, table over stash %0d", pair_copy_hits,
             stash_hits[0], stash_hits[1], table_over_stash);
    $display("misses %0d: other lane's stash %0d %0d, class %0d, width %0d, broken pair %0d",
             misses, other_lane_misses[0], other_lane_misses[1], class_misses, width_misses,
             broken_pairs);
    $display("punts %0d, found with em_en off %0d, one key bit off %0d", dbe_punts, em_off_found,
             near_misses);
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      $display("table %0d: %0d reads", t, table_reads[t]);
    end

    if (checks < MIN_CHECKS) fail($sformatf("only %0d results checked", checks));
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      if (single_hits[t] < MIN_CASES) fail($sformatf("few single hits in table %0d", t));
      for (int unsigned u = 0; u < NUM_EM_TABLES; u++) begin
        if (u != t && pair_hits[t][u] < MIN_CASES)
          fail($sformatf("few pair hits in tables %0d and %0d", t, u));
      end
    end
    if (copy_hits < MIN_CASES || pair_copy_hits < MIN_CASES) fail("few copies");
    if (stash_hits[0] < MIN_CASES || stash_hits[1] < MIN_CASES) fail("few stash hits");
    if (other_lane_misses[0] < MIN_CASES || other_lane_misses[1] < MIN_CASES)
      fail("few misses on the other lane's stash entries");
    if (table_over_stash < MIN_CASES) fail("few keys found in both tables and stash");
    if (class_misses < MIN_CASES || width_misses < MIN_CASES || broken_pairs < MIN_CASES)
      fail("few near misses");
    if (dbe_punts < MIN_CASES || em_off_found < MIN_CASES) fail("few punts or disabled keys");
    if (near_misses < MIN_CASES) fail("few keys one bit off an entry");

    if (errors == 0) $display("TEST PASSED");
    else if (!fail_printed) $display("TEST FAILED");
    $finish;
  end

endmodule
