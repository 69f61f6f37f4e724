# Gold and gate insert engines side by side at the small sizes of the move
# proof, with every output and register compared
[tasks]
prove

[options]
prove: mode prove
prove: depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -G KEY_BITS=4 -G KICK_MAX=2 -G WIDE_KEYS=0 --top m080_fv ar_pkg.sv ar_upd_pkg.sv ar_emq_if.sv ar_stash_if.sv ar_em_req_if.sv ar_crc16.sv ar_cuckoo_hash.sv ar_cuckoo_slot_query.sv ar_cuckoo_home.sv ar_cuckoo_path.sv ar_cuckoo_pending.sv ar_cuckoo_locks.sv ar_cuckoo_stash.sv ar_cuckoo_plan.sv ar_cuckoo_walk.sv ar_cuckoo_frontier.sv ar_cuckoo_batch.sv ar_cuckoo_counts.sv ar_cuckoo_intake.sv ar_cuckoo_insert.sv gate_ar_cuckoo_hash.sv gate_ar_cuckoo_slot_query.sv gate_ar_cuckoo_home.sv gate_ar_cuckoo_path.sv gate_ar_cuckoo_pending.sv gate_ar_cuckoo_locks.sv gate_ar_cuckoo_stash.sv gate_ar_cuckoo_plan.sv gate_ar_cuckoo_walk.sv gate_ar_cuckoo_frontier.sv gate_ar_cuckoo_batch.sv gate_ar_cuckoo_counts.sv gate_ar_cuckoo_intake.sv gate_ar_cuckoo_insert.sv m080_fv.sv
prep -top m080_fv
memory_map
opt -fast

[files]
ar_pkg.sv
ar_upd_pkg.sv
ar_emq_if.sv
ar_stash_if.sv
ar_em_req_if.sv
ar_crc16.sv
ar_cuckoo_hash.sv
ar_cuckoo_slot_query.sv
ar_cuckoo_home.sv
ar_cuckoo_path.sv
ar_cuckoo_pending.sv
ar_cuckoo_locks.sv
ar_cuckoo_stash.sv
ar_cuckoo_plan.sv
ar_cuckoo_walk.sv
ar_cuckoo_frontier.sv
ar_cuckoo_batch.sv
ar_cuckoo_counts.sv
ar_cuckoo_intake.sv
ar_cuckoo_insert.sv
gate_ar_cuckoo_hash.sv
gate_ar_cuckoo_slot_query.sv
gate_ar_cuckoo_home.sv
gate_ar_cuckoo_path.sv
gate_ar_cuckoo_pending.sv
gate_ar_cuckoo_locks.sv
gate_ar_cuckoo_stash.sv
gate_ar_cuckoo_plan.sv
gate_ar_cuckoo_walk.sv
gate_ar_cuckoo_frontier.sv
gate_ar_cuckoo_batch.sv
gate_ar_cuckoo_counts.sv
gate_ar_cuckoo_intake.sv
gate_ar_cuckoo_insert.sv
m080_fv.sv
m080_pairs.svh
