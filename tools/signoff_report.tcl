# ==============================================================================
# signoff_report.tcl : routing and size of the layout
# ==============================================================================

# Slack is reported by corner_timing.tcl, one corner per session
set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# ------------------------------------------------------------------------------
# Unrouted nets
# ------------------------------------------------------------------------------
# A signal net with two or more pins and no wire counts as unrouted.
set block    [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK RESET}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report [format "%-10s %-6s %12d" unrouted all $unrouted]

# ------------------------------------------------------------------------------
# Size
# ------------------------------------------------------------------------------
# Logic cells and tie cells count. Fill, decap, tap, end and antenna cells
# are left out.
set cells  0
set macros 0
set area   0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getType] in {CORE CORE_TIEHIGH CORE_TIELOW}} {
    incr cells
  } else {
    continue
  }
  set area [expr {$area + [$master getWidth] * [$master getHeight]}]
}
set database_units [$block getDbUnitsPerMicron]
set area [expr {$area / double($database_units * $database_units)}]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($database_units * $database_units)}]
puts $report [format "%-10s %-6s %12d" cells  all $cells]
puts $report [format "%-10s %-6s %12d" macros all $macros]
puts $report [format "%-10s %-6s %12.1f" area   all $area]
puts $report [format "%-10s %-6s %12.1f" core   all $core_area]
puts $report [format "%-10s %-6s %12.1f" utilization all [expr {100.0 * $area / $core_area}]]

close $report
