// ============================================================================
// efe_tb_pkg.sv : testbench classes, models and reference
// ============================================================================

package efe_tb_pkg;

  import efe_config_pkg::*;
  import efe_pkg::*;

  `include "efe_iss.svh"
  `include "efe_ref_decoder.svh"
  `include "efe_tb_common.svh"
  `include "efe_reference.svh"
  `include "efe_memory.svh"
  `include "efe_core.svh"
  `include "efe_program.svh"
  `include "efe_csr_driver.svh"

endpackage : efe_tb_pkg
