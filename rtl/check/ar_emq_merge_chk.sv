// Quad answer merge assertions, bound into ar_emq_merge
module ar_emq_merge_chk
  import ar_pkg::*;
#(
    parameter int unsigned LEAD_MAX = 255,
    parameter int unsigned OPEN_MAX = NUM_EM_TABLES
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic      [    NUM_LANES-1:0]                    lane_valid,
    input em_entry_t [    NUM_LANES-1:0][NUM_EM_TABLES-1:0] lane_entry,
    input logic      [    NUM_LANES-1:0][NUM_EM_TABLES-1:0] lane_dbe,
    input logic                                             out_valid,
    input em_entry_t [NUM_EM_TABLES-1:0]                    out_entry,
    input logic      [NUM_EM_TABLES-1:0]                    out_dbe,

    // kept copies
    input logic                                 hold,
    input logic                                 drain,
    input logic                                 keep_lane,
    input logic                                 push,
    input logic                                 pop,
    input logic      [$clog2(OPEN_MAX + 1)-1:0] kept_count,
    input em_entry_t [       NUM_EM_TABLES-1:0] head_entry,
    input logic      [       NUM_EM_TABLES-1:0] head_dbe
);

  localparam int unsigned SLOT_W = $clog2(LEAD_MAX + 1);
  localparam int unsigned SLOTS = 2 ** SLOT_W;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Answer counts of our own
  int unsigned answers[NUM_LANES];
  int unsigned passed;
  int unsigned lag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int lane = 0; lane < NUM_LANES; lane++) answers[lane] <= 0;
      passed <= 0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (lane_valid[lane]) answers[lane] <= answers[lane] + 1;
      end
      if (out_valid) passed <= passed + 1;
    end
  end

  assign lag = answers[0] > answers[1] ? answers[0] - answers[1] : answers[1] - answers[0];

  // The lanes queue the same quad reads, so one can run ahead by no more than a queue's worth
  a_lead_bound :
  assert property (lag <= LEAD_MAX);

  // The engine waits for every answer of a walk step before it reads again, so no lane gives
  // more than OPEN_MAX answers past the last one that went on
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_open
    a_open_bound :
    assert property (answers[lane] <= passed + OPEN_MAX);
  end

  // Every copy of every answer
  em_entry_t [NUM_EM_TABLES-1:0] copy_entry[NUM_LANES][SLOTS];
  logic      [NUM_EM_TABLES-1:0] copy_dbe  [NUM_LANES][SLOTS];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lane_valid[lane]) begin
        copy_entry[lane][answers[lane]%SLOTS] <= lane_entry[lane];
        copy_dbe[lane][answers[lane]%SLOTS]   <= lane_dbe[lane];
      end
    end
  end

  // Copies of the next answer that have come, this cycle or before
  logic      [    NUM_LANES-1:0]                    given;
  em_entry_t [    NUM_LANES-1:0][NUM_EM_TABLES-1:0] given_entry;
  logic      [    NUM_LANES-1:0][NUM_EM_TABLES-1:0] given_dbe;
  logic                                             clean_copy;
  logic                                             pass_due;
  logic      [NUM_EM_TABLES-1:0]                    want_dbe;
  logic      [NUM_EM_TABLES-1:0]                    entry_wrong;

  always_comb begin
    clean_copy = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lane_valid[lane] && answers[lane] == passed) begin
        given[lane] = 1'b1;
        given_entry[lane] = lane_entry[lane];
        given_dbe[lane] = lane_dbe[lane];
      end else begin
        given[lane] = answers[lane] > passed;
        given_entry[lane] = copy_entry[lane][passed%SLOTS];
        given_dbe[lane] = copy_dbe[lane][passed%SLOTS];
      end
      if (given[lane] && given_dbe[lane] == '0) clean_copy = 1'b1;
    end
    pass_due = clean_copy || given == '1;

    // A table is flagged only when both copies are, and otherwise comes from a clean one
    for (int t = 0; t < NUM_EM_TABLES; t++) begin
      want_dbe[t] = 1'b1;
      entry_wrong[t] = 1'b0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (given[lane] && !given_dbe[lane][t]) begin
          want_dbe[t] = 1'b0;
          if (out_entry[t] != given_entry[lane][t]) entry_wrong[t] = 1'b1;
        end
      end
    end
  end

  // Answer n goes on once, in the first cycle after answer n-1 in which a clean copy has come or
  // both copies have. No copy is lost, so no table is flagged unless both lanes flag it.
  a_pass_due :
  assert property (out_valid == pass_due);

  a_pass_dbe :
  assert property (out_valid |-> out_dbe == want_dbe);

  a_pass_entry :
  assert property (out_valid |-> entry_wrong == '0);

  a_dbe_idle :
  assert property (!out_valid |-> out_dbe == '0);

  // Queue bound
  a_keep_bound :
  assert property (32'(kept_count) <= OPEN_MAX);

  a_keep_overflow :
  assert property (push && !pop |-> 32'(kept_count) < OPEN_MAX);

  a_keep_underflow :
  assert property (pop |-> kept_count != '0);

  // The queue holds exactly the copies of the keeping lane that have not gone on, oldest first,
  // and the other lane has given none of them
  logic keeping;

  assign keeping = hold || drain;

  a_keep_state :
  assert property (keeping == (kept_count != '0) && !(hold && drain));

  a_keep_count :
  assert property (keeping |-> answers[keep_lane] == passed + 32'(kept_count));

  a_keep_other :
  assert property (keeping |-> answers[!keep_lane] <= passed);

  a_keep_none :
  assert property (!keeping |-> answers[0] <= passed && answers[1] <= passed);

  a_keep_order :
  assert property (keeping |->
      head_entry == copy_entry[keep_lane][passed%SLOTS] &&
      head_dbe == copy_dbe[keep_lane][passed%SLOTS]);

  a_keep_hold :
  assert property (hold |-> head_dbe != '0);

  a_keep_drain :
  assert property (drain |-> head_dbe == '0 && out_valid);

  // Both lanes answer quad read n from the same table contents, because every write to the
  // exact-match tables is queued in both lanes in the same order. A flagged table's entry is
  // undefined, so a table flagged in either copy is not compared.
  logic [NUM_LANES-1:0] differs;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      differs[lane] = 1'b0;
      if (lane_valid[lane] && answers[1-lane] > answers[lane]) begin
        for (int t = 0; t < NUM_EM_TABLES; t++) begin
          if (!lane_dbe[lane][t] && !copy_dbe[1-lane][answers[lane]%SLOTS][t] &&
              lane_entry[lane][t] != copy_entry[1-lane][answers[lane]%SLOTS][t]) begin
            differs[lane] = 1'b1;
          end
        end
      end
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    a_copies_agree :
    assert property (!differs[lane]);
  end

  c_second_first :
  cover property (out_valid && !lane_valid[0] && lane_valid[1] && !given[0]);

  c_flagged_wait :
  cover property (given != '0 && !pass_due);

  c_merged_clean :
  cover property (out_valid && given == '1 && given_dbe[0] != given_dbe[1] && out_dbe == '0);

  c_both_flagged :
  cover property (out_valid && out_dbe != '0);

  c_keep_behind :
  cover property (hold && kept_count > 1);

  c_keep_full :
  cover property (32'(kept_count) == OPEN_MAX);

  c_keep_drain :
  cover property (drain && push);

endmodule

bind ar_emq_merge ar_emq_merge_chk #(
    .LEAD_MAX(LEAD_MAX),
    .OPEN_MAX(OPEN_MAX)
) u_emq_merge_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .lane_valid({lane_emq[1].valid, lane_emq[0].valid}),
    .lane_entry({lane_emq[1].entry, lane_emq[0].entry}),
    .lane_dbe  ({lane_emq[1].dbe, lane_emq[0].dbe}),
    .out_valid (emq.valid),
    .out_entry (emq.entry),
    .out_dbe   (emq.dbe),
    .hold      (state_q == MERGE_HOLD),
    .drain     (state_q == MERGE_DRAIN),
    .keep_lane (keep_lane_q),
    .push      (push),
    .pop       (pop),
    .kept_count(kept_count_q),
    .head_entry(head.entry),
    .head_dbe  (head.dbe)
);
