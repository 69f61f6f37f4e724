// Quad answer merge assertions, bound into ar_emq_merge
module ar_emq_merge_chk
  import ar_pkg::*;
#(
    parameter int unsigned LEAD_MAX = 255
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic      [    NUM_LANES-1:0]                    lane_valid,
    input em_entry_t [    NUM_LANES-1:0][NUM_EM_TABLES-1:0] lane_entry,
    input logic      [    NUM_LANES-1:0][NUM_EM_TABLES-1:0] lane_dbe,
    input logic                                             out_valid,
    input em_entry_t [NUM_EM_TABLES-1:0]                    out_entry,
    input logic      [NUM_EM_TABLES-1:0]                    out_dbe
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

  // Every copy, and whether it came while its answer was the next to pass. Only such copies
  // count for the merge, because a copy that came earlier was dropped.
  em_entry_t [NUM_EM_TABLES-1:0] copy_entry [NUM_LANES][SLOTS];
  logic      [NUM_EM_TABLES-1:0] copy_dbe   [NUM_LANES][SLOTS];
  logic                          copy_timely[NUM_LANES][SLOTS];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lane_valid[lane]) begin
        copy_entry[lane][answers[lane]%SLOTS]  <= lane_entry[lane];
        copy_dbe[lane][answers[lane]%SLOTS]    <= lane_dbe[lane];
        copy_timely[lane][answers[lane]%SLOTS] <= answers[lane] == passed;
      end
    end
  end

  // Copies of the next answer that the merge may use, and which lanes have given theirs
  logic      [    NUM_LANES-1:0]                    given;
  logic      [    NUM_LANES-1:0]                    usable;
  em_entry_t [    NUM_LANES-1:0][NUM_EM_TABLES-1:0] usable_entry;
  logic      [    NUM_LANES-1:0][NUM_EM_TABLES-1:0] usable_dbe;
  logic                                             clean_copy;
  logic                                             pass_due;
  logic      [NUM_EM_TABLES-1:0]                    want_dbe;
  logic      [NUM_EM_TABLES-1:0]                    entry_wrong;

  always_comb begin
    clean_copy = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lane_valid[lane] && answers[lane] == passed) begin
        given[lane] = 1'b1;
        usable[lane] = 1'b1;
        usable_entry[lane] = lane_entry[lane];
        usable_dbe[lane] = lane_dbe[lane];
      end else begin
        given[lane] = answers[lane] > passed;
        usable[lane] = given[lane] && copy_timely[lane][passed%SLOTS];
        usable_entry[lane] = copy_entry[lane][passed%SLOTS];
        usable_dbe[lane] = copy_dbe[lane][passed%SLOTS];
      end
      if (usable[lane] && usable_dbe[lane] == '0) clean_copy = 1'b1;
    end
    pass_due = usable != '0 && (clean_copy || given == '1);

    // A table is flagged only when every usable copy is, and otherwise comes from a clean one
    for (int t = 0; t < NUM_EM_TABLES; t++) begin
      want_dbe[t] = 1'b1;
      entry_wrong[t] = 1'b0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (usable[lane] && !usable_dbe[lane][t]) begin
          want_dbe[t] = 1'b0;
          if (out_entry[t] != usable_entry[lane][t]) entry_wrong[t] = 1'b1;
        end
      end
    end
  end

  // Answer n goes on once, when a clean copy has come or both copies have
  a_pass_due :
  assert property (out_valid == pass_due);

  a_pass_dbe :
  assert property (out_valid |-> out_dbe == want_dbe);

  a_pass_entry :
  assert property (out_valid |-> entry_wrong == '0);

  a_dbe_idle :
  assert property (!out_valid |-> out_dbe == '0);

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
  cover property (out_valid && !lane_valid[0] && lane_valid[1] && !usable[0]);

  c_flagged_wait :
  cover property (usable != '0 && !pass_due);

  c_merged_clean :
  cover property (out_valid && usable == '1 && usable_dbe[0] != usable_dbe[1] && out_dbe == '0);

  c_both_flagged :
  cover property (out_valid && out_dbe != '0 && usable == '1);

  c_alone_flagged :
  cover property (out_valid && out_dbe != '0 && given == '1 && usable != '1);

endmodule

bind ar_emq_merge ar_emq_merge_chk #(
    .LEAD_MAX(LEAD_MAX)
) u_emq_merge_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .lane_valid({lane_emq[1].valid, lane_emq[0].valid}),
    .lane_entry({lane_emq[1].entry, lane_emq[0].entry}),
    .lane_dbe  ({lane_emq[1].dbe, lane_emq[0].dbe}),
    .out_valid (emq.valid),
    .out_entry (emq.entry),
    .out_dbe   (emq.dbe)
);
