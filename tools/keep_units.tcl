# ==============================================================================
# keep_units.tcl : units keep their ports through layout
# ==============================================================================

# Under a hierarchical link, buffers, trees and new logic stay on one side of
# each module port, so that every unit's routed netlist keeps the ports of its
# text and can be proved alone.
set_opt_config -keep_module_ports 1

# The floorplan step removes logic whose outputs nothing reads, and so the
# drivers of unit outputs that the parent leaves unread, after which a unit
# no longer matches its text and its equivalence job is refused. That logic
# is kept: synthesis has already removed what is dead inside each unit.
proc ::eliminate_dead_logic {} {
  puts "keep_units: logic behind unread unit outputs is kept"
}
