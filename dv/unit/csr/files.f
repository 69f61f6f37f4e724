rtl/pkg/ar_pkg.sv
rtl/if/ar_stat_if.sv
rtl/if/ar_rdret_if.sv
rtl/if/ar_fo_if.sv
rtl/csr/ar_csr_counters.sv
rtl/csr/ar_csr_errors.sv
rtl/csr/ar_csr.sv
rtl/check/ar_csr_chk.sv
rtl/check/ar_hold_chk.sv
dv/unit/csr/ar_csr_hold.sv
dv/unit/csr/ar_csr_tb.sv
