// Exact-match stash shared by the lanes
//
// The 64 entries are registers because every key of either lane compares
// against all of them at once. The insert engine writes entry data, and each
// lane's table memory sets and clears that lane's valid bits, applied in the
// cycle the operation is reported.
module ar_em_stash
  import ar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ar_stash_if.stash  stash,
    ar_stash_op_if.dst stash_op[NUM_LANES]
);

  stash_entry_t entry_q[STASH_DEPTH];
  logic [NUM_LANES-1:0][STASH_DEPTH-1:0] valid_q;

  logic [NUM_LANES-1:0] op_en;
  logic [NUM_LANES-1:0][STASH_INDEX_W-1:0] op_index;
  logic [NUM_LANES-1:0] op_valid;

  // Entry data
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < STASH_DEPTH; i++) begin
      if (stash.wr_en && stash.wr_index == STASH_INDEX_W'(i)) entry_q[i] <= stash.wr_entry;
    end
  end

  // Valid bits per lane
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_op
    assign op_en[lane]    = stash_op[lane].en;
    assign op_index[lane] = stash_op[lane].index;
    assign op_valid[lane] = stash_op[lane].valid;
  end

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      if (op_en[lane]) valid_q[lane][op_index[lane]] <= op_valid[lane];
    end
    if (!rst_n) valid_q <= '0;
  end

  assign stash.entry = entry_q;
  assign stash.valid = valid_q;

endmodule
