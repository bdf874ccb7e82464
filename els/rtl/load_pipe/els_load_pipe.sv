// ============================================================================
// els_load_pipe.sv : load pipe, L1 to L3
// ============================================================================

module els_load_pipe
  import els_config_pkg::*;
  import els_pkg::*;
#(
  parameter int unsigned PIPE = 0
) (
  input logic clk_i,
  input logic rst_ni,

  // Issue in L1
  input load_issue_t core_load_issue,
  input load_slot_t  load_queue_load_pipe_slot_l1,

  // Entry read in L1
  output lq_t          load_pipe_load_queue_index_l1,
  input  load_static_t load_queue_load_pipe_static_l1,

  // Memory side
  output load_request_t  load_pipe_memory_request_q,
  input  load_response_t memory_load_pipe_response_l2,
  input  wake_t          memory_wake,

  // Forward search in L2, entry read in L3
  output sq_search_t        load_pipe_store_queue_search_l2,
  input  sq_search_result_t store_queue_load_pipe_search_l2,
  output sq_t               load_pipe_store_queue_pick_l3,
  input  sq_entry_read_t    store_queue_load_pipe_entry_l3,

  // Entry write in L3
  output lq_write_t load_pipe_load_queue_write_l3,

  // Writeback
  output writeback_t load_pipe_writeback_q,

  // Kill and configuration
  input kill_t   core_kill,
  input config_t csr_config_q,

  // Statistics
  output load_pipe_statistics_t load_pipe_csr_statistics_q
);

  // body

endmodule : els_load_pipe
