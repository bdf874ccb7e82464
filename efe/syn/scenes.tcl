# ==============================================================================
# scenes.tcl : one timing mode for each corner
# ==============================================================================

source $::env(PLATFORM_DIR)/setRC.tcl

# ------------------------------------------------------------------------------
# Modes and scenes
# ------------------------------------------------------------------------------
# The port clock takes the arrival of clk_i at the registers as its latency.
# Under one mode that latency spans both corners, so a hold check at BC
# captured at the WC arrival, and a setup check at WC captured at the BC
# arrival. Each corner therefore gets a mode of its own, read from the same
# constraints, in which the port clock follows that corner's tree alone. The
# flow sources this file after it reads the design and the constraints of
# each step, so the modes are made again at every step.
set constraints [file join $::env(RESULTS_DIR) $sdc_file]

foreach library $::env(BC_LIB_FILES) {
  read_liberty $library
}

set_mode WC
read_sdc -mode WC $constraints
read_sdc -mode BC $constraints
define_scene WC -mode WC -liberty $::env(WC_LIB_FILES)
define_scene BC -mode BC -liberty $::env(BC_LIB_FILES)

# Router settings that the tool folder gives for the port clock, in each mode
foreach mode {WC BC} {
  set_mode $mode
  if {[info exists ::env(PRE_CTS_TOOL_TCL)] && $::env(PRE_CTS_TOOL_TCL) ne ""} {
    source $::env(PRE_CTS_TOOL_TCL)
  }
}
set_mode WC

# The reports of the flow and of signoff_report.tcl go by these names
set ::env(CORNERS) {WC BC}
