# Vendor tool commands, included by the top-level Makefile

# Simulator
SIM ?= poppy sim
SIM_THREADS ?= 1
SIM_FLAGS ?= --threads $(SIM_THREADS) $(if $(STOP_AT_FIRST_ERROR),--stop-after-errors 1)

# One test run. Registers of the test's DUT start from random values drawn
# from the run's seed, and assertions stay on. The test's C++ comes as the
# library that the Makefile builds, which -sv_lib names without its suffix.
# $(call sim_test_command,TEST,SEED,STATUS_FILE)
sim_test_command = $(SIM) $(SIM_FLAGS) \
  $(addprefix -f ,$($(1)_FILES)) $(addprefix -sv_lib ,$(basename $(call harness_library,$(1)))) \
  --top $($(1)_TOP) --seed $(2) \
  --two-state=random:$(2) --two-state-module $($(1)_DUT) \
  --status $(3) --status-ended $($(1)_PLUSARGS)

# Log lines of an error, fatal error or failed assertion
SIM_FAIL_PATTERN := ^(ERROR|FATAL):
# First status word of a run whose sources or C++ did not build
SIM_BUILD_ERROR_PATTERN := ^refused

# Synthesis
SYNTH ?= gatesyn
SYNTH_THREADS ?= $(JOBS)

# $(call synth_command,TOP,LIBS,DONT_USE_PATTERNS,SDC,BLACKBOXES,FILE_LIST,NETLIST,STAT)
# The first Liberty file sets the time unit, so the macros go last.
synth_command = $(SYNTH) --top $(1) $(addprefix --lib ,$(2)) \
  --threads $(SYNTH_THREADS) $(foreach pattern,$(3),--dont-use '$(pattern)') \
  --sdc $(4) --same-polarity --reset rst_n $(addprefix --blackbox ,$(5)) \
  --mem-max-bits $(SYNTH_MEMORY_BITS) --stat $(8) -o $(7) -f $(6)

# Largest array built from flip-flops. The profile table (24,576 bits) and the
# wave buffer (9,216 bits) are register arrays outside the RAM wrappers.
SYNTH_MEMORY_BITS ?= 32768

# The same synthesis with each unit kept as a module, and a report per unit
# instance (cells, registers, worst path), per instance below them named in
# REPORTS (such as u_update/u_insert) and per FROM=TO instance pair.
# $(call synth_units_command,TOP,LIBS,DONT_USE_PATTERNS,SDC,BLACKBOXES,FILE_LIST,UNITS,PATHS,OUT_DIR,REPORTS)
synth_units_command = $(SYNTH) tools/synth_units.tcl -top $(1) $(addprefix -lib ,$(2)) \
  $(foreach pattern,$(3),-dont_use '$(pattern)') -sdc $(4) $(addprefix -blackbox ,$(5)) \
  -list $(6) $(addprefix -keep ,$(7)) $(foreach pair,$(8),-path '$(pair)') \
  $(foreach instance,$(10),-report '$(instance)') \
  -mem_bits $(SYNTH_MEMORY_BITS) -threads $(SYNTH_THREADS) -out $(9)

# The summary line of each unit instance in that report
SYNTH_UNIT_PATTERN := ^unit .* registers

# The timing summary line, and its form when the clock is missed
SYNTH_TIMING_PATTERN := \[FLOW-040\]
SYNTH_MISSED_PATTERN := \[FLOW-040\].* is missed by

# Elaboration check: refuses latches, combinational loops, and undriven or
# multiply driven nets. Macros are declared by port-only stubs read as trusted
# files and kept as black boxes.
# $(call elab_command,TOP,FILE_LIST,BLACKBOXES,STUB_FILES)
elab_command = $(SYNTH) lint --top $(1) --rules chip --no-latches \
  $(addprefix --blackbox ,$(3)) $(addprefix --ours ,$(4)) -f $(2)

# Router and equivalence checker, for the layout flow
PNR ?= laypnr
EQ ?= eqcheck
