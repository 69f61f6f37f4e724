// Both lanes' exact-match engines and the stash, so all start from random state
module ar_em_tb_dut
  import ar_pkg::*;
#(
    parameter int unsigned TABLE_SHIFT = 0
) (
    input logic clk,
    input logic rst_n,

    ar_kb_if.use_kb    kb0,
    ar_kb_if.use_kb    kb1,
    ar_rd_if.req       em_rd0  [NUM_EM_TABLES],
    ar_rd_if.req       em_rd1  [NUM_EM_TABLES],
    ar_stash_if        stash,
    ar_stash_op_if.dst stash_op[    NUM_LANES],
    ar_src_if.em_src   src0,
    ar_src_if.em_src   src1,

    output logic [NUM_LANES-1:0] em_hit,
    output logic [NUM_LANES-1:0] stash_hit
);

  ar_em_stash u_stash (
      .clk     (clk),
      .rst_n   (rst_n),
      .stash   (stash),
      .stash_op(stash_op)
  );

  ar_em_engine #(
      .LANE       (0),
      .TABLE_SHIFT(TABLE_SHIFT)
  ) u_em0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .kb       (kb0),
      .em_rd    (em_rd0),
      .stash    (stash),
      .src      (src0),
      .em_hit   (em_hit[0]),
      .stash_hit(stash_hit[0])
  );

  ar_em_engine #(
      .LANE       (1),
      .TABLE_SHIFT(TABLE_SHIFT)
  ) u_em1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .kb       (kb1),
      .em_rd    (em_rd1),
      .stash    (stash),
      .src      (src1),
      .em_hit   (em_hit[1]),
      .stash_hit(stash_hit[1])
  );

endmodule
