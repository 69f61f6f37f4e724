// ACL pipeline and hit counters together, so both start from random state
module ar_acl_tb_dut
  import ar_pkg::*;
(
    input logic clk,
    input logic rst_n,

           ar_slot_if.use_slot slot,
           ar_kb_if.use_kb     kb,
           ar_cfg_if.use_cfg   cfg,
           ar_rd_if.req        acl_col_rd [       NUM_COLS],
           ar_rd_if.req        acl_rule_rd[ACL_RULE_COPIES],
           ar_src_if           src,
           ar_count_if.counter count,
    output logic               acl_hit,
    output logic               init_done
);

  ar_acl_pipe u_acl (
      .clk        (clk),
      .rst_n      (rst_n),
      .slot       (slot),
      .kb         (kb),
      .cfg        (cfg),
      .acl_col_rd (acl_col_rd),
      .acl_rule_rd(acl_rule_rd),
      .src        (src)
  );

  ar_acl_count u_acl_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .result   (src.acl),
      .count    (count),
      .acl_hit  (acl_hit),
      .init_done(init_done)
  );

endmodule
