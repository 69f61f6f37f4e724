rtl/pkg/ar_pkg.sv
rtl/if/ar_slot_if.sv
rtl/if/ar_wave_if.sv
rtl/if/ar_res_if.sv
rtl/mem/ar_ram_1r1w.sv
rtl/lane/ar_lane_fifo.sv
rtl/lane/ar_lane_ctrl.sv
rtl/check/ar_lane_ctrl_chk.sv
formal/ar_lane_sva.sv
formal/ar_lane_fifo_sva.sv
dv/unit/lane_ctrl/ar_lane_ctrl_tb.sv
