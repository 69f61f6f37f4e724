[tasks]
single
single_cover
moves
moves_cover
bmc
replace
replace_cover

[options]
# A counterexample is written to VCD by simulating its witness, because
# reading every signal back from the solver took longer than the proof
single: vcd_sim on
moves: vcd_sim on
bmc: vcd_sim on
replace: vcd_sim on
single: mode bmc
single: depth 22
single_cover: mode cover
single_cover: depth 22
single_cover: vcd off
moves: mode bmc
moves: depth 30
moves_cover: mode cover
moves_cover: depth 30
moves_cover: vcd off
bmc: mode bmc
bmc: depth 22
replace: mode bmc
replace: depth 30
replace_cover: mode cover
replace_cover: depth 30
replace_cover: vcd off

[engines]
smtbmc bitwuzla

[script]
# Small sizes: 16 slots per table, 4 significant key bits, single-width
# messages. The runs take idle lanes at kick-out bound 1, except bmc, which
# takes free lanes at bound 2, and replace, which takes idle lanes at bound 2
# and answers quad reads from a filled table.
single: read_slang -U SYNTHESIS -G KEY_BITS=4 -G KICK_MAX=1 -G WIDE_KEYS=0 -G IDLE_LANES=1 --top ar_cuckoo_move_fv ar_pkg.sv ar_upd_pkg.sv ar_emq_if.sv ar_stash_if.sv ar_em_req_if.sv ar_crc16.sv ar_cuckoo_hash.sv ar_cuckoo_slot_query.sv ar_cuckoo_home.sv ar_cuckoo_path.sv ar_cuckoo_pending.sv ar_cuckoo_locks.sv ar_cuckoo_stash.sv ar_cuckoo_plan.sv ar_cuckoo_walk.sv ar_cuckoo_frontier.sv ar_cuckoo_batch.sv ar_cuckoo_counts.sv ar_cuckoo_intake.sv ar_cuckoo_insert.sv ar_cuckoo_move_fv.sv
single_cover: read_slang -U SYNTHESIS -G KEY_BITS=4 -G KICK_MAX=1 -G WIDE_KEYS=0 -G IDLE_LANES=1 -G COVERS=1 --top ar_cuckoo_move_fv ar_pkg.sv ar_upd_pkg.sv ar_emq_if.sv ar_stash_if.sv ar_em_req_if.sv ar_crc16.sv ar_cuckoo_hash.sv ar_cuckoo_slot_query.sv ar_cuckoo_home.sv ar_cuckoo_path.sv ar_cuckoo_pending.sv ar_cuckoo_locks.sv ar_cuckoo_stash.sv ar_cuckoo_plan.sv ar_cuckoo_walk.sv ar_cuckoo_frontier.sv ar_cuckoo_batch.sv ar_cuckoo_counts.sv ar_cuckoo_intake.sv ar_cuckoo_insert.sv ar_cuckoo_move_fv.sv
moves: read_slang -U SYNTHESIS -G KEY_BITS=4 -G KICK_MAX=1 -G WIDE_KEYS=0 -G IDLE_LANES=1 --top ar_cuckoo_move_fv ar_pkg.sv ar_upd_pkg.sv ar_emq_if.sv ar_stash_if.sv ar_em_req_if.sv ar_crc16.sv ar_cuckoo_hash.sv ar_cuckoo_slot_query.sv ar_cuckoo_home.sv ar_cuckoo_path.sv ar_cuckoo_pending.sv ar_cuckoo_locks.sv ar_cuckoo_stash.sv ar_cuckoo_plan.sv ar_cuckoo_walk.sv ar_cuckoo_frontier.sv ar_cuckoo_batch.sv ar_cuckoo_counts.sv ar_cuckoo_intake.sv ar_cuckoo_insert.sv ar_cuckoo_move_fv.sv
moves_cover: read_slang -U SYNTHESIS -G KEY_BITS=4 -G KICK_MAX=1 -G WIDE_KEYS=0 -G IDLE_LANES=1 -G COVERS=3 --top ar_cuckoo_move_fv ar_pkg.sv ar_upd_pkg.sv ar_emq_if.sv ar_stash_if.sv ar_em_req_if.sv ar_crc16.sv ar_cuckoo_hash.sv ar_cuckoo_slot_query.sv ar_cuckoo_home.sv ar_cuckoo_path.sv ar_cuckoo_pending.sv ar_cuckoo_locks.sv ar_cuckoo_stash.sv ar_cuckoo_plan.sv ar_cuckoo_walk.sv ar_cuckoo_frontier.sv ar_cuckoo_batch.sv ar_cuckoo_counts.sv ar_cuckoo_intake.sv ar_cuckoo_insert.sv ar_cuckoo_move_fv.sv
bmc: read_slang -U SYNTHESIS -G KEY_BITS=4 -G KICK_MAX=2 -G WIDE_KEYS=0 --top ar_cuckoo_move_fv ar_pkg.sv ar_upd_pkg.sv ar_emq_if.sv ar_stash_if.sv ar_em_req_if.sv ar_crc16.sv ar_cuckoo_hash.sv ar_cuckoo_slot_query.sv ar_cuckoo_home.sv ar_cuckoo_path.sv ar_cuckoo_pending.sv ar_cuckoo_locks.sv ar_cuckoo_stash.sv ar_cuckoo_plan.sv ar_cuckoo_walk.sv ar_cuckoo_frontier.sv ar_cuckoo_batch.sv ar_cuckoo_counts.sv ar_cuckoo_intake.sv ar_cuckoo_insert.sv ar_cuckoo_move_fv.sv
replace: read_slang -U SYNTHESIS -G KEY_BITS=4 -G KICK_MAX=2 -G WIDE_KEYS=0 -G IDLE_LANES=1 -G FILLED=1 --top ar_cuckoo_move_fv ar_pkg.sv ar_upd_pkg.sv ar_emq_if.sv ar_stash_if.sv ar_em_req_if.sv ar_crc16.sv ar_cuckoo_hash.sv ar_cuckoo_slot_query.sv ar_cuckoo_home.sv ar_cuckoo_path.sv ar_cuckoo_pending.sv ar_cuckoo_locks.sv ar_cuckoo_stash.sv ar_cuckoo_plan.sv ar_cuckoo_walk.sv ar_cuckoo_frontier.sv ar_cuckoo_batch.sv ar_cuckoo_counts.sv ar_cuckoo_intake.sv ar_cuckoo_insert.sv ar_cuckoo_move_fv.sv
replace_cover: read_slang -U SYNTHESIS -G KEY_BITS=4 -G KICK_MAX=2 -G WIDE_KEYS=0 -G IDLE_LANES=1 -G FILLED=1 -G COVERS=2 --top ar_cuckoo_move_fv ar_pkg.sv ar_upd_pkg.sv ar_emq_if.sv ar_stash_if.sv ar_em_req_if.sv ar_crc16.sv ar_cuckoo_hash.sv ar_cuckoo_slot_query.sv ar_cuckoo_home.sv ar_cuckoo_path.sv ar_cuckoo_pending.sv ar_cuckoo_locks.sv ar_cuckoo_stash.sv ar_cuckoo_plan.sv ar_cuckoo_walk.sv ar_cuckoo_frontier.sv ar_cuckoo_batch.sv ar_cuckoo_counts.sv ar_cuckoo_intake.sv ar_cuckoo_insert.sv ar_cuckoo_move_fv.sv
prep -top ar_cuckoo_move_fv
# Slot indices are free values, which the moves must be safe for anyway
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
formal/ar_cuckoo_move_fv.sv
