// SECDED codec test over every table word width
module tb_secded;

  localparam int unsigned NUM_WIDTHS = 8;
  localparam int unsigned WIDTHS[NUM_WIDTHS] = '{1, 5, 15, 18, 53, 60, 64, 512};
  localparam int unsigned MIN_CHECKS = 20000;

  logic [63:0] seed;
  logic start;
  logic [NUM_WIDTHS-1:0] done;
  int unsigned checks[NUM_WIDTHS];
  int unsigned errors[NUM_WIDTHS];

  for (genvar index = 0; index < NUM_WIDTHS; index++) begin : g_width
    tb_secded_width #(
        .DATA_W(WIDTHS[index]),
        .WORDS (WIDTHS[index] > 64 ? 8 : 40)
    ) u_width (
        .seed  (seed),
        .start (start),
        .done  (done[index]),
        .checks(checks[index]),
        .errors(errors[index])
    );
  end

  initial begin
    int unsigned seed_arg;
    int unsigned total_checks;
    int unsigned total_errors;
    start = 1'b0;
    if (!$value$plusargs("seed=%d", seed_arg)) seed_arg = $urandom;
    seed = {32'h5EC0_DED5, seed_arg};
    #1 start = 1'b1;
    fork
      begin
        wait (&done);
      end
      begin
        #10_000_000;
        $error("watchdog: codec checks did not finish");
      end
    join_any
    total_checks = 0;
    total_errors = 0;
    for (int index = 0; index < NUM_WIDTHS; index++) begin
      total_checks += checks[index];
      total_errors += errors[index];
    end
    $display("secded: %0d checks, %0d errors", total_checks, total_errors);
    if (&done && total_errors == 0 && total_checks >= MIN_CHECKS) $display("TEST PASSED");
    else begin
      $error("secded: %0d errors in %0d checks (at least %0d needed)", total_errors, total_checks,
             MIN_CHECKS);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
