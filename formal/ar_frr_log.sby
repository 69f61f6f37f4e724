[tasks]
prove

[options]
mode prove
# Unbounded proof, by k-induction of 3 steps
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS --top ar_frr_log_fv ar_pkg.sv ar_ram_1r1w.sv ar_ram_1r1w_view_fv.sv ar_lane_fifo.sv ar_fo_log.sv ar_frr_log_fv.sv
prep -top ar_frr_log_fv
memory_map
opt -fast

[files]
rtl/pkg/ar_pkg.sv
rtl/mem/ar_ram_1r1w.sv
formal/ar_ram_1r1w_view_fv.sv
rtl/lane/ar_lane_fifo.sv
rtl/lane/ar_fo_log.sv
formal/ar_frr_log_fv.sv
