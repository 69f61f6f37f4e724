// ACL pipeline and hit counters together, so both start from random state
module ar_acl_tb_dut
  import ar_pkg::*;
(
    input logic clk,
    input logic rst_n,

           ar_slot_if.use_slot slot,
           ar_kb_if.use_kb     kb,
           ar_cfg_if.use_cfg   cfg,
           ar_rd_if.req        acl_col_rd  [       NUM_COLS],
           ar_rd_if.req        acl_rule_rd [ACL_RULE_COPIES],
           ar_src_if           src,
           ar_count_if.counter count,
           ar_count_if.counter narrow_count,
    output logic               acl_hit,
    output logic               init_done
);

  logic counter_init_done;
  logic narrow_init_done;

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
      .init_done(counter_init_done)
  );

  // A copy with an 8-bit low half, so that the kept carry is taken often
  ar_acl_count #(
      .LOW_W(8)
  ) u_narrow_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .result   (src.acl),
      .count    (narrow_count),
      .acl_hit  (),
      .init_done(narrow_init_done)
  );

  assign init_done = counter_init_done && narrow_init_done;

endmodule
