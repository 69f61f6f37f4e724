rtl/pkg/ar_pkg.sv
rtl/if/ar_rd_if.sv
rtl/if/ar_kb_if.sv
rtl/if/ar_src_if.sv
rtl/if/ar_rpf_if.sv
rtl/rpf/ar_rpf_check.sv
rtl/check/ar_rpf_check_chk.sv
dv/unit/rpf/ar_rpf_tb.sv
