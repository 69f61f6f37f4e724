// Unit testbench of the result builder and the FIB resolver
// DPI values are 32-bit ints, of which the fields use only the low bits.
// verilator lint_off UNUSEDSIGNAL
module ar_fib_tb;
  import ar_pkg::*;

  import "DPI-C" function void fib_seed(input int unsigned seed);
  import "DPI-C" function int unsigned fib_random(input int unsigned bound);
  import "DPI-C" function void fib_tables_random(input int unsigned with_faults);
  import "DPI-C" function int unsigned fib_pick_walk(
    input  int unsigned outcome,
    output int unsigned path,
    output int unsigned hash
  );
  import "DPI-C" function void fib_model_reset();
  import "DPI-C" function void fib_live_set(
    input int unsigned index,
    input int unsigned state
  );
  import "DPI-C" function void fib_live_pick(
    output int unsigned index,
    output int unsigned state
  );
  import "DPI-C" function void fib_set_policy(input int unsigned both_down);
  import "DPI-C" function void fib_tables_wide_group();
  import "DPI-C" function int unsigned fib_live_get(input int unsigned index);
  import "DPI-C" function int unsigned fib_partner_count();
  import "DPI-C" function int unsigned fib_keep_count();
  import "DPI-C" function void fib_expect(
    input int unsigned key_dbe,
    input int unsigned precedence,
    input int unsigned ecmp_hash,
    input int unsigned cpu_hash,
    input int unsigned lpm_kind,
    input int unsigned lpm_value,
    input int unsigned lpm_dbe,
    input int unsigned exact_hit,
    input int unsigned exact_kind,
    input int unsigned exact_value,
    input int unsigned exact_dbe,
    input int unsigned acl_hit,
    input int unsigned acl_rule,
    input int unsigned acl_action,
    input int unsigned acl_value,
    input int unsigned acl_dbe,
    input int unsigned result_cfg,
    input int unsigned rpf_verdict,
    input int unsigned rpf_action,
    input int unsigned rpf_queue,
    output int unsigned status,
    output int unsigned reason,
    output int unsigned source,
    output int unsigned cpu_queue,
    output int unsigned path,
    output int unsigned adjacency_index,
    output longint unsigned adjacency_word,
    output int unsigned out_acl_hit,
    output int unsigned out_acl_rule,
    output int unsigned out_acl_action,
    output int unsigned member,
    output int unsigned backup,
    output int unsigned failover,
    output int unsigned error_origin,
    output int unsigned out_rpf_verdict
  );

  localparam int unsigned MIN_RESULTS = 20000;
  localparam int unsigned MIN_EACH = 10;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned SOURCE_LINE = ST_SRC_RES - ST_KB_HASH;
  // Expected results are computed when the key reads the liveness map
  localparam int unsigned LIVE_LAG = ST_LIVE - ST_SRC_RES;
  localparam int unsigned RESULT_LAG = ST_RESULT - ST_LIVE;
  // The verdict meets the key in the resolver's last stage
  localparam int unsigned RPF_LAG = ST_RPF_VERDICT - ST_SRC_RES;

  // Walk outcomes, as the C++ side numbers them
  localparam int unsigned OUTCOME_FORWARD = 0;
  localparam int unsigned OUTCOME_BOTH_DOWN = 9;
  localparam int unsigned OUTCOMES = 10;

  // Error origins: decision side, one per FIB table, then the reverse-path check
  localparam int unsigned ORIGINS = 8;
  localparam int unsigned ORIGIN_RPF = 7;

  // Result kinds before the verdict, for the verdict cases
  localparam int unsigned KIND_FORWARD = 0;
  localparam int unsigned KIND_DROP = 1;
  localparam int unsigned KIND_CPU = 2;
  localparam int unsigned KIND_ERROR = 3;
  localparam int unsigned RPF_CASE_REPEAT = 6;

  // Wide group of the directed fast-reroute test
  localparam int unsigned WIDE_MEMBERS = 64;
  localparam int unsigned WIDE_FLOWS = 4096;

  typedef struct packed {
    logic              valid;
    logic              kb_dbe;
    source_e [2:0]     precedence;
    logic [HASH_W-1:0] ecmp_hash;
    logic [HASH_W-1:0] cpu_hash;
    lpm_res_t          lpm;
    em_res_t           em;
    acl_res_t          acl;
    rpf_verdict_e      rpf_verdict;
    logic [1:0]        rpf_action;
    logic [QUEUE_W-1:0] rpf_queue;
    logic               rpf_case;
    logic [1:0]         rpf_kind;
  } stim_t;

  typedef struct packed {
    logic               valid;
    rpf_verdict_e       verdict;
    logic [1:0]         action;
    logic [QUEUE_W-1:0] cpu_queue;
  } rpf_stim_t;

  typedef struct packed {
    stim_t       key;
    result_cfg_t result_cfg;
  } pending_t;

  typedef struct {
    int unsigned due;
    result_t     result;
    logic        failover;
    int unsigned origin;
    logic        round_answer;
    logic [HASH_W-1:0] hash;
    logic        rpf_case;
    int unsigned rpf_index[3];
  } expect_t;

  logic clk;
  logic rst_n;

  ar_kb_if kb ();
  ar_src_if src ();
  ar_cfg_if cfg ();
  ar_dec_if dec ();
  ar_res_if res ();
  ar_rpf_if rpf ();
  ar_rd_if #(
      .ADDR_BITS(PATH_LOG2),
      .DATA_BITS(PATH_W)
  ) path_rd ();
  ar_rd_if #(
      .ADDR_BITS(GROUP_LOG2),
      .DATA_BITS(GROUP_W)
  ) group_rd ();
  ar_rd_if #(
      .ADDR_BITS(MEMBER_LOG2),
      .DATA_BITS(MEMBER_W)
  ) member_rd[MEMBER_COPIES] ();
  ar_rd_if #(
      .ADDR_BITS(PAIR_LOG2),
      .DATA_BITS(PAIR_W)
  ) pair_rd[PAIR_COPIES] ();
  ar_rd_if #(
      .ADDR_BITS(ADJ_LOG2),
      .DATA_BITS(ADJ_DATA_W)
  ) adj_rd ();

  stim_t       line_q        [ SOURCE_LINE];
  stim_t       at_merge;
  pending_t    live_line     [    LIVE_LAG];
  rpf_stim_t   rpf_line      [     RPF_LAG];
  expect_t     expected_q    [           $];

  logic [NUM_LIVE-1:0] tb_live;
  logic [NUM_LIVE-1:0] live_next;
  logic [LIVE_READS-1:0][LIVE_W-1:0] live_index;
  logic [LIVE_READS-1:0] live_up;
  logic failover;
  int unsigned live_rate;
  int unsigned live_events;
  int unsigned backup_count;
  int unsigned failover_count;
  int unsigned down_count[4];
  logic record_flows;
  int unsigned flow_adjacency[int unsigned];

  int unsigned cycle;
  int unsigned checked;
  int unsigned errors;
  int unsigned outcome_count [           4] [16];
  int unsigned source_count  [           4];
  int unsigned origin_count  [     ORIGINS];
  int unsigned slot_count    [MEMBER_SLOTS];
  int unsigned round_answers;
  logic        round_order;
  int unsigned round_next;
  int unsigned verdict_count [4];
  int unsigned rpf_case_count[4][4][4];

  // Units under test
  ar_result_builder #(
      .LANE(0)
  ) u_result_builder (
      .clk  (clk),
      .rst_n(rst_n),
      .kb   (kb),
      .src  (src),
      .cfg  (cfg),
      .dec  (dec)
  );

  ar_fib_resolver u_fib (
      .clk       (clk),
      .rst_n     (rst_n),
      .dec       (dec),
      .cfg       (cfg),
      .path_rd   (path_rd),
      .group_rd  (group_rd),
      .member_rd (member_rd),
      .pair_rd   (pair_rd),
      .adj_rd    (adj_rd),
      .live_index(live_index),
      .live_up   (live_up),
      .rpf       (rpf),
      .res       (res),
      .failover  (failover)
  );

  // Verdict of the key in the resolver's last stage. Action code 3 reaches the
  // resolver only from this testbench, and must act as drop.
  assign rpf.valid = rpf_line[RPF_LAG-1].valid;
  assign rpf.verdict = rpf_line[RPF_LAG-1].verdict;
  assign rpf.action = rpf_action_e'(rpf_line[RPF_LAG-1].action);
  assign rpf.cpu_queue = rpf_line[RPF_LAG-1].cpu_queue;

  // Liveness map stand-in, read in the same cycle
  for (genvar read = 0; read < LIVE_READS; read++) begin : g_live
    assign live_up[read] = tb_live[live_index[read]];
  end

  // Table stand-ins
  ar_fib_tb_port #(
      .TABLE(0),
      .DATA_BITS(PATH_W),
      .NOISE_SEED(64'h1)
  ) u_path (
      .clk (clk),
      .port(path_rd)
  );

  ar_fib_tb_port #(
      .TABLE(1),
      .DATA_BITS(GROUP_W),
      .NOISE_SEED(64'h2)
  ) u_group (
      .clk (clk),
      .port(group_rd)
  );

  ar_fib_tb_port #(
      .TABLE(2),
      .DATA_BITS(MEMBER_W),
      .NOISE_SEED(64'h3)
  ) u_member (
      .clk (clk),
      .port(member_rd[0])
  );

  ar_fib_tb_port #(
      .TABLE(5),
      .DATA_BITS(MEMBER_W),
      .NOISE_SEED(64'h6)
  ) u_member_partner (
      .clk (clk),
      .port(member_rd[1])
  );

  for (genvar copy = 0; copy < PAIR_COPIES; copy++) begin : g_pair
    ar_fib_tb_port #(
        .TABLE(3),
        .DATA_BITS(PAIR_W),
        .NOISE_SEED(64'h10 + copy)
    ) u_pair (
        .clk (clk),
        .port(pair_rd[copy])
    );
  end

  ar_fib_tb_port #(
      .TABLE(4),
      .DATA_BITS(ADJ_DATA_W),
      .NOISE_SEED(64'h5)
  ) u_adj (
      .clk (clk),
      .port(adj_rd)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Stimulus
  function automatic int unsigned draw(int unsigned bound);
    return fib_random(bound);
  endfunction

  function automatic logic percent(int unsigned value);
    return draw(100) < value;
  endfunction

  function automatic void pick_walk(int unsigned outcome, output int unsigned path,
                                    output int unsigned hash);
    if (fib_pick_walk(outcome, path, hash) == 0) begin
      fail($sformatf("no path and hash give walk outcome %0d", outcome));
    end
  endfunction

  function automatic leaf_res_t deciding_leaf(int unsigned path);
    leaf_res_t leaf;
    leaf.kind  = leaf_e'(1 + draw(3));
    leaf.value = leaf.kind == LEAF_PATH ? 16'(path) : 16'(draw(0));
    return leaf;
  endfunction

  // A key on which no source decides. A source that misses still carries a
  // random result, which must be ignored.
  function automatic stim_t quiet_key();
    stim_t key;
    key = '0;
    key.valid = 1'b1;
    for (int entry = 0; entry < 3; entry++) key.precedence[entry] = source_e'(draw(4));
    key.ecmp_hash = HASH_W'(draw(0));
    key.cpu_hash = HASH_W'(draw(0));
    key.lpm.valid = 1'b1;
    key.lpm.res.value = 16'(draw(0));
    key.em.valid = 1'b1;
    key.em.hit = percent(30);
    key.em.res.kind = key.em.hit ? LEAF_MISS : leaf_e'(draw(4));
    key.em.res.value = 16'(draw(0));
    key.acl.valid = 1'b1;
    key.acl.hit = percent(30);
    key.acl.action = key.acl.hit ? ACL_PERMIT : acl_action_e'(draw(4));
    key.acl.rule = RULE_W'(draw(0));
    key.acl.value = 16'(draw(0));
    return key;
  endfunction

  function automatic stim_t random_key();
    stim_t key;
    int unsigned path;
    int unsigned hash;
    key = quiet_key();
    pick_walk(percent(55) ? OUTCOME_FORWARD : 1 + draw(OUTCOMES - 1), path, hash);
    key.ecmp_hash = HASH_W'(hash);
    if (percent(65)) key.lpm.res = deciding_leaf(path);
    if (key.em.hit && percent(80)) key.em.res = deciding_leaf(path);
    if (key.acl.hit) begin
      key.acl.action = acl_action_e'(draw(4));
      key.acl.value  = key.acl.action == ACL_REDIRECT ? 16'(path) : 16'(draw(0));
    end
    key.kb_dbe  = percent(1);
    key.lpm.dbe = percent(1);
    key.em.dbe  = percent(1);
    key.acl.dbe = percent(1);
    random_verdict(key);
    return key;
  endfunction

  function automatic void random_verdict(ref stim_t key);
    int unsigned roll;
    roll = draw(100);
    key.rpf_verdict = roll < 45 ? VERDICT_NONE : roll < 70 ? VERDICT_PASS :
        roll < 93 ? VERDICT_FAIL : VERDICT_ERROR;
    key.rpf_action = 2'(draw(8) == 0 ? 3 : draw(3));
    key.rpf_queue = QUEUE_W'(draw(16));
  endfunction

  function automatic result_cfg_t random_result_cfg();
    result_cfg_t config_word;
    int unsigned path;
    int unsigned hash;
    config_word = result_cfg_t'(draw(0));
    config_word.mode = default_e'(draw(8) < 7 ? draw(3) : 3);
    if (config_word.action.kind == LEAF_PATH && percent(70)) begin
      pick_walk(OUTCOME_FORWARD, path, hash);
      config_word.action.value = 16'(path);
    end
    return config_word;
  endfunction

  function automatic kb_hash_t hash_word(stim_t key);
    kb_hash_t word;
    word = '0;
    word.valid = key.valid;
    word.precedence = key.precedence;
    word.ecmp_hash = key.ecmp_hash;
    word.cpu_hash = key.cpu_hash;
    word.dbe = key.kb_dbe;
    word.em_key = KEY_W'(draw(0));
    return word;
  endfunction

  // Expected results
  function automatic void expect_key(stim_t key, result_cfg_t result_cfg);
    int unsigned status;
    int unsigned reason;
    int unsigned source;
    int unsigned queue;
    int unsigned path;
    int unsigned adjacency_index;
    longint unsigned adjacency_word;
    int unsigned acl_hit;
    int unsigned acl_rule;
    int unsigned acl_action;
    int unsigned member;
    int unsigned backup;
    int unsigned moved;
    int unsigned origin;
    int unsigned verdict;
    expect_t entry;

    fib_expect(32'(key.kb_dbe), 32'(key.precedence), 32'(key.ecmp_hash), 32'(key.cpu_hash),
               32'(key.lpm.res.kind), 32'(key.lpm.res.value), 32'(key.lpm.dbe), 32'(key.em.hit),
               32'(key.em.res.kind), 32'(key.em.res.value), 32'(key.em.dbe), 32'(key.acl.hit),
               32'(key.acl.rule), 32'(key.acl.action), 32'(key.acl.value), 32'(key.acl.dbe),
               32'(result_cfg), 32'(key.rpf_verdict), 32'(key.rpf_action), 32'(key.rpf_queue),
               status, reason, source, queue, path, adjacency_index, adjacency_word, acl_hit,
               acl_rule, acl_action, member, backup, moved, origin, verdict);

    entry.due = cycle + RESULT_LAG;
    entry.result = '0;
    entry.result.status = status_e'(status);
    entry.result.reason = reason_e'(reason);
    entry.result.source = source_e'(source);
    entry.result.cpu_queue = QUEUE_W'(queue);
    entry.result.path = 16'(path);
    entry.result.adj_index = ADJ_W'(adjacency_index);
    entry.result.adj_data = adjacency_word;
    entry.result.acl_hit = acl_hit[0];
    entry.result.acl_rule = RULE_W'(acl_rule);
    entry.result.acl_action = acl_action_e'(acl_action);
    entry.result.member = MEMBER_IDX_W'(member);
    entry.result.backup = backup[0];
    entry.result.rpf_verdict = rpf_verdict_e'(verdict);
    entry.failover = moved[0];
    entry.hash = key.ecmp_hash;
    entry.rpf_case = key.rpf_case;
    entry.rpf_index = '{int'(key.rpf_verdict), int'(key.rpf_action), int'(key.rpf_kind)};
    entry.origin = origin;
    entry.round_answer = result_cfg.mode == DEF_ROUND && entry.result.status == STATUS_CPU &&
        entry.result.source == SRC_NONE && entry.result.reason == RSN_DEFAULT;
    expected_q.push_back(entry);
  endfunction

  function automatic void fail(string message);
    errors++;
    $display("TEST FAILED: %s", message);
    $error("%s", message);
  endfunction

  function automatic string describe(result_t result);
    return $sformatf(
        "status %0d reason %0d source %0d queue %0d path %h adj %h %h acl %b %0d %0d member %h backup %b rpf %0d",
        result.status,
        result.reason,
        result.source,
        result.cpu_queue,
        result.path,
        result.adj_index,
        result.adj_data,
        result.acl_hit,
        result.acl_rule,
        result.acl_action,
        result.member,
        result.backup,
        result.rpf_verdict
    );
  endfunction

  function automatic void check_result();
    expect_t entry;

    if (expected_q.size() != 0 && expected_q[0].due < cycle) begin
      fail($sformatf("cycle %0d: no result in cycle %0d", cycle, expected_q[0].due));
      void'(expected_q.pop_front());
    end
    if (res.valid !== 1'b1) return;
    if (expected_q.size() == 0) begin
      fail($sformatf("cycle %0d: result without a key", cycle));
      return;
    end

    entry = expected_q.pop_front();
    if (entry.due != cycle) begin
      fail($sformatf("cycle %0d: result due in cycle %0d", cycle, entry.due));
    end
    if (res.res !== entry.result) begin
      fail($sformatf(
           "cycle %0d: got %s, expected %s", cycle, describe(res.res), describe(entry.result)));
      return;
    end
    if (failover !== entry.failover) begin
      fail($sformatf("cycle %0d: failover %b, expected %b", cycle, failover, entry.failover));
    end
    if (record_flows && res.res.status == STATUS_FORWARD) begin
      flow_adjacency[int'(entry.hash)] = int'(res.res.adj_index);
    end

    // Round-robin order, counted by hand as well as by the model
    if (entry.round_answer) begin
      round_answers++;
      if (round_order) begin
        if (res.res.cpu_queue != QUEUE_W'(round_next)) begin
          fail(
              $sformatf(
              "cycle %0d: round-robin queue %0d, expected %0d", cycle, res.res.cpu_queue, round_next
              ));
        end
        round_next = (round_next + 1) % (1 << QUEUE_W);
      end
    end

    checked++;
    if (entry.rpf_case) rpf_case_count[entry.rpf_index[0]][entry.rpf_index[1]][entry.rpf_index[2]]++;
    outcome_count[res.res.status][res.res.reason]++;
    origin_count[entry.origin]++;
    verdict_count[res.res.rpf_verdict]++;
    if (res.res.status != STATUS_ERROR) source_count[res.res.source]++;
    if (res.res.status == STATUS_FORWARD) slot_count[res.res.member[1:0]]++;
    if (res.res.status == STATUS_FORWARD && res.res.backup) backup_count++;
    if (failover) failover_count++;
    if (res.res.reason == RSN_BOTH_DOWN) down_count[cfg.both_down]++;
  endfunction

  // A liveness change lands in the design's map and the model's in the same
  // edge. Several changes in one time step go through one copy of the whole
  // map, because some simulators keep only the last bit-select NBA.
  function automatic void set_live(int unsigned index, logic state);
    live_next[index] = state;
    tb_live <= live_next;
    fib_live_set(index, 32'(state));
    live_events++;
  endfunction

  function automatic void live_event();
    int unsigned index;
    int unsigned state;
    fib_live_pick(index, state);
    set_live(index, state[0]);
  endfunction

  function automatic void load_live();
    for (int unsigned index = 0; index < NUM_LIVE; index++) begin
      live_next[index] = fib_live_get(index) != 0;
    end
    tb_live = live_next;
  endfunction

  task automatic set_policy(both_down_e policy);
    cfg.both_down <= policy;
    fib_set_policy(32'(policy));
  endtask

  // One clock edge: check, record, then drive the next cycle
  task automatic tick(stim_t key);
    @(posedge clk);
    if (rst_n) begin
      check_result();
      if (live_line[LIVE_LAG-1].key.valid) begin
        expect_key(live_line[LIVE_LAG-1].key, live_line[LIVE_LAG-1].result_cfg);
      end
    end
    live_line[0] <= '{key: at_merge, result_cfg: cfg.result_cfg};
    for (int stage = 1; stage < LIVE_LAG; stage++) live_line[stage] <= live_line[stage-1];
    rpf_line[0] <= '{
        valid: at_merge.valid,
        verdict: at_merge.rpf_verdict,
        action: at_merge.rpf_action,
        cpu_queue: at_merge.rpf_queue
    };
    for (int stage = 1; stage < RPF_LAG; stage++) rpf_line[stage] <= rpf_line[stage-1];
    // The verdict line stands for the check unit's registers, so it clears with the reset
    if (!rst_n) for (int stage = 0; stage < RPF_LAG; stage++) rpf_line[stage].valid <= 1'b0;
    if (percent(live_rate)) live_event();

    kb.hash   <= hash_word(key);
    line_q[0] <= key;
    for (int stage = 1; stage < SOURCE_LINE; stage++) line_q[stage] <= line_q[stage-1];
    at_merge <= line_q[SOURCE_LINE-1];
    src.lpm  <= line_q[SOURCE_LINE-1].lpm;
    src.em   <= line_q[SOURCE_LINE-1].em;
    src.acl  <= line_q[SOURCE_LINE-1].acl;

    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      fail($sformatf("watchdog: %0d cycles", cycle));
      $finish;
    end
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) tick('0);
  endtask

  task automatic drain();
    idle(ST_RESULT + 8);
    if (expected_q.size() != 0) begin
      fail($sformatf("%0d results never came", expected_q.size()));
      expected_q.delete();
    end
  endtask

  // Keys in flight are dropped, and the round-robin count restarts
  task automatic pulse_reset(int unsigned cycles);
    rst_n <= 1'b0;
    for (int stage = 0; stage < SOURCE_LINE; stage++) line_q[stage].valid <= 1'b0;
    for (int stage = 0; stage < LIVE_LAG; stage++) live_line[stage].key.valid <= 1'b0;
    at_merge.valid <= 1'b0;
    expected_q.delete();
    fib_model_reset();
    round_next = 0;
    idle(cycles);
    rst_n <= 1'b1;
  endtask

  task automatic send(stim_t key, int unsigned rate_percent);
    while (!percent(rate_percent)) tick('0);
    tick(key);
  endtask

  task automatic set_result_cfg(result_cfg_t config_word);
    cfg.result_cfg <= config_word;
  endtask

  // Directed: every walk outcome, back to back
  task automatic walk_outcomes();
    stim_t key;
    int unsigned path;
    int unsigned hash;
    for (int unsigned outcome = 0; outcome < OUTCOMES; outcome++) begin
      for (int count = 0; count < 40; count++) begin
        pick_walk(outcome, path, hash);
        key = quiet_key();
        key.precedence = {SRC_NONE, SRC_NONE, SRC_LPM};
        key.ecmp_hash = HASH_W'(hash);
        key.lpm.res = '{kind: LEAF_PATH, value: 16'(path)};
        tick(key);
      end
    end
    drain();
  endtask

  // Directed: each default mode, then round robin among deciding keys
  task automatic default_modes();
    result_cfg_t config_word;
    stim_t key;
    int unsigned path;
    int unsigned hash;
    for (int setting = 0; setting < 8; setting++) begin
      config_word = random_result_cfg();
      case (setting)
        0: config_word.mode = DEF_HASH;
        1: config_word.mode = DEF_ROUND;
        2, 3, 4, 5: begin
          config_word.mode = DEF_ACTION;
          config_word.action.kind = leaf_e'(setting - 2);
          if (config_word.action.kind == LEAF_PATH) begin
            pick_walk(OUTCOME_FORWARD, path, hash);
            config_word.action.value = 16'(path);
          end
        end
        6: config_word.mode = default_e'(3);
        default: config_word.mode = DEF_HASH;
      endcase
      set_result_cfg(config_word);
      for (int count = 0; count < 64; count++) send(quiet_key(), 70);
    end
    drain();

    config_word = '0;
    config_word.mode = DEF_ROUND;
    config_word.queue_log2 = 3'(QUEUE_W);
    set_result_cfg(config_word);
    pulse_reset(3);
    round_order = 1'b1;
    for (int count = 0; count < 400; count++) begin
      key = quiet_key();
      if (percent(50)) begin
        key.precedence = {SRC_NONE, SRC_NONE, SRC_LPM};
        key.lpm.res = deciding_leaf(draw(0));
      end
      key.kb_dbe = percent(5);
      send(key, 80);
    end
    drain();
    round_order = 1'b0;
  endtask

  // Directed: every precedence list against every set of deciding sources
  task automatic precedence_lists();
    stim_t key;
    int unsigned path;
    int unsigned hash;
    for (int list = 0; list < 64; list++) begin
      for (int deciders = 0; deciders < 8; deciders++) begin
        pick_walk(OUTCOME_FORWARD, path, hash);
        key = quiet_key();
        for (int entry = 0; entry < 3; entry++) begin
          key.precedence[entry] = source_e'((list >> (2 * entry)) % 4);
        end
        key.ecmp_hash = HASH_W'(hash);
        if (deciders[0]) key.lpm.res = deciding_leaf(path);
        if (deciders[1]) begin
          key.em.hit = 1'b1;
          key.em.res = deciding_leaf(path);
        end
        if (deciders[2]) begin
          key.acl.hit = 1'b1;
          key.acl.action = acl_action_e'(1 + draw(3));
          key.acl.value = key.acl.action == ACL_REDIRECT ? 16'(path) : 16'(draw(0));
        end
        tick(key);
      end
    end
    drain();
  endtask

  // Directed: an uncorrectable error on each decision-side input
  task automatic decision_errors();
    stim_t key;
    for (int count = 0; count < 200; count++) begin
      key = random_key();
      key.kb_dbe = 1'b0;
      key.lpm.dbe = 1'b0;
      key.em.dbe = 1'b0;
      key.acl.dbe = 1'b0;
      case (count % 4)
        0: key.kb_dbe = 1'b1;
        1: key.lpm.dbe = 1'b1;
        2: key.em.dbe = 1'b1;
        default: key.acl.dbe = 1'b1;
      endcase
      send(key, 60);
    end
    drain();
  endtask

  // Directed: each verdict and action against results that would forward, drop,
  // go to the CPU or punt an error, each kind made several ways
  task automatic rpf_verdicts();
    result_cfg_t config_word;
    stim_t key;
    int unsigned path;
    int unsigned hash;
    config_word = random_result_cfg();
    config_word.mode = DEF_HASH;
    set_result_cfg(config_word);
    for (int verdict = 0; verdict < 4; verdict++) begin
      for (int action = 0; action < 4; action++) begin
        for (int kind = 0; kind < 4; kind++) begin
          for (int variant = 0; variant < RPF_CASE_REPEAT; variant++) begin
            key = quiet_key();
            key.precedence = {SRC_NONE, SRC_NONE, SRC_LPM};
            case (kind)
              KIND_FORWARD: begin
                pick_walk(OUTCOME_FORWARD, path, hash);
                key.ecmp_hash = HASH_W'(hash);
                if (variant % 2 == 0) begin
                  key.lpm.res = '{kind: LEAF_PATH, value: 16'(path)};
                end else begin
                  key.precedence = {SRC_NONE, SRC_NONE, SRC_ACL};
                  key.acl.hit = 1'b1;
                  key.acl.action = ACL_REDIRECT;
                  key.acl.value = 16'(path);
                end
              end
              KIND_DROP: begin
                case (variant % 3)
                  0: key.lpm.res = '{kind: LEAF_DROP, value: 16'(draw(0))};
                  1: begin
                    key.precedence = {SRC_NONE, SRC_NONE, SRC_ACL};
                    key.acl.hit = 1'b1;
                    key.acl.action = ACL_DENY;
                  end
                  default: begin
                    pick_walk(1, path, hash);
                    key.ecmp_hash = HASH_W'(hash);
                    key.lpm.res = '{kind: LEAF_PATH, value: 16'(path)};
                  end
                endcase
              end
              KIND_CPU: begin
                case (variant % 3)
                  0: key.lpm.res = '{kind: LEAF_RECEIVE, value: 16'(draw(0))};
                  1: begin
                    key.precedence = {SRC_NONE, SRC_NONE, SRC_ACL};
                    key.acl.hit = 1'b1;
                    key.acl.action = ACL_TO_CPU;
                    key.acl.value = 16'(draw(0));
                  end
                  default: key.precedence = {SRC_NONE, SRC_NONE, SRC_NONE};
                endcase
              end
              default: begin
                case (variant % 3)
                  0: key.kb_dbe = 1'b1;
                  1: key.lpm.dbe = 1'b1;
                  default: begin
                    pick_walk(4, path, hash);
                    key.ecmp_hash = HASH_W'(hash);
                    key.lpm.res = '{kind: LEAF_PATH, value: 16'(path)};
                  end
                endcase
              end
            endcase
            key.rpf_verdict = rpf_verdict_e'(verdict);
            key.rpf_action = 2'(action);
            key.rpf_queue = QUEUE_W'(draw(16));
            key.rpf_case = 1'b1;
            key.rpf_kind = 2'(kind);
            send(key, 70);
          end
        end
      end
    end
    drain();
    for (int verdict = 0; verdict < 4; verdict++) begin
      for (int action = 0; action < 4; action++) begin
        for (int kind = 0; kind < 4; kind++) begin
          if (rpf_case_count[verdict][action][kind] != RPF_CASE_REPEAT) begin
            fail($sformatf("verdict %0d action %0d kind %0d: %0d of %0d results matched",
                           verdict, action, kind, rpf_case_count[verdict][action][kind],
                           RPF_CASE_REPEAT));
          end
        end
      end
    end
  endtask

  // Random keys in bursts and gaps, with the result configuration changing
  task automatic random_traffic(int unsigned keys);
    int unsigned rate;
    int unsigned burst;
    while (keys != 0) begin
      rate  = percent(30) ? 100 : 20 + draw(80);
      burst = 1 + draw(256);
      for (int unsigned count = 0; count < burst && keys != 0; count++) begin
        if (percent(6)) set_result_cfg(random_result_cfg());
        send(random_key(), rate);
        keys--;
      end
    end
  endtask

  // Random traffic under each both-down policy, the map changing meanwhile
  task automatic policy_phases(int unsigned keys);
    for (int policy = 0; policy < 4; policy++) begin
      set_policy(both_down_e'(policy));
      random_traffic(keys);
      drain();
    end
  endtask

  // Every flow of the wide group once, recording the adjacency it gets
  task automatic flows_pass();
    stim_t key;
    flow_adjacency.delete();
    record_flows = 1'b1;
    for (int unsigned flow = 0; flow < WIDE_FLOWS; flow++) begin
      key = quiet_key();
      key.precedence = {SRC_NONE, SRC_NONE, SRC_LPM};
      key.lpm.res = '{kind: LEAF_PATH, value: 16'(0)};
      key.ecmp_hash = HASH_W'(flow);
      tick(key);
    end
    drain();
    record_flows = 1'b0;
    if (flow_adjacency.num() != WIDE_FLOWS) begin
      fail($sformatf("%0d of %0d flows forwarded", flow_adjacency.num(), WIDE_FLOWS));
    end
  endtask

  // Flows on members that stay alive keep them. The others move to alive
  // members, and we count the members and rows they reach.
  task automatic check_moves(int unsigned home[int unsigned], logic [WIDE_MEMBERS-1:0] dead,
                             int unsigned min_members, int unsigned min_rows);
    int unsigned members[int unsigned];
    int unsigned rows[int unsigned];
    int unsigned moved;
    moved = 0;
    foreach (home[flow]) begin
      if (!flow_adjacency.exists(flow)) continue;
      if (!dead[home[flow]]) begin
        if (flow_adjacency[flow] != home[flow]) begin
          fail($sformatf("flow %h moved from live member %0d to %0d", flow, home[flow],
                         flow_adjacency[flow]));
        end
      end else begin
        moved++;
        if (flow_adjacency[flow] >= WIDE_MEMBERS || dead[flow_adjacency[flow]]) begin
          fail($sformatf("flow %h moved to dead member %0d", flow, flow_adjacency[flow]));
        end
        members[flow_adjacency[flow]] = 1;
        rows[flow_adjacency[flow]/MEMBER_SLOTS] = 1;
      end
    end
    $display("%0d flows moved to %0d members in %0d rows", moved, members.num(), rows.num());
    if (moved == 0 || members.num() < min_members || rows.num() < min_rows) begin
      fail($sformatf("moved flows reach %0d members and %0d rows, expected at least %0d and %0d",
                     members.num(), rows.num(), min_members, min_rows));
    end
  endtask

  // Directed: a 64-member group, its row 0 dead, revived, then one member dead
  task automatic frr_moves();
    int unsigned home[int unsigned];
    logic [WIDE_MEMBERS-1:0] dead;
    live_rate = 0;
    fib_tables_wide_group();
    load_live();
    set_policy(BOTH_DROP);
    pulse_reset(2);
    flows_pass();
    home = flow_adjacency;

    dead = '0;
    for (int unsigned member = 0; member < MEMBER_SLOTS; member++) begin
      set_live(member, 1'b0);
      dead[member] = 1'b1;
    end
    flows_pass();
    check_moves(home, dead, 8, 4);

    for (int unsigned member = 0; member < MEMBER_SLOTS; member++) set_live(member, 1'b1);
    flows_pass();
    foreach (home[flow]) begin
      if (flow_adjacency[flow] != home[flow]) begin
        fail($sformatf("flow %h on member %0d after the revival, %0d before", flow,
                       flow_adjacency[flow], home[flow]));
      end
    end

    dead = '0;
    dead[37] = 1'b1;
    set_live(37, 1'b0);
    flows_pass();
    check_moves(home, dead, 2, 1);
  endtask

  function automatic void coverage_report();
    $display("results by status: forward %0d, drop %0d, cpu %0d, error %0d",
             outcome_count[STATUS_FORWARD].sum(), outcome_count[STATUS_DROP].sum(),
             outcome_count[STATUS_CPU].sum(), outcome_count[STATUS_ERROR].sum());
    $display("walk drops: bad path %0d, bad group %0d, bad member %0d",
             outcome_count[STATUS_DROP][RSN_BAD_PATH], outcome_count[STATUS_DROP][RSN_BAD_GROUP],
             outcome_count[STATUS_DROP][RSN_BAD_MEMBER]);
    $display(
        "error punts: decision %0d, path %0d, group %0d, member %0d, pair %0d, adjacency %0d, rpf %0d",
        origin_count[1], origin_count[2], origin_count[3], origin_count[4], origin_count[5],
        origin_count[6], origin_count[ORIGIN_RPF]);
    $display("verdicts: none %0d, pass %0d, fail %0d, error %0d; rpf drop %0d, rpf punt %0d",
             verdict_count[VERDICT_NONE], verdict_count[VERDICT_PASS],
             verdict_count[VERDICT_FAIL], verdict_count[VERDICT_ERROR],
             outcome_count[STATUS_DROP][RSN_RPF_DROP], outcome_count[STATUS_CPU][RSN_RPF_PUNT]);
    $display("sources: default %0d, lpm %0d, exact %0d, acl %0d; round-robin answers %0d",
             source_count[0], source_count[1], source_count[2], source_count[3], round_answers);
    $display("fast reroute: backup %0d, failover %0d, partner row %0d, kept %0d", backup_count,
             failover_count, fib_partner_count(), fib_keep_count());
    $display("both down by policy: %0d, %0d, %0d, %0d; %0d liveness events", down_count[0],
             down_count[1], down_count[2], down_count[3], live_events);
  endfunction

  function automatic void coverage_check();
    int need[16][2] = '{
        '{int'(STATUS_FORWARD), int'(RSN_NONE)},
        '{int'(STATUS_DROP), int'(RSN_DEFAULT)},
        '{int'(STATUS_DROP), int'(RSN_ROUTE_DROP)},
        '{int'(STATUS_DROP), int'(RSN_EM_DROP)},
        '{int'(STATUS_DROP), int'(RSN_ACL_DENY)},
        '{int'(STATUS_DROP), int'(RSN_BAD_PATH)},
        '{int'(STATUS_DROP), int'(RSN_BAD_GROUP)},
        '{int'(STATUS_DROP), int'(RSN_BAD_MEMBER)},
        '{int'(STATUS_CPU), int'(RSN_DEFAULT)},
        '{int'(STATUS_CPU), int'(RSN_RECEIVE)},
        '{int'(STATUS_CPU), int'(RSN_ACL_CPU)},
        '{int'(STATUS_ERROR), int'(RSN_ECC)},
        '{int'(STATUS_DROP), int'(RSN_BOTH_DOWN)},
        '{int'(STATUS_CPU), int'(RSN_BOTH_DOWN)},
        '{int'(STATUS_DROP), int'(RSN_RPF_DROP)},
        '{int'(STATUS_CPU), int'(RSN_RPF_PUNT)}
    };
    for (int index = 0; index < 16; index++) begin
      if (outcome_count[need[index][0]][need[index][1]] < MIN_EACH) begin
        fail($sformatf(
             "status %0d reason %0d seen %0d times",
             need[index][0],
             need[index][1],
             outcome_count[need[index][0]][need[index][1]]
             ));
      end
    end
    for (int origin = 1; origin < ORIGINS; origin++) begin
      if (origin_count[origin] < MIN_EACH) begin
        fail($sformatf("error origin %0d seen %0d times", origin, origin_count[origin]));
      end
    end
    for (int verdict = 0; verdict < 4; verdict++) begin
      if (verdict_count[verdict] < MIN_EACH) begin
        fail($sformatf("verdict %0d seen %0d times", verdict, verdict_count[verdict]));
      end
    end
    for (int source = 0; source < 4; source++) begin
      if (source_count[source] < MIN_EACH) begin
        fail($sformatf("source %0d seen %0d times", source, source_count[source]));
      end
    end
    for (int slot = 0; slot < MEMBER_SLOTS; slot++) begin
      if (slot_count[slot] < MIN_EACH) begin
        fail($sformatf("member slot %0d seen %0d times", slot, slot_count[slot]));
      end
    end
    if (backup_count < MIN_EACH || failover_count < MIN_EACH ||
        fib_partner_count() < MIN_EACH) begin
      fail($sformatf("backup %0d, failover %0d, partner row %0d", backup_count, failover_count,
                     fib_partner_count()));
    end
    if (fib_keep_count() < MIN_EACH) begin
      fail($sformatf("%0d results kept with every candidate dead", fib_keep_count()));
    end
    if (down_count[BOTH_DROP] + down_count[3] < MIN_EACH) begin
      fail($sformatf("both-down drops: %0d and %0d", down_count[BOTH_DROP], down_count[3]));
    end
    if (round_answers < 100) begin
      fail($sformatf("%0d round-robin answers", round_answers));
    end
    if (checked < MIN_RESULTS) begin
      fail($sformatf("%0d results checked, fewer than %0d", checked, MIN_RESULTS));
    end
  endfunction

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    $display("seed %0d", seed);
    fib_seed(seed);

    rst_n = 1'b0;
    cycle = 0;
    checked = 0;
    errors = 0;
    round_answers = 0;
    round_order = 1'b0;
    round_next = 0;
    outcome_count = '{default: '{default: 0}};
    source_count = '{default: 0};
    origin_count = '{default: 0};
    slot_count = '{default: 0};
    down_count = '{default: 0};
    backup_count = 0;
    failover_count = 0;
    live_events = 0;
    live_rate = 0;
    record_flows = 1'b0;
    at_merge = '0;
    for (int stage = 0; stage < LIVE_LAG; stage++) live_line[stage] = '0;
    for (int stage = 0; stage < RPF_LAG; stage++) rpf_line[stage] = '0;
    verdict_count = '{default: 0};
    rpf_case_count = '{default: '{default: '{default: 0}}};
    for (int stage = 0; stage < SOURCE_LINE; stage++) line_q[stage] = '0;
    kb.keys = '0;
    kb.hash = '0;
    src.lpm = '0;
    src.em  = '0;
    src.acl = '0;
    fib_tables_random(1);
    load_live();
    cfg.result_cfg = random_result_cfg();
    cfg.both_down = both_down_e'(draw(3));
    fib_set_policy(32'(cfg.both_down));
    cfg.carve = '0;
    fib_model_reset();

    if ($test$plusargs("frr")) begin
      frr_moves();
      coverage_report();
      if (checked < 4 * WIDE_FLOWS) fail($sformatf("%0d results checked", checked));
    end else begin
      pulse_reset(4);
      walk_outcomes();
      default_modes();
      precedence_lists();
      decision_errors();
      rpf_verdicts();

      // The liveness map changes under the keys from here on
      fib_tables_random(1);
      load_live();
      live_rate = 20;
      random_traffic(10000);
      pulse_reset(2 + draw(4));
      random_traffic(10000);
      drain();
      policy_phases(4000);

      // Reset with keys in flight, then more traffic
      random_traffic(300);
      pulse_reset(1 + draw(4));
      random_traffic(3000);
      drain();

      coverage_report();
      coverage_check();
    end
    $display("%0d results checked, %0d errors", checked, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

// verilator lint_on UNUSEDSIGNAL
