// Quad read answers of both lanes, merged into the one in-order stream that the insert engine
// expects. Every quad read is queued in both lanes and each lane answers its own in order, so
// answer n normally goes on from the lane that gives it first (lane 0 on a tie) and the other
// copy is dropped. A first copy that is uncorrectable in some table is kept, with the same lane's
// later answers queued behind it, until the other lane's copy comes, and each table is then taken
// from whichever copy is clean.
module ar_emq_merge
  import ar_pkg::*;
#(
    parameter int unsigned LEAD_MAX = 255,
    parameter int unsigned OPEN_MAX = NUM_EM_TABLES
) (
    input logic clk,
    input logic rst_n,

    ar_emq_if.dst lane_emq[NUM_LANES],
    ar_emq_if.src emq
);

  localparam int unsigned ANSWER_COUNT_W = $clog2(LEAD_MAX + 1) + 1;
  localparam int unsigned KEEP_PTR_W = OPEN_MAX > 1 ? $clog2(OPEN_MAX) : 1;
  localparam int unsigned KEEP_COUNT_W = $clog2(OPEN_MAX + 1);

  typedef logic [ANSWER_COUNT_W-1:0] answer_count_t;
  typedef logic [KEEP_PTR_W-1:0] keep_ptr_t;
  typedef logic [KEEP_COUNT_W-1:0] keep_count_t;

  typedef struct packed {
    em_entry_t [NUM_EM_TABLES-1:0] entry;
    logic [NUM_EM_TABLES-1:0]      dbe;
  } answer_t;

  typedef enum logic [1:0] {
    MERGE_PASS,
    MERGE_HOLD,
    MERGE_DRAIN
  } merge_state_e;

  if (NUM_LANES != 2) begin : g_lanes
    $error("ar_emq_merge merges exactly two lanes");
  end

  if (OPEN_MAX < 1) begin : g_open
    $error("ar_emq_merge needs room for at least one kept copy");
  end

  function automatic keep_ptr_t keep_next(keep_ptr_t ptr);
    keep_next = 32'(ptr) == OPEN_MAX - 1 ? '0 : ptr + 1'b1;
  endfunction

  answer_count_t                     answers_q      [NUM_LANES];
  answer_count_t                     passed_q;

  // The engine issues the reads of one walk step back to back and nothing more until every
  // answer of the step has gone on, so no more than OPEN_MAX (four) answers are ever open and
  // the queue holds them all. MERGE_PASS keeps nothing. In MERGE_HOLD the oldest kept copy is
  // flagged and waits for the other lane, and in MERGE_DRAIN it is clean and goes on at once.
  merge_state_e                      state_q;
  merge_state_e                      state_d;
  logic                              keep_lane_q;
  answer_t                           kept_q         [ OPEN_MAX];
  keep_ptr_t                         head_q;
  keep_ptr_t                         tail_q;
  keep_count_t                       kept_count_q;

  answer_t       [    NUM_LANES-1:0] lane_answer;
  logic          [    NUM_LANES-1:0] arrived;
  logic          [    NUM_LANES-1:0] due;
  logic          [    NUM_LANES-1:0] flagged;
  logic                              keeping;
  logic                              first_lane;
  logic                              second_lane;
  answer_t                           first;
  answer_t                           second;
  logic                              paired;
  logic                              push;
  logic                              pop;
  answer_t                           head;
  logic          [NUM_EM_TABLES-1:0] after_head_dbe;

  // Lane copies against the next answer to pass
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    assign lane_answer[lane].entry = lane_emq[lane].entry;
    assign lane_answer[lane].dbe   = lane_emq[lane].dbe;
    assign arrived[lane]           = lane_emq[lane].valid;
    assign due[lane]               = arrived[lane] && answers_q[lane] == passed_q;
    assign flagged[lane]           = lane_emq[lane].dbe != '0;
  end

  // Copy selection
  assign keeping = state_q != MERGE_PASS;
  assign head = kept_q[head_q];
  assign after_head_dbe = kept_q[keep_next(head_q)].dbe;

  // With nothing kept, lane 1 is second only when lane 0 is due, so a lane 1 copy that is due
  // alone counts as first.
  assign first_lane = keeping ? keep_lane_q : !due[0];
  assign second_lane = !first_lane;
  assign first = keeping ? head : lane_answer[first_lane];
  assign second = lane_answer[second_lane];
  assign paired = due[second_lane];

  assign emq.valid = paired || state_q == MERGE_DRAIN ||
      (state_q == MERGE_PASS && due[first_lane] && !flagged[first_lane]);

  for (genvar t = 0; t < NUM_EM_TABLES; t++) begin : g_table
    assign emq.entry[t] = paired && first.dbe[t] ? second.entry[t] : first.entry[t];
    assign emq.dbe[t]   = paired && first.dbe[t] && second.dbe[t];
  end

  // Kept copies
  assign push = keeping ? arrived[keep_lane_q] : due[first_lane] && flagged[first_lane] && !paired;
  assign pop  = keeping && emq.valid;

  always_comb begin
    state_d = state_q;
    if (!keeping) begin
      if (push) state_d = MERGE_HOLD;
    end else if (pop) begin
      if (kept_count_q > keep_count_t'(1)) begin
        state_d = after_head_dbe == '0 ? MERGE_DRAIN : MERGE_HOLD;
      end else if (push) begin
        state_d = lane_answer[first_lane].dbe == '0 ? MERGE_DRAIN : MERGE_HOLD;
      end else begin
        state_d = MERGE_PASS;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q      <= MERGE_PASS;
      keep_lane_q  <= 1'b0;
      head_q       <= '0;
      tail_q       <= '0;
      kept_count_q <= '0;
    end else begin
      state_q <= state_d;
      if (push) keep_lane_q <= first_lane;
      if (push) tail_q <= keep_next(tail_q);
      if (pop) head_q <= keep_next(head_q);
      if (push && !pop) kept_count_q <= kept_count_q + 1'b1;
      else if (pop && !push) kept_count_q <= kept_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push) kept_q[tail_q] <= lane_answer[first_lane];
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

endmodule
