# Exact-match insert engine unit test with behavioural lanes
TESTS += cuckoo

cuckoo_FILES := dv/unit/cuckoo/files.f
cuckoo_TOP := ar_cuckoo_tb
cuckoo_DUT := ar_cuckoo_insert
cuckoo_SEEDS := $(shell cat dv/tests/cases/cuckoo/unit.seeds)
cuckoo_PLUSARGS = +seed=$(2)
cuckoo_TIMEOUT := 900

# Double-width and mixed keys: fill to the first failure, churn, aborts and
# uncorrectable slots, with walks that move halves
CUCKOO_MODES := double mixed
TESTS += $(addprefix cuckoo_,$(CUCKOO_MODES))
$(foreach mode,$(CUCKOO_MODES), \
  $(eval cuckoo_$(mode)_FILES := $(cuckoo_FILES)) \
  $(eval cuckoo_$(mode)_TOP := $(cuckoo_TOP)) \
  $(eval cuckoo_$(mode)_DUT := $(cuckoo_DUT)) \
  $(eval cuckoo_$(mode)_SEEDS := $(cuckoo_SEEDS)) \
  $(eval cuckoo_$(mode)_PLUSARGS = +mode=$(mode) +seed=$$(2)) \
  $(eval cuckoo_$(mode)_TIMEOUT := 900))

# Directed cases: the counterexamples of the cuckoo move model, a stash
# insert after a class limit is lifted, walks that move double-width halves, a
# walker whose cheapest path moves a single and then a half, repairs of
# double-width halves, a home read that waits for the operation port,
# batches past 16 writes, and stash inserts whose free entry turns up between
# the list room check and the stash step
CUCKOO_CASES := batch_view walk_path s4_batch stash_rewrite em_hold limit_lift \
  half_walk half_batch half_locks half_after_single
CUCKOO_CASES += abort_reuse view_merge
CUCKOO_CASES += half_abort half_view wide_walks
CUCKOO_CASES += lock_landing rewrite_many stash_overflow stash_race stash_race_new long_batch
CUCKOO_CASES += repair_order repair_reverse repair_moved repair_locked
CUCKOO_CASES += repair_keep repair_pair repair_orphan
CUCKOO_CASES += home_wait
TESTS += $(addprefix cuckoo_,$(CUCKOO_CASES))
$(foreach case,$(CUCKOO_CASES), \
  $(eval cuckoo_$(case)_FILES := $(cuckoo_FILES)) \
  $(eval cuckoo_$(case)_TOP := $(cuckoo_TOP)) \
  $(eval cuckoo_$(case)_DUT := $(cuckoo_DUT)) \
  $(eval cuckoo_$(case)_SEEDS := $(shell cat dv/tests/cases/cuckoo/directed.seeds)) \
  $(eval cuckoo_$(case)_PLUSARGS = +case=$(case) +seed=$$(2)) \
  $(eval cuckoo_$(case)_TIMEOUT := 300))
