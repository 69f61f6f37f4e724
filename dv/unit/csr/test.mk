# Register block unit test
TESTS += csr
csr_FILES := dv/unit/csr/files.f
csr_TOP := ar_csr_tb
csr_DUT := ar_csr
csr_SEEDS := 1 2
csr_TIMEOUT := 600
