// ============================================================================
// els_csr.sv : configuration registers and statistics counters
// ============================================================================

module els_csr
  import els_config_pkg::*;
  import els_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Register port
  input  csr_request_t  csr_els_request_i,
  output logic          csr_ready_q,
  output csr_response_t csr_response_q,

  // Configuration
  output config_t csr_config_q,

  // Statistics pulses
  input statistics_t unit_csr_statistics
);

  // body

endmodule : els_csr
