# Top-level tests of ar_top against the reference model

TOP_TESTS := smoke random reset upd_commit16 upd_adjacent upd_b2b upd_behind_wave upd_repoint \
  upd_shrink upd_malformed rate ecc indirect live carve \
  frr_bound frr_spread frr_policy frr_shrink frr_events
TOP_TESTS += acl acl_batch acl_count acl_carve

# A read and clear of a hit counter returns the count but leaves it set
KNOWN_FAIL += top_acl_count
TOP_CXX := $(sort $(wildcard dv/model/*.cpp dv/harness/*.cpp))
TOP_CXX_INCLUDES := dv/model dv/harness
TOP_SEED_DIR := dv/tests/cases/top

define top_test
TESTS += top_$(1)
top_$(1)_FILES := dv/top/tb.f
top_$(1)_TOP := tb_top
top_$(1)_DUT := ar_top
top_$(1)_SEEDS := $$(shell cat $(TOP_SEED_DIR)/$(1).seeds)
top_$(1)_CXX := $(TOP_CXX)
top_$(1)_CXX_INCLUDES := $(TOP_CXX_INCLUDES)
top_$(1)_PLUSARGS := +test=$(1)
top_$(1)_TIMEOUT := 600
endef

$(foreach test,$(TOP_TESTS),$(eval $(call top_test,$(test))))

# Capacity at full table size, outside CI
top_capacity_FILES := dv/top/tb_capacity.f
top_capacity_TOP := tb_top
top_capacity_DUT := ar_top
top_capacity_CXX := $(TOP_CXX)
top_capacity_CXX_INCLUDES := $(TOP_CXX_INCLUDES)
top_capacity_PLUSARGS := +test=capacity
CAPACITY_TIMEOUT ?= 14400
# For a Verilator run by name, make TESTS=top_capacity test-verilator
top_capacity_SEEDS := 1
top_capacity_TIMEOUT = $(CAPACITY_TIMEOUT)
CAPACITY_DIR = $(BUILD)/top_capacity/sim

.PHONY: capacity
capacity:
	@mkdir -p $(CAPACITY_DIR)
	@rm -f $(CAPACITY_DIR)/seed1.status
	@TEST_TIMEOUT=$(CAPACITY_TIMEOUT) FAIL_PATTERN='$(SIM_FAIL_PATTERN)' \
	  BUILD_ERROR_FILE=$(CAPACITY_DIR)/seed1.status BUILD_ERROR_PATTERN='$(SIM_BUILD_ERROR_PATTERN)' \
	  $(RUN_TEST) 'top_capacity seed 1' $(CAPACITY_DIR)/seed1.result $(CAPACITY_DIR)/seed1.log -- \
	  $(call sim_test_command,top_capacity,1,$(CAPACITY_DIR)/seed1.status)
	@grep -q '^PASS' $(CAPACITY_DIR)/seed1.result

# Fast-reroute bound with 128K prefixes behind one pair at full table size, outside CI
top_frr_capacity_FILES := dv/top/tb_capacity.f
top_frr_capacity_TOP := tb_top
top_frr_capacity_DUT := ar_top
top_frr_capacity_CXX := $(TOP_CXX)
top_frr_capacity_CXX_INCLUDES := $(TOP_CXX_INCLUDES)
top_frr_capacity_PLUSARGS := +test=frr_bound
top_frr_capacity_SEEDS := 1
top_frr_capacity_TIMEOUT = $(CAPACITY_TIMEOUT)
