// Key builder and both LPM pipelines together, so all start from random state
module ar_lpm_tb_dut
  import ar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ar_slot_if.use_slot slot,
    ar_cfg_if.use_cfg   cfg,
    ar_rd_if.req        vrf_bind_rd,
    ar_rd_if.req        root4_rd,
    ar_rd_if.req        root6_rd,
    ar_rd_if.req        lpm_col_rd  [NUM_COLS],
    ar_rd_if.req        rpf_root4_rd,
    ar_rd_if.req        rpf_root6_rd,
    ar_rd_if.req        rpf_col_rd  [NUM_COLS],
    ar_kb_if            kb,
    ar_src_if.lpm_src   src,
    ar_src_if.lpm_src   rpf_src
);

  ar_key_builder u_key_builder (
      .clk        (clk),
      .rst_n      (rst_n),
      .slot       (slot),
      .cfg        (cfg),
      .vrf_bind_rd(vrf_bind_rd),
      .kb         (kb)
  );

  ar_lpm_pipe u_lpm_pipe (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot      (slot),
      .kb        (kb),
      .root4_rd  (root4_rd),
      .root6_rd  (root6_rd),
      .lpm_col_rd(lpm_col_rd),
      .src       (src)
  );

  ar_lpm_pipe #(
      .RPF         (1'b1),
      .RESULT_STAGE(ST_RPF_MAP)
  ) u_rpf_pipe (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot      (slot),
      .kb        (kb),
      .root4_rd  (rpf_root4_rd),
      .root6_rd  (rpf_root6_rd),
      .lpm_col_rd(rpf_col_rd),
      .src       (rpf_src)
  );

endmodule
