[tasks]
depth4
depth32
depth64
depth128

[options]
mode prove
# Unbounded proof, by k-induction of 3 steps
depth 3

[engines]
smtbmc bitwuzla

[script]
depth4: read_slang -U SYNTHESIS --top ar_lane_fifo_fv -G DEPTH=4 -G WIDTH=2 ar_ram_1r1w.sv ar_ram_1r1w_view_fv.sv ar_lane_fifo.sv ar_lane_fifo_fv.sv
depth32: read_slang -U SYNTHESIS --top ar_lane_fifo_fv -G DEPTH=32 -G WIDTH=2 ar_ram_1r1w.sv ar_ram_1r1w_view_fv.sv ar_lane_fifo.sv ar_lane_fifo_fv.sv
depth64: read_slang -U SYNTHESIS --top ar_lane_fifo_fv -G DEPTH=64 -G WIDTH=2 ar_ram_1r1w.sv ar_ram_1r1w_view_fv.sv ar_lane_fifo.sv ar_lane_fifo_fv.sv
depth128: read_slang -U SYNTHESIS --top ar_lane_fifo_fv -G DEPTH=128 -G WIDTH=2 ar_ram_1r1w.sv ar_ram_1r1w_view_fv.sv ar_lane_fifo.sv ar_lane_fifo_fv.sv
prep -top ar_lane_fifo_fv
memory_map
opt -fast

[files]
rtl/mem/ar_ram_1r1w.sv
formal/ar_ram_1r1w_view_fv.sv
rtl/lane/ar_lane_fifo.sv
formal/ar_lane_fifo_fv.sv
