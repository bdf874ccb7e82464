// ============================================================================
// els_store_queue.sv : store entries, forward search and in-order drain
// ============================================================================

module els_store_queue
  import els_config_pkg::*;
  import els_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Allocation
  input  allocation_t [WIDTH-1:0] dispatch_allocation_a,
  output sq_t                     store_queue_head_q,
  output sq_restore_t             store_queue_restore_q,

  // Commit, kill and flush
  input commit_t      core_commit,
  input kill_t        core_kill,
  input irrevocable_t atomic_irrevocable_q,

  // Entry read in S1
  input  sq_t           [STORE_PIPES-1:0] store_pipe_store_queue_index_s1,
  output store_static_t [STORE_PIPES-1:0] store_queue_store_pipe_static_s1,

  // Store replay slot of the last store pipe
  output store_slot_t store_queue_store_pipe_slot_s1,
  output logic        store_queue_issue_allowed_q,
  input  wake_t       memory_wake,

  // Address write in S3
  input sq_write_t [STORE_PIPES-1:0] store_pipe_store_queue_write_s3,

  // Store data
  input  store_data_issue_t [STORE_DATA_PORTS-1:0] core_store_data,
  output data_completion_t  [STORE_DATA_PORTS-1:0] store_queue_data_completion_q,

  // Forward search in L2, entry read in L3
  input  sq_search_t        [LOAD_PIPES-1:0] load_pipe_store_queue_search_l2,
  output sq_search_result_t [LOAD_PIPES-1:0] store_queue_load_pipe_search_l2,
  input  sq_t               [LOAD_PIPES-1:0] load_pipe_store_queue_pick_l3,
  output sq_entry_read_t    [LOAD_PIPES-1:0] store_queue_load_pipe_entry_l3,

  // State for parked loads and fences
  output sq_mask_t    store_queue_data_valid_q,
  output sq_pointer_t store_queue_oldest_unknown_q,

  // Drain
  output drain_t store_queue_drain_q,
  input  logic   memory_drain_ready,

  // Atomic sequencer
  output sq_head_t store_queue_atomic_head_q,
  input  logic     atomic_store_queue_release_q,

  // Statistics
  output logic store_queue_csr_drain_q
);

  // body

endmodule : els_store_queue
