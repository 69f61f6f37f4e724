// RAM wrappers over a spread of shapes, run behavioural and again built from the macro models
module tb_ram_map;

  // The last four are the RPF map and sets, at full depth and as the unit test scales them
  localparam int unsigned SP_SHAPES = 13;
  localparam int unsigned SP_DEPTH[SP_SHAPES] = '{
      4096,
      16,
      256,
      4096,
      1024,
      256,
      100,
      64,
      32,
      65536,
      4096,
      1024,
      64
  };
  localparam int unsigned SP_WIDTH[SP_SHAPES] = '{
      10,
      576,
      576,
      576,
      21,
      68,
      50,
      40,
      72,
      20,
      288,
      20,
      288
  };
  localparam int unsigned TP_SHAPES = 5;
  localparam int unsigned TP_DEPTH[TP_SHAPES] = '{128, 48, 32, 256, 200};
  localparam int unsigned TP_WIDTH[TP_SHAPES] = '{190, 30, 16, 64, 100};
  localparam int unsigned MIN_CHECKS = 20000;

  logic clk;
  logic start;
  logic [63:0] seed;
  logic [SP_SHAPES+TP_SHAPES-1:0] done;
  int unsigned checks[SP_SHAPES+TP_SHAPES];
  int unsigned errors[SP_SHAPES+TP_SHAPES];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  for (genvar shape = 0; shape < SP_SHAPES; shape++) begin : g_sp
    tb_ram_sp_shape #(
        .DEPTH(SP_DEPTH[shape]),
        .WIDTH(SP_WIDTH[shape])
    ) u_shape (
        .clk   (clk),
        .seed  (seed),
        .start (start),
        .done  (done[shape]),
        .checks(checks[shape]),
        .errors(errors[shape])
    );
  end

  for (genvar shape = 0; shape < TP_SHAPES; shape++) begin : g_tp
    tb_ram_1r1w_shape #(
        .DEPTH(TP_DEPTH[shape]),
        .WIDTH(TP_WIDTH[shape])
    ) u_shape (
        .clk   (clk),
        .seed  (seed),
        .start (start),
        .done  (done[SP_SHAPES+shape]),
        .checks(checks[SP_SHAPES+shape]),
        .errors(errors[SP_SHAPES+shape])
    );
  end

  initial begin
    int unsigned seed_arg;
    int unsigned total_checks;
    int unsigned total_errors;
    start = 1'b0;
    if (!$value$plusargs("seed=%d", seed_arg)) seed_arg = $urandom;
    seed = {32'h4A11_0C8D, seed_arg};
`ifdef SYNTHESIS
    $display("ram_map: wrappers built from macro models");
`else
    $display("ram_map: behavioural wrappers");
`endif
    repeat (2) @(posedge clk);
    start = 1'b1;
    fork
      wait (&done);
      begin
        repeat (80000) @(posedge clk);
        $error("watchdog: RAM shapes did not finish");
      end
    join_any
    total_checks = 0;
    total_errors = 0;
    for (int shape = 0; shape < SP_SHAPES + TP_SHAPES; shape++) begin
      total_checks += checks[shape];
      total_errors += errors[shape];
    end
    $display("ram_map: %0d reads checked, %0d errors", total_checks, total_errors);
    if (&done && total_errors == 0 && total_checks >= MIN_CHECKS) $display("TEST PASSED");
    else begin
      $error("ram_map: %0d errors in %0d reads (at least %0d needed)", total_errors, total_checks,
             MIN_CHECKS);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
