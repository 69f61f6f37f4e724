// Quad read answers of both lanes, merged into the one in-order stream that the insert engine
// expects. Every quad read is queued in both lanes and each lane answers its own quad reads in
// order, so answer n goes on from the lane that gives it first (lane 0 on a tie) and the other
// lane's answer n is dropped when it comes. We keep only the lead of lane 0 over lane 1 in
// answers, which the queue depth bounds.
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

  localparam int unsigned LEAD_W = $clog2(LEAD_MAX + 1) + 1;

  if (NUM_LANES != 2) begin : g_lanes
    $error("ar_emq_merge merges exactly two lanes");
  end

  logic signed [LEAD_W-1:0] lead_q;
  logic                     lead_zero;
  logic                     lead_negative;
  logic                     take_first;
  logic                     take_second;

  // Answer selection
  assign lead_zero     = lead_q == '0;
  assign lead_negative = lead_q[LEAD_W-1];

  assign take_first    = lane_emq[0].valid && !lead_negative;
  assign take_second   = lane_emq[1].valid && (lead_negative || (lead_zero && !lane_emq[0].valid));

  assign emq.valid     = take_first || take_second;
  assign emq.entry     = take_first ? lane_emq[0].entry : lane_emq[1].entry;
  assign emq.dbe       = take_first ? lane_emq[0].dbe : take_second ? lane_emq[1].dbe : '0;

  // Lead of lane 0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lead_q <= '0;
    end else if (lane_emq[0].valid != lane_emq[1].valid) begin
      lead_q <= lane_emq[0].valid ? lead_q + 1'b1 : lead_q - 1'b1;
    end
  end

endmodule
