rtl/pkg/ar_pkg.sv
rtl/if/ar_fo_if.sv
rtl/mem/ar_ram_1r1w.sv
rtl/lane/ar_lane_fifo.sv
rtl/lane/ar_fo_log.sv
rtl/lane/ar_live_map.sv
rtl/check/ar_frr_live_chk.sv
rtl/check/ar_frr_log_chk.sv
dv/unit/fib/ar_live_tb.sv
