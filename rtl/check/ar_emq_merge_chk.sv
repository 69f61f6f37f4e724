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

  localparam int unsigned SLOTS = 256;
  localparam int unsigned SLOT_W = $clog2(SLOTS);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Answer counts of our own
  int unsigned answers[NUM_LANES];
  int unsigned passed;
  int unsigned leader;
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

  assign leader = answers[0] > answers[1] ? answers[0] : answers[1];
  assign lag = answers[0] > answers[1] ? answers[0] - answers[1] : answers[1] - answers[0];

  // Answer n goes on exactly once, when its first copy comes
  a_passed_is_first :
  assert property (passed == leader);

  a_pass_new :
  assert property (out_valid == ((lane_valid[0] && answers[0] == leader) ||
                                 (lane_valid[1] && answers[1] == leader)));

  // Lane 0 wins a tie, and an answer goes on unchanged
  a_pass_lane :
  assert property (out_valid |-> (lane_valid[0] && answers[0] == leader) ?
                   out_entry == lane_entry[0] && out_dbe == lane_dbe[0] :
                   out_entry == lane_entry[1] && out_dbe == lane_dbe[1]);

  a_dbe_idle :
  assert property (!out_valid |-> out_dbe == '0);

  // The lanes queue the same quad reads, so one can run ahead by no more than a queue's worth
  a_lead_bound :
  assert property (lag <= LEAD_MAX);

  // Both lanes answer quad read n from the same table contents, because every write to the
  // exact-match tables is queued in both lanes in the same order. Entries of a table whose
  // read was uncorrectable in either lane are undefined and not compared.
  em_entry_t [    SLOTS-1:0][NUM_EM_TABLES-1:0] first_entry;
  logic      [    SLOTS-1:0][NUM_EM_TABLES-1:0] first_dbe;
  logic      [NUM_LANES-1:0]                    late;
  logic      [NUM_LANES-1:0]                    differs;

  always_ff @(posedge clk) begin
    if (out_valid) begin
      first_entry[passed[SLOT_W-1:0]] <= out_entry;
      first_dbe[passed[SLOT_W-1:0]]   <= out_dbe;
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      late[lane] = lane_valid[lane] && answers[lane] < leader;
      differs[lane] = 1'b0;
      for (int t = 0; t < NUM_EM_TABLES; t++) begin
        if (!lane_dbe[lane][t] && !first_dbe[answers[lane][SLOT_W-1:0]][t] &&
            lane_entry[lane][t] != first_entry[answers[lane][SLOT_W-1:0]][t]) begin
          differs[lane] = 1'b1;
        end
      end
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    a_late_agrees :
    assert property (late[lane] |-> !differs[lane]);
  end

  c_second_first :
  cover property (lane_valid[1] && !lane_valid[0] && answers[1] == leader);

  c_first_late :
  cover property (lane_valid[0] && answers[0] < leader);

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
