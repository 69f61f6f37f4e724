# One unit at a time. PNR_UNIT, PNR_TOP, PNR_NETLIST, PNR_MACROS,
# PNR_UTILIZATION and PNR_PIN_TRACKS come from the pnr section of the Makefile.
PNR_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
PNR_TOP ?= $(PNR_UNIT)
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_HOME)/ar_unit.sdc

# Setup and hold are timed at both corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(PNR_MACRO_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(PNR_MACRO_LIBS)

# RAM macros, with their views from the platform
PNR_MACRO_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(PNR_MACRO_LIBS)

# The platform has no GDS of its RAM macros, so they stay empty cells in the
# merged layout
export GDS_ALLOW_EMPTY = fake(ram|regfile).*

# Floorplan. Unread input bits are taken off before it, and the pins take
# every track of two layers each way unless PNR_PIN_TRACKS says otherwise.
PNR_PIN_TRACKS ?= 1
export PRE_FLOORPLAN_TCL = $(PNR_HOME)/unused_inputs.tcl
export PLACE_PINS_ARGS = -min_distance $(PNR_PIN_TRACKS) -min_distance_in_tracks
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export CORE_UTILIZATION = $(PNR_UTILIZATION)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export MACRO_PLACE_HALO = 2 2
export PLACE_DENSITY_LB_ADDON = 0.10

# Repair every failing end, and leave a little hold margin
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = 5

# Sign-off figures, after the final report
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/signoff.tcl
