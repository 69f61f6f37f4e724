// Unit testbench of the liveness map and the failover log, against a
// cycle-level model of the specification kept here
module ar_live_tb;
  import ar_pkg::*;

  localparam int unsigned WORD_W = 32;
  localparam int unsigned WORDS = NUM_LIVE / WORD_W;
  localparam int unsigned HOT_BITS = 16;
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  logic clk;
  logic rst_n;
  logic init_done;
  logic live_valid;
  logic live_ready;
  logic [LIVE_W-1:0] live_index;
  logic live_state;
  logic [NUM_LANES-1:0][LIVE_READS-1:0][LIVE_W-1:0] read_index;
  logic [NUM_LANES-1:0][LIVE_READS-1:0] read_up;

  ar_fo_if fo ();

  // Model state
  logic [NUM_LIVE-1:0] map_now;
  logic [NUM_LIVE-1:0] map_visible;
  fo_entry_t log_q[$];
  int unsigned overflow;
  int unsigned stamp;
  logic push_pending;
  fo_entry_t push_entry;
  logic ready_model;

  // Software copy rebuilt from map words and log entries
  logic [NUM_LIVE-1:0] soft_map;
  fo_entry_t soft_log[$];
  logic collect;
  logic reading;

  int unsigned cycle;
  int unsigned errors;
  int unsigned changes;
  int unsigned repeats;
  int unsigned back_to_back;
  int unsigned lost;
  int unsigned popped;
  int unsigned clear_drops;
  int unsigned live_rate;
  int unsigned pop_rate;
  logic [LIVE_W-1:0] last_index;
  logic last_accept;

  ar_live_map u_live (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_done (init_done),
      .live_valid(live_valid),
      .live_ready(live_ready),
      .live_index(live_index),
      .live_state(live_state),
      .read_index(read_index),
      .read_up   (read_up),
      .fo        (fo)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic void fail(string message);
    errors++;
    $display("TEST FAILED: %s", message);
    $error("%s", message);
  endfunction

  function automatic logic percent(int unsigned value);
    return ($urandom % 100) < value;
  endfunction

  // Outputs in the cycle that just ended, undefined before the first edge
  // that samples the reset
  function automatic void check_outputs();
    if (cycle == 0) return;
    if (live_ready !== ready_model) fail($sformatf("cycle %0d: live_ready %b", cycle, live_ready));
    if (!rst_n) return;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int read = 0; read < LIVE_READS; read++) begin
        if (read_up[lane][read] !== map_visible[read_index[lane][read]]) begin
          fail($sformatf("cycle %0d: lane %0d read %0d of bit %0d gives %b", cycle, lane, read,
                         read_index[lane][read], read_up[lane][read]));
        end
      end
    end
    if (fo.live_word !== map_visible[fo.live_word_index*WORD_W+:WORD_W]) begin
      fail($sformatf("cycle %0d: map word %0d is %h", cycle, fo.live_word_index, fo.live_word));
    end
    if (fo.count !== 7'(log_q.size()) || fo.valid !== (log_q.size() != 0)) begin
      fail($sformatf("cycle %0d: log count %0d valid %b, expected %0d", cycle, fo.count, fo.valid,
                     log_q.size()));
    end else if (fo.valid && fo.entry !== log_q[0]) begin
      fail($sformatf("cycle %0d: log head %h, expected %h", cycle, fo.entry, log_q[0]));
    end
    if (fo.overflow !== 16'(overflow)) begin
      fail($sformatf("cycle %0d: overflow %0d, expected %0d", cycle, fo.overflow, overflow));
    end
  endfunction

  // The clock edge, as the specification describes it
  function automatic void update_model();
    logic accept;
    logic full;
    int unsigned held;
    accept = rst_n && live_valid && ready_model;
    if (!rst_n) begin
      map_now = '0;
      map_visible = '0;
      log_q.delete();
      overflow = 0;
      stamp = 0;
      push_pending = 1'b0;
      ready_model = 1'b0;
      return;
    end

    if (collect && fo.valid && fo.pop && !fo.clear) soft_log.push_back(fo.entry);
    if (reading) soft_map[fo.live_word_index*WORD_W+:WORD_W] = fo.live_word;

    held = log_q.size();
    full = held == FO_DEPTH;
    if (fo.clear) begin
      if (push_pending) clear_drops++;
      log_q.delete();
      overflow = 0;
    end else begin
      if (push_pending && !full) log_q.push_back(push_entry);
      if (push_pending && full) begin
        lost++;
        if (overflow < 65535) overflow++;
      end
      if (fo.pop && held != 0) begin
        void'(log_q.pop_front());
        popped++;
      end
    end

    push_pending = accept && map_now[live_index] != live_state;
    push_entry = '{stamp: FO_STAMP_W'(stamp), state: live_state, index: live_index};
    if (accept) begin
      if (push_pending) changes++;
      else repeats++;
      if (last_accept && last_index == live_index) back_to_back++;
    end
    last_accept = accept;
    last_index = live_index;

    map_visible = map_now;
    if (accept) map_now[live_index] = live_state;
    stamp++;
    ready_model = init_done;
  endfunction

  task automatic tick();
    @(posedge clk);
    check_outputs();
    update_model();
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog");
      $finish;
    end

    live_valid <= percent(live_rate);
    live_index <= percent(80) ? LIVE_W'($urandom % HOT_BITS) : LIVE_W'($urandom);
    live_state <= percent(50);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int read = 0; read < LIVE_READS; read++) begin
        read_index[lane][read] <= percent(50) ? LIVE_W'($urandom % HOT_BITS) : LIVE_W'($urandom);
      end
    end
    fo.pop <= percent(pop_rate);
    fo.clear <= 1'b0;
    if (!reading) fo.live_word_index <= 7'($urandom);
  endtask

  task automatic run(int unsigned cycles);
    repeat (cycles) tick();
  endtask

  task automatic pulse_reset(int unsigned cycles);
    rst_n <= 1'b0;
    init_done <= 1'b0;
    run(cycles);
    rst_n <= 1'b1;
    run(3);
    init_done <= 1'b1;
  endtask

  task automatic clear_log();
    @(negedge clk);
    fo.clear <= 1'b1;
    tick();
  endtask

  // Fill the log past its depth, then rebuild the map as software would:
  // clear, read every word while events go on, and apply the log in order.
  task automatic resync();
    live_rate = 90;
    pop_rate = 0;
    run(400);
    if (overflow == 0) fail("the log never overflowed");

    live_rate = 30;
    pop_rate = 100;
    soft_map = '0;
    soft_log.delete();
    clear_log();
    collect = 1'b1;
    reading = 1'b1;
    for (int word = 0; word < WORDS; word++) begin
      fo.live_word_index <= 7'(word);
      tick();
    end
    reading = 1'b0;
    live_rate = 0;
    run(FO_DEPTH + 8);
    collect = 1'b0;
    run(4);
    if (overflow != 0) fail("entries lost while rebuilding");
    foreach (soft_log[index]) soft_map[soft_log[index].index] = soft_log[index].state;
    $display("rebuilt the map from %0d words and %0d log entries", WORDS, soft_log.size());
    if (soft_map !== map_now) fail("the rebuilt map differs from the map");
  endtask

  initial begin
    rst_n = 1'b0;
    init_done = 1'b0;
    live_valid = 1'b0;
    live_index = '0;
    live_state = 1'b0;
    read_index = '0;
    fo.pop = 1'b0;
    fo.clear = 1'b0;
    fo.live_word_index = '0;
    cycle = 0;
    errors = 0;
    changes = 0;
    repeats = 0;
    back_to_back = 0;
    lost = 0;
    popped = 0;
    clear_drops = 0;
    collect = 1'b0;
    reading = 1'b0;
    soft_map = '0;
    last_accept = 1'b0;
    last_index = '0;
    ready_model = 1'b0;
    map_now = '0;
    map_visible = '0;
    overflow = 0;
    stamp = 0;
    push_pending = 1'b0;

    // An event in every cycle while the lanes read
    live_rate = 100;
    pop_rate = 60;
    pulse_reset(4);
    run(5000);

    // Bursts and gaps with clears
    for (int round = 0; round < 40; round++) begin
      live_rate = $urandom % 100;
      pop_rate = $urandom % 100;
      run(200 + $urandom % 400);
      if (percent(50)) clear_log();
    end

    resync();
    lost = 0;

    // Reset with events in flight, then another fill and rebuild
    live_rate = 100;
    run(50);
    pulse_reset(1 + $urandom % 4);
    resync();

    $display("changes %0d, repeats %0d, back to back %0d, popped %0d, clear drops %0d",
             changes, repeats, back_to_back, popped, clear_drops);
    if (changes < 1000 || repeats < 1000 || back_to_back < 100 || popped < 1000 ||
        clear_drops == 0) begin
      fail("coverage");
    end
    $display("%0d cycles, %0d errors", cycle, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
