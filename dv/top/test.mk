# Top-level tests of ar_top against the reference model

TOP_TESTS := smoke random reset reset_wait upd_commit16 upd_adjacent upd_b2b upd_behind_wave upd_repoint \
  upd_shrink upd_malformed rate ecc indirect live carve \
  frr_bound frr_spread frr_policy frr_shrink frr_events
TOP_TESTS += acl acl_batch acl_count acl_carve
TOP_TESTS += rpf_mix rpf_cases

TOP_CXX := $(sort $(wildcard dv/model/*.cpp dv/harness/*.cpp))
TOP_CXX_INCLUDES := dv/model dv/harness
TOP_SEED_DIR := dv/tests/cases/top

# Insert, delete and repair messages, the exact-match counters and every table
# error of a cycle are checked
EXACT_ENGINE := +exact_engine +exact_counters +error_counts

define top_test
TESTS += top_$(1)
top_$(1)_FILES := dv/top/tb.f
top_$(1)_TOP := tb_top
top_$(1)_DUT := ar_top
top_$(1)_SEEDS := $$(shell cat $(TOP_SEED_DIR)/$(1).seeds)
top_$(1)_CXX := $(TOP_CXX)
top_$(1)_CXX_INCLUDES := $(TOP_CXX_INCLUDES)
top_$(1)_PLUSARGS := +test=$(1) $(EXACT_ENGINE)
top_$(1)_TIMEOUT := 600
endef

$(foreach test,$(TOP_TESTS),$(eval $(call top_test,$(test))))

# Tests at full table size, outside CI: each takes well over ten minutes
define full_size_test
top_$(1)_FILES := dv/top/tb_capacity.f
top_$(1)_TOP := tb_top
top_$(1)_DUT := ar_top
top_$(1)_CXX := $(TOP_CXX)
top_$(1)_CXX_INCLUDES := $(TOP_CXX_INCLUDES)
top_$(1)_PLUSARGS := +test=$(1) $(EXACT_ENGINE)
top_$(1)_TIMEOUT = $(CAPACITY_TIMEOUT)
endef

CAPACITY_TIMEOUT ?= 14400
CAPACITY_RUNS := capacity acl_capacity rpf_capacity4 rpf_capacity6
FULL_SIZE_TESTS := $(CAPACITY_RUNS) acl_8k acl_spread rpf_disjoint4
$(foreach test,$(FULL_SIZE_TESTS),$(eval $(call full_size_test,$(test))))
top_acl_8k_SEEDS := $(shell cat $(TOP_SEED_DIR)/acl_8k.seeds)
# No draw of 8K rules in one set compiles within the eight columns yet
KNOWN_FAIL += top_acl_8k
top_acl_spread_SEEDS := $(shell cat $(TOP_SEED_DIR)/acl_spread.seeds)
# 128K disjoint IPv4 prefixes that touch nowhere need a sixth tree level,
# which no carving holds beside the 8K rules with the check on
top_rpf_disjoint4_SEEDS := $(shell cat $(TOP_SEED_DIR)/rpf_disjoint4.seeds)
KNOWN_FAIL += top_rpf_disjoint4

# make capacity: the LPM alone (128K IPv4, then 32K IPv6 prefixes), 8K ACL
# rules over 16 rule sets beside the 128K IPv4 prefixes, and with the check
# on, 128K IPv4 or 32K IPv6 prefixes with an unmerged RPF view beside the 8K
# rules, seed 1 each
top_capacity_SEEDS := 1
top_acl_capacity_SEEDS := 1
top_rpf_capacity4_SEEDS := 1
top_rpf_capacity6_SEEDS := 1
CAPACITY_DIR = $(BUILD)/capacity

.PHONY: capacity
capacity: $(foreach run,$(CAPACITY_RUNS),$(CAPACITY_DIR)/$(run).result)
	@for run in $(CAPACITY_RUNS); do grep -q '^PASS' $(CAPACITY_DIR)/$$run.result || echo "capacity: $$run failed, see $(CAPACITY_DIR)/$$run.log"; done
	@! grep -L '^PASS' $(foreach run,$(CAPACITY_RUNS),$(CAPACITY_DIR)/$(run).result) | grep -q .

$(CAPACITY_DIR)/%.result: $(call harness_library,top_capacity) FORCE
	@mkdir -p $(@D)
	@rm -f $(CAPACITY_DIR)/$*.status
	@TEST_TIMEOUT=$(CAPACITY_TIMEOUT) FAIL_PATTERN='$(SIM_FAIL_PATTERN)' \
	  BUILD_ERROR_FILE=$(CAPACITY_DIR)/$*.status BUILD_ERROR_PATTERN='$(SIM_BUILD_ERROR_PATTERN)' \
	  $(RUN_TEST) 'top_$* seed 1' $@ $(CAPACITY_DIR)/$*.log -- \
	  $(call sim_test_command,top_$*,1,$(CAPACITY_DIR)/$*.status) || true

# Fast-reroute bound with 128K prefixes behind one pair at full table size, outside CI
top_frr_capacity_FILES := dv/top/tb_capacity.f
top_frr_capacity_TOP := tb_top
top_frr_capacity_DUT := ar_top
top_frr_capacity_CXX := $(TOP_CXX)
top_frr_capacity_CXX_INCLUDES := $(TOP_CXX_INCLUDES)
top_frr_capacity_PLUSARGS := +test=frr_bound
top_frr_capacity_SEEDS := 1
top_frr_capacity_TIMEOUT = $(CAPACITY_TIMEOUT)

# Exact match and the insert engine. The fill-heavy tests run at TABLE_SHIFT 6
# (256 slots a table) so that high fill takes a few thousand inserts.
EM_TESTS := em em_moves em_batch em_ecc em_repair_stale reset_busy
$(foreach test,$(EM_TESTS),$(eval $(call top_test,$(test))))
top_em_moves_FILES := dv/top/tb_em.f
top_em_batch_FILES := dv/top/tb_em.f
top_reset_busy_FILES := dv/top/tb_em.f
top_em_moves_TIMEOUT := 1800
top_em_repair_stale_FILES := dv/top/tb_em.f
top_em_batch_TIMEOUT := 1800

# Walks that move a double-width half, built on keys whose slots collide.
# The collisions are searched for at TABLE_SHIFT 6.
EM_HALF_TESTS := em_half_walk em_half_abort em_half_delete em_half_shared em_half_double \
  em_half_one em_half_one_abort em_half_one_delete em_half_one_shared
EM_TESTS += $(EM_HALF_TESTS)
$(foreach test,$(EM_HALF_TESTS),$(eval $(call top_test,$(test))) \
  $(eval top_$(test)_FILES := dv/top/tb_em.f))

# Inserts under 256-key bursts on one lane at a time
EM_TESTS += em_insert_wait
$(eval $(call top_test,em_insert_wait))
top_em_insert_wait_FILES := dv/top/tb_em.f

# Inserts that walk while both lanes carry 256-key bursts
EM_TESTS += em_burst_both
$(eval $(call top_test,em_burst_both))
top_em_burst_both_FILES := dv/top/tb_em.f

# Walks whose quad reads meet slots damaged in one lane, and repairs
EM_DAMAGE_TESTS := em_ecc_walk em_repair_order em_repair_moved em_repair_locked em_repair_keep
EM_TESTS += $(EM_DAMAGE_TESTS)
$(foreach test,$(EM_DAMAGE_TESTS),$(eval $(call top_test,$(test))) \
  $(eval top_$(test)_FILES := dv/top/tb_em.f))

# Batches whose exact-match writes go past 16, aborted with code 7
EM_OVER_TESTS := em_batch_over em_batch_empty
EM_TESTS += $(EM_OVER_TESTS)
$(foreach test,$(EM_OVER_TESTS),$(eval $(call top_test,$(test))) \
  $(eval top_$(test)_FILES := dv/top/tb_em.f))


# Fill runs until the first failed insert, outside CI. EM_FILL_SHIFT 0 is the
# full-size table.
EM_FILL_SHIFT ?= 0
EM_FILL_TIMEOUT ?= 14400
EM_FILL_DIR = $(BUILD)/em_fill
EM_FILL_RUNS := single double mixed

define em_fill_test
top_em_fill_$(1)_FILES := $(EM_FILL_DIR)/tb.f
top_em_fill_$(1)_TOP := tb_top
top_em_fill_$(1)_DUT := ar_top
top_em_fill_$(1)_CXX := $(TOP_CXX)
top_em_fill_$(1)_CXX_INCLUDES := $(TOP_CXX_INCLUDES)
top_em_fill_$(1)_PLUSARGS := +test=em_fill_$(1) $(EXACT_ENGINE)
endef

$(foreach run,$(EM_FILL_RUNS),$(eval $(call em_fill_test,$(run))))

.PHONY: em-fill
em-fill: $(foreach run,$(EM_FILL_RUNS),$(EM_FILL_DIR)/$(run).result)
	@grep -h 'exact-match fill' $(foreach run,$(EM_FILL_RUNS),$(EM_FILL_DIR)/$(run).log) | sed 's/^\[[0-9]*\] //'
	@for run in $(EM_FILL_RUNS); do grep -q '^PASS' $(EM_FILL_DIR)/$$run.result || echo "em-fill $$run: failed, see $(EM_FILL_DIR)/$$run.log"; done
	@! grep -L '^PASS' $(foreach run,$(EM_FILL_RUNS),$(EM_FILL_DIR)/$(run).result) | grep -q .

$(EM_FILL_DIR)/tb.f: FORCE
	@mkdir -p $(@D)
	@printf '+define+AR_TABLE_SHIFT=%s\n-f dv/top/tb.f\n' $(EM_FILL_SHIFT) > $@.new
	@cmp -s $@.new $@ && rm $@.new || mv $@.new $@

$(EM_FILL_DIR)/%.result: $(EM_FILL_DIR)/tb.f $(call harness_library,top_em_fill_single) FORCE
	@rm -f $(EM_FILL_DIR)/$*.status
	@TEST_TIMEOUT=$(EM_FILL_TIMEOUT) FAIL_PATTERN='$(SIM_FAIL_PATTERN)' \
	  BUILD_ERROR_FILE=$(EM_FILL_DIR)/$*.status BUILD_ERROR_PATTERN='$(SIM_BUILD_ERROR_PATTERN)' \
	  $(RUN_TEST) 'top_em_fill_$* TABLE_SHIFT $(EM_FILL_SHIFT)' $@ $(EM_FILL_DIR)/$*.log -- \
	  $(call sim_test_command,top_em_fill_$*,1,$(EM_FILL_DIR)/$*.status) || true

# Table errors read together, the scrub write-back and the ACL counter reads
ERROR_TESTS := ecc_multi scrub_retry acl_count_bound acl_count_ecc
$(foreach test,$(ERROR_TESTS),$(eval $(call top_test,$(test))))

# Rule-word errors, the member-row copies and the interrupt pin
CHECK_TESTS := ecc_tables fib_copy irq
$(foreach test,$(CHECK_TESTS),$(eval $(call top_test,$(test))))

# ACL compiler figures over seeds of rule sets at full size, outside CI
ACL_STATS_SEEDS ?= 20
ACL_STATS_DIR = $(BUILD)/acl_stats
ACL_STATS_CXX := dv/stats/ar_acl_stats.cpp dv/harness/ar_acl_builder.cpp dv/harness/ar_acl_gen.cpp \
  dv/harness/ar_builder.cpp dv/harness/ar_msg.cpp $(wildcard dv/model/*.cpp)

$(ACL_STATS_DIR)/ar_acl_stats: $(ACL_STATS_CXX) $(wildcard dv/harness/*.h dv/model/*.h)
	@mkdir -p $(@D)
	$(CXX) -O2 -std=c++17 $(addprefix -I,$(TOP_CXX_INCLUDES)) $(ACL_STATS_CXX) -o $@

.PHONY: acl-compile-stats
acl-compile-stats: $(ACL_STATS_DIR)/ar_acl_stats
	$(ACL_STATS_DIR)/ar_acl_stats $(ACL_STATS_SEEDS) | tee $(ACL_STATS_DIR)/stats.txt

# The reverse-path check under updates: repointed path lists and sets, a
# shrinking group, banks moved between owners, node writes under load, reset
RPF_UPDATE_TESTS := rpf_repoint rpf_shrink rpf_carve rpf_rate rpf_reset
$(foreach test,$(RPF_UPDATE_TESTS),$(eval $(call top_test,$(test))))

# Table errors and scrubbing of the reverse-path check
RPF_ERROR_TESTS := rpf_ecc rpf_scrub
$(foreach test,$(RPF_ERROR_TESTS),$(eval $(call top_test,$(test))))
# Two scrub passes take 544,000 cycles, which a coverage build in Verilator
# runs in about 20 min on a lightly loaded machine
top_rpf_scrub_TIMEOUT := 1200
