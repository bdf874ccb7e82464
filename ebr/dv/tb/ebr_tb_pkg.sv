// ============================================================================
// ebr_tb_pkg.sv : testbench classes and core models
// ============================================================================

package ebr_tb_pkg;

  `include "ebr_fetch_source.svh"
  `include "ebr_tb_common.svh"
  `include "ebr_fetch_random.svh"
  `include "ebr_fetch_directed.svh"
`ifdef EBR_FETCH_ISS
  `include "ebr_fetch_iss.svh"
`endif
  `include "ebr_fetch_model.svh"
  `include "ebr_rename_model.svh"
  `include "ebr_rob_model.svh"
  `include "ebr_execute_model.svh"
  `include "ebr_core.svh"

endpackage : ebr_tb_pkg
