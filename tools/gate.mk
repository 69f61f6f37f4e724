# Equivalence checker and netlist simulation commands, included by the Makefile

EQ_THREADS ?= 2
GATE_RESTORE_PORTS ?= python3 dv/gate/restore_ports.py
EQ_BUDGET_S ?= 3600
EQ_RESET_CYCLES ?= 1

# Synthesis of one unit as synth_command does it, also writing the inner stages
# that guide the equivalence checker.
# $(call gate_synth_command,TOP,LIBS,DONT_USE_PATTERNS,SDC,BLACKBOXES,FILE_LIST,NETLIST,STAT,STAGES_DIR,PARAMETERS)
gate_synth_command = $(call synth_command,$(1),$(2),$(3),$(4),$(5),$(6),$(7),$(8)) \
  --stages $(9) $(addprefix -G ,$(10))

# The top for the netlist simulation, at the effort of synth
# $(call gate_top_synth_command,TOP,LIBS,DONT_USE_PATTERNS,SDC,BLACKBOXES,FILE_LIST,NETLIST,STAT)
gate_top_synth_command = $(call synth_command,$(1),$(2),$(3),$(4),$(5),$(6),$(7),$(8))

# Modules kept as black boxes in a netlist and in its reference. A box that
# takes parameters is written once per set of values, under a name made from
# them, so the two sides name each instance alike.
# $(call parameterized_boxes,MODULES)
parameterized_boxes = $(if $(strip $(1)),$(addprefix --blackbox ,$(1)) --boxes-by-parameters)

# Proof that a synthesized or routed netlist equals its RTL module.
#
# $(call equivalence_check,TOP,NETLIST,WORK_DIR,FILE_LIST,LIBS,BLACKBOXES,PARAMETERS,STAGES_DIR,DROPPED_CELLS,MODULE_BOXES)
#   TOP            module name, the same in the RTL and in the netlist
#   NETLIST        the netlist of TOP (synthesized, or routed without power pins)
#   WORK_DIR       a folder for this check alone; it is emptied first
#   FILE_LIST      the RTL file list, such as rtl/ar_top.f
#   LIBS           Liberty files of every cell of the netlist, RAM macros last
#   BLACKBOXES     RAM macro modules, compared at their pins
#   PARAMETERS     NAME=VALUE of TOP's parameters the netlist was built with, or empty
#   STAGES_DIR     the --stages folder of the synthesis run behind the netlist, or
#                  empty. Only a guide, nothing in it is believed.
#   DROPPED_CELLS  cells without logic that layout adds (tap, fill, decap), or empty
#   MODULE_BOXES   RTL modules that the netlist keeps as black boxes (see
#                  parameterized_boxes), compared at their pins, or empty
#
# The RTL reference and the netlist are copied below WORK_DIR because the
# checker refuses inputs in its working folder and paths through a link. The
# copy of the netlist gets back every input bit of the reference that layout
# took off, unconnected, because the checker refuses unequal ports.
# Registers need not pair up one to one (mode replace) and an x of the RTL is
# no don't-care. A unit with an rst_n input has it named as the reset, held low
# at the start of both designs. Without it the checker found no relation between
# the registers of ar_tmem_cfg, because the netlist may power up in states the
# RTL never reaches after a reset. Only exit 0 of the checker passes. WORK_DIR/result gets one
# line: PASS or FAIL, the top, the exit code (or "reference" or "ports" when
# the RTL reference or the netlist copy was not written), the seconds taken and
# the reset named (rst_n, or none for a top without it).
define equivalence_check
rm -rf $(3) && mkdir -p $(3)/in && \
work=$$(realpath $(3)) && start=$$(date +%s) && \
$(if $(strip $(8)),cp -r $(8) $$work/in/stages &&) \
status=0 && \
{ $(SYNTH) ref --top $(1) $(addprefix --lib ,$(5)) $(addprefix --blackbox ,$(6)) \
    $(addprefix -G ,$(7)) $(call parameterized_boxes,$(10)) \
    --findings $$work/in/findings.txt -o $$work/in/reference.v -f $(4) \
    > $$work/reference.log 2>&1 || status=reference; } && \
{ [ $$status != 0 ] || $(GATE_RESTORE_PORTS) --top $(1) --reference $$work/in/reference.v \
    $(2) $$work/in/netlist.v || status=ports; } && \
{ grep -sE '^(stop|x|z|undriven|latch|full_case|parallel_case) ' $$work/in/findings.txt || true; } && \
reset_name=$$(grep -qE '^ *input +rst_n;' $$work/in/reference.v 2>/dev/null && echo rst_n || echo none) && \
reset=$$([ $$reset_name = none ] || printf '%s\n' 'reset: {rst_n: 0}' 'reset_cycles: $(EQ_RESET_CYCLES)') && \
{ printf '%s\n' \
    "input_paths:" \
    "  - ['in/reference.v', 'in/reference.v.boxes']" \
    "  - ['in/netlist.v', 'in/reference.v.boxes']" \
    "verilog_design1_top: '$(1)'" \
    "verilog_design2_top: '$(1)'" \
    "liberty_files: $(call eq_list,$(abspath $(5)))" \
    "mode: replace" \
    "golden_x: free" \
    "coarse_cells: true" \
    "clock: ['clk']" \
    $${reset:+"$$reset"} \
    $(if $(strip $(8)),"hints: ['in/stages']") \
    $(if $(strip $(9)),"ignored_cells: $(call eq_list,$(9))") \
    "threads: $(EQ_THREADS)" \
    "budget_wall_s: $(EQ_BUDGET_S)" \
    "report_json: report.json" \
    > $$work/job.yaml; } && \
{ [ $$status != 0 ] || (cd $$work && $(EQ) --config job.yaml > eqcheck.log 2>&1) || status=$$?; } && \
seconds=$$(( $$(date +%s) - start )) && \
if [ $$status = 0 ]; then verdict=PASS; else verdict=FAIL; fi && \
echo "$$verdict $(1) exit $$status $$seconds s reset $$reset_name" | tee $$work/result && \
{ [ $$status = 0 ] || { tail -n 5 $$work/reference.log $$work/eqcheck.log 2>/dev/null; false; }; }
endef

# A list of the job file, such as ['a', 'b']
comma := ,
space := $(subst ,, )
eq_list = [$(subst $(space),$(comma)$(space),$(strip $(foreach item,$(1),'$(item)')))]

# Exit codes of the checker other than 0: 1 not equal, 2 no answer, 3 netlist
# refused, 4 job, library or reference refused, 5 could not run.

# The summary line of a checker run
EQ_VERDICT_PATTERN := Verdict:

# One netlist simulation, from x: four states, no random start values, and the
# cells' timing paths and checks off
# $(call gate_sim_command,FILE_LISTS,TOP,SEED,STATUS_FILE,CXX,CXX_INCLUDES,PLUSARGS)
gate_sim_command = $(SIM) $(SIM_FLAGS) -nospecify --timescale 1ns/10ps \
  $(addprefix -f ,$(1)) $(5) $(addprefix --c-include ,$(6)) \
  --top $(2) --seed $(3) --status $(4) --status-ended $(7)
