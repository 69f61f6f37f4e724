[tasks]
prove

[options]
mode prove
# Unbounded proof, by k-induction of 2 steps
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS --top ar_frr_live_fv ar_pkg.sv ar_fo_if.sv ar_ram_1r1w.sv ar_lane_fifo.sv ar_fo_log.sv ar_live_map.sv ar_frr_live_fv.sv
prep -top ar_frr_live_fv
memory_map
opt -fast

[files]
rtl/pkg/ar_pkg.sv
rtl/if/ar_fo_if.sv
rtl/mem/ar_ram_1r1w.sv
rtl/lane/ar_lane_fifo.sv
rtl/lane/ar_fo_log.sv
rtl/lane/ar_live_map.sv
formal/ar_frr_live_fv.sv
