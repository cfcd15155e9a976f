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
VP_SYNTH_DIR             ?= $(VP_ROOT)/build/synth
export SYNTH_NETLIST_FILES = $(VP_SYNTH_DIR)/vp_top.v

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

# Slow corner for setup, fast corner for hold
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
