# ==============================================================================
# align_clocks.tcl : port clocks follow the clock tree
# ==============================================================================

# The virtual clock of the port delays takes the arrival of the real clock at
# the registers as its latency, at every later step and corner.
align_virtual_clocks -follow
