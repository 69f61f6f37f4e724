# Update engine unit test, at reduced and at full table depths
TESTS += update update_full

update_FILES := dv/unit/update/files.f
update_TOP := ar_update_engine_tb
update_DUT := ar_update_engine
update_SEEDS := $(shell cat dv/tests/cases/update/unit.seeds)
update_TIMEOUT := 600

update_full_FILES := dv/unit/update/files_full.f
update_full_TOP := ar_update_engine_tb
update_full_DUT := ar_update_engine
update_full_SEEDS := $(shell cat dv/tests/cases/update/unit_full.seeds)
update_full_TIMEOUT := 600

# Exact-match messages through the whole update engine, with behavioural lanes
TESTS += update_em

update_em_FILES := dv/unit/update/files_em.f
update_em_TOP := ar_upd_em_tb
update_em_DUT := ar_update_engine
update_em_SEEDS := $(shell cat dv/tests/cases/update/em.seeds)
update_em_PLUSARGS = +seed=$(2)
update_em_TIMEOUT := 600
