# Araucaria-FIB build, lint and test

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DELETE_ON_ERROR:
.SUFFIXES:

BUILD ?= build
TOP := ar_top
RTL_LIST := rtl/ar_top.f
CHECK_LIST := rtl/ar_top_chk.f

include tools/tools.mk
include tools/pnr.mk

# A layout takes PNR_CORES cores, so make pnr alone runs as many layouts at a
# time as there are cores for. make -j N sets the number instead.
ifneq ($(MAKECMDGOALS),)
ifeq ($(filter-out pnr pnr-% pnr-table,$(MAKECMDGOALS)),)
JOBS ?= $(shell layouts=$$(( $$(nproc) / $(PNR_CORES) )); echo $$(( layouts > 0 ? layouts : 1 )))
endif
endif
JOBS ?= $(shell nproc)
MAKEFLAGS += --jobs=$(JOBS) --output-sync=target --no-builtin-rules

.PHONY: all lint lint-verilator lint-slang elab test test-verilator test-verilator-ci test-definitions \
  model synth synth-units pnr pnr-table mutants mutants-baseline mutants-draw mutants-relocate mutants-seed \
  tools-check clean FORCE coverage coverage-summary

all: lint test elab

# Lint
VERILATOR ?= verilator
SLANG ?= slang
# Waivers, one reason each: a Verilator config file and a slang options file
LINT_WAIVERS := $(wildcard rtl/lint_waivers.vlt)
SLANG_WAIVERS := $(wildcard rtl/lint_waivers.slang)
SLANG_FLAGS ?= -Werror --error-limit 0

lint: lint-verilator lint-slang

lint-verilator: $(RTL_LIST) $(CHECK_LIST)
	$(VERILATOR) --lint-only -Wall --quiet-stats --top-module $(TOP) $(LINT_WAIVERS) -f $(RTL_LIST)
	$(VERILATOR) --lint-only -Wall --quiet-stats --top-module $(TOP) $(LINT_WAIVERS) -f $(RTL_LIST) -f $(CHECK_LIST)

lint-slang: $(RTL_LIST) $(CHECK_LIST)
	$(SLANG) -q --top $(TOP) $(SLANG_FLAGS) $(addprefix -f ,$(SLANG_WAIVERS)) -f $(RTL_LIST)
	$(SLANG) -q --top $(TOP) $(SLANG_FLAGS) $(addprefix -f ,$(SLANG_WAIVERS)) -f $(RTL_LIST) -f $(CHECK_LIST)

# PDK files. FLOW_HOME comes from the environment.
ASAP7 = $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR = $(ASAP7)/lib/NLDM
ASAP7_SLOW_LIBS = $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
ASAP7_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
need_flow_home = $(if $(FLOW_HOME),,$(error FLOW_HOME is not set; it must point at the OpenROAD flow scripts with the asap7 platform))

# RAM macros instantiated by the RAM wrappers, found by name in the RTL
RAM_MACRO_PATTERN := fakeram7?_[0-9]+x[0-9]+|fakeregfile_[0-9]+x[0-9]+
RTL_SOURCES := $(shell find rtl -path rtl/check -prune -o \( -name '*.sv' -o -name '*.v' \) -print 2>/dev/null)
RAM_MACROS := $(sort $(shell sed 's://.*$$::' $(RTL_SOURCES) /dev/null | grep -owE '$(RAM_MACRO_PATTERN)'))
RAM_MACROS_MODELLED := $(sort $(shell sed 's://.*$$::' $(RTL_SOURCES) /dev/null | grep -oE '^\s*module\s+($(RAM_MACRO_PATTERN))\b' | awk '{print $$2}'))
RAM_MACROS_STUBBED := $(filter-out $(RAM_MACROS_MODELLED),$(RAM_MACROS))
RAM_MACRO_LIBS = $(foreach macro,$(RAM_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)
SYNTH_LIBS = $(ASAP7_SLOW_LIBS) $(RAM_MACRO_LIBS)
RAM_MACRO_MODELS := $(shell grep -lE '^\s*module\s+($(RAM_MACRO_PATTERN))\b' $(RTL_SOURCES) /dev/null)
RAM_MACRO_STUBS := $(if $(RAM_MACROS_STUBBED),$(BUILD)/elab/ram_macros.v) $(RAM_MACRO_MODELS)

# Elaboration
ELAB_BLACKBOXES ?= $(RAM_MACROS)

elab: $(RTL_LIST) $(RAM_MACRO_STUBS)
	@mkdir -p $(BUILD)/elab
	$(call elab_command,$(TOP),$(RTL_LIST),$(ELAB_BLACKBOXES),$(RAM_MACRO_STUBS)) 2>&1 | tee $(BUILD)/elab/elab.log

# Port-only declarations of the macros, taken from their Liberty files
$(BUILD)/elab/ram_macros.v: FORCE
	$(need_flow_home)
	@mkdir -p $(@D)
	yosys -q -p '$(foreach macro,$(RAM_MACROS_STUBBED),read_liberty -lib $(ASAP7_LIB_DIR)/$(macro).lib; )write_verilog -blackboxes $@'

# Synthesis of the full-size design at the slow corner
SYNTH_SDC := syn/ar_top.sdc
SYNTH_DIR := $(BUILD)/synth

synth: $(RTL_LIST) $(SYNTH_SDC)
	$(need_flow_home)
	@mkdir -p $(SYNTH_DIR)
	$(call synth_command,$(TOP),$(ASAP7_SLOW_LIBS) $(RAM_MACRO_LIBS),$(ASAP7_DONT_USE),$(SYNTH_SDC),$(RAM_MACROS),$(RTL_LIST),$(SYNTH_DIR)/$(TOP).v,$(SYNTH_DIR)/$(TOP).stat) 2>&1 | tee $(SYNTH_DIR)/synth.log
	@grep -E '$(SYNTH_TIMING_PATTERN)' $(SYNTH_DIR)/synth.log
	@if grep -qE '$(SYNTH_MISSED_PATTERN)' $(SYNTH_DIR)/synth.log; then echo "synth: clock missed"; exit 1; fi

# Tests
#
# Each test folder has a test.mk that adds its names to TESTS and sets, for
# each name T: T_FILES (file lists), T_TOP (testbench top), T_DUT (module whose
# registers start random), T_SEEDS, and optionally T_CXX (C++ sources),
# T_CXX_INCLUDES, T_PLUSARGS, T_TIMEOUT (seconds of wall clock per run) and
# T_VERILATOR_OPT (see VERILATOR_OPT).
# Names in KNOWN_FAIL are run and reported but do not fail the target. Each
# must be in the README's known issues.
TESTS :=
KNOWN_FAIL ?=
TEST_TIMEOUT ?= 900
TEST_PASS_LINE := TEST PASSED
TEST_FAIL_LINE := TEST FAILED
# A run that needs only its verdict, such as a mutant's, may end at its first error
# message. A passing run has none, so the verdict does not change.
STOP_AT_FIRST_ERROR ?=
VERILATOR_FAIL_PATTERN := ^%(Error|Fatal)
VERILATOR_BUILD_JOBS ?= 2
# A build is timed apart from its runs, because a coverage build of the top
# takes over ten minutes on a loaded machine
VERILATOR_BUILD_TIMEOUT ?= 3600
VERILATOR_SIM_FLAGS ?= --binary --timing --assert -Wno-fatal \
  --x-assign unique --x-initial unique --build-jobs $(VERILATOR_BUILD_JOBS)
# Set by the coverage target: line, branch and user cover points, one data file per run
COVERAGE ?=
# The model of a coverage build, and of the CI subset, is compiled at -O0 (VERILATOR_OPT),
# because the top's coverage build at the default -Os, and still at -O1, took well over an
# hour on a loaded machine. Optimisation does not change what a test checks. A test whose
# run is long beside its build sets T_VERILATOR_OPT, which then takes the place of -O0.
VERILATOR_OPT ?= $(if $(COVERAGE),-O0)
verilator_opt = $(if $(VERILATOR_OPT),$(or $($(1)_VERILATOR_OPT),$(VERILATOR_OPT)))
verilator_coverage_flags = $(if $(COVERAGE),--coverage-line --coverage-user) \
  $(if $(call verilator_opt,$(1)),-MAKEFLAGS OPT_FAST=$(call verilator_opt,$(1)) \
  -MAKEFLAGS OPT_SLOW=$(call verilator_opt,$(1)) -MAKEFLAGS OPT_GLOBAL=-O1)
coverage_plusargs = $(if $(COVERAGE),+verilator+coverage+file+$(1))
# A coverage run is slower than a plain one, so its time limit is scaled
COVERAGE_TIMEOUT_FACTOR ?= 3
# The test plan's cover points are bound into the top only
coverage_files = $(if $(COVERAGE),$(if $(filter tb_top,$($(1)_TOP)),-f dv/cover/cover.f))

# The C++ of a test is compiled once into a shared library, which every run of a
# test with the same sources loads. Compiling it in each run took most of a
# top-level test's time. svdpi.h is the standard one that Verilator carries.
HARNESS_CXXFLAGS ?= -O1 -fPIC
DPI_INCLUDE = $(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd
harness_key = $(shell printf '%s' '$($(1)_CXX) $($(1)_CXX_INCLUDES)' | md5sum | cut -c1-8)
harness_library = $(if $($(1)_CXX),$(abspath $(BUILD))/harness/$(call harness_key,$(1))/libharness.so)
harness_object = $(dir $(1))$(subst /,_,$(basename $(2))).o

-include $(sort $(wildcard dv/*/*/test.mk dv/top/test.mk))

# Formal proofs, outside CI
include formal/formal.mk

TEST_ERRORS := $(foreach test,$(TESTS),$(foreach field,FILES TOP DUT SEEDS, \
  $(if $($(test)_$(field)),,$(test)_$(field))))

RUN_TEST := scripts/run_test.sh
TEST_SUMMARY := scripts/test_summary.sh
export TEST_PASS_LINE TEST_FAIL_LINE

# Seeds of a test in Verilator: all of them, or the first one alone (VERILATOR_SEEDS=first)
VERILATOR_SEEDS ?= all

test_timeout = $(or $($(1)_TIMEOUT),$(TEST_TIMEOUT))
verilator_timeout = $(if $(COVERAGE),$(shell expr $(call test_timeout,$(1)) \* $(COVERAGE_TIMEOUT_FACTOR)),$(call test_timeout,$(1)))
# Seeds of a top-level test in the simulator: all of them, or the first one alone
# (TOP_SEEDS=first), which the test command uses to keep CI within its time
TOP_SEEDS ?= all
sim_seeds = $(if $(and $(filter first,$(TOP_SEEDS)),$(filter tb_top,$($(1)_TOP))),$(firstword $($(1)_SEEDS)),$($(1)_SEEDS))
sim_results = $(foreach test,$(TESTS),$(foreach seed,$(call sim_seeds,$(test)),$(BUILD)/$(test)/sim/seed$(seed).result))

# Tests that share sources, top, C++ and optimisation level share one Verilator build,
# whatever their plusargs. Builds are keyed and listed in the order of their first test.
verilator_key = $($(1)_TOP)-$(shell printf '%s' '$($(1)_FILES) $($(1)_CXX) $($(1)_CXX_INCLUDES) $(call verilator_opt,$(1))' | md5sum | cut -c1-8)
VERILATOR_KEYS :=
$(foreach test,$(TESTS), \
  $(eval $(test)_VERILATOR_KEY := $(call verilator_key,$(test))) \
  $(if $(filter $($(test)_VERILATOR_KEY),$(VERILATOR_KEYS)),, \
    $(eval VERILATOR_KEYS += $($(test)_VERILATOR_KEY))) \
  $(eval verilator_tests_$($(test)_VERILATOR_KEY) += $(test)))

# Runs are listed build by build, so that make starts the runs of a finished build before
# it reaches the builds further down the list
verilator_seeds = $(if $(filter first,$(2)),$(firstword $($(1)_SEEDS)),$($(1)_SEEDS))
verilator_results_of = $(foreach key,$(VERILATOR_KEYS),$(foreach test,$(verilator_tests_$(key)), \
  $(foreach seed,$(call verilator_seeds,$(test),$(2)),$(1)/$(test)/verilator/seed$(seed).result)))
verilator_results = $(call verilator_results_of,$(BUILD),$(VERILATOR_SEEDS))

test: $(sim_results) | test-definitions
	@$(TEST_SUMMARY) test '$(KNOWN_FAIL)' $^

# Tests that fail in Verilator only, run and reported like KNOWN_FAIL
VERILATOR_KNOWN_FAIL ?=

test-verilator: $(verilator_results) | test-definitions
	@$(TEST_SUMMARY) test-verilator '$(KNOWN_FAIL) $(VERILATOR_KNOWN_FAIL)' $^

# The CI subset that keeps the Verilator build working: top_smoke, top_reset_wait
# and every unit test, first seed each, without coverage, in a build folder of its
# own. top_reset_wait is here because Verilator reads the reset of a disable iff as
# it was before the clock edge, so a checker that trips in a reset's first cycle
# fails there and not in the simulator.
VERILATOR_CI_TESTS := top_smoke top_reset_wait $(filter-out top_%,$(TESTS))

test-verilator-ci: | test-definitions
	$(MAKE) test-verilator TESTS='$(VERILATOR_CI_TESTS)' VERILATOR_SEEDS=first COVERAGE= \
	  VERILATOR_OPT=-O0 BUILD=$(BUILD)/verilator-ci

test-definitions:
	@$(if $(TESTS),,echo "no test is defined"; exit 1)
	@$(if $(strip $(TEST_ERRORS)),echo "test variables not set: $(strip $(TEST_ERRORS))"; exit 1)

define sim_run
$(BUILD)/$(1)/sim/seed$(2).result: $(call harness_library,$(1)) FORCE | test-definitions
	@mkdir -p $$(@D)
	@rm -f $$(@D)/seed$(2).status
	@TEST_TIMEOUT=$(call test_timeout,$(1)) FAIL_PATTERN='$(SIM_FAIL_PATTERN)' \
	  BUILD_ERROR_FILE=$$(@D)/seed$(2).status BUILD_ERROR_PATTERN='$(SIM_BUILD_ERROR_PATTERN)' \
	  $(RUN_TEST) '$(1) seed $(2)' $$@ $$(@D)/seed$(2).log -- \
	  $(call sim_test_command,$(1),$(2),$$(@D)/seed$(2).status)
endef

# $(call harness_object_rule,OBJECT,SOURCE,INCLUDE_DIRS)
define harness_object_rule
$(1): $(2) $(wildcard $(addsuffix /*.h,$(3)))
	@mkdir -p $$(@D)
	$$(CXX) $$(HARNESS_CXXFLAGS) $(addprefix -I,$(3)) -I$$(DPI_INCLUDE) -c $(2) -o $$@
endef

# $(call harness_link_rule,LIBRARY,OBJECTS)
define harness_link_rule
$(1): $(2)
	$$(CXX) -shared -o $$@ $$^
endef

# Every test with C++, in TESTS or not, so that targets such as capacity find their library
HARNESS_TESTS := $(sort $(foreach variable,$(filter %_CXX,$(.VARIABLES)), \
  $(if $($(variable:_CXX=_TOP)),$(variable:_CXX=))))
HARNESS_LIBRARIES :=
$(foreach test,$(HARNESS_TESTS), \
  $(eval harness_path := $(call harness_library,$(test))) \
  $(if $(filter $(harness_path),$(HARNESS_LIBRARIES)),, \
    $(eval HARNESS_LIBRARIES += $(harness_path)) \
    $(foreach source,$($(test)_CXX), \
      $(eval $(call harness_object_rule,$(call harness_object,$(harness_path),$(source)),$(source),$($(test)_CXX_INCLUDES)))) \
    $(eval $(call harness_link_rule,$(harness_path),$(foreach source,$($(test)_CXX),$(call harness_object,$(harness_path),$(source)))))))

define verilator_run
$(BUILD)/$(1)/verilator/seed$(2).result: $(BUILD)/verilator/$(3)/build.status FORCE | test-definitions
	@mkdir -p $$(@D)
	@TEST_TIMEOUT=$(call verilator_timeout,$(1)) FAIL_PATTERN='$(VERILATOR_FAIL_PATTERN)' \
	  BUILD_ERROR_FILE=$(BUILD)/verilator/$(3)/build.status BUILD_ERROR_PATTERN='^failed' \
	  $(RUN_TEST) '$(1) seed $(2)' $$@ $$(@D)/seed$(2).log -- \
	  $(BUILD)/verilator/$(3)/obj/sim +verilator+seed+$(2) +verilator+rand+reset+2 $($(1)_PLUSARGS) \
	  $(call coverage_plusargs,$$(@D)/seed$(2).dat)
endef

# The test's C++ is linked in as the harness library, so it runs at the library's
# optimisation level and not at the model's -O0 of a coverage build
define verilator_build
$(BUILD)/verilator/$(2)/build.status: $(call harness_library,$(1)) FORCE | test-definitions
	@mkdir -p $$(@D)
	@if timeout $(VERILATOR_BUILD_TIMEOUT) $(VERILATOR) $(VERILATOR_SIM_FLAGS) $(call verilator_coverage_flags,$(1)) \
	    --top-module $($(1)_TOP) -Mdir $$(@D)/obj -o sim \
	    $(addprefix -f ,$($(1)_FILES)) $(call coverage_files,$(1)) $(call harness_library,$(1)) > $$(@D)/build.log 2>&1; \
	  then echo ok > $$@; \
	  else echo failed > $$@; echo "Verilator build for $(1) failed, see $$(@D)/build.log"; fi
endef

$(foreach test,$(TESTS), \
  $(foreach seed,$($(test)_SEEDS), \
    $(eval $(call sim_run,$(test),$(seed))) \
    $(eval $(call verilator_run,$(test),$(seed),$($(test)_VERILATOR_KEY)))))
$(foreach key,$(VERILATOR_KEYS),$(eval $(call verilator_build,$(firstword $(verilator_tests_$(key))),$(key))))

# Builds at a time. Build i of the list waits for build i - VERILATOR_BUILDS to end, which
# bounds the memory that builds take while runs fill the other job slots. The default
# allows one build per VERILATOR_BUILD_GB of the memory available at the start.
VERILATOR_BUILD_GB ?= 2
builds_in_memory = $(or $(shell awk '/^MemAvailable:/ { n = int($$2 / 1048576 / $(1)); print (n < 1 ? 1 : n) }' \
  /proc/meminfo 2>/dev/null),1)
VERILATOR_BUILDS ?= $(call builds_in_memory,$(VERILATOR_BUILD_GB))
verilator_status = $(BUILD)/verilator/$(1)/build.status
verilator_later_keys = $(wordlist $(shell expr $(VERILATOR_BUILDS) + 1),$(words $(VERILATOR_KEYS)),$(VERILATOR_KEYS))
verilator_build_pairs = $(filter-out $(VERILATOR_KEYS),$(join $(addsuffix +,$(verilator_later_keys)),$(VERILATOR_KEYS)))
$(foreach pair,$(verilator_build_pairs),$(eval \
  $(call verilator_status,$(firstword $(subst +, ,$(pair)))): | $(call verilator_status,$(lastword $(subst +, ,$(pair))))))

# Line and branch coverage of the RTL over every test in Verilator, per unit. Exclusions,
# one reason each, are in dv/coverage_exclusions.txt. COVERAGE_SEEDS=first runs the first
# seed of each test only.
COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_MIN ?= 90
COVERAGE_EXCLUSIONS := dv/coverage_exclusions.txt
COVERAGE_SEEDS ?= all
# A coverage build of the top takes more memory than a plain one
COVERAGE_BUILD_GB ?= 4
COVERAGE_BUILDS ?= $(call builds_in_memory,$(COVERAGE_BUILD_GB))
coverage_data = $(patsubst %.result,%.dat,$(call verilator_results_of,$(COVERAGE_BUILD),$(COVERAGE_SEEDS)))

# The summary is written even when a test fails, and the target then fails after it. The
# data files of the runs to come are removed first, so that no figure comes from an earlier
# run of the same test.
coverage: | test-definitions
	@rm -f $(coverage_data) $(COVERAGE_BUILD)/merged.dat
	@status=0; $(MAKE) test-verilator BUILD=$(COVERAGE_BUILD) COVERAGE=1 \
	  VERILATOR_SEEDS=$(COVERAGE_SEEDS) VERILATOR_BUILDS=$(COVERAGE_BUILDS) || status=$$?; \
	$(MAKE) --no-print-directory coverage-summary || status=$$?; \
	if [ $$status -ne 0 ]; then echo "coverage: a test failed or a figure is short, see above"; exit 1; fi

# Merge and summary of the data files of the runs that COVERAGE_SEEDS names, those that are
# there. A run without its data file is listed.
coverage-summary:
	@files="$(wildcard $(coverage_data))"; \
	test -n "$$files" || { echo "coverage: no coverage data was written"; exit 1; }; \
	echo "coverage: $(words $(wildcard $(coverage_data))) data files of $(words $(coverage_data)) runs"; \
	for file in $(filter-out $(wildcard $(coverage_data)),$(coverage_data)); do echo "coverage: no data from $$file"; done; \
	verilator_coverage --write $(COVERAGE_BUILD)/merged.dat $$files; \
	python3 scripts/coverage_summary.py $(COVERAGE_BUILD)/merged.dat $(COVERAGE_EXCLUSIONS) \
	  $(COVERAGE_MIN) | tee $(COVERAGE_BUILD)/summary.txt

# Murphi models, outside CI
MODEL_TIMEOUT ?= 300
MODELS := $(wildcard model/*.m)

model: $(patsubst model/%.m,$(BUILD)/murphi/%.result,$(MODELS))
	@test -n '$(MODELS)' || { echo "model: no model in model/"; exit 1; }
	@cat $^

$(BUILD)/murphi/%.result: model/%.m FORCE
	@mkdir -p $(@D)
	rumur $< -o $(@D)/$*.c
	cc -O2 -mcx16 -o $(@D)/$* $(@D)/$*.c -lpthread
	@status=0; timeout $(MODEL_TIMEOUT) $(@D)/$* > $(@D)/$*.log 2>&1 || status=$$?; \
	if [ $$status -eq 124 ]; then echo "model $*: ran past $(MODEL_TIMEOUT) s, see $(@D)/$*.log"; exit 1; fi; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' $(@D)/$*.log; then \
	  tail -n 40 $(@D)/$*.log; echo "model $*: failed, see $(@D)/$*.log"; exit 1; fi; \
	echo "model $*: no error found" > $@

# Synthesis with each unit kept as a module, reported unit by unit
SYNTH_UNITS_DIR := $(BUILD)/synth-units
SYNTH_UNITS := ar_lane_ctrl ar_key_builder ar_lpm_pipe ar_result_builder ar_fib_resolver \
  ar_table_mem ar_update_engine ar_csr ar_live_map ar_em_engine ar_em_stash ar_cuckoo_insert \
  ar_emq_merge ar_acl_pipe ar_acl_count ar_frr_selector ar_tmem_quad ar_tmem_scrub ar_rpf_check \
  ar_tmem_rpf
SYNTH_UNIT_PATHS := g_lane[0].u_table_mem=g_lane[0].u_lpm g_lane[0].u_lpm=g_lane[0].u_table_mem \
  g_lane[0].u_table_mem=g_lane[0].u_rpf_lpm g_lane[0].u_rpf_lpm=g_lane[0].u_table_mem \
  g_lane[0].u_table_mem=g_lane[0].u_rpf g_lane[0].u_rpf=g_lane[0].u_table_mem
# Kept units below a top-level unit that get their own line and worst path
SYNTH_UNIT_REPORTS := u_update/u_insert

synth-units: $(RTL_LIST) $(SYNTH_SDC)
	$(need_flow_home)
	@mkdir -p $(SYNTH_UNITS_DIR)
	$(call synth_units_command,$(TOP),$(ASAP7_SLOW_LIBS) $(RAM_MACRO_LIBS),$(ASAP7_DONT_USE),$(SYNTH_SDC),$(RAM_MACROS),$(RTL_LIST),$(SYNTH_UNITS),$(SYNTH_UNIT_PATHS),$(SYNTH_UNITS_DIR),$(SYNTH_UNIT_REPORTS)) 2>&1 | tee $(SYNTH_UNITS_DIR)/synth.log
	@grep -E '$(SYNTH_UNIT_PATTERN)|$(SYNTH_TIMING_PATTERN)' $(SYNTH_UNITS_DIR)/synth.log

# Layout, unit by unit from one config and one SDC. Each unit is synthesized
# on its own as top, then placed and routed by the stock flow.
PNR_CONFIG := syn/pnr/config.mk
PNR_SDC := syn/pnr/ar_unit.sdc
PNR_HOOKS := syn/pnr/unused_inputs.tcl syn/pnr/signoff.tcl
PNR_DIR := $(BUILD)/pnr
# Units and table memory parts (ar_tmem_*), the longest runs first, because
# make -j starts them in this order
PNR_UNITS ?= ar_tmem_cfg_profile ar_update_engine ar_tmem_em ar_live_map ar_acl_pipe \
  ar_cuckoo_insert ar_tmem_scrub ar_em_stash ar_key_builder ar_tmem_cfg_root ar_em_engine \
  ar_tmem_quad ar_tmem_wave ar_tmem_read ar_tmem_report ar_tmem_rule ar_tmem_fib ar_tmem_cfg_small \
  ar_tmem_dispatch ar_tmem_column ar_lane_ctrl ar_tmem_root ar_emq_merge ar_tmem_cfg_bind \
  ar_tmem_bind ar_frr_selector ar_lpm_pipe ar_csr ar_acl_count ar_result_builder ar_fib_resolver \
  ar_tmem_rpf_set ar_tmem_rpf_map ar_rpf_check
PNR_UTILIZATION ?= 50
PNR_PIN_TRACKS ?= 1

# Table depths. 1,024 counters in eight fakeregfile_128x64, the macros of the
# chip. They are set in rows with each pin column facing a 6 um channel and
# M5 blocked behind the pins, because the router otherwise dropped vias onto
# the M5 tracks over the macro edge and grew M4 into the macro's supply
# stripes. At 50 % the core has no room for two rows and their channels.
ar_acl_count_PNR_PARAMETERS ?= TABLE_SHIFT=3
ar_acl_count_PNR_UTILIZATION ?= 25
ar_acl_count_PNR_MACRO_PLACEMENT ?= syn/pnr/macro_rows.tcl
ar_acl_count_PNR_ROWS_HALO ?= 6 6
ar_acl_count_PNR_PIN_KEEPOUT ?= 1

# A liveness map of 1,024 bits, because the proof of the full map's netlist
# takes most of an hour
ar_live_map_PNR_PARAMETERS ?= TABLE_SHIFT=2

# Operation queues of 128 entries as in the chip, nine fakeregfile_128x64
# each, with the commit buffer's twelve fakeregfile_32x46. The macro placer
# set many pin columns facing another macro, where the router could not
# reach them, so the macros are set in rows as in the ACL counters.
ar_update_engine_PNR_PARAMETERS ?= OP_QUEUE_DEPTH=128
ar_update_engine_PNR_MACRO_PLACEMENT ?= syn/pnr/macro_rows.tcl
ar_update_engine_PNR_ROWS_HALO ?= 6 6
ar_update_engine_PNR_PIN_KEEPOUT ?= 1

# The table memory is laid out part by part at TABLE_SHIFT 10, with each
# part's parameters as ar_table_mem gives them at that depth. A part whose
# module is used with two sets of parameters gets a name of its own and
# names its module in UNIT_PNR_TOP. The RPF roots of ar_tmem_rpf have the
# parameters of the destination roots, so ar_tmem_root stands for all four.
# The glue left in ar_table_mem is proved by pnr-ar_tmem_glue with every part
# as a black box, and its synthesis log names each box with its parameters.
PNR_TMEM_SHIFT := 10
ar_tmem_report_PNR_PARAMETERS ?= NUM_SOURCES=51
ar_tmem_quad_PNR_PARAMETERS ?= DEPTH_LOG2=4
ar_tmem_dispatch_PNR_PARAMETERS ?= TABLE_SHIFT=$(PNR_TMEM_SHIFT)
ar_tmem_scrub_PNR_PARAMETERS ?= TABLE_SHIFT=$(PNR_TMEM_SHIFT)
ar_tmem_fib_PNR_PARAMETERS ?= TABLE_SHIFT=$(PNR_TMEM_SHIFT)
ar_tmem_em_PNR_TOP := ar_tmem_copies
ar_tmem_em_PNR_PARAMETERS ?= COPIES=4 DEPTH_LOG2=4 DATA_W=199 SHARED_FREE=1 COPY_LSB=14
ar_tmem_rule_PNR_TOP := ar_tmem_copies
ar_tmem_rule_PNR_PARAMETERS ?= COPIES=4 DEPTH_LOG2=4 DATA_W=371
ar_tmem_bind_PNR_TOP := ar_tmem_table
ar_tmem_bind_PNR_PARAMETERS ?= DEPTH_LOG2=12 DATA_W=5
ar_tmem_root_PNR_TOP := ar_tmem_table
ar_tmem_root_PNR_PARAMETERS ?= DEPTH_LOG2=12 DATA_W=512
ar_tmem_rpf_map_PNR_TOP := ar_tmem_table
ar_tmem_rpf_map_PNR_PARAMETERS ?= DEPTH_LOG2=6 DATA_W=14
ar_tmem_rpf_set_PNR_TOP := ar_tmem_table
ar_tmem_rpf_set_PNR_PARAMETERS ?= DEPTH_LOG2=4 DATA_W=256
ar_tmem_column_PNR_PARAMETERS ?= ROWS=4
ar_tmem_cfg_bind_PNR_TOP := ar_tmem_cfg_regs
ar_tmem_cfg_bind_PNR_PARAMETERS ?= ADDR_BITS=8 ENTRIES=256 ENTRY_WORDS=1 DATA_W=5
ar_tmem_cfg_profile_PNR_TOP := ar_tmem_cfg_regs
ar_tmem_cfg_profile_PNR_PARAMETERS ?= ADDR_BITS=6 ENTRIES=16 ENTRY_WORDS=3 DATA_W=512
ar_tmem_cfg_root_PNR_TOP := ar_tmem_cfg_regs
ar_tmem_cfg_root_PNR_PARAMETERS ?= ADDR_BITS=4 ENTRIES=16 ENTRY_WORDS=1 DATA_W=512
pnr_top = $(or $($(1)_PNR_TOP),$(1))

# Pins set the die of five parts, because they read or drive every bit of
# their ports: the read-back path and the scrubber take the read data of
# every RAM of the lane (29,439 and 29,117 pins), the profiles drive 24,576
# bits of the configuration interface and the rule-set roots 8,192, and the
# FIB tables have 7,400 pins.
ar_tmem_read_PNR_UTILIZATION ?= 1.3
ar_tmem_scrub_PNR_UTILIZATION ?= 1.4
ar_tmem_cfg_profile_PNR_UTILIZATION ?= 5
ar_tmem_cfg_root_PNR_UTILIZATION ?= 25
ar_tmem_fib_PNR_UTILIZATION ?= 25

PNR_TMEM_BOXES := ar_tmem_column ar_tmem_table ar_tmem_copies ar_tmem_fib ar_tmem_cfg_regs \
  ar_tmem_cfg_small ar_tmem_wave \
  ar_tmem_dispatch ar_tmem_quad ar_tmem_read ar_tmem_scrub ar_tmem_report
ar_tmem_glue_PNR_TOP := ar_table_mem
ar_tmem_glue_PNR_PARAMETERS := TABLE_SHIFT=$(PNR_TMEM_SHIFT)
ar_tmem_glue_PNR_BOXES := $(PNR_TMEM_BOXES)
PNR_PROOFS := ar_tmem_glue

# The exact-match engine, the key builder and the stash get a larger core
# for their pins (21,602, 20,716 and 20,758)
ar_em_engine_PNR_UTILIZATION ?= 18
ar_key_builder_PNR_UTILIZATION ?= 22
ar_em_stash_PNR_UTILIZATION ?= 25

# The liveness map is congested at 50 %
ar_live_map_PNR_UTILIZATION ?= 30

# A unit can have its macros set by a script of its own (UNIT_PNR_MACRO_PLACEMENT,
# such as syn/pnr/macro_rows.tcl), its rows cut further from the macros
# (UNIT_PNR_ROWS_HALO, x and y in um) and the layer above the macro pins
# blocked behind them (UNIT_PNR_PIN_KEEPOUT=1, syn/pnr/macro_pin_keepout.tcl).
PNR_PIN_KEEPOUT := syn/pnr/macro_pin_keepout.tcl
pnr_unit_scripts = $($(1)_PNR_MACRO_PLACEMENT) $(if $($(1)_PNR_PIN_KEEPOUT),$(PNR_PIN_KEEPOUT))

pnr_work = $(PNR_DIR)/$(1)
pnr_results = $(PNR_DIR)/$(1)/results/asap7/$(1)/base
pnr_reports = $(PNR_DIR)/$(1)/reports/asap7/$(1)/base

.PRECIOUS: $(PNR_DIR)/%/netlist.v $(PNR_DIR)/%/flow.done

# Units run side by side under make -j, each synthesis, flow and proof on
# PNR_CORES cores. make starts them in the order of PNR_UNITS.
$(PNR_DIR)/%/netlist.v: SYNTH_THREADS = $(PNR_CORES)
$(PNR_DIR)/%/equivalence.pass: EQ_THREADS = $(PNR_CORES)

# One row per unit and per proof, from the files that the runs left.
# PNR_TABLE_RST=doc/layout.rst also writes them into the results table there,
# where a unit without a folder in this build keeps its row.
PNR_TABLE_RST ?=
pnr_table = python3 syn/pnr/table.py $(if $(PNR_TABLE_RST),--rst $(PNR_TABLE_RST)) \
  $(foreach unit,$(PNR_UNITS),--unit $(unit) '$($(unit)_PNR_PARAMETERS)' $(call pnr_reports,$(unit))/signoff.txt \
    $(PNR_DIR)/$(unit)/flow.done $(PNR_DIR)/$(unit)/equivalence/result) \
  $(foreach proof,$(PNR_PROOFS),--proof $(proof) '$($(proof)_PNR_PARAMETERS)' $(PNR_DIR)/$(proof)/equivalence/result)

pnr: $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit)/signoff.pass $(PNR_DIR)/$(unit)/equivalence.pass) \
  $(foreach proof,$(PNR_PROOFS),$(PNR_DIR)/$(proof)/equivalence.pass)
	@$(pnr_table)

# The same table after a run that stopped, with what is missing or failed
pnr-table:
	@$(pnr_table)

pnr-ar_tmem_glue: $(PNR_DIR)/ar_tmem_glue/equivalence.pass
	@cat $(PNR_DIR)/ar_tmem_glue/equivalence/result

pnr-%: $(PNR_DIR)/%/signoff.pass $(PNR_DIR)/%/equivalence.pass
	@cat $(call pnr_reports,$*)/signoff.txt $(PNR_DIR)/$*/equivalence/result

# Each layout synthesis depends on the RTL files of its own module tree, so a
# change in one unit does not make every layout out of date
PNR_SOURCES := $(PNR_DIR)/sources.mk
ifneq ($(filter pnr pnr-% $(PNR_DIR)/%,$(MAKECMDGOALS)),)
-include $(PNR_SOURCES)
endif

$(PNR_SOURCES): $(RTL_LIST) $(RTL_SOURCES) scripts/unit_sources.py Makefile
	@mkdir -p $(@D)
	python3 scripts/unit_sources.py --list $(RTL_LIST) --dir $(PNR_DIR) \
	  $(foreach unit,$(PNR_UNITS) $(PNR_PROOFS),$(unit)=$(call pnr_top,$(unit))) > $@.tmp
	@mv $@.tmp $@

$(PNR_DIR)/%/netlist.v: $(RTL_LIST) $(PNR_SDC)
	$(need_flow_home)
	@rm -rf $(@D)/stages && mkdir -p $(@D)
	$(call pnr_synth_command,$(call pnr_top,$*),$($*_PNR_PARAMETERS),$(SYNTH_LIBS),$(ASAP7_DONT_USE),$(PNR_SDC),$(RAM_MACROS),$(RTL_LIST),$@.tmp,$(@D)/netlist.stat,$(@D)/stages) \
	  $(call parameterized_boxes,$($*_PNR_BOXES)) > $(@D)/synth.log 2>&1 \
	  || { tail -n 20 $(@D)/synth.log; echo "pnr: synthesis of $* failed, see $(@D)/synth.log"; exit 1; }
	@mv $@.tmp $@

# The macros that the netlist instantiates go to the flow with their views
$(PNR_DIR)/%/flow.done: $(PNR_DIR)/%/netlist.v $(PNR_CONFIG) $(PNR_SDC) $(PNR_HOOKS) $(PNR_FLOW_FILES)
	$(need_flow_home)
	@rm -f $@
	@rm -rf $(addprefix $(call pnr_work,$*)/,results reports logs objects)
	@mkdir -p $(call pnr_results,$*)
	@cp $< $(call pnr_results,$*)/1_2_yosys.v
	@cp $(PNR_SDC) $(call pnr_results,$*)/1_2_yosys.sdc
	@start=$$(date +%s); \
	macros="$$({ grep -owE '$(RAM_MACRO_PATTERN)' $< || true; } | sort -u | tr '\n' ' ')"; \
	$(call pnr_flow_command,$(PNR_CONFIG),$(call pnr_work,$*),$(call pnr_results,$*),PNR_UNIT=$* PNR_TOP=$(call pnr_top,$*) \
	  PNR_NETLIST=$(abspath $<) PNR_MACROS="$$macros" \
	  PNR_UTILIZATION=$(or $($*_PNR_UTILIZATION),$(PNR_UTILIZATION)) \
	  PNR_PIN_TRACKS=$(or $($*_PNR_PIN_TRACKS),$(PNR_PIN_TRACKS)) \
	  $(if $($*_PNR_HALO),MACRO_PLACE_HALO="$($*_PNR_HALO)") \
	  $(if $($*_PNR_MACRO_PLACEMENT),MACRO_PLACEMENT_TCL=$(abspath $($*_PNR_MACRO_PLACEMENT))) \
	  $(if $($*_PNR_PIN_KEEPOUT),POST_PDN_TCL=$(abspath $(PNR_PIN_KEEPOUT))) \
	  $(if $($*_PNR_ROWS_HALO),MACRO_ROWS_HALO_X=$(word 1,$($*_PNR_ROWS_HALO)) MACRO_ROWS_HALO_Y=$(or $(word 2,$($*_PNR_ROWS_HALO)),$(word 1,$($*_PNR_ROWS_HALO))))) \
	  > $(call pnr_work,$*)/flow.log 2>&1 \
	  || { tail -n 30 $(call pnr_work,$*)/flow.log; echo "pnr: the flow stopped on $*, see $(call pnr_work,$*)/flow.log"; exit 1; }; \
	echo "flow $* $$(( $$(date +%s) - start )) s" > $@

# A unit's own scripts are prerequisites of its layout only
$(foreach unit,$(PNR_UNITS),$(eval $(PNR_DIR)/$(unit)/flow.done: $(call pnr_unit_scripts,$(unit))))

$(PNR_DIR)/%/signoff.pass: $(PNR_DIR)/%/flow.done
	@rm -f $@
	@cat $< $(call pnr_reports,$*)/signoff.txt
	@grep -qx 'verdict PASS $*' $(call pnr_reports,$*)/signoff.txt || { echo "pnr: $* fails sign-off"; exit 1; }
	@touch $@

# The routed netlist against the unit's RTL, with the hints of its synthesis
$(PNR_DIR)/%/equivalence.pass: $(PNR_DIR)/%/signoff.pass
	@rm -f $@
	$(call equivalence_check,$(call pnr_top,$*),$(call pnr_results,$*)/6_final.v,$(PNR_DIR)/$*/equivalence,$(RTL_LIST),$(SYNTH_LIBS),$(RAM_MACROS),$($*_PNR_PARAMETERS),$(PNR_DIR)/$*/stages,)
	@touch $@

# The glue of the table memory, with every part a black box
$(PNR_DIR)/ar_tmem_glue/equivalence.pass: $(PNR_DIR)/ar_tmem_glue/netlist.v
	@rm -f $@
	$(call equivalence_check,$(ar_tmem_glue_PNR_TOP),$<,$(@D)/equivalence,$(RTL_LIST),$(SYNTH_LIBS),$(RAM_MACROS),$(ar_tmem_glue_PNR_PARAMETERS),$(@D)/stages,,$(PNR_TMEM_BOXES))
	@touch $@

# Mutants: one-line RTL faults, each run against its catching test at one
# seed, the row's own or the test's first
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_UNITS ?=
MUTANT_COUNT ?= 30
# A commit, to draw only from the lines added or changed since it
MUTANT_SINCE ?=
# Wall-clock limit of one mutant run, which never counts as a kill
MUTANT_TIMEOUT ?= 600
MUTANT_ROWS := $(shell awk -F'\t' 'NR > 1 && $$7 != "" { split($$7, test, ":"); print $$1 ":" test[1] ":" test[2] }' $(MUTANT_TABLE) 2>/dev/null)
mutant_field = $(word $(2),$(subst :, ,$(1)))
mutant_seed = $(or $(call mutant_field,$(1),3),$(firstword $($(call mutant_field,$(1),2)_SEEDS)))
mutant_baseline = $(BUILD)/$(call mutant_field,$(1),2)/sim/seed$(call mutant_seed,$(1)).result
MUTANT_IDS := $(foreach row,$(MUTANT_ROWS),$(call mutant_field,$(row),1))
MUTANT_BASELINES := $(sort $(foreach row,$(MUTANT_ROWS),$(call mutant_baseline,$(row))))

# Survivors that have neither a test nor a proof yet. They are reported and do
# not fail the target, and each is in the README's known issues. No legal
# input is known to give a key the two stash hits that m082 needs, and its
# equivalence has not been proved.
MUTANT_KNOWN_OPEN := m072 m082

mutants: $(patsubst %,$(BUILD)/mutants/%.outcome,$(MUTANT_IDS))
	@test -n '$(MUTANT_IDS)' || { echo "mutants: no row of $(MUTANT_TABLE) names a catching test"; exit 1; }
	@KNOWN_OPEN='$(MUTANT_KNOWN_OPEN)' dv/mutants/summary.sh $(MUTANT_TABLE) $^

# The baseline of a mutant is its test's run on the unchanged RTL, the same
# result file that make test writes, so a run is not repeated when both goals
# are given. A mutant of a test whose baseline did not pass gets no verdict.
mutants-baseline: $(MUTANT_BASELINES)
	@test -n '$(MUTANT_BASELINES)' || { echo "mutants: no catching test"; exit 1; }
	@failed=$$(grep -L '^PASS' $^ || true); \
	if [ -n "$$failed" ]; then echo "mutants-baseline: failed: $$failed"; exit 1; fi; \
	echo "mutants-baseline: $(words $^) runs passed"

define mutant_rule
$(BUILD)/mutants/$(call mutant_field,$(1),1).outcome: $(call mutant_baseline,$(1)) FORCE
	@if grep -q '^PASS' $$<; then \
	  MUTANT_SEED=$(call mutant_seed,$(1)) MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) dv/mutants/run.sh $(call mutant_field,$(1),1) $$@; \
	else \
	  printf 'error\tbaseline %s did not pass\n' $$< > $$@; \
	  echo "mutant $(call mutant_field,$(1),1) error (baseline $$< did not pass)"; \
	fi
endef

# A seed named by a row but not in its test's list gets a run rule of its own
MUTANT_EXTRA_RUNS :=
$(foreach row,$(MUTANT_ROWS), \
  $(if $(filter $(call mutant_seed,$(row)),$($(call mutant_field,$(row),2)_SEEDS))$(filter $(call mutant_baseline,$(row)),$(MUTANT_EXTRA_RUNS)),, \
    $(eval MUTANT_EXTRA_RUNS += $(call mutant_baseline,$(row))) \
    $(eval $(call sim_run,$(call mutant_field,$(row),2),$(call mutant_seed,$(row))))) \
  $(eval $(call mutant_rule,$(row))))

mutants-relocate:
	dv/mutants/relocate.sh

mutants-seed:
	@echo $(firstword $($(MUTANT_TEST)_SEEDS))

mutants-draw:
	@test -n '$(MUTANT_UNITS)' || { echo "mutants-draw: set MUTANT_UNITS to the RTL files or folders to draw from"; exit 1; }
	dv/mutants/draw.sh -n $(MUTANT_COUNT) $(if $(MUTANT_SINCE),-d $(MUTANT_SINCE)) $(MUTANT_UNITS)

# Equivalence and netlist simulation
include tools/gate.mk

.PHONY: equiv-units equiv-netlist equiv-gate gate-sim


# Each unit is synthesized on its own at full size and proved equal to its RTL
EQUIV_DIR := $(BUILD)/equiv
EQUIV_UNITS ?= ar_result_builder ar_fib_resolver ar_csr ar_acl_count ar_lane_ctrl \
  ar_live_map ar_frr_selector ar_key_builder ar_em_stash ar_em_engine ar_acl_pipe \
  ar_tmem_quad ar_tmem_scrub ar_update_engine ar_cuckoo_insert ar_lpm_pipe ar_table_mem

equiv-units: $(patsubst %,$(EQUIV_DIR)/%.result,$(EQUIV_UNITS))
	@cat $^
	@! grep -L '^PASS' $^ | grep -q .

$(EQUIV_DIR)/%.result: FORCE
	$(need_flow_home)
	@rm -rf $(EQUIV_DIR)/$* $@ && mkdir -p $(EQUIV_DIR)/$*/synth
	@start=$$(date +%s); \
	if $(call gate_synth_command,$*,$(SYNTH_LIBS),$(ASAP7_DONT_USE),$(SYNTH_SDC),$(RAM_MACROS),$(RTL_LIST),$(EQUIV_DIR)/$*/synth/$*.v,$(EQUIV_DIR)/$*/synth/$*.stat,$(EQUIV_DIR)/$*/synth/stages,) \
	    > $(EQUIV_DIR)/$*/synth/synth.log 2>&1; \
	then echo "$* synthesized in $$(( $$(date +%s) - start )) s"; \
	else echo "FAIL $* synthesis, see $(EQUIV_DIR)/$*/synth/synth.log" | tee $@; exit 0; fi
	@$(call equivalence_check,$*,$(EQUIV_DIR)/$*/synth/$*.v,$(EQUIV_DIR)/$*/check,$(RTL_LIST),$(SYNTH_LIBS),$(RAM_MACROS),,$(EQUIV_DIR)/$*/synth/stages,) || true
	@cp $(EQUIV_DIR)/$*/check/result $@

# One netlist by hand, such as a routed one. EQUIV_PARAMETERS (NAME=VALUE),
# EQUIV_STAGES and EQUIV_DROPPED_CELLS are optional.
# make equiv-netlist EQUIV_TOP=ar_csr EQUIV_NETLIST=path/to/6_final.v
equiv-netlist:
	$(need_flow_home)
	@test -n '$(EQUIV_TOP)' -a -n '$(EQUIV_NETLIST)' || { echo "equiv-netlist: set EQUIV_TOP and EQUIV_NETLIST"; exit 1; }
	@$(call equivalence_check,$(EQUIV_TOP),$(EQUIV_NETLIST),$(EQUIV_DIR)/netlist/$(EQUIV_TOP),$(RTL_LIST),$(SYNTH_LIBS),$(RAM_MACROS),$(EQUIV_PARAMETERS),$(EQUIV_STAGES),$(EQUIV_DROPPED_CELLS))

# The whole top at the top tests' reduced size, synthesized flat, runs one
# top-level test in the simulator from unknown register values. The same
# netlist is proved equal to the RTL by equiv-gate.
GATE_TABLE_SHIFT ?= 4
GATE_TEST ?= top_smoke
GATE_SEED ?= $(firstword $($(GATE_TEST)_SEEDS))
GATE_DIR := $(BUILD)/gate
GATE_SYNTH_DIR := $(GATE_DIR)/synth
GATE_NETLIST := $(GATE_SYNTH_DIR)/$(TOP).v
GATE_SIM_DIR := $(GATE_DIR)/sim
GATE_TIMEOUT ?= 7200
ASAP7_CELL_MODELS = $(wildcard $(ASAP7)/verilog/stdcell/*RVT*.v) $(ASAP7)/verilog/stdcell/empty.v
GATE_RESET_LINE := control outputs known for

$(GATE_NETLIST): $(RTL_LIST) $(RTL_SOURCES) $(SYNTH_SDC)
	$(need_flow_home)
	@rm -rf $(GATE_SYNTH_DIR) && mkdir -p $(GATE_SYNTH_DIR)
	$(call gate_top_synth_command,$(TOP) -G TABLE_SHIFT=$(GATE_TABLE_SHIFT),$(SYNTH_LIBS),$(ASAP7_DONT_USE),$(SYNTH_SDC),$(RAM_MACROS),$(RTL_LIST),$@.new,$(GATE_SYNTH_DIR)/$(TOP).stat) \
	  > $(GATE_SYNTH_DIR)/synth.log 2>&1
	@grep -E '$(SYNTH_TIMING_PATTERN)' $(GATE_SYNTH_DIR)/synth.log
	@mv $@.new $@

# The testbench sets TABLE_SHIFT on ar_top, so the netlist gets the parameter
# back, without effect. The reset check stops the run if the two disagree.
$(GATE_SIM_DIR)/netlist.v: $(GATE_NETLIST)
	@mkdir -p $(@D)
	sed -E 's/^module $(TOP)\b/module $(TOP) #(parameter int unsigned TABLE_SHIFT = $(GATE_TABLE_SHIFT))/' $< > $@
	@grep -qE '^module $(TOP) #\(parameter' $@

$(GATE_SIM_DIR)/tb.f: $(GATE_SIM_DIR)/netlist.v FORCE
	$(need_flow_home)
	@printf '%s\n' +define+AR_TABLE_SHIFT=$(GATE_TABLE_SHIFT) +define+AR_NETLIST_TABLE_SHIFT=$(GATE_TABLE_SHIFT) \
	  $(ASAP7_CELL_MODELS) $(GATE_SIM_DIR)/netlist.v -f dv/gate/tb.f > $@

gate-sim: $(GATE_SIM_DIR)/tb.f
	@rm -f $(GATE_SIM_DIR)/$(GATE_TEST).status
	@TEST_TIMEOUT=$(GATE_TIMEOUT) FAIL_PATTERN='$(SIM_FAIL_PATTERN)' \
	  BUILD_ERROR_FILE=$(GATE_SIM_DIR)/$(GATE_TEST).status BUILD_ERROR_PATTERN='$(SIM_BUILD_ERROR_PATTERN)' \
	  $(RUN_TEST) '$(GATE_TEST) seed $(GATE_SEED) on the netlist' $(GATE_SIM_DIR)/$(GATE_TEST).result $(GATE_SIM_DIR)/$(GATE_TEST).log -- \
	  $(call gate_sim_command,$<,tb_top,$(GATE_SEED),$(GATE_SIM_DIR)/$(GATE_TEST).status,$($(GATE_TEST)_CXX),$($(GATE_TEST)_CXX_INCLUDES),$($(GATE_TEST)_PLUSARGS))
	@grep -h '$(GATE_RESET_LINE)' $(GATE_SIM_DIR)/$(GATE_TEST).log || { echo "gate-sim: the reset check did not finish"; exit 1; }
	@grep -q '^PASS' $(GATE_SIM_DIR)/$(GATE_TEST).result

# The units of ar_top leave reset one cycle after its port, so the whole top is
# proved from two cycles of reset.
equiv-gate: EQ_RESET_CYCLES = 2
equiv-gate: $(GATE_NETLIST)
	$(call equivalence_check,$(TOP),$(GATE_NETLIST),$(GATE_DIR)/check,$(RTL_LIST),$(SYNTH_LIBS),$(RAM_MACROS),TABLE_SHIFT=$(GATE_TABLE_SHIFT),,)

# Every command the checks call must be on PATH
tools-check:
	@for command in $(firstword $(SIM)) $(firstword $(SYNTH)) $(VERILATOR) $(SLANG) yosys eqy $(SBY) bitwuzla rumur cc g++; do \
	  command -v $$command > /dev/null || { echo "tools-check: $$command is not on PATH"; exit 1; }; \
	done

clean:
	rm -rf $(BUILD)

FORCE:
