// Unit testbench of the lane controller with stand-ins for the pipeline and the table memory
module ar_lane_ctrl_tb;
  import ar_pkg::*;

  localparam int unsigned MAX_CYCLES = 1_500_000;
  localparam int unsigned MIN_RESULTS = 20_000;
  localparam int unsigned MIN_WAVES = 300;

  typedef struct {
    lane_slot_t key;
    logic [TAG_W-1:0] tag;
    int unsigned accept_cycle;
    logic [EPOCH_W-1:0] epoch;
  } key_record_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;

  logic key_valid = 1'b0;
  logic key_ready;
  logic [HDR_W-1:0] key_hdr = '0;
  logic [PORT_W-1:0] key_port = '0;
  logic [VRF_W-1:0] key_vrf = '0;
  logic [PROF_W-1:0] key_profile = '0;
  logic [TAG_W-1:0] key_tag = '0;
  logic res_valid;
  logic res_ready = 1'b0;
  result_t res_data;
  logic key_accepted;
  logic result_sent;
  status_e result_status;
  reason_e result_reason;
  logic wave_slot;
  logic default_answer;
  logic error_punt;

  ar_slot_if slot_bus ();
  ar_wave_if wave_bus ();
  ar_res_if result_bus ();

  ar_lane_ctrl #(
      .LANE(0)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .key_valid     (key_valid),
      .key_ready     (key_ready),
      .key_hdr       (key_hdr),
      .key_port      (key_port),
      .key_vrf       (key_vrf),
      .key_profile   (key_profile),
      .key_tag       (key_tag),
      .res_valid     (res_valid),
      .res_ready     (res_ready),
      .res_data      (res_data),
      .slot          (slot_bus),
      .wave          (wave_bus),
      .res_in        (result_bus),
      .key_accepted  (key_accepted),
      .result_sent   (result_sent),
      .result_status (result_status),
      .result_reason (result_reason),
      .wave_slot     (wave_slot),
      .default_answer(default_answer),
      .error_punt    (error_punt)
  );

  always #1 clk = ~clk;

  // Random numbers
  logic [63:0] rng_state;

  function automatic logic [31:0] draw();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int unsigned draw_range(int unsigned low, int unsigned high);
    return low + (draw() % (high - low + 1));
  endfunction

  function automatic logic chance(int unsigned percent);
    return (draw() % 100) < percent;
  endfunction

  // Pipeline payload, a mix of the slot contents
  function automatic result_t payload_of(lane_slot_t key);
    logic [ 63:0] mix;
    logic [191:0] bits;
    mix = 64'h9E37_79B9_7F4A_7C15;
    for (int i = 0; i < HDR_W / 32; i++) begin
      mix = (mix ^ 64'(key.hdr[32*i+:32])) * 64'h0000_0100_0000_01B3;
    end
    mix  = (mix ^ 64'({key.port, key.vrf, key.profile})) * 64'h0000_0100_0000_01B3;
    bits = {mix, mix ^ 64'hA5A5_5A5A_F0F0_0F0F, {mix[31:0], mix[63:32]} * 64'h2545_F491_4F6C_DD1D};
    return result_t'(bits[RESULT_W-1:0]);
  endfunction

  // Pipeline stand-in
  logic [ST_RESULT-1:0] pipe_valid;
  result_t pipe_result[ST_RESULT];

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid <= {pipe_valid[ST_RESULT-2:0], slot_bus.slot.kind == SLOT_KEY};
    end
    pipe_result[0] <= payload_of(slot_bus.slot);
    for (int i = 1; i < ST_RESULT; i++) pipe_result[i] <= pipe_result[i-1];
  end

  assign result_bus.valid = pipe_valid[ST_RESULT-1];
  assign result_bus.res   = pipe_result[ST_RESULT-1];

  // Test controls
  int unsigned key_percent;
  int unsigned burst_percent;
  int unsigned burst_max;
  int unsigned ready_percent;
  int unsigned stall_percent;
  int unsigned stall_max;
  logic waves_on;
  int unsigned wave_gap_max;
  int unsigned wave_adjacent_percent;
  int unsigned wave_size_min;
  int unsigned wave_size_max;
  int unsigned size_plan[$];

  // Table memory stand-in for the wave offer
  logic wave_ready = 1'b0;
  logic [WAVE_CNT_W-1:0] wave_size = '0;
  logic offer_open = 1'b0;
  int unsigned wave_gap;

  assign wave_bus.ready = wave_ready;
  assign wave_bus.size  = wave_size;

  function automatic logic [WAVE_CNT_W-1:0] next_size();
    if (size_plan.size() != 0) return WAVE_CNT_W'(size_plan.pop_front());
    return WAVE_CNT_W'(draw_range(wave_size_min, wave_size_max));
  endfunction

  always @(posedge clk) begin
    if (wave_bus.slot && wave_bus.index == '0) offer_open <= 1'b0;
    if (!rst_n) begin
      wave_ready <= 1'b0;
      offer_open <= 1'b0;
      wave_gap   <= 0;
    end else if (wave_ready && wave_bus.slot && wave_bus.last) begin
      if (waves_on && chance(wave_adjacent_percent)) begin
        wave_size  <= next_size();
        offer_open <= 1'b1;
      end else begin
        wave_ready <= 1'b0;
        wave_gap   <= draw_range(0, wave_gap_max);
      end
    end else if (!wave_ready && waves_on) begin
      if (wave_gap == 0) begin
        wave_ready <= 1'b1;
        offer_open <= 1'b1;
        wave_size  <= next_size();
      end else begin
        wave_gap <= wave_gap - 1;
      end
    end
  end

  // Scoreboard state
  int unsigned cycle;
  int unsigned errors;
  key_record_t waiting[$];
  key_record_t in_flight[$];
  int unsigned retire_due[$];
  logic [EPOCH_W-1:0] epoch_model;
  int unsigned last_take;
  logic any_take;
  logic init_before;
  logic accept_before;
  logic take_before;
  result_t taken_before;
  logic expect_wave;
  int unsigned wave_next_index;
  int unsigned wave_length;
  logic in_reset;

  // Coverage of the directed cases
  int unsigned results_checked;
  int unsigned keys_checked;
  int unsigned waves_checked;
  int unsigned checks;
  logic [MAX_WAVE:1] sizes_seen;
  int unsigned last_wave_end;
  int unsigned adjacent_run;
  int unsigned max_adjacent_run;
  int unsigned blocked_waves;
  int unsigned r1_waves;
  int unsigned credit_limit_cycles;
  int unsigned longest_wait;
  int unsigned longest_hold;
  int unsigned hold_cycles;
  int unsigned resets_with_traffic;
  int unsigned first_cycle_accepts;
  int unsigned init_rise_cycle;

  task automatic fail(input string message);
    errors++;
    if (errors == 1) $display("TEST FAILED");
    if (errors <= 20) $error("cycle %0d: %s", cycle, message);
  endtask

  function automatic result_t expected_result(key_record_t record);
    result_t expected;
    expected = payload_of(record.key);
    expected.tag = record.tag;
    expected.epoch = record.epoch;
    return expected;
  endfunction

  // Key source, consumer and scoreboard, all sampled before the edge
  always @(posedge clk) begin
    logic accept;
    logic take;
    int unsigned present;
    key_record_t record;
    int unsigned outstanding;

    accept = key_valid && key_ready;
    take   = res_valid && res_ready;

    if (!rst_n) begin
      waiting.delete();
      in_flight.delete();
      retire_due.delete();
      epoch_model = '0;
      any_take = 1'b0;
      init_before = 1'b0;
      accept_before = 1'b0;
      take_before = 1'b0;
      expect_wave = 1'b0;
      wave_next_index = 0;
      in_reset = 1'b1;
    end else begin
      outstanding = waiting.size() + in_flight.size();

      // Credits
      checks++;
      if (key_ready !== (!in_reset && init_before && outstanding < RESULT_DEPTH)) begin
        fail($sformatf("key_ready %b with %0d outstanding", key_ready, outstanding));
      end
      if (outstanding == RESULT_DEPTH && key_valid && !key_ready) credit_limit_cycles++;
      if (init_done && !init_before) init_rise_cycle = cycle;
      if (accept && init_rise_cycle + 1 == cycle) first_cycle_accepts++;

      // Events of the previous cycle
      checks++;
      if (key_accepted !== accept_before || result_sent !== take_before ||
          default_answer !== (take_before && taken_before.source == SRC_NONE &&
                             taken_before.status != STATUS_ERROR) ||
          error_punt !== (take_before && taken_before.status == STATUS_ERROR) ||
          (take_before && (result_status !== taken_before.status ||
                           result_reason !== taken_before.reason)) ||
          wave_slot !== (slot_bus.slot.kind == SLOT_WAVE)) begin
        fail("counter event mismatch");
      end

      // Slot issue
      checks++;
      if (expect_wave && !(wave_bus.slot && wave_bus.index == '0)) begin
        fail("admissible wave was not started");
      end
      case (slot_bus.slot.kind)
        SLOT_KEY: begin
          if (waiting.size() == 0) begin
            fail("key slot with no waiting key");
          end else begin
            record = waiting.pop_front();
            if (slot_bus.slot.hdr !== record.key.hdr || slot_bus.slot.port !== record.key.port ||
                slot_bus.slot.vrf !== record.key.vrf ||
                slot_bus.slot.profile !== record.key.profile) begin
              fail("issued key differs from the oldest accepted key");
            end
            if (cycle - record.accept_cycle - 1 > SLACK_B) begin
              fail($sformatf("key waited %0d cycles", cycle - record.accept_cycle - 1));
            end
            if (cycle - record.accept_cycle - 1 > longest_wait) begin
              longest_wait = cycle - record.accept_cycle - 1;
            end
            record.epoch = epoch_model;
            in_flight.push_back(record);
            keys_checked++;
          end
          if (wave_bus.slot) fail("wave.slot in a key slot");
        end
        SLOT_WAVE: begin
          if (!wave_bus.slot) fail("wave slot without wave.slot");
          if (wave_bus.index == '0) begin
            if (wave_next_index != 0) fail("wave restarted inside a wave");
            if (!offer_open) fail("wave started without an open offer");
            wave_length = 32'(wave_size);
            if (waiting.size() != 0 &&
                cycle + wave_length - waiting[0].accept_cycle - 1 > SLACK_B) begin
              fail("wave admitted past the oldest key's slack");
            end
            if (waiting.size() != 0 && wave_length == 1) r1_waves++;
            if (cycle == last_wave_end + 2) begin
              adjacent_run++;
            end else begin
              adjacent_run = 1;
            end
            if (adjacent_run > max_adjacent_run) max_adjacent_run = adjacent_run;
            sizes_seen[wave_length] = 1'b1;
          end
          if (32'(wave_bus.index) != wave_next_index) fail("wave index out of sequence");
          if (wave_bus.last !== (wave_next_index + 1 == wave_length)) fail("wave.last misplaced");
          if (wave_bus.last) begin
            wave_next_index = 0;
            epoch_model++;
            retire_due.push_back(cycle + ST_LAST_READ + 1);
            last_wave_end = cycle;
            waves_checked++;
          end else begin
            wave_next_index++;
          end
        end
        default: begin
          if (waiting.size() != 0) fail("idle slot while a key waits");
          if (wave_bus.slot) fail("wave.slot in an idle slot");
        end
      endcase
      if (slot_bus.slot.kind != SLOT_WAVE && wave_next_index != 0) fail("wave cut short");

      // Epoch and retire
      checks++;
      if (wave_bus.epoch !== epoch_model) fail("wave.epoch differs from the wave count");
      if (retire_due.size() != 0 && retire_due[0] == cycle) begin
        void'(retire_due.pop_front());
        if (!wave_bus.retire) fail("missing retire");
      end else if (wave_bus.retire) begin
        fail("unexpected retire");
      end

      // Results
      checks++;
      if (in_flight.size() != 0) begin
        present = in_flight[0].accept_cycle + LATENCY_L;
        if (any_take && last_take + 1 > present) present = last_take + 1;
        if (res_valid !== (cycle >= present)) begin
          fail($sformatf("res_valid %b, result due from cycle %0d", res_valid, present));
        end
        if (res_valid && res_data !== expected_result(in_flight[0])) begin
          fail($sformatf("result of tag %h differs from the model", in_flight[0].tag));
        end
        if (res_valid && !res_ready) begin
          hold_cycles++;
          if (hold_cycles > longest_hold) longest_hold = hold_cycles;
        end
        if (take) begin
          void'(in_flight.pop_front());
          last_take = cycle;
          any_take = 1'b1;
          hold_cycles = 0;
          results_checked++;
        end
      end else if (res_valid) begin
        fail("result with no key in flight");
      end
      if (waiting.size() != 0 && cycle >= waiting[0].accept_cycle + LATENCY_L) begin
        fail("result due for a key never issued");
      end

      // Wave admission for the next slot, against keys accepted before this cycle
      expect_wave = 1'b0;
      if (wave_ready && !wave_bus.slot) begin
        if (waiting.size() == 0 || cycle - waiting[0].accept_cycle + 32'(wave_size) <= SLACK_B) begin
          expect_wave = 1'b1;
        end else begin
          blocked_waves++;
        end
      end

      // Acceptance
      if (accept) begin
        record.key = '{
            kind: SLOT_KEY,
            hdr: key_hdr,
            port: key_port,
            vrf: key_vrf,
            profile: key_profile
        };
        record.tag = key_tag;
        record.accept_cycle = cycle;
        record.epoch = '0;
        waiting.push_back(record);
      end

      init_before = init_done;
      accept_before = accept;
      take_before = take;
      taken_before = res_data;
      in_reset = 1'b0;
    end
    cycle++;
  end

  // Key source and result consumer
  int unsigned burst_left;
  int unsigned stall_left;

  always @(posedge clk) begin
    if (!rst_n || (key_valid && key_ready) || !key_valid) begin
      key_valid <= 1'b0;
      if (burst_left != 0) begin
        burst_left--;
        key_valid <= 1'b1;
      end else if (chance(burst_percent)) begin
        burst_left = draw_range(1, burst_max);
        key_valid <= 1'b1;
      end else begin
        key_valid <= chance(key_percent);
      end
      for (int i = 0; i < HDR_W / 32; i++) key_hdr[32*i+:32] <= draw();
      key_port <= PORT_W'(draw());
      key_vrf <= VRF_W'(draw());
      key_profile <= PROF_W'(draw());
      key_tag <= TAG_W'(draw());
    end

    if (stall_left != 0) begin
      stall_left--;
      res_ready <= 1'b0;
    end else if (chance(stall_percent)) begin
      stall_left = draw_range(1, stall_max);
      res_ready <= 1'b0;
    end else begin
      res_ready <= chance(ready_percent);
    end
  end

  // Phases
  task automatic traffic(input int unsigned key_p, input int unsigned burst_p,
                         input int unsigned ready_p);
    key_percent   = key_p;
    burst_percent = burst_p;
    ready_percent = ready_p;
  endtask

  task automatic waves(input logic enable, input int unsigned size_min, input int unsigned size_max,
                       input int unsigned gap_max, input int unsigned adjacent_p);
    waves_on = enable;
    wave_size_min = size_min;
    wave_size_max = size_max;
    wave_gap_max = gap_max;
    wave_adjacent_percent = adjacent_p;
  endtask

  task automatic run(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic reset_block(input int unsigned reset_cycles, input int unsigned init_cycles);
    if (waiting.size() + in_flight.size() != 0) resets_with_traffic++;
    rst_n <= 1'b0;
    init_done <= 1'b0;
    run(reset_cycles);
    rst_n <= 1'b1;
    run(init_cycles);
    init_done <= 1'b1;
    // Offer a key so it meets the first cycle of key_ready
    burst_left = 4;
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      rng_state = {32'h1234_5678, seed} ^ 64'h5DEE_CE66_D1CE_4E5B;
    end else begin
      rng_state = {$urandom, $urandom} | 64'd1;
    end
    cycle = 0;
    errors = 0;
    checks = 0;
    results_checked = 0;
    keys_checked = 0;
    waves_checked = 0;
    sizes_seen = '0;
    last_wave_end = 0;
    adjacent_run = 0;
    max_adjacent_run = 0;
    blocked_waves = 0;
    r1_waves = 0;
    credit_limit_cycles = 0;
    longest_wait = 0;
    longest_hold = 0;
    hold_cycles = 0;
    resets_with_traffic = 0;
    first_cycle_accepts = 0;
    init_rise_cycle = 0;
    burst_left = 0;
    stall_left = 0;
    stall_percent = 0;
    stall_max = 1;
    burst_max = 256;
    traffic(0, 0, 100);
    waves(1'b0, 1, 1, 0, 0);

    reset_block(5, draw_range(3, 40));

    // Every wave size against a sparse stream, then a bursty one
    traffic(10, 0, 100);
    for (int size = 1; size <= MAX_WAVE; size++) size_plan.push_back(size);
    waves(1'b1, 1, MAX_WAVE, 30, 0);
    run(2000);
    traffic(20, 2, 100);
    for (int size = MAX_WAVE; size >= 1; size--) size_plan.push_back(size);
    run(4000);

    // Two and three adjacent waves on a sparse stream
    traffic(5, 0, 100);
    waves(1'b1, 1, MAX_WAVE, 40, 60);
    run(8000);
    waves(1'b1, 8, MAX_WAVE, 40, 70);
    run(6000);

    // Back-to-back one-write commits under bursts
    traffic(0, 3, 100);
    burst_max = 256;
    waves(1'b1, 1, 1, 0, 100);
    run(6000);
    traffic(100, 0, 100);
    run(3000);

    // Credits at their limit and long backpressure
    waves(1'b1, 1, MAX_WAVE, 100, 20);
    traffic(100, 0, 0);
    stall_percent = 0;
    run(5000);
    traffic(60, 1, 50);
    run(3000);
    stall_percent = 1;
    stall_max = 3000;
    traffic(50, 1, 90);
    run(12000);
    stall_percent = 0;

    // Random mix with resets in mid-traffic
    for (int round = 0; round < 12; round++) begin
      traffic(draw_range(5, 100), draw_range(0, 3), draw_range(30, 100));
      waves(1'b1, 1, MAX_WAVE, draw_range(0, 60), draw_range(0, 80));
      stall_percent = (round % 3 == 0) ? 1 : 0;
      stall_max = 2000;
      run(draw_range(3000, 9000));
      if (round % 4 == 3) reset_block(draw_range(1, 10), draw_range(1, 60));
    end

    traffic(0, 0, 100);
    stall_percent = 0;
    waves(1'b0, 1, 1, 0, 0);
    run(300);
    finish_test();
  end

  task automatic finish_test();
    logic passed;
    passed = (errors == 0);
    if (results_checked < MIN_RESULTS) begin
      $error("only %0d results checked", results_checked);
      passed = 1'b0;
    end
    if (waves_checked < MIN_WAVES) begin
      $error("only %0d waves checked", waves_checked);
      passed = 1'b0;
    end
    if (sizes_seen != '1) begin
      $error("wave sizes not all seen: %b", sizes_seen);
      passed = 1'b0;
    end
    if (max_adjacent_run < 3) begin
      $error("no run of three adjacent waves");
      passed = 1'b0;
    end
    if (r1_waves < 50 || blocked_waves == 0) begin
      $error("one-write waves under load not exercised (%0d, %0d blocked)", r1_waves,
             blocked_waves);
      passed = 1'b0;
    end
    if (credit_limit_cycles < 1000) begin
      $error("credit limit held only %0d cycles", credit_limit_cycles);
      passed = 1'b0;
    end
    if (longest_hold < 1000) begin
      $error("longest backpressure only %0d cycles", longest_hold);
      passed = 1'b0;
    end
    if (resets_with_traffic < 2 || first_cycle_accepts < 3) begin
      $error("reset cases not exercised (%0d, %0d)", resets_with_traffic, first_cycle_accepts);
      passed = 1'b0;
    end
    if (waiting.size() + in_flight.size() != 0) begin
      $error("%0d keys never answered", waiting.size() + in_flight.size());
      passed = 1'b0;
    end
    $display("lane_ctrl: %0d checks, %0d keys, %0d results, %0d waves, longest wait %0d", checks,
             keys_checked, results_checked, waves_checked, longest_wait);
    $display("lane_ctrl: adjacent run %0d, one-write waves with keys waiting %0d, blocked %0d",
             max_adjacent_run, r1_waves, blocked_waves);
    $display("lane_ctrl: credit limit %0d cycles, longest hold %0d, resets with traffic %0d",
             credit_limit_cycles, longest_hold, resets_with_traffic);
    if (passed) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  endtask

  // Watchdog
  always @(posedge clk) begin
    if (cycle > MAX_CYCLES) begin
      $error("watchdog: no end after %0d cycles", MAX_CYCLES);
      $display("TEST FAILED");
      $finish;
    end
  end

endmodule
