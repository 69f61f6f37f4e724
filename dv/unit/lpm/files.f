rtl/pkg/ar_pkg.sv
rtl/if/ar_rd_if.sv
rtl/if/ar_slot_if.sv
rtl/if/ar_kb_if.sv
rtl/if/ar_src_if.sv
rtl/if/ar_cfg_if.sv
rtl/search/ar_crc16.sv
rtl/search/ar_byte_select.sv
rtl/search/ar_key_builder.sv
rtl/search/ar_bound_index.sv
rtl/search/ar_lpm_compare.sv
rtl/search/ar_lpm_pipe.sv
rtl/check/ar_lpm_pipe_chk.sv
dv/unit/lpm/ar_lpm_tb_pkg.sv
dv/unit/lpm/ar_lpm_tb_rd.sv
dv/unit/lpm/ar_lpm_tb_dut.sv
dv/unit/lpm/ar_lpm_tb.sv
