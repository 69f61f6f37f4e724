// Unit testbench of the quad answer merge, with two lanes that answer the same reads and
// damaged copies in one or both lanes
module ar_emq_merge_tb;
  import ar_pkg::*;
  import ar_tb_prng_pkg::*;

  localparam int unsigned LEAD_MAX = ar_upd_pkg::QUEUE_DEPTH + 8;
  localparam int unsigned READS = 20_000;
  localparam int unsigned ROUNDS = 4;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned CASES_MIN = 20;

  typedef struct {
    em_entry_t [NUM_EM_TABLES-1:0] entry;
    logic [NUM_EM_TABLES-1:0] dbe;
  } answer_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  ar_emq_if lane_emq[NUM_LANES] ();
  ar_emq_if emq ();

  ar_emq_merge #(
      .LEAD_MAX(LEAD_MAX)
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
  int unsigned taken_at;
  int unsigned lead_max_seen;
  int unsigned second_first;

  // Cases of the merge rule met so far
  int unsigned waited[NUM_LANES];
  int unsigned waited_several;
  int unsigned waited_later;
  int unsigned mended;
  int unsigned both_flagged;
  int unsigned tie_flagged;
  int unsigned alone_flagged;

  // Lane behaviour: answer chance and a stall that lasts for a while
  int unsigned answer_percent[NUM_LANES];
  int unsigned stall_left[NUM_LANES];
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

  // A copy with garbage in count distinct tables, each flagged
  function automatic answer_t damaged(answer_t copy, int unsigned count);
    int unsigned t;
    for (int unsigned done = 0; done < count;) begin
      t = random.range(0, NUM_EM_TABLES - 1);
      if (!copy.dbe[t]) begin
        copy.dbe[t]   = 1'b1;
        copy.entry[t] = em_entry_t'({random.next(), random.next(), random.next(), random.next()});
        done++;
      end
    end
    return copy;
  endfunction

  // Two copies of one read: the same entries, apart from tables that are uncorrectable in one
  // lane, in several tables of one lane, or in both lanes
  function automatic void send_read();
    answer_t clean;
    answer_t copy[NUM_LANES];
    int unsigned pattern;
    int unsigned lane;
    int unsigned shared_table;
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      clean.entry[t] = em_entry_t'({random.next(), random.next(), random.next(), random.next()});
    end
    clean.dbe = '0;
    copy[0] = clean;
    copy[1] = clean;
    pattern = random.range(0, 99);
    lane = random.range(0, NUM_LANES - 1);
    if (pattern < 8) begin
      copy[lane] = damaged(copy[lane], 1);
    end else if (pattern < 12) begin
      copy[lane] = damaged(copy[lane], random.range(2, NUM_EM_TABLES));
    end else if (pattern < 16) begin
      shared_table = random.range(0, NUM_EM_TABLES - 1);
      for (int unsigned copy_lane = 0; copy_lane < NUM_LANES; copy_lane++) begin
        copy[copy_lane].dbe[shared_table] = 1'b1;
        copy[copy_lane].entry[shared_table] = em_entry_t'({
          random.next(), random.next(), random.next(), random.next()
        });
      end
      if (random.chance(50)) copy[lane] = damaged(copy[lane], 1);
    end else if (pattern < 20) begin
      copy[0] = damaged(copy[0], random.range(1, 2));
      copy[1] = damaged(copy[1], random.range(1, 2));
    end
    lane_answer[0].push_back(copy[0]);
    lane_answer[1].push_back(copy[1]);
    sent++;
  endfunction

  // Reference of the merge rule. A copy of answer k counts when it comes after answer k-1 has
  // gone on, because an earlier one was dropped. Answer k goes on in the first cycle in which a
  // copy that counts is clean in every table, or both lanes' copies have come. A table is then
  // flagged only when every copy that counts is, and otherwise comes from a clean copy.
  function automatic void check_output();
    logic [NUM_LANES-1:0] arrived;
    logic [NUM_LANES-1:0] counts;
    logic clean;
    logic due;
    int unsigned first_at;
    int unsigned first_lane;
    int unsigned later;
    answer_t want;
    answer_t copy;

    clean = 1'b0;
    first_at = cycle + 1;
    first_lane = 0;
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      arrived[lane] = given[lane] > taken;
      counts[lane]  = arrived[lane] && given_at[lane][taken] > taken_at;
      if (counts[lane]) begin
        if (lane_answer[lane][taken].dbe == '0) clean = 1'b1;
        if (given_at[lane][taken] < first_at) begin
          first_at   = given_at[lane][taken];
          first_lane = lane;
        end
      end
    end
    due = counts != '0 && (clean || arrived == '1);
    if (arrived == '1 && counts == '0)
      fail($sformatf("reference: no copy of answer %0d counts", taken));

    if (emq.valid !== due) begin
      fail($sformatf("merged valid %b, want %b for answer %0d", emq.valid, due, taken));
    end else if (due) begin
      want.dbe   = '1;
      want.entry = '0;
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        copy = lane_answer[lane][taken];
        for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
          if (counts[lane] && !copy.dbe[t]) begin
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
      checks++;
      if (counts == 2'b10 || (counts == '1 && given_at[1][taken] < given_at[0][taken]))
        second_first++;
      if (first_at < cycle) begin
        waited[first_lane]++;
        if ($countones(lane_answer[first_lane][taken].dbe) > 1) waited_several++;
        if (want.dbe == '0) mended++;
        later = 0;
        for (int unsigned k = taken + 1; k < given[first_lane]; k++) begin
          if (given_at[first_lane][k] <= cycle) later++;
        end
        if (later > 0) waited_later++;
      end else if (counts == '1 && (lane_answer[0][taken].dbe | lane_answer[1][taken].dbe) != '0) begin
        tie_flagged++;
      end
      if (counts == '1 && want.dbe != '0) both_flagged++;
      if (counts != '1 && want.dbe != '0) alone_flagged++;
      taken++;
      taken_at = cycle;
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
      // Reads go to both lanes while neither holds more than LEAD_MAX unanswered
      if (sent < READS && sent - given[0] < LEAD_MAX && sent - given[1] < LEAD_MAX && random.chance(
              80
          )) begin
        send_read();
      end

      // Lanes answer in order, each with stalls of its own. In a close round the stalls are
      // short and a level lane 1 mostly answers with lane 0, which makes ties.
      level = given[0] == given[1];
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        drive_valid[lane] = 1'b0;
        if (stall_left[lane] > 0) begin
          stall_left[lane]--;
        end else if (random.chance(1)) begin
          stall_left[lane] = close ? random.range(1, 4) :
              random.range(1, random.chance(20) ? 400 : 30);
        end else if (given[lane] < sent) begin
          if (close && lane == 1 && level && random.chance(85)) answer = drive_valid[0];
          else answer = random.chance(answer_percent[lane]);
          if (answer) begin
            drive_valid[lane]  = 1'b1;
            drive_answer[lane] = lane_answer[lane][given[lane]];
            given_at[lane].push_back(cycle);
            given[lane]++;
          end
        end
      end
      if (given[0] > given[1] && given[0] - given[1] > lead_max_seen)
        lead_max_seen = given[0] - given[1];
      if (given[1] > given[0] && given[1] - given[0] > lead_max_seen)
        lead_max_seen = given[1] - given[0];

      // The merged answer settles from the lanes and the lead register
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
    sent = 0;
    taken = 0;
    taken_at = 0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random = new(seed, 32'h6E6D_7172);
    $display("emq_merge: seed %0d, lead bound %0d", seed, LEAD_MAX);
    cycle = 0;
    failures = 0;
    checks = 0;
    lead_max_seen = 0;
    second_first = 0;
    waited = '{default: 0};
    waited_several = 0;
    waited_later = 0;
    mended = 0;
    both_flagged = 0;
    tie_flagged = 0;
    alone_flagged = 0;
    drive_valid = '0;
    close = 1'b0;
    drive_answer[0] = '{default: '0};
    drive_answer[1] = '{default: '0};
    start_round();

    for (int unsigned round = 0; round < ROUNDS; round++) begin
      // Reset, from a random lead in the first round
      rst_n = 1'b0;
      repeat (3) @(posedge clk);
      start_round();
      close = round == 1;
      answer_percent[0] = random.range(close ? 90 : 20, close ? 100 : 95);
      answer_percent[1] = random.range(close ? 90 : 20, close ? 100 : 95);
      @(negedge clk);
      rst_n = 1'b1;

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
             waited[0], waited[1]);
    $display("emq_merge: of those %0d flagged in several tables, %0d with later copies meanwhile",
             waited_several, waited_later);
    $display("emq_merge: %0d mended from the other copy, %0d flagged in both, %0d flagged ties",
             mended, both_flagged, tie_flagged);
    $display("emq_merge: %0d flagged from one copy after the other copy was dropped",
             alone_flagged);
    if (failures == 0 && checks >= (ROUNDS - 1) * READS && second_first > 1000 &&
        lead_max_seen > LEAD_MAX / 2 && waited[0] >= CASES_MIN && waited[1] >= CASES_MIN &&
        waited_several >= CASES_MIN && waited_later >= CASES_MIN && mended >= CASES_MIN &&
        both_flagged >= CASES_MIN && tie_flagged >= CASES_MIN && alone_flagged >= CASES_MIN)
      $display("TEST PASSED");
    else if (failures == 0) $display("TEST FAILED");
    $finish;
  end

endmodule
