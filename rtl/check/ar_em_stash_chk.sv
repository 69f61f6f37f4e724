// Bound checker of the exact-match stash
module ar_em_stash_chk
  import ar_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        wr_en,
    input logic [STASH_INDEX_W-1:0]                    wr_index,
    input logic [    NUM_LANES-1:0]                    op_en,
    input logic [    NUM_LANES-1:0][STASH_INDEX_W-1:0] op_index,
    input logic [    NUM_LANES-1:0]                    op_valid,
    input logic [    NUM_LANES-1:0][  STASH_DEPTH-1:0] valid
);

  logic [NUM_LANES-1:0][STASH_DEPTH-1:0] op_mask;
  logic [NUM_LANES-1:0] valid_at_write;

  always_comb begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      op_mask[lane] = op_en[lane] ? STASH_DEPTH'(1) << op_index[lane] : '0;
      valid_at_write[lane] = valid[lane][wr_index];
    end
  end

  // Entry data change only under entries that no lane can hit
  a_write_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> valid_at_write == '0);

  // Valid bits follow the lanes' operations and nothing else
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    a_valid_only_by_op :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> ((valid[lane] ^ $past(
        valid[lane]
    )) & ~$past(
        op_mask[lane]
    )) == '0);

    a_valid_op_applied :
    assert property (@(posedge clk) disable iff (!rst_n) op_en[lane] |=> valid[lane][$past(
        op_index[lane]
    )] == $past(
        op_valid[lane]
    ));
  end

endmodule

bind ar_em_stash ar_em_stash_chk u_em_stash_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_en   (stash.wr_en),
    .wr_index(stash.wr_index),
    .op_en   (op_en),
    .op_index(op_index),
    .op_valid(op_valid),
    .valid   (valid_q)
);
