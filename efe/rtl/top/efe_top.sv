// ============================================================================
// efe_top.sv : decoupled front end with micro-op cache, top level
// ============================================================================

module efe_top
  import efe_config_pkg::*;
  import efe_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Rename
  output uop_group_t efe_rename_group_o,
  input  logic       rename_efe_ready_i,

  // Core side
  input redirect_t core_efe_redirect_i,
  input flush_t    core_efe_flush_i,
  input commit_t   core_efe_commit_i,

  // Fetch requests and answers
  output fetch_request_t efe_memory_request_o,
  input  logic           memory_efe_ready_i,
  input  fetch_answer_t  memory_efe_answer_i,
  output fetch_cancel_t  efe_memory_cancel_o,

  // Prefetch hints
  output prefetch_t efe_memory_prefetch_o,
  input  logic      memory_efe_prefetch_ready_i,

  // Register port
  input  csr_request_t  csr_efe_request_i,
  output logic          efe_csr_ready_o,
  output csr_response_t efe_csr_response_o
);

endmodule : efe_top
