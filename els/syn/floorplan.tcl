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
# Repair must not resize, buffer or rewire the synchronizer's registers or
# the nets among its cells, or its routed netlist gains pins that its text
# does not have. The nets at its ports are left free, because the clock tree
# and the reset tree are built outside it. The gates that drive its ports are
# left free too: an output copy reaches a block port through one inverter,
# and only behind it can repair add the hold delay that the fast corner
# needs. Gates whose outputs stay inside, such as the tie cell of the first
# stage, are kept.
set untouched_module els_reset_sync

# Tops whose text instantiates the synchronizer
set holding_tops {els_top}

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

# A net is inside when every pin on it belongs to the synchronizer
proc inside_net {net module_name} {
  if {[llength [$net getBTerms]] > 0} {
    return 0
  }
  foreach pin [$net getITerms] {
    set owner [[$pin getInst] getModule]
    if {$owner eq "NULL" || [$owner getName] ne $module_name} {
      return 0
    }
  }
  return 1
}

# A gate that drives a net leaving the synchronizer is left free
proc drives_out {inst module_name} {
  foreach iterm [$inst getITerms] {
    set net [$iterm getNet]
    if {[$iterm isOutputSignal] && $net ne "NULL" && ![inside_net $net $module_name]} {
      return 1
    }
  }
  return 0
}

set cells {}
set kept {}
foreach inst [$block getInsts] {
  set module [$inst getModule]
  if {$module ne "NULL" && [$module getName] eq $untouched_module} {
    lappend cells $inst
    if {[[$inst getMaster] isSequential] || ![drives_out $inst $untouched_module]} {
      lappend kept $inst
    }
  }
}
if {[llength $cells] == 0} {
  if {$holds} {
    error "floorplan: no cell of $untouched_module"
  }
  puts "floorplan: $top does not instantiate $untouched_module, nothing to keep"
  return
}

foreach inst $kept {
  $inst setDoNotTouch 1
}

set nets {}
foreach inst $cells {
  foreach iterm [$inst getITerms] {
    set net [$iterm getNet]
    if {$net eq "NULL" || [$net isSpecial] || [$net isDoNotTouch]} {
      continue
    }
    if {[inside_net $net $untouched_module]} {
      $net setDoNotTouch 1
      lappend nets $net
    }
  }
}
puts "floorplan: $untouched_module keeps [llength $kept] of its [llength $cells] cells and [llength $nets] inner nets"
