# Reverse-path check: map and set reads, verdict and counter pulses
TESTS += rpf
rpf_FILES := dv/unit/rpf/files.f
rpf_TOP := ar_rpf_tb
rpf_DUT := ar_rpf_check
rpf_SEEDS := $(shell cat dv/tests/cases/rpf/unit.seeds)
rpf_TIMEOUT := 600
