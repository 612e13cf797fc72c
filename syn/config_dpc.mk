# =============================================================================
# config_dpc.mk : layout settings of mrm_dpc_top for the ASAP7 flow
# =============================================================================

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# Design
export DESIGN_NAME         = mrm_dpc_top
export PLATFORM            = asap7
export SDC_FILE            = $(SYN_DIR)/mrm_dpc_top.sdc
export SYNTH_NETLIST_FILES ?= $(SYN_DIR)/../build/synth_dpc/mrm_dpc_top.v

# Corners
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES)

# Floorplan and placement
export CORE_UTILIZATION    = 50
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY       = 0.60

# Hold is repaired at the fast corner with a margin of 10 ps
export HOLD_SLACK_MARGIN   = 10

# Sign-off figures per corner
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/pnr_figures.tcl
