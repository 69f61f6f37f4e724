# Key builder and LPM pipeline
TESTS += lpm
lpm_FILES := dv/unit/lpm/files.f
lpm_TOP := ar_lpm_tb
lpm_DUT := ar_lpm_tb_dut
lpm_SEEDS := 1 2 3 4
lpm_TIMEOUT := 600
