// Unit testbench of the quad answer merge, with two lanes that answer the same reads and
// damaged copies in one or both lanes
module ar_emq_merge_tb;
  import ar_pkg::*;
  import ar_tb_prng_pkg::*;

  localparam int unsigned LEAD_MAX = ar_upd_pkg::QUEUE_DEPTH + 8;
  localparam int unsigned OPEN_MAX = NUM_EM_TABLES;
  localparam int unsigned READS = 20_000;
  localparam int unsigned ROUNDS = 5;
  localparam int unsigned WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned CASES_MIN = 20;
  localparam int unsigned DIRECTED_CYCLES = 200;

  typedef struct {
    em_entry_t [NUM_EM_TABLES-1:0] entry;
    logic [NUM_EM_TABLES-1:0] dbe;
  } answer_t;

  // How reads are sent: up to OPEN_MAX open at any time, in walk steps that wait for every
  // answer of the step, or by the directed cases
  typedef enum {
    SEND_OPEN,
    SEND_STEPS,
    SEND_DIRECTED
  } send_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  ar_emq_if lane_emq[NUM_LANES] ();
  ar_emq_if emq ();

  ar_emq_merge #(
      .LEAD_MAX(LEAD_MAX),
      .OPEN_MAX(OPEN_MAX)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .lane_emq(lane_emq),
      .emq     (emq)
  );

  always #5 clk = ~clk;

  prng random;
  int unsigned seed;
  int unsigned cycle;
  int unsigned failures;
  int unsigned checks;

  // Every read sent, with each lane's copy and the cycle each lane gave it
  answer_t lane_answer[NUM_LANES][$];
  int unsigned sent;
  int unsigned given[NUM_LANES];
  int unsigned given_at[NUM_LANES][$];
  int unsigned taken;
  int unsigned lead_max_seen;
  int unsigned second_first;

  // Cases of the merge rule met so far
  int unsigned held[NUM_LANES];
  int unsigned held_several;
  int unsigned held_later;
  int unsigned mended;
  int unsigned behind;
  int unsigned behind_mended;
  int unsigned open_full;
  int unsigned both_flagged;
  int unsigned tie_flagged;

  // Lane behaviour: answer chance and a stall that lasts for a while
  send_e send_mode;
  int unsigned damage_percent;
  int unsigned step_left;
  int unsigned answer_percent[NUM_LANES];
  int unsigned stall_left[NUM_LANES];
  int unsigned start_at[NUM_LANES];
  logic close;
  logic level;
  logic answer;

  logic [NUM_LANES-1:0] drive_valid;
  answer_t drive_answer[NUM_LANES];

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    assign lane_emq[lane].valid = drive_valid[lane];
    assign lane_emq[lane].entry = drive_answer[lane].entry;
    assign lane_emq[lane].dbe   = drive_valid[lane] ? drive_answer[lane].dbe : '0;
  end

  function automatic void fail(string message);
    failures++;
    $error("cycle %0d: %s", cycle, message);
    if (failures == 1) $display("TEST FAILED");
  endfunction

  function automatic answer_t clean_answer();
    answer_t clean;
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      clean.entry[t] = em_entry_t'({random.next(), random.next(), random.next(), random.next()});
    end
    clean.dbe = '0;
    return clean;
  endfunction

  // A copy with garbage in the tables of mask, each flagged
  function automatic answer_t spoiled(answer_t copy, logic [NUM_EM_TABLES-1:0] mask);
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      if (mask[t]) begin
        copy.dbe[t]   = 1'b1;
        copy.entry[t] = em_entry_t'({random.next(), random.next(), random.next(), random.next()});
      end
    end
    return copy;
  endfunction

  // The same with count distinct tables, not yet flagged, picked at random
  function automatic answer_t damaged(answer_t copy, int unsigned count);
    logic [NUM_EM_TABLES-1:0] mask;
    int unsigned t;
    mask = '0;
    for (int unsigned done = 0; done < count;) begin
      t = random.range(0, NUM_EM_TABLES - 1);
      if (!copy.dbe[t] && !mask[t]) begin
        mask[t] = 1'b1;
        done++;
      end
    end
    return spoiled(copy, mask);
  endfunction

  function automatic void push_read(answer_t copy0, answer_t copy1);
    lane_answer[0].push_back(copy0);
    lane_answer[1].push_back(copy1);
    sent++;
  endfunction

  // Two copies of one read: the same entries, apart from tables that are uncorrectable in one
  // lane, in several tables of one lane, or in both lanes
  function automatic void send_read();
    answer_t copy[NUM_LANES];
    int unsigned pattern;
    int unsigned lane;
    logic [NUM_EM_TABLES-1:0] shared;
    copy[0] = clean_answer();
    copy[1] = copy[0];
    pattern = random.range(0, 99 * 20 / damage_percent);
    lane = random.range(0, NUM_LANES - 1);
    if (pattern < 8) begin
      copy[lane] = damaged(copy[lane], 1);
    end else if (pattern < 12) begin
      copy[lane] = damaged(copy[lane], random.range(2, NUM_EM_TABLES));
    end else if (pattern < 16) begin
      shared = '0;
      shared[random.range(0, NUM_EM_TABLES-1)] = 1'b1;
      copy[0] = spoiled(copy[0], shared);
      copy[1] = spoiled(copy[1], shared);
      if (random.chance(50)) copy[lane] = damaged(copy[lane], 1);
    end else if (pattern < 20) begin
      copy[0] = damaged(copy[0], random.range(1, 2));
      copy[1] = damaged(copy[1], random.range(1, 2));
    end
    push_read(copy[0], copy[1]);
  endfunction

  // Reference of the merge rule. Every copy counts until its answer has gone on. Answer k goes
  // on in the first cycle after answer k-1 in which a copy of it that is clean in every table
  // has come, or both lanes' copies have. A table is then flagged only when both copies are,
  // and otherwise comes from a clean copy.
  function automatic void check_output();
    logic [NUM_LANES-1:0] arrived;
    logic clean;
    logic due;
    int unsigned first_at;
    int unsigned first_lane;
    int unsigned later;
    answer_t want;
    answer_t copy;
    logic [NUM_EM_TABLES-1:0] either_dbe;

    clean = 1'b0;
    first_at = cycle + 1;
    first_lane = 0;
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      arrived[lane] = given[lane] > taken;
      if (arrived[lane]) begin
        if (lane_answer[lane][taken].dbe == '0) clean = 1'b1;
        if (given_at[lane][taken] < first_at) begin
          first_at   = given_at[lane][taken];
          first_lane = lane;
        end
      end
      if (given[lane] >= taken + OPEN_MAX) open_full++;
    end
    due = clean || arrived == '1;

    if (emq.valid !== due) begin
      fail($sformatf("merged valid %b, want %b for answer %0d", emq.valid, due, taken));
    end else if (due) begin
      want.dbe   = '1;
      want.entry = '0;
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        copy = lane_answer[lane][taken];
        for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
          if (arrived[lane] && !copy.dbe[t]) begin
            want.dbe[t]   = 1'b0;
            want.entry[t] = copy.entry[t];
          end
        end
      end
      if (emq.dbe !== want.dbe) begin
        fail($sformatf("answer %0d flags %b, want %b", taken, emq.dbe, want.dbe));
      end
      for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
        if (!want.dbe[t] && emq.entry[t] !== want.entry[t])
          fail($sformatf("answer %0d table %0d differs from the clean copy", taken, t));
      end

      // Cases met
      either_dbe = lane_answer[0][taken].dbe | lane_answer[1][taken].dbe;
      checks++;
      if (first_lane == 1) second_first++;
      if (first_at < cycle) begin
        if (lane_answer[first_lane][taken].dbe != '0) begin
          held[first_lane]++;
          if ($countones(lane_answer[first_lane][taken].dbe) > 1) held_several++;
          if (want.dbe == '0) mended++;
          later = 0;
          for (int unsigned k = taken + 1; k < given[first_lane]; k++) begin
            if (given_at[first_lane][k] <= cycle) later++;
          end
          if (later > 0) held_later++;
        end else begin
          behind++;
          if (lane_answer[1-first_lane][taken].dbe != '0) behind_mended++;
        end
      end else if (arrived == '1 && either_dbe != '0) begin
        tie_flagged++;
      end
      if (want.dbe != '0) both_flagged++;
      taken++;
    end
    if (!emq.valid && emq.dbe !== '0) fail("dbe set without valid");
  endfunction

  always @(negedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog");
      $finish;
    end
    if (!rst_n) begin
      drive_valid = '0;
    end else begin
      // Reads go to both lanes while no more than OPEN_MAX are open and neither lane holds
      // more than LEAD_MAX unanswered
      if (send_mode == SEND_STEPS && step_left == 0 && sent == taken && sent < READS) begin
        step_left = random.range(1, OPEN_MAX);
      end
      if (send_mode != SEND_DIRECTED && sent < READS && sent - taken < OPEN_MAX &&
          sent - given[0] < LEAD_MAX && sent - given[1] < LEAD_MAX) begin
        if (send_mode == SEND_STEPS && step_left > 0) begin
          send_read();
          step_left--;
        end else if (send_mode == SEND_OPEN && random.chance(80)) begin
          send_read();
        end
      end

      // Lanes answer in order, each with stalls of its own. In a close round the stalls are
      // short and a level lane 1 mostly answers with lane 0, which makes ties. In a directed
      // case each lane answers once per cycle from its own start cycle.
      level = given[0] == given[1];
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        drive_valid[lane] = 1'b0;
        answer = 1'b0;
        if (send_mode == SEND_DIRECTED) begin
          answer = given[lane] < sent && cycle >= start_at[lane];
        end else if (stall_left[lane] > 0) begin
          stall_left[lane]--;
        end else if (random.chance(1)) begin
          stall_left[lane] = close ? random.range(1, 4) :
              random.range(1, random.chance(20) ? 400 : 30);
        end else if (given[lane] < sent) begin
          if (close && lane == 1 && level && random.chance(85)) answer = drive_valid[0];
          else answer = random.chance(answer_percent[lane]);
        end
        if (answer) begin
          drive_valid[lane]  = 1'b1;
          drive_answer[lane] = lane_answer[lane][given[lane]];
          given_at[lane].push_back(cycle);
          given[lane]++;
        end
      end
      if (given[0] > given[1] && given[0] - given[1] > lead_max_seen)
        lead_max_seen = given[0] - given[1];
      if (given[1] > given[0] && given[1] - given[0] > lead_max_seen)
        lead_max_seen = given[1] - given[0];

      // The merged answer settles from the lanes and the kept copies
      #1;
      check_output();
    end
  end

  task automatic start_round();
    lane_answer[0].delete();
    lane_answer[1].delete();
    given_at[0].delete();
    given_at[1].delete();
    given = '{default: 0};
    stall_left = '{default: 0};
    start_at = '{default: 0};
    sent = 0;
    taken = 0;
    step_left = 0;
  endtask

  // Directed: one walk step of OPEN_MAX reads. The leading lane answers every read back to back
  // from cycle 1 of the case, the other lane from cycle late. Each mask gives the flagged tables
  // of every read, the step's first read last. Expected values come from the reference above,
  // and a case also fails when its answers did not all go on.
  task automatic walk_case(string name, int unsigned lead, int unsigned late,
                           logic [OPEN_MAX-1:0][NUM_EM_TABLES-1:0] lead_mask,
                           logic [OPEN_MAX-1:0][NUM_EM_TABLES-1:0] trail_mask);
    answer_t copy[NUM_LANES];
    int unsigned failures_before;
    int unsigned first;
    failures_before = failures;
    first = sent;
    for (int unsigned k = 0; k < OPEN_MAX; k++) begin
      copy[0] = clean_answer();
      copy[1] = copy[0];
      copy[lead] = spoiled(copy[lead], lead_mask[k]);
      copy[1-lead] = spoiled(copy[1-lead], trail_mask[k]);
      lane_answer[0].push_back(copy[0]);
      lane_answer[1].push_back(copy[1]);
    end
    @(posedge clk);
    start_at[lead]   = cycle + 1;
    start_at[1-lead] = cycle + late;
    sent += OPEN_MAX;
    repeat (DIRECTED_CYCLES) @(posedge clk);
    if (taken != first + OPEN_MAX)
      fail($sformatf("%s: %0d of %0d answers went on", name, taken - first, OPEN_MAX));
    $display("emq_merge: directed %s %s", name, failures == failures_before ? "passed" : "failed");
  endtask

  task automatic directed_cases();
    send_mode = SEND_DIRECTED;
    // A flagged first answer from lane 0, lane 0's later answers of the step clean and lane 1's
    // copies of them damaged. Every answer must come out clean.
    walk_case("lane0_lead", 0, 20, {4'b0000, 4'b0000, 4'b0000, 4'b0100}, {
              4'b1000, 4'b0011, 4'b0100, 4'b0000});
    // The same with the lanes swapped
    walk_case("lane1_lead", 1, 20, {4'b0000, 4'b0000, 4'b0000, 4'b0001}, {
              4'b0001, 4'b0010, 4'b1100, 4'b0000});
    // The queue filled to its bound, flagged copies behind the first, one table bad in both
    walk_case("full_lane0", 0, 30, {4'b0010, 4'b1000, 4'b0000, 4'b1001}, {
              4'b0010, 4'b0001, 4'b0110, 4'b0100});
    walk_case("full_lane1", 1, 30, {4'b0001, 4'b0100, 4'b0001, 4'b0110}, {
              4'b0000, 4'b0010, 4'b1000, 4'b0001});
    // The trailing lane arrives while the leader still answers
    walk_case("overlap", 0, 2, {4'b0000, 4'b0001, 4'b0000, 4'b0010}, {
              4'b0100, 4'b0000, 4'b1000, 4'b0000});
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random = new(seed, 32'h6E6D_7172);
    $display("emq_merge: seed %0d, lead bound %0d, %0d open reads", seed, LEAD_MAX, OPEN_MAX);
    cycle = 0;
    failures = 0;
    checks = 0;
    lead_max_seen = 0;
    second_first = 0;
    held = '{default: 0};
    held_several = 0;
    held_later = 0;
    mended = 0;
    behind = 0;
    behind_mended = 0;
    open_full = 0;
    both_flagged = 0;
    tie_flagged = 0;
    drive_valid = '0;
    close = 1'b0;
    send_mode = SEND_OPEN;
    damage_percent = 20;
    drive_answer[0] = '{default: '0};
    drive_answer[1] = '{default: '0};
    start_round();

    for (int unsigned round = 0; round < ROUNDS; round++) begin
      // Reset, from a random state in the first round
      rst_n = 1'b0;
      repeat (3) @(posedge clk);
      start_round();
      close = round == 2;
      send_mode = round == 3 ? SEND_STEPS : SEND_OPEN;
      // Rare damage lets a lane run far ahead before a flagged copy makes the merge wait
      damage_percent = round == 1 ? 1 : 20;
      answer_percent[0] = random.range(close ? 90 : 20, close ? 100 : 95);
      answer_percent[1] = random.range(close ? 90 : 20, close ? 100 : 95);
      @(negedge clk);
      rst_n = 1'b1;

      if (round == 0) begin
        directed_cases();
        send_mode = SEND_OPEN;
      end

      // The last round is cut by a reset in mid-stream
      if (round == ROUNDS - 1) begin
        repeat (random.range(2000, 6000)) @(posedge clk);
      end else begin
        // Late copies are still dropped after the last merged answer
        while (given[0] < READS || given[1] < READS) @(posedge clk);
        repeat (4) @(posedge clk);
        if (taken != READS) fail($sformatf("%0d merged answers for %0d reads", taken, READS));
      end
    end
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    if (emq.valid !== 1'b0) fail("merged answer during reset");

    $display(
        "emq_merge: %0d answers checked, %0d first from lane 1, largest lead %0d, %0d failures",
        checks, second_first, lead_max_seen, failures);
    $display("emq_merge: a flagged first copy waited %0d times in lane 0 and %0d in lane 1",
             held[0], held[1]);
    $display("emq_merge: of those %0d flagged in several tables, %0d with later copies meanwhile",
             held_several, held_later);
    $display("emq_merge: %0d mended from the other copy, %0d flagged in both, %0d flagged ties",
             mended, both_flagged, tie_flagged);
    $display(
        "emq_merge: %0d clean copies queued behind a flagged one, %0d damaged in the other lane",
        behind, behind_mended);
    $display("emq_merge: %0d cycles with %0d copies open in one lane", open_full, OPEN_MAX);
    if (failures == 0 && checks >= (ROUNDS - 1) * READS && second_first > 1000 &&
        lead_max_seen > LEAD_MAX / 2 && held[0] >= CASES_MIN && held[1] >= CASES_MIN &&
        held_several >= CASES_MIN && held_later >= CASES_MIN && mended >= CASES_MIN &&
        behind >= CASES_MIN && behind_mended >= CASES_MIN && open_full >= CASES_MIN &&
        both_flagged >= CASES_MIN && tie_flagged >= CASES_MIN)
      $display("TEST PASSED");
    else if (failures == 0) $display("TEST FAILED");
    $finish;
  end

endmodule
