# ==============================================================================
# keep_units.tcl : units keep their ports through layout
# ==============================================================================

# Under a hierarchical link, buffers, trees and new logic stay on one side of
# each module port, so that every unit's routed netlist keeps the ports of its
# text and can be proved alone.
set_opt_config -keep_module_ports 1
