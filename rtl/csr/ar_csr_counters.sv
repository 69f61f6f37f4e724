// Event counters of the register block, with a snapshot copy of each. The
// counters are split into a low and a high half so the increment fits the
// clock, and every event, snapshot and clear is registered once on the way in.
module ar_csr_counters #(
    parameter int unsigned NUM_COUNTERS = 1,
    parameter int unsigned COUNTER_W = 48,
    // The unit test narrows the low half to reach the carry often
    parameter int unsigned COUNTER_LOW_W = 24,
    // Largest step of one counter in one cycle, as a width
    parameter int unsigned STEP_W = 1
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic [NUM_COUNTERS-1:0][   STEP_W-1:0] steps,
    input  logic                                   snapshot_go,
    input  logic                                   clear_go,
    output logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] snapshot
);

  localparam int unsigned HIGH_W = COUNTER_W - COUNTER_LOW_W;

  logic [NUM_COUNTERS-1:0][STEP_W-1:0] steps_q;
  logic snapshot_go_q;
  logic clear_go_q;
  logic [NUM_COUNTERS-1:0][COUNTER_LOW_W-1:0] counter_low;
  logic [NUM_COUNTERS-1:0][HIGH_W-1:0] counter_high;
  logic [NUM_COUNTERS-1:0][STEP_W-1:0] carry_q;

  // The events are registered to keep their sources off the increment, and
  // snapshot and clear wait the same cycle to stay in step.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      steps_q <= '0;
      snapshot_go_q <= 1'b0;
      clear_go_q <= 1'b0;
    end else begin
      steps_q <= steps;
      snapshot_go_q <= snapshot_go;
      clear_go_q <= clear_go;
    end
  end

  // The carry out of the low half reaches the high half a cycle later, so a
  // snapshot adds a carry that is still on its way.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counter_low <= '0;
      counter_high <= '0;
      carry_q <= '0;
      snapshot <= '0;
    end else begin
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        if (clear_go_q) begin
          {carry_q[index], counter_low[index]} <= (COUNTER_LOW_W + STEP_W)'(steps_q[index]);
          counter_high[index] <= '0;
        end else begin
          {carry_q[index], counter_low[index]} <= (COUNTER_LOW_W + STEP_W)'(counter_low[index])
              + (COUNTER_LOW_W + STEP_W)'(steps_q[index]);
          counter_high[index] <= counter_high[index] + HIGH_W'(carry_q[index]);
        end
        if (snapshot_go_q) begin
          snapshot[index] <= {counter_high[index] + HIGH_W'(carry_q[index]), counter_low[index]};
        end
      end
    end
  end

endmodule
