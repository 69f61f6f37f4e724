// Unit test of the reverse-path check
module ar_rpf_tb;
  import ar_pkg::*;

  localparam int unsigned RUN_CYCLES = 20000;
  localparam int unsigned RESET_AT = RUN_CYCLES / 2;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned DRAIN_CYCLES = ST_RPF_VERDICT + 4;
  localparam int unsigned WATCHDOG_CYCLES = RUN_CYCLES + DRAIN_CYCLES + 200;
  localparam int unsigned HISTORY = 64;
  localparam int unsigned MIN_CASES = 40;
  localparam int unsigned MAP_USED = 96;
  localparam int unsigned SETS_USED = 24;

  // Ages of a key, counted from the cycle its settings leave the key builder
  localparam int unsigned MAP_AGE = ST_RPF_MAP - ST_KB_KEYS;
  localparam int unsigned SET_AGE = ST_RPF_SET - ST_KB_KEYS;
  localparam int unsigned STAT_AGE = ST_RPF_SET + RAM_RD_LAT + 1 - ST_KB_KEYS;
  localparam int unsigned VERDICT_AGE = ST_RPF_VERDICT - ST_KB_KEYS;

  // Verdict causes, for the coverage counts
  typedef enum int unsigned {
    CASE_OFF,
    CASE_WALK_ERROR,
    CASE_MAP_ERROR,
    CASE_SET_ERROR,
    CASE_NOT_PATH,
    CASE_INVALID,
    CASE_DEFAULT_REFUSED,
    CASE_LOOSE_PASS,
    CASE_LOOSE_DEFAULT_PASS,
    CASE_STRICT_PASS,
    CASE_STRICT_FAIL,
    CASES
  } case_e;

  typedef struct {
    bit           key;
    kb_keys_t     keys;
    lpm_res_t     walk;
    bit           map_read;
    bit           set_read;
    rpf_map_t     entry;
    rpf_verdict_e verdict;
    case_e        cause;
  } record_t;

  logic clk;
  logic rst_n;

  ar_kb_if kb ();
  ar_src_if walk ();
  ar_rpf_if rpf ();
  ar_rd_if #(
      .ADDR_BITS(RPF_MAP_LOG2),
      .DATA_BITS(RPF_MAP_W)
  ) map_rd ();
  ar_rd_if #(
      .ADDR_BITS(RPF_SET_LOG2),
      .DATA_BITS(RPF_SET_W)
  ) set_rd ();
  logic rpf_checked;
  logic rpf_failed;

  // Tables behind the stand-ins
  rpf_map_t map_words[int unsigned];
  bit map_bad[int unsigned];
  logic [RPF_SET_W-1:0] set_words[int unsigned];
  bit set_bad[int unsigned];

  record_t history[HISTORY];
  longint unsigned now;
  int unsigned reset_left;
  int unsigned errors;
  int unsigned verdict_checks;
  int unsigned read_checks;
  int unsigned case_count[CASES];
  int unsigned verdict_count[4];
  int unsigned checked_pulses;
  int unsigned failed_pulses;

  // Clock and unit under test
  initial clk = 1'b0;
  always #5 clk = ~clk;

  ar_rpf_check u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .kb         (kb),
      .walk       (walk),
      .map_rd     (map_rd),
      .set_rd     (set_rd),
      .rpf        (rpf),
      .rpf_checked(rpf_checked),
      .rpf_failed (rpf_failed)
  );

  assign kb.hash = '0;
  assign kb.acl_root_set = '0;
  assign walk.em = '0;
  assign walk.acl = '0;

  // Read port stand-ins: data two cycles after the address, noise when not read
  logic [RPF_MAP_W-1:0] map_word_q;
  logic [RPF_MAP_W-1:0] map_data_q;
  logic                 map_bad_q;
  logic                 map_dbe_q;
  logic [RPF_SET_W-1:0] set_word_q;
  logic [RPF_SET_W-1:0] set_data_q;
  logic                 set_bad_q;
  logic                 set_dbe_q;

  function automatic logic [RPF_SET_W-1:0] random_mask();
    for (int unsigned i = 0; i < RPF_SET_W; i += 32) random_mask[i+:32] = $urandom;
  endfunction

  always @(posedge clk) begin
    int unsigned addr;
    if (map_rd.en === 1'b1) begin
      addr = int'(map_rd.addr);
      map_word_q <= map_words.exists(addr) ? map_words[addr] : '0;
      map_bad_q  <= map_bad.exists(addr);
    end else begin
      map_word_q <= RPF_MAP_W'($urandom);
      map_bad_q  <= 1'($urandom);
    end
    if (set_rd.en === 1'b1) begin
      addr = int'(set_rd.addr);
      set_word_q <= set_words.exists(addr) ? set_words[addr] : '0;
      set_bad_q  <= set_bad.exists(addr);
    end else begin
      set_word_q <= random_mask();
      set_bad_q  <= 1'($urandom);
    end
    map_data_q <= map_word_q;
    map_dbe_q  <= map_bad_q;
    set_data_q <= set_word_q;
    set_dbe_q  <= set_bad_q;
  end

  assign map_rd.data = map_data_q;
  assign map_rd.dbe  = map_dbe_q;
  assign map_rd.sbe  = 1'b0;
  assign set_rd.data = set_data_q;
  assign set_rd.dbe  = set_dbe_q;
  assign set_rd.sbe  = 1'b0;

  task automatic fail(string message);
    errors++;
    if (errors == 1) $display("TEST FAILED");
    $error("%s", message);
  endtask

  function automatic record_t idle_record();
    return
    '{
        key: 1'b0,
        keys: '0,
        walk: '0,
        map_read: 1'b0,
        set_read: 1'b0,
        entry: '0,
        verdict: VERDICT_NONE,
        cause: CASE_OFF
    }
    ;
  endfunction

  // Tables: a few map entries of each kind, sets with about half their ports
  function automatic void build_tables();
    for (int unsigned addr = 0; addr < MAP_USED; addr++) begin
      rpf_map_t entry;
      entry.valid = $urandom_range(0, 5) != 0;
      entry.default_route = $urandom_range(0, 4) == 0;
      entry.set = RPF_SET_INDEX_W'($urandom_range(0, SETS_USED));
      map_words[addr] = entry;
      if (addr % 24 == 5) map_bad[addr] = 1'b1;
    end
    for (int unsigned set = 0; set < SETS_USED; set++) begin
      set_words[set] = random_mask();
      if (set % 8 == 1) set_bad[set] = 1'b1;
    end
    map_words[MAP_USED] = '{valid: 1'b1, default_route: 1'b0, set: 12'hFFF};
    set_words[12'hFFF]  = '1;
  endfunction

  // The key builder's output: the check on in modes loose and strict only
  function automatic record_t random_key();
    record_t record;
    int unsigned roll;
    record = idle_record();
    roll = $urandom_range(0, 9);
    record.key = roll < 8;
    if (!record.key) return record;
    record.keys = '0;
    record.keys.valid = 1'b1;
    record.keys.rpf_mode = rpf_mode_e'($urandom_range(0, 2));
    record.keys.rpf_en = record.keys.rpf_mode != RPF_OFF;
    record.keys.rpf_allow_default = 1'($urandom);
    record.keys.rpf_action = rpf_action_e'($urandom_range(0, 2));
    record.keys.rpf_queue = QUEUE_W'($urandom);
    record.keys.rpf_port = PORT_W'($urandom);
    record.keys.rpf_key = {$urandom, $urandom, $urandom, $urandom};
    record.keys.lpm_en = 1'($urandom);
    record.walk.valid = 1'b1;
    record.walk.res.kind = leaf_e'($urandom_range(0, 9) < 7 ? LEAF_PATH : $urandom_range(0, 3));
    record.walk.res.value = $urandom_range(0, 19) == 0 ? 16'($urandom) :
        16'($urandom_range(0, MAP_USED));
    record.walk.dbe = $urandom_range(0, 29) == 0;
    expect_verdict(record);
    return record;
  endfunction

  // Reference verdict of the specification
  function automatic void expect_verdict(ref record_t record);
    int unsigned addr;
    bit map_error;
    bit set_error;
    bit usable;
    addr = int'(record.walk.res.value) % (1 << RPF_MAP_LOG2);
    record.map_read = record.keys.rpf_en && record.walk.res.kind == LEAF_PATH;
    record.entry = map_words.exists(addr) ? map_words[addr] : '0;
    map_error = record.map_read && map_bad.exists(addr);
    usable = record.map_read && !map_error && record.entry.valid &&
        (!record.entry.default_route || record.keys.rpf_allow_default);
    record.set_read = usable && record.keys.rpf_mode == RPF_STRICT;
    set_error = record.set_read && set_bad.exists(int'(record.entry.set));

    if (!record.keys.rpf_en) begin
      record.verdict = VERDICT_NONE;
      record.cause   = CASE_OFF;
    end else if (record.walk.dbe || map_error || set_error) begin
      record.verdict = VERDICT_ERROR;
      record.cause = record.walk.dbe ? CASE_WALK_ERROR : map_error ? CASE_MAP_ERROR :
          CASE_SET_ERROR;
    end else if (record.walk.res.kind != LEAF_PATH) begin
      record.verdict = VERDICT_FAIL;
      record.cause   = CASE_NOT_PATH;
    end else if (!record.entry.valid) begin
      record.verdict = VERDICT_FAIL;
      record.cause   = CASE_INVALID;
    end else if (!usable) begin
      record.verdict = VERDICT_FAIL;
      record.cause   = CASE_DEFAULT_REFUSED;
    end else if (record.keys.rpf_mode == RPF_LOOSE) begin
      record.verdict = VERDICT_PASS;
      record.cause   = record.entry.default_route ? CASE_LOOSE_DEFAULT_PASS : CASE_LOOSE_PASS;
    end else if (set_words.exists(
            int'(record.entry.set)
        ) && set_words[int'(record.entry.set)][record.keys.rpf_port]) begin
      record.verdict = VERDICT_PASS;
      record.cause   = CASE_STRICT_PASS;
    end else begin
      record.verdict = VERDICT_FAIL;
      record.cause   = CASE_STRICT_FAIL;
    end
  endfunction

  function automatic record_t record_at(int unsigned age);
    record_t none;
    none = idle_record();
    if (now < age) return none;
    return history[(now-age)%HISTORY];
  endfunction

  // Checks of the cycle now
  task automatic check_reads();
    record_t entry;
    entry = record_at(MAP_AGE);
    read_checks++;
    if (map_rd.en !== (entry.key && entry.map_read)) begin
      fail($sformatf("cycle %0d: map read %b, expected %b", now, map_rd.en, entry.map_read));
    end else if (entry.map_read && map_rd.addr !== RPF_MAP_LOG2'(entry.walk.res.value)) begin
      fail($sformatf(
           "cycle %0d: map address %h, expected %h", now, map_rd.addr, entry.walk.res.value));
    end

    entry = record_at(SET_AGE);
    if (set_rd.en !== (entry.key && entry.set_read)) begin
      fail($sformatf("cycle %0d: set read %b, expected %b", now, set_rd.en, entry.set_read));
    end else if (entry.set_read && set_rd.addr !== entry.entry.set) begin
      fail($sformatf("cycle %0d: set address %h, expected %h", now, set_rd.addr, entry.entry.set));
    end
  endtask

  task automatic check_stats();
    record_t entry;
    logic checked;
    logic failed;
    entry   = record_at(STAT_AGE);
    checked = entry.key && entry.verdict != VERDICT_NONE;
    failed  = entry.key && entry.verdict == VERDICT_FAIL;
    if (rpf_checked !== checked || rpf_failed !== failed) begin
      fail($sformatf(
           "cycle %0d: checked %b failed %b, expected %b %b",
           now,
           rpf_checked,
           rpf_failed,
           checked,
           failed
           ));
    end
    if (checked) checked_pulses++;
    if (failed) failed_pulses++;
  endtask

  task automatic check_verdict();
    record_t entry;
    entry = record_at(VERDICT_AGE);
    if (rpf.valid !== entry.key) begin
      fail($sformatf("cycle %0d: verdict valid %b, expected %b", now, rpf.valid, entry.key));
      return;
    end
    if (!entry.key) return;
    verdict_checks++;
    case_count[entry.cause]++;
    verdict_count[entry.verdict]++;
    if (rpf.verdict !== entry.verdict || rpf.action !== entry.keys.rpf_action ||
        rpf.cpu_queue !== entry.keys.rpf_queue) begin
      fail($sformatf(
           "cycle %0d: verdict %0d action %0d queue %0d, expected %0d %0d %0d (%s)",
           now,
           rpf.verdict,
           rpf.action,
           rpf.cpu_queue,
           entry.verdict,
           entry.keys.rpf_action,
           entry.keys.rpf_queue,
           entry.cause.name()
           ));
    end
  endtask

  // One cycle: check, then drive the key of the next cycle and the walk
  // result of the key that reaches the map stage then
  task automatic step();
    record_t next;
    record_t walking;
    if (reset_left == 0) begin
      check_reads();
      check_stats();
      check_verdict();
    end

    if (now == RESET_AT) begin
      reset_left = RESET_CYCLES;
      rst_n <= 1'b0;
    end

    next = idle_record();
    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) rst_n <= 1'b1;
      foreach (history[n]) history[n] = idle_record();
    end else if (now < RUN_CYCLES) begin
      next = random_key();
    end

    now++;
    history[now%HISTORY] = next;
    walking = record_at(MAP_AGE);
    kb.keys  <= next.key ? next.keys : '0;
    walk.lpm <= walking.key ? walking.walk : '0;
  endtask

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    fail($sformatf("watchdog: no end after %0d cycles", WATCHDOG_CYCLES));
    $finish;
  end

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      process::self().srandom(seed);
      $display("seed %0d", seed);
    end else begin
      $display("seed taken from the simulator");
    end

    build_tables();
    foreach (history[n]) history[n] = idle_record();
    kb.keys = '0;
    walk.lpm = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    now = 0;
    while (now < RUN_CYCLES + DRAIN_CYCLES) begin
      @(posedge clk);
      step();
    end

    $display("checks: %0d verdicts, %0d cycles of reads, %0d checked and %0d failed pulses",
             verdict_checks, read_checks, checked_pulses, failed_pulses);
    $display("verdicts: none %0d, pass %0d, fail %0d, error %0d", verdict_count[VERDICT_NONE],
             verdict_count[VERDICT_PASS], verdict_count[VERDICT_FAIL],
             verdict_count[VERDICT_ERROR]);
    for (int c = 0; c < CASES; c++) begin
      case_e cause;
      cause = case_e'(c);
      $display("  %s: %0d", cause.name(), case_count[c]);
      if (case_count[c] < MIN_CASES)
        fail($sformatf("case %s ran %0d times", cause.name(), case_count[c]));
    end

    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
