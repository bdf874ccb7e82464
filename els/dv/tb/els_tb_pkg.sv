// ============================================================================
// els_tb_pkg.sv : testbench classes, core and memory-side models
// ============================================================================

package els_tb_pkg;

  import els_config_pkg::*;
  import els_pkg::*;

  `include "els_tb_common.svh"
  `include "els_program.svh"
  `include "els_memory.svh"
  `include "els_reference.svh"
  `include "els_perform_window.svh"
  `include "els_core.svh"
  `include "els_trace_program.svh"

endpackage : els_tb_pkg
