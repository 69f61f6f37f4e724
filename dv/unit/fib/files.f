rtl/pkg/ar_pkg.sv
rtl/if/ar_rd_if.sv
rtl/if/ar_kb_if.sv
rtl/if/ar_src_if.sv
rtl/if/ar_dec_if.sv
rtl/if/ar_res_if.sv
rtl/if/ar_rpf_if.sv
rtl/if/ar_cfg_if.sv
rtl/search/ar_crc16.sv
rtl/result/ar_result_builder.sv
rtl/result/ar_frr_selector.sv
rtl/result/ar_fib_resolver.sv
rtl/check/ar_result_builder_chk.sv
rtl/check/ar_fib_resolver_chk.sv
rtl/check/ar_frr_selector_chk.sv
dv/unit/fib/ar_fib_tb_port.sv
dv/unit/fib/ar_fib_tb.sv
