[tasks]
issue
context
mark
release

[options]
mode prove
# Unbounded proof, by k-induction of 3 steps
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS --top ar_lane_ctrl_fv ar_pkg.sv ar_slot_if.sv ar_wave_if.sv ar_res_if.sv ar_ram_1r1w.sv ar_lane_fifo.sv ar_lane_ctrl.sv ar_lane_ctrl_fv.sv
prep -top ar_lane_ctrl_fv
issue: chformal -assert -remove c:f_credit c:f_result_* c:*f_release_* c:*f_context_*
issue: chformal -assume -remove c:a_context_queue c:a_result_queue
context: chformal -assert -remove c:f_credit c:f_result_* c:*f_release_* c:*f_context_mark_*
context: chformal -assume -remove c:a_result_queue
context: chformal -assert2assume c:f_slip_use c:f_key_* c:f_no_idle_* c:f_wave_* c:f_last_* c:f_epoch_* c:f_retire c:*f_inv_*
mark: chformal -assert -remove c:f_credit c:f_result_* c:*f_release_*
mark: chformal -assume -remove c:a_result_queue
mark: chformal -assert2assume c:f_slip_use c:f_key_* c:f_no_idle_* c:f_wave_* c:f_last_* c:f_epoch_* c:f_retire c:*f_inv_* c:f_context_use c:f_context_push c:*f_context_inv_*
release: chformal -assert2assume c:f_slip_use c:f_key_* c:f_no_idle_* c:f_wave_* c:f_last_* c:f_epoch_* c:f_retire c:*f_inv_* c:*f_context_*
# The FIFO outputs are driven from the harness's reference queues
cutpoint w:u_dut.slip_head_valid w:u_dut.slip_head w:u_dut.slip_count
cutpoint w:u_dut.ctx_head_valid w:u_dut.ctx_head w:u_dut.ctx_count
cutpoint w:u_dut.result_head_valid w:u_dut.result_head w:u_dut.result_count
opt_clean
memory_map
opt -fast

[files]
rtl/pkg/ar_pkg.sv
rtl/if/ar_slot_if.sv
rtl/if/ar_wave_if.sv
rtl/if/ar_res_if.sv
rtl/mem/ar_ram_1r1w.sv
rtl/lane/ar_lane_fifo.sv
rtl/lane/ar_lane_ctrl.sv
formal/ar_lane_ctrl_fv.sv
