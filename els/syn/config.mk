# ==============================================================================
# config.mk : placement and routing of the large build
# ==============================================================================

LAYOUT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# ------------------------------------------------------------------------------
# Design
# ------------------------------------------------------------------------------
export DESIGN_NAME       = els_top
export PLATFORM          = asap7
export SDC_FILE          = $(LAYOUT_DIR)els_top.sdc

# ------------------------------------------------------------------------------
# Corners
# ------------------------------------------------------------------------------
export CORNER            = WC
export CORNERS           = WC BC
export WC_LIB_FILES      = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES      = $(BC_NLDM_LIB_FILES)

# ------------------------------------------------------------------------------
# Floorplan and placement
# ------------------------------------------------------------------------------
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.55

# ------------------------------------------------------------------------------
# Timing repair
# ------------------------------------------------------------------------------
# Hold is repaired with 10 ps in hand, so that detours of the router do not
# open it again at the fast corner.
export TNS_END_PERCENT   = 100
export HOLD_SLACK_MARGIN = 10

# ------------------------------------------------------------------------------
# Hooks
# ------------------------------------------------------------------------------
# The report of routing and size after the last step is common to the blocks
# and is set by the layout make include.
export PRE_FLOORPLAN_TCL = $(LAYOUT_DIR)floorplan.tcl
export PRE_CTS_TCL       = $(LAYOUT_DIR)reset_timing.tcl
