// Unit test of the ACL pipeline and its hit counters
module ar_acl_tb;
  import ar_pkg::*;
  import ar_acl_tb_pkg::*;

  localparam int unsigned HISTORY = 64;
  localparam int unsigned RESULT_AGE = ST_SRC_RES;
  localparam int unsigned RANDOM_CYCLES = 20000;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned BURST_KEYS = 256;
  localparam int unsigned SPACED_KEYS = 300;
  localparam int unsigned DRAIN_CYCLES = RESULT_AGE + 20;
  localparam int unsigned CLEAR_WAIT = (1 << ACL_RULE_LOG2) + 100;
  localparam int unsigned RET_WAIT = 2000;
  localparam int unsigned MAX_OUTSTANDING = 4;
  localparam int unsigned FLIPPED_RULES = 12;
  localparam longint unsigned NARROW_CARRY = 256;
  localparam int unsigned NUM_BUILT_SETS = 14;
  localparam int unsigned CARVED_SET = 14;
  localparam int unsigned EMPTY_SET = 15;
  localparam int unsigned MAX_SET_RULES = 40;
  localparam int unsigned MIN_KEYS = 3000;
  localparam int unsigned MIN_HITS = 800;
  localparam int unsigned INCREMENT_CHECKS = 20000;

  typedef struct {
    slot_e       kind;
    int unsigned rule_set;
    bit          acl_en;
    key_t        key;
    bit          hit;
    int unsigned rule;
    bit          dbe;
    bit          carved;
    bit          overrun;
  } record_t;

  typedef struct {
    int unsigned     rule;
    bit              clear;
    longint unsigned asked;
  } request_t;

  typedef struct {
    longint unsigned value;
    bit              sbe;
    bit              dbe;
  } answer_t;

  typedef enum {
    FLIP_ONE,
    FLIP_TWO
  } flip_e;

  logic clk;
  logic rst_n;
  logic acl_hit;
  logic init_done;

  ar_slot_if slot ();
  ar_kb_if kb ();
  ar_cfg_if cfg ();
  ar_src_if src ();
  ar_count_if count ();
  ar_count_if narrow_count ();
  ar_rd_if #(
      .ADDR_BITS(COL_ADDR_W),
      .DATA_BITS(NODE_W)
  ) acl_col_rd[NUM_COLS] ();
  ar_rd_if #(
      .ADDR_BITS(ACL_RULE_LOG2),
      .DATA_BITS(ACL_RULE_W)
  ) acl_rule_rd[ACL_RULE_COPIES] ();

  record_t history[HISTORY];
  longint unsigned now;
  int unsigned errors;
  bit fail_printed;
  program_builder builder;

  // Reference counts and the counter request queue as the interface orders them
  longint unsigned ref_count[int unsigned];
  request_t waiting[$];
  answer_t answers[$];

  // Counter words with bits flipped in the RAM, and counters restarted by a hit
  flip_e flipped[int unsigned];
  bit restarted[int unsigned];
  int unsigned sbe_answers;
  longint unsigned largest_answer;
  int unsigned dbe_answers;
  int unsigned restart_answers;
  int unsigned outstanding;
  longint unsigned last_ret;

  int unsigned keys;
  int unsigned hits;
  int unsigned misses;
  int unsigned disabled;
  int unsigned dbe_keys;
  int unsigned carved_keys;
  int unsigned overrun_keys;
  int unsigned reads;
  int unsigned clears;
  int unsigned delayed_reads;
  int unsigned nonzero_reads;
  int unsigned builds_failed;
  int unsigned depth_seen[NUM_COLS+1];

  // Clock and units under test
  initial clk = 1'b0;
  always #5 clk = ~clk;

  ar_acl_tb_dut u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .slot        (slot),
      .kb          (kb),
      .cfg         (cfg),
      .acl_col_rd  (acl_col_rd),
      .acl_rule_rd (acl_rule_rd),
      .src         (src),
      .count       (count),
      .narrow_count(narrow_count),
      .acl_hit     (acl_hit),
      .init_done   (init_done)
  );

  assign src.lpm = '0;
  assign src.em  = '0;

  for (genvar c = 0; c < NUM_COLS; c++) begin : g_col_mem
    ar_acl_tb_rd #(
        .COL(c)
    ) u_col_mem (
        .clk(clk),
        .rd (acl_col_rd[c])
    );
  end

  for (genvar j = 0; j < ACL_RULE_COPIES; j++) begin : g_rule_mem
    ar_acl_tb_rd #(
        .RULES    (1'b1),
        .DATA_BITS(ACL_RULE_W)
    ) u_rule_mem (
        .clk(clk),
        .rd (acl_rule_rd[j])
    );
  end

  always_comb begin
    for (int unsigned s = 0; s < NUM_RULE_SETS; s++) cfg.acl_root[s] = roots[s];
  end

  // The counters' incrementer alone, against the add operator, with long runs of ones
  localparam int unsigned INCREMENT_W = HIT_COUNT_W / 2;

  logic [INCREMENT_W-1:0] increment_value;
  logic [INCREMENT_W-1:0] increment_result;

  ar_acl_increment #(
      .WIDTH(INCREMENT_W)
  ) u_increment_check (
      .value      (increment_value),
      .incremented(increment_result)
  );

  task automatic check_increment();
    int unsigned ones;
    for (int unsigned n = 0; n < INCREMENT_CHECKS; n++) begin
      increment_value = INCREMENT_W'($urandom);
      ones = $urandom_range(0, INCREMENT_W);
      for (int unsigned b = 0; b < ones; b++) increment_value[b] = 1'b1;
      #1;
      if (increment_result !== increment_value + INCREMENT_W'(1)) begin
        fail($sformatf("increment of %h gives %h", increment_value, increment_result));
      end
    end
  endtask

  function automatic void fail(string message);
    errors++;
    if (!fail_printed) $display("TEST FAILED");
    fail_printed = 1'b1;
    $error("%s", message);
  endfunction

  // Rules and rule sets
  function automatic acl_rule_t random_rule(logic [127:0] anchors[4]);
    acl_rule_t rule;
    rule = '0;
    rule.a_value = anchors[$urandom_range(0, 3)];
    rule.a_value[95:0] = {$urandom, $urandom, $urandom};
    if ($urandom_range(0, 1) == 0) rule.a_value[127:96] ^= 32'($urandom_range(0, 3) << 8);
    case ($urandom_range(
        0, 9
    ))
      0, 1: rule.a_len = 0;
      2, 3: rule.a_len = 8'($urandom_range(8, 24));
      4, 5, 6: rule.a_len = 32;
      7: rule.a_len = 8'($urandom_range(33, 127));
      8: rule.a_len = 128;
      default: rule.a_len = 8'($urandom_range(129, 255));
    endcase
    rule.b_value = {$urandom, $urandom, $urandom, $urandom};
    rule.b_len   = $urandom_range(0, 2) == 0 ? 8'($urandom_range(1, 40)) : 8'd0;
    rule.c_low   = 16'h0000;
    rule.c_high  = 16'hFFFF;
    rule.d_low   = 16'h0000;
    rule.d_high  = 16'hFFFF;
    if ($urandom_range(0, 2) == 0) begin
      rule.c_low  = 16'($urandom_range(0, 2000));
      rule.c_high = rule.c_low + 16'($urandom_range(0, 3000));
    end
    if ($urandom_range(0, 3) == 0) begin
      rule.d_low  = 16'($urandom);
      rule.d_high = $urandom_range(0, 9) == 0 ? rule.d_low - 1 : rule.d_low;
      if (rule.d_high < rule.d_low) rule.d_low = rule.d_high + 1;
      else rule.d_high = rule.d_low + 16'($urandom_range(0, 300));
      if (rule.d_high < rule.d_low) rule.d_high = 16'hFFFF;
    end
    if ($urandom_range(0, 4) == 0) begin
      rule.e_mask  = 8'($urandom);
      rule.e_value = 8'($urandom);
    end
    rule.valid  = $urandom_range(0, 19) != 0;
    rule.action = acl_action_e'($urandom_range(0, 3));
    rule.value  = 16'($urandom);
    return rule;
  endfunction

  function automatic void make_set(int unsigned rule_set, ref bit used[int unsigned],
                                   input int unsigned most);
    logic [127:0] anchors[4];
    int unsigned size;
    int unsigned number;
    foreach (anchors[a]) anchors[a] = {$urandom, $urandom, $urandom, $urandom};
    set_rules[rule_set].delete();
    size = $urandom_range(1, most);
    if (rule_set < 2) size = $urandom_range(1, 4);
    while (set_rules[rule_set].size() < size) begin
      number = $urandom_range(0, NUM_RULES - 1);
      if (used.exists(number)) continue;
      used[number]  = 1'b1;
      rules[number] = random_rule(anchors);
      set_rules[rule_set].push_back(number);
    end
    set_rules[rule_set].sort();
    // A catch-all rule at the end of some sets
    if ($urandom_range(0, 2) == 0) begin
      number = set_rules[rule_set][$];
      rules[number] = random_rule(anchors);
      rules[number].a_len = 0;
      rules[number].b_len = 0;
      rules[number].c_low = 0;
      rules[number].c_high = 16'hFFFF;
      rules[number].d_low = 0;
      rules[number].d_high = 16'hFFFF;
      rules[number].e_mask = 0;
      rules[number].valid = 1'b1;
    end
  endfunction

  task automatic build_tables();
    bit used[int unsigned];
    int unsigned failures;
    int unsigned placed[$];
    builder = new();
    foreach (roots[s]) roots[s] = '0;
    for (int unsigned c = 0; c < NUM_COLS; c++) carve[c] = 4'b1110;
    for (int unsigned s = 0; s < NUM_BUILT_SETS + 1; s++) begin
      int unsigned attempts;
      attempts = 0;
      do begin
        failures = builder.failures;
        make_set(s, used, attempts < 20 ? MAX_SET_RULES : ACL_CANDIDATES);
        attempts++;
        // Sets 3 to 11 reach at least column s - 3, and set 12 runs off the last column
        builder.force_depth = s >= 3 && s < 12 ? s - 3 : 0;
        builder.overrun_leaves = s == 12;
        if (s == 12) builder.force_depth = NUM_COLS;
        builder.build_set(s, s == CARVED_SET ? LPM_BANK : 1 + s % 3);
        if (builder.failures != failures) builds_failed++;
      end while (builder.failures != failures);
      $display("rule set %0d: %0d rules, root kind %0d", s, set_rules[s].size(), roots[s][1:0]);
    end
    set_rules[EMPTY_SET].delete();
    // The carved set must leave its root, or the carve map would never matter
    if (roots[CARVED_SET][1:0] == INSN_LEAF || roots[CARVED_SET][1:0] == INSN_EMPTY) begin
      roots[CARVED_SET][1:0]  = INSN_COMPARE;
      roots[CARVED_SET][4:2]  = 3'd0;
      roots[CARVED_SET][23:8] = 16'(LPM_BANK << ROW_BITS);
    end
    // Uncorrectable errors on two column words of bank 3 and on one rule of set 2
    for (int unsigned c = 0; c < NUM_COLS; c++) begin
      foreach (column_words[c][addr]) begin
        if (bank_of(addr) == 1 + 2 % 3) placed.push_back(c * 65536 + addr);
      end
    end
    placed.shuffle();
    for (int unsigned i = 0; i < 2 && i < placed.size(); i++) begin
      column_bad[placed[i]/65536][placed[i]%65536] = 1'b1;
    end
    rule_bad[set_rules[2][0]] = 1'b1;
    $display(
        "program: %0d instructions, %0d leaves, %0d empty, %0d narrow and %0d wide compares, %0d hashes, %0d skips, %0d rebuilt sets",
        builder.instructions, builder.leaves, builder.empties, builder.compares_narrow,
        builder.compares_wide, builder.hashes, builder.skips, builds_failed);
    foreach (builder.leaf_columns[c])
      $display("  walks end in column %0d: %0d", c, builder.leaf_columns[c]);
  endtask

  // Keys
  function automatic key_t key_for(int unsigned rule_set);
    key_t key;
    acl_rule_t rule;
    int unsigned used;
    logic [127:0] field;
    for (int unsigned i = 0; i < KEY_W / 32 + 1; i++) key[KEY_W-1-32*i-:32] = $urandom;
    if (set_rules[rule_set].size() == 0 || $urandom_range(0, 4) == 0) return key;
    rule  = rules[set_rules[rule_set][$urandom_range(0, set_rules[rule_set].size()-1)]];
    used  = rule.a_len > 128 ? 128 : rule.a_len;
    field = key[KEY_W-1-:128];
    for (int unsigned b = 0; b < used; b++) field[127-b] = rule.a_value[127-b];
    key[KEY_W-1-:128] = field;
    used = rule.b_len > 128 ? 128 : rule.b_len;
    field = key[KEY_W-129-:128];
    for (int unsigned b = 0; b < used; b++) field[127-b] = rule.b_value[127-b];
    key[KEY_W-129-:128] = field;
    if (rule.c_low <= rule.c_high)
      key[39:24] = rule.c_low + 16'($urandom_range(0, rule.c_high - rule.c_low));
    if (rule.d_low <= rule.d_high)
      key[23:8] = rule.d_low + 16'($urandom_range(0, rule.d_high - rule.d_low));
    key[7:0] = (rule.e_value & rule.e_mask) | (key[7:0] & ~rule.e_mask);
    return key;
  endfunction

  function automatic record_t key_record(int unsigned rule_set, bit acl_en, key_t key);
    record_t entry;
    walk_t   state;
    int      interpreted;
    int      expected;
    entry = '{kind: SLOT_IDLE, default: 0};
    entry.kind = SLOT_KEY;
    entry.rule_set = rule_set;
    entry.acl_en = acl_en;
    entry.key = key;
    if (!acl_en) return entry;
    state = walk(rule_set, key);
    interpreted = leaf_match(state, key);
    expected = sequential_match(rule_set, key);
    entry.carved = state.carved;
    entry.overrun = state.overrun;
    if (!state.carved && !state.overrun && interpreted != expected) begin
      fail($sformatf(
           "testbench program of set %0d leads key %h to rule %0d, first match is %0d",
           rule_set,
           key,
           interpreted,
           expected
           ));
    end
    entry.dbe  = state.bad;
    entry.hit  = interpreted >= 0 && !state.bad;
    entry.rule = interpreted >= 0 ? interpreted : 0;
    depth_seen[state.deepest]++;
    return entry;
  endfunction

  function automatic record_t idle_record(slot_e kind);
    record_t entry;
    entry = '{kind: SLOT_IDLE, default: 0};
    entry.kind = kind;
    return entry;
  endfunction

  function automatic record_t record_at(int unsigned age);
    if (now < age) return idle_record(SLOT_IDLE);
    return history[(now-age)%HISTORY];
  endfunction

  // Result checks
  task automatic check_result();
    record_t   entry;
    acl_rule_t rule;
    entry = record_at(RESULT_AGE);
    if (src.acl.valid !== (entry.kind == SLOT_KEY)) begin
      fail($sformatf(
           "cycle %0d: result valid %b for a slot of kind %0d", now, src.acl.valid, entry.kind));
      return;
    end
    if (acl_hit !== (src.acl.valid && src.acl.hit))
      fail($sformatf("cycle %0d: hit pulse %b", now, acl_hit));
    if (entry.kind != SLOT_KEY) return;
    keys++;
    if (!entry.acl_en) disabled++;
    else if (entry.dbe) dbe_keys++;
    else if (entry.hit) hits++;
    else misses++;
    if (entry.carved) carved_keys++;
    if (entry.overrun) overrun_keys++;
    rule = rules[entry.rule];
    if (src.acl.hit !== entry.hit || src.acl.dbe !== entry.dbe ||
        (entry.hit && (src.acl.rule !== RULE_W'(entry.rule) || src.acl.action !== rule.action ||
                       src.acl.value !== rule.value))) begin
      fail($sformatf(
           "cycle %0d: set %0d key %h: got hit %b rule %0d action %0d value %h dbe %b, expected hit %b rule %0d action %0d value %h dbe %b",
           now,
           entry.rule_set,
           entry.key,
           src.acl.hit,
           src.acl.rule,
           src.acl.action,
           src.acl.value,
           src.acl.dbe,
           entry.hit,
           entry.rule,
           rule.action,
           rule.value,
           entry.dbe
           ));
    end
  endtask

  // Counter model: a request waits for a cycle after its own in which no hit enters
  task automatic count_step(bit request, int unsigned rule, bit clear);
    record_t entry;
    bit hit_now;
    entry   = record_at(RESULT_AGE);
    hit_now = entry.kind == SLOT_KEY && entry.hit;
    if (!hit_now && waiting.size() != 0) begin
      request_t head;
      answer_t  answer;
      head = waiting.pop_front();
      if (!ref_count.exists(head.rule)) ref_count[head.rule] = 0;
      answer = '{value: 0, sbe: 1'b0, dbe: 1'b0};
      if (flipped.exists(head.rule)) begin
        if (flipped[head.rule] == FLIP_TWO) begin
          ref_count[head.rule] = 0;
          answer.dbe = 1'b1;
          dbe_answers++;
        end else begin
          answer.sbe = 1'b1;
          sbe_answers++;
        end
        flipped.delete(head.rule);
      end else if (restarted.exists(head.rule)) begin
        answer.dbe = 1'b1;
        restart_answers++;
        restarted.delete(head.rule);
      end
      answer.value = ref_count[head.rule];
      answers.push_back(answer);
      if (answer.value != 0) nonzero_reads++;
      if (now > head.asked + 1) delayed_reads++;
      if (head.clear) ref_count[head.rule] = 0;
    end
    if (hit_now) begin
      if (!ref_count.exists(entry.rule)) ref_count[entry.rule] = 0;
      if (flipped.exists(entry.rule)) begin
        if (flipped[entry.rule] == FLIP_TWO) begin
          ref_count[entry.rule] = 0;
          restarted[entry.rule] = 1'b1;
        end
        flipped.delete(entry.rule);
      end
      ref_count[entry.rule]++;
    end
    if (request) begin
      waiting.push_back('{rule: rule, clear: clear, asked: now});
      outstanding++;
      if (clear) clears++;
      else reads++;
    end
  endtask

  // The copy with the narrow low half must answer exactly as the other
  assign narrow_count.req   = count.req;
  assign narrow_count.rule  = count.rule;
  assign narrow_count.clear = count.clear;

  task automatic check_ret();
    if (narrow_count.ret !== count.ret || (count.ret && {
            narrow_count.count, narrow_count.sbe, narrow_count.dbe
        } !== {
            count.count, count.sbe, count.dbe
        })) begin
      fail($sformatf(
           "cycle %0d: the narrow copy answers %b %0d, the counters %b %0d",
           now,
           narrow_count.ret,
           narrow_count.count,
           count.ret,
           count.count
           ));
    end
    if (count.ret === 1'b1 && count.count > largest_answer) largest_answer = count.count;
    if (count.ret !== 1'b1) return;
    if (answers.size() == 0) begin
      fail($sformatf("cycle %0d: counter answer without a request", now));
      return;
    end
    begin
      answer_t expected;
      expected = answers.pop_front();
      outstanding--;
      last_ret = now;
      if (count.count !== HIT_COUNT_W'(expected.value)) begin
        fail($sformatf(
             "cycle %0d: counter answer %0d, expected %0d", now, count.count, expected.value));
      end
      if (count.sbe !== expected.sbe || count.dbe !== expected.dbe) begin
        fail($sformatf(
             "cycle %0d: counter answer flags sbe %b dbe %b, expected %b %b",
             now,
             count.sbe,
             count.dbe,
             expected.sbe,
             expected.dbe
             ));
      end
    end
  endtask

  // One cycle: checks, then the slot, keys and request of this cycle
  task automatic cycle(record_t entry, bit request, int unsigned rule, bit clear);
    record_t root_entry;
    record_t key_entry;
    @(negedge clk);
    // Cycle watchdog, far above a normal run of about 25,000 cycles
    if (now > WATCHDOG_CYCLES) begin
      fail($sformatf("watchdog: no end after %0d cycles", WATCHDOG_CYCLES));
      $finish;
    end
    check_result();
    check_ret();
    count_step(request, rule, clear);
    history[now%HISTORY] = entry;

    slot.slot = '0;
    slot.slot.kind = entry.kind;
    slot.slot.hdr = {$urandom, $urandom};
    slot.slot.vrf = VRF_W'($urandom);

    root_entry = record_at(ST_ACL_ROOT);
    kb.acl_root_set = root_entry.kind == SLOT_KEY ? 4'(root_entry.rule_set) : 4'($urandom);

    key_entry = record_at(ST_KB_KEYS);
    kb.keys = '0;
    kb.keys.valid = key_entry.kind == SLOT_KEY;
    kb.keys.acl_en = key_entry.kind == SLOT_KEY ? key_entry.acl_en : 1'($urandom);
    kb.keys.acl_set = 4'(key_entry.rule_set);
    kb.keys.acl_key = key_entry.kind == SLOT_KEY ? key_entry.key : key_t'({$urandom, $urandom});
    kb.keys.lpm_key = {$urandom, $urandom};

    count.req = request;
    count.rule = RULE_W'(rule);
    count.clear = clear;
    now++;
  endtask

  function automatic int unsigned random_set();
    return $urandom_range(0, 9) == 0 ? $urandom_range(CARVED_SET, EMPTY_SET) :
        $urandom_range(0, NUM_BUILT_SETS - 1);
  endfunction

  function automatic int unsigned random_used_rule(int unsigned hot_rule);
    int unsigned rule_set;
    if ($urandom_range(0, 1) == 0) return hot_rule;
    rule_set = $urandom_range(0, NUM_BUILT_SETS - 1);
    return set_rules[rule_set][$urandom_range(0, set_rules[rule_set].size()-1)];
  endfunction

  task automatic random_traffic(int unsigned cycles, int unsigned hot_rule);
    record_t entry;
    int unsigned rule_set;
    bit request;
    for (int unsigned n = 0; n < cycles; n++) begin
      case ($urandom_range(
          0, 19
      ))
        0: entry = idle_record(SLOT_WAVE);
        1, 2, 3, 4: entry = idle_record(SLOT_IDLE);
        default: begin
          rule_set = random_set();
          entry = key_record(rule_set, $urandom_range(0, 9) != 0, key_for(rule_set));
        end
      endcase
      request = outstanding < MAX_OUTSTANDING && $urandom_range(0, 15) == 0;
      cycle(entry, request, random_used_rule(hot_rule), 1'($urandom));
    end
  endtask

  // A key that hits a rule of a set without errors or carving
  task automatic hitting_key(output record_t entry);
    int unsigned rule_set;
    do begin
      rule_set = $urandom_range(3, NUM_BUILT_SETS - 1);
      entry = key_record(rule_set, 1'b1, key_for(rule_set));
    end while (!entry.hit);
  endtask

  // The same key in every cycle, with reads and clears asked meanwhile
  task automatic burst(record_t entry, int unsigned length);
    bit request;
    for (int unsigned n = 0; n < length; n++) begin
      request = outstanding < MAX_OUTSTANDING && $urandom_range(0, 31) == 0;
      cycle(entry, request, entry.rule, 1'($urandom));
    end
  endtask

  // The same key one to five cycles apart, with reads racing the hits
  task automatic spaced(record_t entry, int unsigned length);
    int unsigned gap;
    bit request;
    for (int unsigned n = 0; n < length; n++) begin
      gap = $urandom_range(1, 5);
      for (int unsigned g = 0; g < gap; g++) begin
        request = outstanding < MAX_OUTSTANDING && $urandom_range(0, 3) == 0;
        cycle(g == 0 ? entry : idle_record(SLOT_IDLE), request, entry.rule, 1'($urandom));
      end
    end
  endtask

  task automatic idle_cycles(int unsigned length);
    for (int unsigned n = 0; n < length; n++) cycle(idle_record(SLOT_IDLE), 1'b0, 0, 1'b0);
  endtask

  // Code bits of a counter word (count, kept carry and restart flag). Verilator
  // sizes $bits of a path into a parameterised instance by the module's default
  // width, so the width is not read from the RAM.
  localparam int unsigned CODE_BITS = ar_tmem_pkg::ecc_code_w(HIT_COUNT_W + 2);

  // Flips one or two bits of a counter word in the RAM. The pipeline must be
  // idle on that rule, so that its next operation reads the word.
  task automatic flip_counter(int unsigned rule, flip_e kind);
    int unsigned first;
    int unsigned second;
    first = $urandom_range(0, CODE_BITS - 1);
    u_dut.u_acl_count.u_ram.mem[rule][first] ^= 1'b1;
    u_dut.u_narrow_count.u_ram.mem[rule][first] ^= 1'b1;
    if (kind == FLIP_TWO) begin
      do second = $urandom_range(0, CODE_BITS - 1); while (second == first);
      u_dut.u_acl_count.u_ram.mem[rule][second] ^= 1'b1;
      u_dut.u_narrow_count.u_ram.mem[rule][second] ^= 1'b1;
    end
    if (!ref_count.exists(rule)) ref_count[rule] = 0;
    flipped[rule] = kind;
  endtask

  // Single and double flips in counters that were counted, after the pipeline drained
  task automatic flip_counters(int unsigned skip_rule);
    int unsigned touched[$];
    idle_cycles(DRAIN_CYCLES);
    foreach (ref_count[rule])
      if (rule != skip_rule && !flipped.exists(rule)) touched.push_back(rule);
    touched.shuffle();
    foreach (touched[i])
      if (i < FLIPPED_RULES) flip_counter(touched[i], i % 2 == 0 ? FLIP_ONE : FLIP_TWO);
  endtask

  // Reads every counter the test touched, and a few it did not
  task automatic final_reads();
    int unsigned numbers[$];
    foreach (ref_count[rule]) numbers.push_back(rule);
    for (int unsigned i = 0; i < 8; i++) numbers.push_back($urandom_range(0, NUM_RULES - 1));
    foreach (numbers[i]) begin
      while (outstanding >= MAX_OUTSTANDING) idle_cycles(1);
      cycle(idle_record(SLOT_IDLE), 1'b1, numbers[i], 1'b0);
    end
    for (int unsigned n = 0; n < RET_WAIT && outstanding != 0; n++) idle_cycles(1);
    if (outstanding != 0) fail($sformatf("%0d counter requests never answered", outstanding));
  endtask

  initial begin
    record_t hot;
    rst_n = 1'b0;
    now = 0;
    slot.slot = '0;
    kb.keys = '0;
    kb.acl_root_set = '0;
    count.req = 1'b0;
    count.rule = '0;
    count.clear = 1'b0;
    build_tables();
    check_increment();

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned n = 0; n < CLEAR_WAIT && !init_done; n++) @(negedge clk);
    if (!init_done) fail("counters never finished clearing");

    hitting_key(hot);
    random_traffic(RANDOM_CYCLES / 2, hot.rule);
    burst(hot, BURST_KEYS);
    spaced(hot, SPACED_KEYS);
    hitting_key(hot);
    flip_counters(hot.rule);
    flip_counter(hot.rule, FLIP_TWO);
    repeat (RESULT_AGE + 4) cycle(hot, 1'b0, 0, 1'b0);
    burst(hot, BURST_KEYS);
    random_traffic(RANDOM_CYCLES / 2, hot.rule);
    idle_cycles(DRAIN_CYCLES);
    final_reads();

    $display(
        "keys %0d: %0d hits, %0d misses, %0d disabled, %0d errors, %0d carved, %0d past column 8; counter reads %0d, clears %0d, %0d delayed by hits, %0d nonzero, flagged %0d corrected, %0d uncorrectable, %0d restarted",
        keys, hits, misses, disabled, dbe_keys, carved_keys, overrun_keys, reads, clears,
        delayed_reads, nonzero_reads, sbe_answers, dbe_answers, restart_answers);
    foreach (depth_seen[c])
    $display("  keys whose walk read column %0d last: %0d", c, depth_seen[c]);
    if (keys < MIN_KEYS) fail($sformatf("only %0d keys checked", keys));
    if (hits < MIN_HITS) fail($sformatf("only %0d hits", hits));
    if (dbe_keys == 0) fail("no key met an uncorrectable error");
    if (carved_keys == 0) fail("no key read a carved-away bank");
    if (overrun_keys == 0) fail("no walk ran past column 8");
    foreach (depth_seen[c])
    if (depth_seen[c] == 0) fail($sformatf("no walk ended after column %0d", c));
    if (delayed_reads == 0) fail("no counter read waited for a hit");
    if (largest_answer < NARROW_CARRY)
      fail($sformatf("largest count read %0d, so the narrow copy took no carry", largest_answer));
    if (sbe_answers == 0 || dbe_answers == 0 || restart_answers == 0)
      fail("no counter read reported a corrected error, an uncorrectable one and a restart");
    if (builder.hashes == 0 || builder.compares_wide == 0 || builder.skips == 0)
      fail("the program lacks hashes, wide compares or skips");
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
