rtl/pkg/ar_pkg.sv
rtl/mem/ar_tmem_pkg.sv
rtl/update/ar_upd_pkg.sv
rtl/if/ar_rd_if.sv
rtl/if/ar_slot_if.sv
rtl/if/ar_op_if.sv
rtl/if/ar_rdret_if.sv
rtl/if/ar_wave_if.sv
rtl/if/ar_kb_if.sv
rtl/if/ar_src_if.sv
rtl/if/ar_dec_if.sv
rtl/if/ar_res_if.sv
rtl/if/ar_cfg_if.sv
rtl/if/ar_stat_if.sv
rtl/if/ar_emq_if.sv
rtl/if/ar_stash_op_if.sv
rtl/if/ar_stash_if.sv
rtl/if/ar_em_req_if.sv
rtl/if/ar_count_if.sv
rtl/if/ar_fo_if.sv
rtl/if/ar_rpf_if.sv
rtl/mem/ar_ram_pkg.sv
rtl/mem/ar_ram_tile_read.sv
rtl/mem/ar_ram_sp.sv
rtl/mem/ar_ram_1r1w.sv
rtl/mem/ar_secded_enc.sv
rtl/mem/ar_secded_dec.sv
rtl/mem/ar_tmem_ram.sv
rtl/mem/ar_tmem_table.sv
rtl/mem/ar_tmem_copies.sv
rtl/mem/ar_tmem_column.sv
rtl/mem/ar_tmem_fib.sv
rtl/mem/ar_tmem_rpf.sv
rtl/mem/ar_tmem_pend.sv
rtl/mem/ar_tmem_port.sv
rtl/mem/ar_tmem_cfg_regs.sv
rtl/mem/ar_tmem_cfg_small.sv
rtl/mem/ar_tmem_cfg.sv
rtl/mem/ar_tmem_wave.sv
rtl/mem/ar_tmem_encode.sv
rtl/mem/ar_tmem_decode.sv
rtl/mem/ar_tmem_dispatch.sv
rtl/mem/ar_tmem_quad.sv
rtl/mem/ar_tmem_read.sv
rtl/mem/ar_tmem_scrub.sv
rtl/mem/ar_tmem_report.sv
rtl/mem/ar_tmem_init.sv
rtl/mem/ar_table_mem.sv
rtl/lane/ar_lane_fifo.sv
rtl/lane/ar_lane_ctrl.sv
rtl/lane/ar_live_map.sv
rtl/lane/ar_fo_log.sv
rtl/search/ar_byte_select.sv
rtl/search/ar_crc16.sv
rtl/search/ar_key_builder.sv
rtl/search/ar_bound_index.sv
rtl/search/ar_lpm_compare.sv
rtl/search/ar_lpm_pipe.sv
rtl/rpf/ar_rpf_check.sv
rtl/em/ar_em_stash.sv
rtl/em/ar_em_engine.sv
rtl/acl/ar_acl_window.sv
rtl/acl/ar_acl_hash.sv
rtl/acl/ar_acl_insn.sv
rtl/acl/ar_acl_root.sv
rtl/acl/ar_acl_check.sv
rtl/acl/ar_acl_pipe.sv
rtl/acl/ar_acl_increment.sv
rtl/acl/ar_acl_count.sv
rtl/result/ar_result_builder.sv
rtl/result/ar_frr_selector.sv
rtl/result/ar_fib_resolver.sv
rtl/em/ar_cuckoo_hash.sv
rtl/em/ar_cuckoo_slot_query.sv
rtl/em/ar_cuckoo_home.sv
rtl/em/ar_cuckoo_path.sv
rtl/em/ar_cuckoo_pending.sv
rtl/em/ar_cuckoo_locks.sv
rtl/em/ar_cuckoo_stash.sv
rtl/em/ar_cuckoo_plan.sv
rtl/em/ar_cuckoo_walk.sv
rtl/em/ar_cuckoo_frontier.sv
rtl/em/ar_cuckoo_batch.sv
rtl/em/ar_cuckoo_counts.sv
rtl/em/ar_cuckoo_intake.sv
rtl/em/ar_cuckoo_insert.sv
rtl/em/ar_emq_merge.sv
rtl/update/ar_upd_header_check.sv
rtl/update/ar_upd_parser.sv
rtl/update/ar_upd_commit_sort.sv
rtl/update/ar_op_queue.sv
rtl/update/ar_completion.sv
rtl/update/ar_update_engine.sv
rtl/csr/ar_csr_counters.sv
rtl/csr/ar_csr_errors.sv
rtl/csr/ar_csr.sv
rtl/top/ar_top.sv
