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
set untouched_module efe_reset_sync

# Tops whose text instantiates the synchronizer
set holding_tops {efe_top}

set block [ord::get_db_block]
set top   [$block getName]

# A flat netlist has no trace of the synchronizer, so the design name tells
# whether the top holds it. A hierarchical link also shows it as a module
# instance. Either one makes its cells compulsory.
set holds [expr {$top in $holding_tops}]
foreach module_inst [$block getModInsts] {
  if {[[$module_inst getMaster] getName] eq $untouched_module} {
    set holds 1
  }
}

set cells {}
foreach inst [$block getInsts] {
  set module [$inst getModule]
  if {$module ne "NULL" && [$module getName] eq $untouched_module} {
    lappend cells $inst
  }
}
if {[llength $cells] == 0} {
  if {$holds} {
    error "floorplan: no cell of $untouched_module"
  }
  puts "floorplan: $top does not instantiate $untouched_module, nothing to keep"
  return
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
