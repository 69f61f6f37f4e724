rtl/pkg/ar_pkg.sv
rtl/if/ar_op_if.sv
rtl/if/ar_wave_if.sv
rtl/if/ar_stat_if.sv
rtl/if/ar_emq_if.sv
rtl/if/ar_stash_if.sv
rtl/if/ar_em_req_if.sv
rtl/mem/ar_ram_1r1w.sv
rtl/search/ar_crc16.sv
rtl/update/ar_upd_pkg.sv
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
rtl/update/ar_upd_header_check.sv
rtl/update/ar_upd_parser.sv
rtl/update/ar_upd_commit_sort.sv
rtl/update/ar_op_queue.sv
rtl/update/ar_completion.sv
rtl/update/ar_update_engine.sv
rtl/check/ar_cuckoo_insert_chk.sv
rtl/check/ar_update_engine_chk.sv
rtl/check/ar_hold_chk.sv
dv/unit/update/ar_update_engine_hold.sv
dv/unit/update/ar_tb_prng_pkg.sv
dv/unit/update/ar_upd_tb_pkg.sv
dv/unit/update/ar_upd_tb_stat.sv
dv/unit/update/ar_update_engine_tb.sv
