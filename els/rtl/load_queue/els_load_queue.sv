// ============================================================================
// els_load_queue.sv : load entries, parking, violation search, commit limit
// ============================================================================

module els_load_queue
  import els_config_pkg::*;
  import els_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Allocation
  input  allocation_t [WIDTH-1:0] dispatch_allocation_a,
  input  logic        [WIDTH-1:0] order_load_queue_wait_a,
  output lq_t                     load_queue_head_q,
  output lq_restore_t             load_queue_restore_q,

  // Commit, kill and flush
  input commit_t      core_commit,
  input kill_t        core_kill,
  input irrevocable_t atomic_irrevocable_q,

  // Entry read in L1
  input  lq_t          [LOAD_PIPES-1:0] load_pipe_load_queue_index_l1,
  output load_static_t [LOAD_PIPES-1:0] load_queue_load_pipe_static_l1,

  // Replay and sequencer slot of the last load pipe
  output load_slot_t     load_queue_load_pipe_slot_l1,
  output logic           load_queue_issue_allowed_q,
  input  atomic_result_t atomic_load_queue_result_q,
  output logic           load_queue_atomic_taken_l1,

  // Entry write in L3
  input lq_write_t [LOAD_PIPES-1:0] load_pipe_load_queue_write_l3,

  // Wake events and store queue state
  input wake_t       memory_wake,
  input sq_t         store_queue_head_q,
  input sq_mask_t    store_queue_data_valid_q,
  input sq_pointer_t store_queue_oldest_unknown_q,

  // Store-load violation search
  input  violation_search_t [STORE_PIPES-1:0] store_pipe_load_queue_search_s3,
  output lq_mask_t          [STORE_PIPES-1:0] load_queue_order_violation_s4,

  // Line loss
  input  line_loss_t     memory_line_loss,
  output loss_snapshot_t load_queue_order_loss_c1,

  // Entry fields for the replay pick
  output rob_t     [LOAD_QUEUE_ENTRIES-1:0] load_queue_rob_q,
  output pc_hash_t [LOAD_QUEUE_ENTRIES-1:0] load_queue_pc_hash_q,

  // Commit limit
  input  lq_mask_t      order_load_queue_hold_q,
  output commit_limit_t load_queue_commit_limit_q,

  // Atomic sequencer
  output lq_head_t load_queue_atomic_head_q
);

  // body

endmodule : els_load_queue
