rtl/pkg/ar_pkg.sv
rtl/if/ar_rd_if.sv
rtl/if/ar_kb_if.sv
rtl/if/ar_src_if.sv
rtl/if/ar_stash_if.sv
rtl/if/ar_stash_op_if.sv
rtl/em/ar_em_stash.sv
rtl/em/ar_em_engine.sv
rtl/check/ar_em_engine_chk.sv
rtl/check/ar_em_stash_chk.sv
dv/unit/em/ar_em_tb_pkg.sv
dv/unit/em/ar_em_tb_rd.sv
dv/unit/em/ar_em_tb_dut.sv
dv/unit/em/ar_em_tb.sv
