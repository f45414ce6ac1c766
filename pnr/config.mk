# Bracken-RSP unit layout, ASAP7

# Design, layout folder and netlist come from the make target
PNR_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export PLATFORM            = asap7
export DESIGN_NAME         = $(PNR_DESIGN)
export DESIGN_NICKNAME     = $(subst -,_,$(PNR_LAYOUT))
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_SDC)

# Macros that the RAM wrappers picked for this unit
PNR_MACROS               = $(sort $(shell grep -ohE '^\s*fake(ram7?|regfile)_[0-9]+x[0-9]+' $(PNR_NETLIST)))
export ADDITIONAL_LEFS   = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS   = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY   = fake.*
export MACRO_PLACE_HALO  = 2 2

# Slow corner for the build steps, both corners timed
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 45
ifeq ($(PNR_DESIGN),brk_clutter)
# Leave room for the background and channel-vector macros in columns
export CORE_UTILIZATION = 30
endif
ifeq ($(PNR_DESIGN),brk_rfft_rest)
# Leave room for the separation buffer macros beside little logic
export CORE_UTILIZATION = 20
endif
ifeq ($(PNR_DESIGN),brk_stft_rest)
# Leave room for the column and delay register files in columns. At 30 % the
# router left 66 faults on M4 at the pin edge of the fifth register file.
export CORE_UTILIZATION = 25
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60

# Repair to a margin, because hold at the fast corner is repaired on estimated
# wires and clock skew and then timed on extracted ones. A hold margin of 15 ps
# left brk_ingest 5 ps short after routing.
export SETUP_SLACK_MARGIN = 10
export HOLD_SLACK_MARGIN  = 30

# Per-corner timing, cells and wiring after the final report
export POST_FINAL_REPORT_TCL = $(PNR_DIR)final_checks.tcl

# Macro placement
export POST_MACRO_PLACE_TCL = $(PNR_DIR)macro_columns.tcl

# Hold repair without the default buffer limit
export PRE_CTS_TCL          = $(PNR_DIR)hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PNR_DIR)hold_buffers.tcl
