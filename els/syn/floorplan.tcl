# ==============================================================================
# floorplan.tcl : reset synchronizer left untouched
# ==============================================================================

# Router settings that the tool folder gives for this step
if {[info exists ::env(PRE_FLOORPLAN_TOOL_TCL)] && $::env(PRE_FLOORPLAN_TOOL_TCL) ne ""} {
  source $::env(PRE_FLOORPLAN_TOOL_TCL)
}

# ------------------------------------------------------------------------------
# Synchronizer cells and nets
# ------------------------------------------------------------------------------
# Repair must not resize, buffer or rewire the synchronizer, or its routed
# netlist gains pins that its text does not have. The nets at its ports are
# left free, because the clock tree and the reset tree are built outside it.
set untouched_module els_reset_sync

set block [ord::get_db_block]
set cells {}
foreach inst [$block getInsts] {
  set module [$inst getModule]
  if {$module ne "NULL" && [$module getName] eq $untouched_module} {
    lappend cells $inst
  }
}
if {[llength $cells] == 0} {
  error "floorplan: no cell of $untouched_module"
}

set nets {}
foreach inst $cells {
  $inst setDoNotTouch 1
  foreach iterm [$inst getITerms] {
    set net [$iterm getNet]
    if {$net eq "NULL" || [$net isSpecial] || [$net isDoNotTouch]} {
      continue
    }
    set inside [expr {[llength [$net getBTerms]] == 0}]
    foreach pin [$net getITerms] {
      set owner [[$pin getInst] getModule]
      if {$owner eq "NULL" || [$owner getName] ne $untouched_module} {
        set inside 0
      }
    }
    if {$inside} {
      $net setDoNotTouch 1
      lappend nets $net
    }
  }
}
puts "floorplan: $untouched_module keeps [llength $cells] cells and [llength $nets] inner nets"
