// Unit test of the update and table error registers, up to and past saturation
module ar_csr_errors_tb;
  import ar_pkg::*;

  localparam longint unsigned COUNT_MAX = 64'hFFFF_FFFF;
  localparam int unsigned LOST_MAX = 16'hFFFF;
  localparam int unsigned LANE_MOST = 51;
  localparam int unsigned SETTLE_CYCLES = 6;
  localparam int unsigned MIN_CHECKS = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic clear_go = 1'b0;
  logic log_clear = 1'b0;
  logic upd_error = 1'b0;
  logic [3:0] upd_error_code = '0;
  logic [63:0] upd_error_hdr = '0;
  logic [NUM_LANES-1:0][ECC_COUNT_W-1:0] ecc_sbe = '0;
  logic [NUM_LANES-1:0][ECC_COUNT_W-1:0] ecc_dbe = '0;
  logic [NUM_LANES-1:0][TABLE_W-1:0] ecc_table = '0;
  logic [NUM_LANES-1:0][ADDR_W-1:0] ecc_addr = '0;

  logic [31:0] upd_err_count;
  logic [3:0] upd_err_code;
  logic [63:0] upd_err_hdr;
  logic [31:0] sbe_count;
  logic [31:0] dbe_count;
  logic [31:0] log_value;
  logic [15:0] lost_count;

  ar_csr_errors u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear_go      (clear_go),
      .log_clear     (log_clear),
      .upd_error     (upd_error),
      .upd_error_code(upd_error_code),
      .upd_error_hdr (msg_hdr_t'(upd_error_hdr)),
      .ecc_sbe       (ecc_sbe),
      .ecc_dbe       (ecc_dbe),
      .ecc_table     (ecc_table),
      .ecc_addr      (ecc_addr),
      .upd_err_count (upd_err_count),
      .upd_err_code  (upd_err_code),
      .upd_err_hdr   (upd_err_hdr),
      .sbe_count     (sbe_count),
      .dbe_count     (dbe_count),
      .log_value     (log_value),
      .lost_count    (lost_count)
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

  function automatic int unsigned draw_range(input int unsigned low, input int unsigned high);
    return low + (draw() % (high - low + 1));
  endfunction

  // Register model, from the Registers and Table errors sections of the specification
  longint unsigned model_upd;
  longint unsigned model_sbe;
  longint unsigned model_dbe;
  longint unsigned model_lost;
  logic [31:0] model_log;
  logic [3:0] model_code;
  logic [63:0] model_hdr;
  int unsigned checks;
  int unsigned errors;

  function automatic longint unsigned at_most(input longint unsigned value,
                                              input longint unsigned limit);
    return value > limit ? limit : value;
  endfunction

  function automatic void model_reset();
    model_upd  = 0;
    model_sbe  = 0;
    model_dbe  = 0;
    model_lost = 0;
    model_log  = '0;
    model_code = '0;
    model_hdr  = '0;
  endfunction

  function automatic void fail(input string message);
    errors++;
    if (errors == 1) $display("TEST FAILED");
    if (errors <= 20) $error("%s", message);
  endfunction

  function automatic void check(input bit condition, input string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  task automatic check_all(input string where);
    check(64'(upd_err_count) == model_upd, $sformatf(
          "%s: UPD_ERR_COUNT 0x%08h, expected 0x%08h", where, upd_err_count, model_upd));
    check(64'(sbe_count) == model_sbe, $sformatf(
          "%s: ECC_SBE_COUNT 0x%08h, expected 0x%08h", where, sbe_count, model_sbe));
    check(64'(dbe_count) == model_dbe, $sformatf(
          "%s: ECC_DBE_COUNT 0x%08h, expected 0x%08h", where, dbe_count, model_dbe));
    check(64'(lost_count) == model_lost, $sformatf(
          "%s: ECC_LOST 0x%04h, expected 0x%04h", where, lost_count, model_lost));
    check(log_value == model_log, $sformatf(
          "%s: ECC_LOG 0x%08h, expected 0x%08h", where, log_value, model_log));
    check(upd_err_code == model_code && upd_err_hdr == model_hdr, $sformatf(
          "%s: UPD_ERR_CODE %0d header 0x%016h, expected %0d 0x%016h",
          where,
          upd_err_code,
          upd_err_hdr,
          model_code,
          model_hdr
          ));
  endtask

  // Inputs held for a number of cycles, with the clears in the first. The counts are compared
  // once the block has settled, so only the totals matter and not its pipeline.
  typedef struct {
    int unsigned sbe[NUM_LANES];
    int unsigned dbe[NUM_LANES];
    bit upd;
    bit clear;
    bit log_clear;
  } drive_t;

  task automatic run(input drive_t drive, input longint unsigned cycles, input string where);
    longint unsigned sbe_total = 0;
    longint unsigned dbe_total = 0;
    longint unsigned lost_added;
    logic [3:0] code = 4'(draw_range(1, 8));
    logic [63:0] hdr = {draw(), draw()};

    // Inputs
    @(negedge clk);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      ecc_sbe[lane]   = ECC_COUNT_W'(drive.sbe[lane]);
      ecc_dbe[lane]   = ECC_COUNT_W'(drive.dbe[lane]);
      ecc_table[lane] = TABLE_W'(draw_range(0, 1) == 1 ? draw_range(27, 30) : draw_range(0, 26));
      ecc_addr[lane]  = ADDR_W'(draw());
      sbe_total += drive.sbe[lane];
      dbe_total += drive.dbe[lane];
    end
    upd_error = drive.upd;
    upd_error_code = code;
    upd_error_hdr = hdr;
    clear_go = drive.clear;
    log_clear = drive.log_clear;
    @(negedge clk);
    clear_go  = 1'b0;
    log_clear = 1'b0;
    if (cycles > 1) repeat (cycles - 1) @(negedge clk);
    ecc_sbe   = '0;
    ecc_dbe   = '0;
    upd_error = 1'b0;

    // Model
    if (drive.clear) begin
      model_upd = 0;
      model_sbe = 0;
      model_dbe = 0;
    end
    if (drive.log_clear) begin
      model_log  = '0;
      model_lost = 0;
    end
    model_upd = at_most(model_upd + (drive.upd ? cycles : 0), COUNT_MAX);
    model_sbe = at_most(model_sbe + cycles * sbe_total, COUNT_MAX);
    model_dbe = at_most(model_dbe + cycles * dbe_total, COUNT_MAX);
    if (drive.upd) begin
      model_code = code;
      model_hdr  = hdr;
    end
    if (dbe_total != 0) begin
      lost_added = cycles * dbe_total;
      if (!model_log[31]) begin
        int lane = drive.dbe[0] != 0 ? 0 : 1;
        model_log  = {1'b1, 1'(lane), ecc_table[lane], 5'b0, ecc_addr[lane]};
        lost_added = lost_added - 1;
      end
      model_lost = at_most(model_lost + lost_added, LOST_MAX);
    end

    repeat (SETTLE_CYCLES) @(negedge clk);
    check_all(where);
  endtask

  function automatic drive_t quiet();
    drive_t drive;
    drive.sbe = '{default: 0};
    drive.dbe = '{default: 0};
    drive.upd = 1'b0;
    drive.clear = 1'b0;
    drive.log_clear = 1'b0;
    return drive;
  endfunction

  function automatic drive_t busiest();
    drive_t drive = quiet();
    drive.sbe = '{default: LANE_MOST};
    drive.dbe = '{LANE_MOST, LANE_MOST - 1};
    drive.upd = 1'b1;
    return drive;
  endfunction

  // Cycles that leave a count between one and two cycles' steps below the top
  function automatic longint unsigned cycles_below_top(input longint unsigned value,
                                                       input longint unsigned step);
    return (COUNT_MAX - value) / step - 1;
  endfunction

  initial begin
    int unsigned seed;
    drive_t drive;
    drive_t fine;
    longint unsigned cycles;
    longint unsigned preload;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("seed %0d", seed);
    rng_state = {32'h1234_5678, seed} ^ 64'h5DEE_CE66_D1CE_4E5B;
    checks = 0;
    errors = 0;
    model_reset();

    // Reset
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (SETTLE_CYCLES) @(negedge clk);
    check_all("reset");

    // Ordinary counts, clears and log clears at random
    repeat (60) begin
      drive = quiet();
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        drive.sbe[lane] = draw_range(0, 3) == 0 ? draw_range(0, LANE_MOST) : draw_range(0, 1);
        drive.dbe[lane] = draw_range(0, 3) == 0 ? draw_range(0, LANE_MOST) : draw_range(0, 1);
      end
      drive.upd = draw_range(0, 1) == 1;
      drive.clear = draw_range(0, 5) == 0;
      drive.log_clear = draw_range(0, 5) == 0;
      run(drive, draw_range(1, 20), "random");
    end

    // The lost count up to one below its top, across it and held there, with the log naming
    // the first error
    drive = busiest();
    drive.clear = 1'b1;
    drive.log_clear = 1'b1;
    run(drive, 600, "lost below its top");
    check(model_lost < LOST_MAX, "lost count run too long");
    drive = busiest();
    run(drive, (LOST_MAX - model_lost) / (2 * LANE_MOST - 1), "lost within a step of its top");
    check(model_lost < LOST_MAX, "lost count reached its top too soon");
    fine = quiet();
    fine.dbe = '{1, 0};
    run(fine, LOST_MAX - 1 - model_lost, "lost one below its top");
    check(model_lost == LOST_MAX - 1, "lost count not brought to one below its top");
    run(drive, 1, "lost at its top");
    check(model_lost == LOST_MAX, "lost count not driven to its top");
    run(drive, 1000, "lost held");

    // Uncorrectable errors of lane 1 alone, logged after a clear
    drive = quiet();
    drive.dbe = '{0, 3};
    drive.log_clear = 1'b1;
    run(drive, 1, "lane 1 logged");
    check(model_log[31] && model_log[30] && model_lost == 2, "lane 1 case not set up");

    // Table error counts at the most both lanes can report up to a step below the top, then
    // one by one to one below it, then across it by a whole step and held there
    drive  = busiest();
    cycles = cycles_below_top(model_sbe, 2 * LANE_MOST);
    run(drive, cycles, "corrected just below the top");
    check(
        model_sbe + 2 * 2 * LANE_MOST > COUNT_MAX && (COUNT_MAX - model_sbe) % (2 * LANE_MOST) != 0,
        "corrected count not brought below the top, or the top not within a step");
    run(drive, 1, "corrected within a step of the top");
    check(model_sbe < COUNT_MAX, "corrected count reached its top too soon");
    fine = quiet();
    fine.sbe = '{1, 0};
    run(fine, COUNT_MAX - 1 - model_sbe, "corrected one below the top");
    check(model_sbe == COUNT_MAX - 1, "corrected count not brought to one below its top");
    run(drive, 1, "corrected at the top");
    check(model_sbe == COUNT_MAX, "corrected count not driven to its top");
    cycles = cycles_below_top(model_dbe, 2 * LANE_MOST - 1);
    run(drive, cycles, "uncorrectable just below the top");
    check(
        model_dbe + 2 * (2 * LANE_MOST - 1) > COUNT_MAX &&
          (COUNT_MAX - model_dbe) % (2 * LANE_MOST - 1) != 0,
        "uncorrectable count not brought below the top, or the top not within a step");
    run(drive, 1, "uncorrectable within a step of the top");
    check(model_dbe < COUNT_MAX, "uncorrectable count reached its top too soon");
    fine = quiet();
    fine.dbe = '{0, 1};
    run(fine, COUNT_MAX - 1 - model_dbe, "uncorrectable one below the top");
    check(model_dbe == COUNT_MAX - 1, "uncorrectable count not brought to one below its top");
    run(drive, 1, "uncorrectable at the top");
    check(model_dbe == COUNT_MAX, "uncorrectable count not driven to its top");
    run(drive, 1000, "table error counts held");

    // A clear from the top, with events in its own cycle counted after it
    drive = busiest();
    drive.clear = 1'b1;
    drive.log_clear = 1'b1;
    run(drive, 5, "clear from the top");

    // UPD_ERR_COUNT steps by at most one a cycle, so reaching its top takes 2^32 cycles,
    // over half an hour in Verilator. We force the register near the top and release it at
    // once, and from there the count runs into saturation under its own logic.
    drive = quiet();
    drive.clear = 1'b1;
    run(drive, 1, "clear before the preload");
    preload = COUNT_MAX - 700;
    @(negedge clk);
    force u_dut.upd_err_count = 32'(preload);
    release u_dut.upd_err_count;
    model_upd = preload;
    repeat (SETTLE_CYCLES) @(negedge clk);
    check_all("preload");
    drive = quiet();
    drive.upd = 1'b1;
    run(drive, 500, "update errors below the top");
    check(model_upd < COUNT_MAX, "update error count reached its top too soon");
    run(drive, 199, "update errors one below the top");
    check(model_upd == COUNT_MAX - 1, "update error count not brought to one below its top");
    run(drive, 1, "update errors at the top");
    check(model_upd == COUNT_MAX, "update error count not driven to its top");
    run(drive, 300, "update errors held");
    drive.clear = 1'b1;
    run(drive, 3, "update errors cleared from the top");

    $display("csr errors: %0d checks, %0d errors", checks, errors);
    if (checks < MIN_CHECKS) fail($sformatf("only %0d checks", checks));
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
