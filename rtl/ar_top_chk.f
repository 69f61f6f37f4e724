rtl/check/ar_acl_count_chk.sv
rtl/check/ar_acl_pipe_chk.sv
rtl/check/ar_csr_chk.sv
rtl/check/ar_em_engine_chk.sv
rtl/check/ar_em_stash_chk.sv
rtl/check/ar_cuckoo_insert_chk.sv
rtl/check/ar_emq_merge_chk.sv
rtl/check/ar_fib_resolver_chk.sv
rtl/check/ar_frr_selector_chk.sv
rtl/check/ar_frr_live_chk.sv
rtl/check/ar_frr_log_chk.sv
rtl/check/ar_hold_chk.sv
rtl/check/ar_lane_ctrl_chk.sv
rtl/check/ar_lpm_pipe_chk.sv
rtl/check/ar_port_chk.sv
rtl/check/ar_rpf_check_chk.sv
rtl/check/ar_result_builder_chk.sv
rtl/check/ar_table_mem_chk.sv
rtl/check/ar_tmem_column_chk.sv
rtl/check/ar_update_engine_chk.sv
formal/ar_lane_sva.sv
formal/ar_lane_fifo_sva.sv
formal/ar_wave_sva.sv
