# Router commands for the layout of one unit, included by the top-level Makefile

PNR_CORES ?= 4

# Synthesis of one unit as top, with its parameters, as the synth target does.
# The stages guide the equivalence check of the routed netlist.
# $(call pnr_synth_command,UNIT,PARAMETERS,LIBS,DONT_USE_PATTERNS,SDC,BLACKBOXES,FILE_LIST,NETLIST,STAT,STAGES_DIR)
pnr_synth_command = $(call synth_command,$(1),$(3),$(4),$(5),$(6),$(7),$(8),$(9)) \
  --stages $(10) $(addprefix -G ,$(2))

# The stock flow from the netlist to a finished layout. The netlist and SDC
# are copied in as the synthesis results beforehand, and -o keeps make from
# running the flow's own synthesis over them.
# $(call pnr_flow_command,CONFIG,WORK_DIR,RESULTS_DIR,VARIABLES)
pnr_flow_command = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(2)) \
  OPENROAD_EXE=$(shell command -v $(PNR)) NUM_CORES=$(PNR_CORES) \
  -o $(abspath $(3))/1_2_yosys.v -o $(abspath $(3))/1_2_yosys.sdc $(4) finish

# Files of the commands above, on which a layout depends
PNR_FLOW_FILES := tools/pnr.mk
