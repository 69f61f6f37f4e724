// Quad read answers of both lanes, merged into the one in-order stream that the insert engine
// expects. Every quad read is queued in both lanes and each lane answers its own in order, so
// answer n normally goes on from the lane that gives it first (lane 0 on a tie) and the other
// copy is dropped. When that first copy is uncorrectable in some table, we hold it until the
// other lane's copy arrives and take each table from whichever copy is clean.
module ar_emq_merge
  import ar_pkg::*;
#(
    parameter int unsigned LEAD_MAX = 255
) (
    input logic clk,
    input logic rst_n,

    ar_emq_if.dst lane_emq[NUM_LANES],
    ar_emq_if.src emq
);

  localparam int unsigned ANSWER_COUNT_W = $clog2(LEAD_MAX + 1) + 1;

  typedef logic [ANSWER_COUNT_W-1:0] answer_count_t;

  if (NUM_LANES != 2) begin : g_lanes
    $error("ar_emq_merge merges exactly two lanes");
  end

  answer_count_t                                        answers_q    [NUM_LANES];
  answer_count_t                                        passed_q;
  logic                                                 hold_q;
  logic                                                 hold_lane_q;
  em_entry_t     [NUM_EM_TABLES-1:0]                    hold_entry_q;
  logic          [NUM_EM_TABLES-1:0]                    hold_dbe_q;

  em_entry_t     [    NUM_LANES-1:0][NUM_EM_TABLES-1:0] lane_entry;
  logic          [    NUM_LANES-1:0][NUM_EM_TABLES-1:0] lane_dbe;
  logic          [    NUM_LANES-1:0]                    arrived;
  logic          [    NUM_LANES-1:0]                    due;
  logic          [    NUM_LANES-1:0]                    owed;
  logic          [    NUM_LANES-1:0]                    flagged;
  logic                                                 first_lane;
  logic                                                 second_lane;
  logic                                                 paired;
  logic                                                 hold_start;
  em_entry_t     [NUM_EM_TABLES-1:0]                    first_entry;
  logic          [NUM_EM_TABLES-1:0]                    first_dbe;
  em_entry_t     [NUM_EM_TABLES-1:0]                    second_entry;
  logic          [NUM_EM_TABLES-1:0]                    second_dbe;

  // Where each lane stands against the next answer to pass
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    answer_count_t offset;

    assign lane_entry[lane] = lane_emq[lane].entry;
    assign lane_dbe[lane]   = lane_emq[lane].dbe;
    assign arrived[lane]    = lane_emq[lane].valid;

    assign offset           = answers_q[lane] - passed_q;
    assign due[lane]        = arrived[lane] && offset == '0;
    assign owed[lane]       = offset[ANSWER_COUNT_W-1] || offset == '0;
    assign flagged[lane]    = lane_dbe[lane] != '0;
  end

  // Answer selection
  assign first_lane = !due[0];
  assign second_lane = hold_q ? !hold_lane_q : 1'b1;

  // A lane that runs ahead while we hold has those copies dropped, and the other lane then
  // supplies the same answers alone. So a flagged copy waits only while the other copy is owed,
  // and otherwise goes on with its own flags.
  assign hold_start = !hold_q && (due[0] != due[1]) && flagged[first_lane] && owed[!first_lane];

  assign paired = hold_q ? due[second_lane] : due[0] && due[1];

  assign first_entry = hold_q ? hold_entry_q : lane_entry[first_lane];
  assign first_dbe = hold_q ? hold_dbe_q : lane_dbe[first_lane];
  assign second_entry = lane_entry[second_lane];
  assign second_dbe = lane_dbe[second_lane];

  assign emq.valid = hold_q ? paired : (due != '0) && !hold_start;

  for (genvar t = 0; t < NUM_EM_TABLES; t++) begin : g_table
    assign emq.entry[t] = paired && first_dbe[t] ? second_entry[t] : first_entry[t];
    assign emq.dbe[t]   = emq.valid && first_dbe[t] && (!paired || second_dbe[t]);
  end

  // Answer counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answers_q[0] <= '0;
      answers_q[1] <= '0;
      passed_q     <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (arrived[lane]) answers_q[lane] <= answers_q[lane] + 1'b1;
      end
      if (emq.valid) passed_q <= passed_q + 1'b1;
    end
  end

  // Flagged first copy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q      <= 1'b0;
      hold_lane_q <= 1'b0;
    end else if (hold_start) begin
      hold_q      <= 1'b1;
      hold_lane_q <= first_lane;
    end else if (hold_q && paired) begin
      hold_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_start) begin
      hold_entry_q <= lane_entry[first_lane];
      hold_dbe_q   <= lane_dbe[first_lane];
    end
  end

endmodule
