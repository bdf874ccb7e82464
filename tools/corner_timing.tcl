# ==============================================================================
# corner_timing.tcl : slack of the routed layout at one corner
# ==============================================================================

# The layout steps time both corners in one session, where the port clock
# has one latency that spans the clock tree of both corners. At the fast
# corner a port is then timed against a neighbour whose clock arrives as late
# as at the slow corner, which no part can see. Each corner is therefore
# signed off in a session of its own, where the port clock follows the tree
# of that corner alone. Libraries, constraints, parasitics and the exceptions
# taken back after placement are those of the layout.
set corner  $::env(TIMING_CORNER)
set results $::env(RESULTS_DIR)

# ------------------------------------------------------------------------------
# Design at this corner
# ------------------------------------------------------------------------------
foreach library $::env(${corner}_LIB_FILES) {
  read_liberty $library
}
read_db $results/6_final.odb
read_sdc $::env(SDC_FILE)
set_propagated_clock [all_clocks]
source $::env(PLATFORM_DIR)/setRC.tcl
read_spef $results/6_final.spef

# The port clock follows the tree, and the clear pins are timed, as after the
# clock tree in the layout
if {[info exists ::env(PRE_CTS_TOOL_TCL)] && $::env(PRE_CTS_TOOL_TCL) ne ""} {
  source $::env(PRE_CTS_TOOL_TCL)
}
unset_path_exceptions -to [all_registers -async_pins]

# ------------------------------------------------------------------------------
# Slack
# ------------------------------------------------------------------------------
set report [open $::env(REPORTS_DIR)/6_corner_${corner}.rpt w]
puts $report [format "%-10s %-6s %12.2f" setup $corner [worst_slack -max]]
puts $report [format "%-10s %-6s %12.2f" hold  $corner [worst_slack -min]]
close $report

set paths_file $::env(REPORTS_DIR)/6_corner_${corner}_paths.rpt
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -format end \
  > $paths_file
report_checks -path_delay min -group_path_count 5 -endpoint_path_count 1 -format end \
  >> $paths_file
report_checks -path_delay max -fields {fanout cap slew} -digits 1 \
  -format full_clock_expanded >> $paths_file
report_checks -path_delay min -fields {fanout cap slew} -digits 1 \
  -format full_clock_expanded >> $paths_file
