[tasks]
prove

[options]
prove: mode prove
prove: depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS --top ar_cuckoo_phase_fv ar_pkg.sv ar_upd_pkg.sv ar_emq_if.sv ar_stash_if.sv ar_em_req_if.sv ar_crc16.sv ar_cuckoo_hash.sv ar_cuckoo_slot_query.sv ar_cuckoo_home.sv ar_cuckoo_path.sv ar_cuckoo_pending.sv ar_cuckoo_locks.sv ar_cuckoo_stash.sv ar_cuckoo_plan.sv ar_cuckoo_walk.sv ar_cuckoo_frontier.sv ar_cuckoo_batch.sv ar_cuckoo_counts.sv ar_cuckoo_intake.sv ar_cuckoo_insert.sv ar_cuckoo_phase_fv.sv
prep -top ar_cuckoo_phase_fv
# Slot indices are free values, which the state sequence does not depend on
cutpoint w:u_dut.u_intake.hash_out
memory_map
opt -fast

[files]
rtl/pkg/ar_pkg.sv
rtl/update/ar_upd_pkg.sv
rtl/if/ar_emq_if.sv
rtl/if/ar_stash_if.sv
rtl/if/ar_em_req_if.sv
rtl/search/ar_crc16.sv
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
formal/ar_cuckoo_phase_fv.sv
