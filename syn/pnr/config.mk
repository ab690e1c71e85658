# =============================================================================
# config.mk : layout settings for the stock flow, ASAP7
# =============================================================================

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
LAYOUT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
LAYOUT_ROOT := $(abspath $(LAYOUT_DIR)/../..)

export PLATFORM            = asap7
export DESIGN_NAME        ?= tk_irs_top
export DESIGN_NICKNAME    ?= tk_irs
export SYNTH_NETLIST_FILES ?= $(LAYOUT_ROOT)/build/synth/synth.v
export SDC_FILE            = $(LAYOUT_DIR)/constraints.sdc

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------
LAYOUT_MACROS := fakeram7_256x256 fakeram7_256x32 fakeram_256x128

export ADDITIONAL_LEFS  = $(foreach m,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
# The macro libraries have one corner only, so both corners read the same
# macro timing.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION ?= 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60

# Units with tall macros and little logic get a larger core, so that the
# 84 um macros fit beside the rows.
ifneq ($(filter tk_gen_table tk_ctx_store tk_frame_store,$(DESIGN_NAME)),)
  export CORE_UTILIZATION = 25
  export PLACE_DENSITY    = 0.45
endif

# The reset synchronizer is a handful of cells, so its die is set directly.
ifeq ($(DESIGN_NAME),tk_reset_sync)
  export DIE_AREA  = 0 0 30 30
  export CORE_AREA = 3 3 27 27
  undefine CORE_UTILIZATION
endif

# Pins on every track of two layer pairs, because several units have more
# pins than half the tracks of their edge hold.
export IO_PLACER_H     = M4 M6
export IO_PLACER_V     = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Recovery and removal checks are left out of the floorplan repair only,
# because the synchronized reset is one unbuffered net until placement.
export PRE_FLOORPLAN_TCL = $(LAYOUT_DIR)/floorplan_timing.tcl

# Hold is repaired to 10 ps, because the routed wires of a macro data pin
# came out 0.5 ps short of the estimate that the repair had used.
export HOLD_SLACK_MARGIN = 10

# The egress loads its verdict hold register of about 4,400 bits straight
# from an input port, so that many endpoints need hold buffers against the
# clock tree. The repair after the clock tree may then add more buffers than
# its default share of the instance count, and the repair after global
# routing starts from a clean hold.
ifeq ($(DESIGN_NAME),tk_egress)
  export POST_CTS_TCL = $(LAYOUT_DIR)/hold_repair.tcl
endif

# Slack of each corner and the routed nets, for the report check
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/corner_report.tcl

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------
export NUM_CORES ?= 4

# Static IR drop analysis is left out of the final report
export PWR_NETS_VOLTAGES =
export GND_NETS_VOLTAGES =
