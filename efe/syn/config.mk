# ==============================================================================
# config.mk : placement and routing of the large build
# ==============================================================================

LAYOUT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# ------------------------------------------------------------------------------
# Design
# ------------------------------------------------------------------------------
export DESIGN_NAME       = efe_top
export PLATFORM          = asap7
export SDC_FILE          = $(LAYOUT_DIR)efe_top.sdc

# ------------------------------------------------------------------------------
# Macros
# ------------------------------------------------------------------------------
export ADDITIONAL_LEFS   = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                           $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                           $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
                           $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS   = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                           $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                           $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib \
                           $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib
export MACRO_PLACE_HALO  = 2 2

# The macros have no layout of their own, only abstracts
export GDS_ALLOW_EMPTY   = fake.*

# ------------------------------------------------------------------------------
# Corners
# ------------------------------------------------------------------------------
# The macro libraries have one corner, so both lists take the same files.
# scenes.tcl gives each corner a timing mode of its own, and names the corners
# for the reports, so CORNERS is not set here.
export CORNER                = WC
export WC_LIB_FILES          = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES          = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export LAYER_PARASITICS_FILE = $(LAYOUT_DIR)scenes.tcl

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
