# Formal proofs: every task of every formal/*.sby, and the CI set

SBY ?= sby
FORMAL_TIMEOUT ?= 3600
FORMAL_DIR = $(BUILD)/formal
FORMAL_FILES := $(sort $(wildcard formal/*.sby))

# Task names from the [tasks] section of one .sby file
formal_tasks = $(shell awk '/^\[tasks\]/ { on = 1; next } /^\[/ { on = 0 } on && NF { print $$1 }' $(1))

FORMAL_RUNS := $(foreach file,$(FORMAL_FILES), \
  $(foreach task,$(call formal_tasks,$(file)),$(basename $(notdir $(file)))-$(task)))
FORMAL_UNTASKED := $(foreach file,$(FORMAL_FILES),$(if $(call formal_tasks,$(file)),,$(file)))

# The insert engine's walk of two moves from a filled table, also run on its own
FORMAL_REPLACE_RUNS := ar_cuckoo_move-replace ar_cuckoo_move-replace_cover

.PHONY: formal formal-ci formal-cuckoo-replace formal-cuckoo-replace-fault

# The CI set: every k-induction but the lane FIFO at depths 64 and 128, and
# the insert engine's single-width move proof with its covers. The two deeper
# FIFO runs repeat the proof of depths 4 and 32 and stay in make formal to keep
# CI within its time on two cores, and so does the insert engine's proof of
# half moves, which takes longer than ten minutes (doc/formal.rst).
FORMAL_CI_TIMEOUT ?= 1800
FORMAL_CI_RUNS := ar_tmem_wave-prove ar_frr_live-prove ar_lane_ctrl-release ar_lane_ctrl-context \
  ar_lane_ctrl-mark ar_frr_log-prove ar_lane_ctrl-issue ar_lane_fifo-depth32 ar_lane_fifo-depth4 \
  ar_cuckoo_move-single ar_cuckoo_move-single_cover

# Only a proof that ends in PASS counts. A failure, an undecided induction,
# an error or a time-out each fail the target.
formal: $(patsubst %,$(FORMAL_DIR)/%.result,$(FORMAL_RUNS))
	@test -n '$(strip $(FORMAL_RUNS))' || { echo "formal: no proof in formal/"; exit 1; }
	@test -z '$(strip $(FORMAL_UNTASKED))' || { echo "formal: no [tasks] in $(FORMAL_UNTASKED)"; exit 1; }
	@passed=$$(cat $^ | grep -c ': PASS ' || true); total=$$(cat $^ | wc -l); \
	echo "formal: $$passed of $$total proofs passed"; \
	if [ $$passed -ne $$total ]; then grep -v ': PASS ' $^; exit 1; fi

formal-ci: FORMAL_TIMEOUT = $(FORMAL_CI_TIMEOUT)
formal-ci: $(patsubst %,$(FORMAL_DIR)/%.result,$(FORMAL_CI_RUNS))
	@passed=$$(cat $^ | grep -c ': PASS ' || true); total=$$(cat $^ | wc -l); \
	echo "formal-ci: $$passed of $$total proofs passed"; \
	if [ $$passed -ne $$total ]; then grep -v ': PASS ' $^; exit 1; fi

formal-cuckoo-replace: $(patsubst %,$(FORMAL_DIR)/%.result,$(FORMAL_REPLACE_RUNS))
	@passed=$$(cat $^ | grep -c ': PASS ' || true); total=$$(cat $^ | wc -l); \
	echo "formal-cuckoo-replace: $$passed of $$total proofs passed"; \
	if [ $$passed -ne $$total ]; then grep -v ': PASS ' $^; exit 1; fi

# Each run writes one line, pass or not, so that every proof is reported
$(FORMAL_DIR)/%.result: FORCE
	@mkdir -p $(@D)
	@file=formal/$(firstword $(subst -, ,$*)).sby; task=$(lastword $(subst -, ,$*)); \
	start=$$(date +%s); status=0; \
	timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(FORMAL_DIR)/$* $$file $$task \
	  > $(FORMAL_DIR)/$*.log 2>&1 || status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	verdict=$$(awk 'NR == 1 { print $$1 }' $(FORMAL_DIR)/$*/status 2>/dev/null || true); \
	if [ $$status -eq 124 ]; then verdict=TIMEOUT; fi; \
	if [ $$status -ne 0 ] && [ "$$verdict" = PASS ]; then verdict=ERROR; fi; \
	echo "$* ($$file $$task): $${verdict:-ERROR} $$seconds s" > $@; \
	cat $@

# Deliberate test bugs of formal/faults.tsv that the replace proof must catch,
# one at a time, each on its own copy of the tree (FAULT_TIMEOUT, 5400 s)
FORMAL_REPLACE_FAULTS ?= f01 f02

formal-cuckoo-replace-fault:
	@status=0; for id in $(FORMAL_REPLACE_FAULTS); do formal/fault.sh $$id || status=1; done; exit $$status
