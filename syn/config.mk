# =============================================================================
# config.mk : flow settings of vp_top on ASAP7
# =============================================================================

VP_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

export DESIGN_NAME = vp_top
export PLATFORM    = asap7

export SDC_FILE = $(VP_ROOT)/syn/constraints.sdc

# The netlist comes from `make synth`, so the flow copies it and does not
# synthesize again
VP_SYNTH_DIR              ?= $(VP_ROOT)/build/synth
export SYNTH_NETLIST_FILES = $(VP_SYNTH_DIR)/vp_top.v

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

# Slow corner for setup, fast corner for hold
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------

export CORE_UTILIZATION  = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.62

# Hold is repaired to 10 ps above zero, so that routing does not take the
# last picoseconds back
export HOLD_SLACK_MARGIN = 10

# -----------------------------------------------------------------------------
# Hooks
# -----------------------------------------------------------------------------

# Takes back the reset exception of the constraints once the floorplan is done
export POST_FLOORPLAN_TCL    = $(VP_ROOT)/syn/floorplan_post.tcl

# Worst slack per corner, unrouted nets, cells and area for the summary
export POST_FINAL_REPORT_TCL = $(VP_ROOT)/syn/signoff_report.tcl
