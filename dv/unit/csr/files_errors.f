rtl/pkg/ar_pkg.sv
rtl/csr/ar_csr_errors.sv
dv/unit/csr/ar_csr_errors_tb.sv
