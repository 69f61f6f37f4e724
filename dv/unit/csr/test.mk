# Register block unit test
TESTS += csr
csr_FILES := dv/unit/csr/files.f
csr_TOP := ar_csr_tb
csr_DUT := ar_csr
csr_SEEDS := $(shell cat dv/tests/cases/csr/unit.seeds)
# The run rules expand PLUSARGS where $(2) is the seed
csr_PLUSARGS = +seed=$(2)
# The timeout also bounds the Verilator build of this testbench, which takes
# about 20 minutes when the machine is shared
csr_TIMEOUT := 1800

# Update and table error registers driven to saturation
TESTS += csr_errors
csr_errors_FILES := dv/unit/csr/files_errors.f
csr_errors_TOP := ar_csr_errors_tb
csr_errors_DUT := ar_csr_errors
csr_errors_SEEDS := $(shell cat dv/tests/cases/csr/errors.seeds)
csr_errors_PLUSARGS = +seed=$(2)
csr_errors_TIMEOUT := 900
