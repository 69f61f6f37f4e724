# Exact-match engines and stash, at full table depth and at 64 slots per table
TESTS += em em_small

em_FILES := dv/unit/em/files.f
em_TOP := ar_em_tb
em_DUT := ar_em_tb_dut
em_SEEDS := $(shell cat dv/tests/cases/em/unit.seeds)
em_PLUSARGS = +seed=$(2)
em_TIMEOUT := 900

em_small_FILES := dv/unit/em/files_small.f
em_small_TOP := ar_em_tb
em_small_DUT := ar_em_tb_dut
em_small_SEEDS := $(shell cat dv/tests/cases/em/small.seeds)
em_small_PLUSARGS = +seed=$(2)
em_small_TIMEOUT := 900
