# Exact-match insert engine unit test with behavioural lanes
TESTS += cuckoo

cuckoo_FILES := dv/unit/cuckoo/files.f
cuckoo_TOP := ar_cuckoo_tb
cuckoo_DUT := ar_cuckoo_insert
cuckoo_SEEDS := $(shell cat dv/tests/cases/cuckoo/unit.seeds)
cuckoo_TIMEOUT := 900
