# Layout of one unit of either build in OpenROAD-flow-scripts. The unit's name
# and its synthesized netlist come from the environment.

ifeq ($(strip $(PNR_UNIT)),)
  $(error PNR_UNIT is not set)
endif
ifeq ($(wildcard $(PNR_NETLIST)),)
  $(error PNR_NETLIST does not name a netlist)
endif
ifeq ($(strip $(PDK_ROOT)),)
  $(error PDK_ROOT is not set)
endif

PNR_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM            = ihp-sg13g2
export DESIGN_NAME         = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_DIR)unit.sdc

# CORNERS
export CORNERS = slow fast

# SRAM MACROS
# Only the macros that the unit's netlist instantiates are read.
SRAM_DIR    := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
PNR_MACROS  := $(sort $(shell grep -ho 'RM_IHPSG13_[0-9A-Za-z_]*' $(PNR_NETLIST)))

export ADDITIONAL_LEFS      = $(foreach m,$(PNR_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(PNR_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach m,$(PNR_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(PNR_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_GDS       = $(foreach m,$(PNR_MACROS),$(SRAM_DIR)/gds/$(m).gds)

# FLOORPLAN
# Pins take every track, and the core grows where a unit's ports need more edge
# than its cells give it (floorplan_size.tcl).
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export PDN_TCL           = $(PNR_DIR)pdn.tcl
export PRE_FLOORPLAN_TCL = $(PNR_DIR)floorplan_size.tcl
export MACRO_PLACE_HALO  = 20 20

# PLACEMENT AND TIMING REPAIR
export PLACE_DENSITY     ?= 0.60
export HOLD_SLACK_MARGIN  = 0.2
export SETUP_SLACK_MARGIN = 0.0
export TNS_END_PERCENT    = 100

# HOOKS
export PRE_CTS_TCL           = $(PNR_DIR)time_resets.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)signoff.tcl

# FINISH
# Decap cells break rule M1.b of the PDK's deck, so fill is plain filler.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
