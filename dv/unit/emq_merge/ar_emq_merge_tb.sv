// Unit testbench of the quad answer merge, with two lanes that answer the same reads
module ar_emq_merge_tb;
  import ar_pkg::*;
  import ar_tb_prng_pkg::*;

  localparam int unsigned LEAD_MAX = ar_upd_pkg::QUEUE_DEPTH + 8;
  localparam int unsigned READS = 20_000;
  localparam int unsigned ROUNDS = 3;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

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

  // Every read sent, with each lane's answer and the cycle each lane gave it
  answer_t lane_answer[NUM_LANES][$];
  int unsigned sent;
  int unsigned given[NUM_LANES];
  int unsigned given_at[NUM_LANES][$];
  int unsigned taken;
  int unsigned lead_max_seen;
  int unsigned second_first;

  // Lane behaviour: answer chance and a stall that lasts for a while
  int unsigned answer_percent[NUM_LANES];
  int unsigned stall_left[NUM_LANES];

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

  // Two copies of one read: the same entries, apart from a copy that is uncorrectable
  function automatic void send_read();
    answer_t clean;
    answer_t copy;
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      clean.entry[t] = em_entry_t'({random.next(), random.next(), random.next(), random.next()});
    end
    clean.dbe = '0;
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      copy = clean;
      for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
        if (random.chance(3)) begin
          copy.dbe[t] = 1'b1;
          copy.entry[t] = em_entry_t'({random.next(), random.next(), random.next(), random.next()});
        end
      end
      lane_answer[lane].push_back(copy);
    end
    sent++;
  endfunction

  // Merged answer k must come in the cycle its first copy came, from that copy's lane
  function automatic void check_output();
    int unsigned first_lane;
    int unsigned first_at;
    logic due;
    due = 1'b0;
    first_lane = 0;
    first_at = 0;
    if (taken < given[0] || taken < given[1]) begin
      if (taken < given[0] && (taken >= given[1] || given_at[0][taken] <= given_at[1][taken])) begin
        first_lane = 0;
        first_at   = given_at[0][taken];
      end else begin
        first_lane = 1;
        first_at   = given_at[1][taken];
      end
      due = first_at == cycle;
    end
    if (emq.valid !== due) begin
      fail($sformatf("merged valid %b, want %b for answer %0d", emq.valid, due, taken));
    end else if (due) begin
      checks++;
      if (first_lane == 1) second_first++;
      if (emq.entry !== lane_answer[first_lane][taken].entry ||
          emq.dbe !== lane_answer[first_lane][taken].dbe)
        fail($sformatf("answer %0d differs from lane %0d's copy", taken, first_lane));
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
      // Reads go to both lanes while neither holds more than LEAD_MAX unanswered
      if (sent < READS && sent - given[0] < LEAD_MAX && sent - given[1] < LEAD_MAX && random.chance(
              80
          )) begin
        send_read();
      end

      // Lanes answer in order, each with stalls of its own
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        drive_valid[lane] = 1'b0;
        if (stall_left[lane] > 0) begin
          stall_left[lane]--;
        end else if (random.chance(1)) begin
          stall_left[lane] = random.range(1, random.chance(20) ? 400 : 30);
        end else if (given[lane] < sent && random.chance(answer_percent[lane])) begin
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
    drive_valid = '0;
    drive_answer[0] = '{default: '0};
    drive_answer[1] = '{default: '0};
    start_round();

    for (int unsigned round = 0; round < ROUNDS; round++) begin
      // Reset, from a random lead in the first round
      rst_n = 1'b0;
      repeat (3) @(posedge clk);
      start_round();
      answer_percent[0] = random.range(20, 95);
      answer_percent[1] = random.range(20, 95);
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
    if (failures == 0 && checks >= 2 * READS && second_first > 1000 && lead_max_seen > LEAD_MAX / 2)
      $display("TEST PASSED");
    else if (failures == 0) $display("TEST FAILED");
    $finish;
  end

endmodule
