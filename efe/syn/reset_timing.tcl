# ==============================================================================
# reset_timing.tcl : time recovery and removal after placement
# ==============================================================================

# Router settings that the tool folder gives for this step
if {[info exists ::env(PRE_CTS_TOOL_TCL)] && $::env(PRE_CTS_TOOL_TCL) ne ""} {
  source $::env(PRE_CTS_TOOL_TCL)
}

# The constraints cut the clear pins while the synchronized reset is one
# unbuffered net. Placement has built its buffer tree by now, so the cut is
# taken back in the mode of each corner and clock tree repair sees recovery
# and removal.
foreach mode {BC WC} {
  set_mode $mode
  set clear_pins [all_registers -async_pins]
  unset_path_exceptions -to $clear_pins
}

puts "reset_timing: [llength $clear_pins] clear pins are timed from here on"
foreach corner {WC BC} {
  report_checks -to $clear_pins -path_delay max -corner $corner
  report_checks -to $clear_pins -path_delay min -corner $corner
}
