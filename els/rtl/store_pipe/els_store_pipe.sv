// ============================================================================
// els_store_pipe.sv : store-address pipe, S1 to S4
// ============================================================================

module els_store_pipe
  import els_config_pkg::*;
  import els_pkg::*;
#(
  parameter int unsigned PIPE = 0
) (
  input logic clk_i,
  input logic rst_ni,

  // Issue in S1
  input store_issue_t core_store_issue,
  input store_slot_t  store_queue_store_pipe_slot_s1,

  // Entry read in S1
  output sq_t           store_pipe_store_queue_index_s1,
  input  store_static_t store_queue_store_pipe_static_s1,

  // Translation
  output translation_request_t  store_pipe_memory_request_q,
  input  translation_response_t memory_store_pipe_response_s2,
  input  wake_t                 memory_wake,

  // Address write and violation search in S3
  output sq_write_t         store_pipe_store_queue_write_s3,
  output violation_search_t store_pipe_load_queue_search_s3,

  // Address completion
  output address_completion_t store_pipe_completion_q,

  // Kill
  input kill_t core_kill,

  // Statistics
  output logic store_pipe_csr_tlb_park_q
);

  // body

endmodule : els_store_pipe
