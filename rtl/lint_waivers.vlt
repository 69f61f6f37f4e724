`verilator_config
// Constants of units not built yet, and constants the testbench reads
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/ar_pkg.sv"
// An interface instance is named after its payload (op.op, slot.slot)
lint_off -rule VARHIDDEN -file "*rtl/if/*"
// The ACL takes its rule set at stage 3 (acl_root_set) and the binding error travels with the
// hashes, so these copies at stage 4 have no reader
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ar_kb_if.sv" -match "*'keys'*"
// Node bits above the IPv6 leaf results are reserved
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ar_rd_if.sv" -match "*'data'[511:488]*"
// Interfaces of the exact-match, ACL, fast-reroute and statistics units, which have no
// reader on one side until those units are built
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ar_count_if.sv" -match "*'ret'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ar_count_if.sv" -match "*'count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ar_fo_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ar_stat_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ar_rd_if.sv"
