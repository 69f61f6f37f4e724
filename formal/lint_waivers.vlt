`verilator_config
// A proof starts from the initial values of its harness, which then drive reset
lint_off -rule PROCASSINIT -file "*formal/ar_*_fv.sv"
// A harness for one unit reads only part of the table memory package
lint_off -rule UNUSEDPARAM -file "*rtl/mem/ar_tmem_pkg.sv"
