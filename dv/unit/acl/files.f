rtl/pkg/ar_pkg.sv
rtl/if/ar_rd_if.sv
rtl/if/ar_slot_if.sv
rtl/if/ar_kb_if.sv
rtl/if/ar_src_if.sv
rtl/if/ar_cfg_if.sv
rtl/if/ar_count_if.sv
rtl/search/ar_crc16.sv
rtl/search/ar_bound_index.sv
rtl/mem/ar_ram_1r1w.sv
rtl/mem/ar_tmem_pkg.sv
rtl/mem/ar_secded_enc.sv
rtl/mem/ar_secded_dec.sv
rtl/acl/ar_acl_window.sv
rtl/acl/ar_acl_hash.sv
rtl/acl/ar_acl_insn.sv
rtl/acl/ar_acl_root.sv
rtl/acl/ar_acl_check.sv
rtl/acl/ar_acl_pipe.sv
rtl/acl/ar_acl_increment.sv
rtl/acl/ar_acl_count.sv
rtl/check/ar_acl_pipe_chk.sv
rtl/check/ar_acl_count_chk.sv
dv/unit/acl/ar_acl_tb_pkg.sv
dv/unit/acl/ar_acl_tb_rd.sv
dv/unit/acl/ar_acl_tb_dut.sv
dv/unit/acl/ar_acl_tb.sv
