// ============================================================================
// els_order.sv : replay pick, line-loss binding and load-wait table
// ============================================================================

module els_order
  import els_config_pkg::*;
  import els_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Load-wait table read at dispatch
  input  allocation_t [WIDTH-1:0] dispatch_allocation_a,
  output logic        [WIDTH-1:0] order_load_queue_wait_a,

  // Candidate masks
  input lq_mask_t       [STORE_PIPES-1:0] load_queue_order_violation_s4,
  input loss_snapshot_t                   load_queue_order_loss_c1,

  // Load queue order and entry fields
  input lq_t                               load_queue_head_q,
  input rob_t     [LOAD_QUEUE_ENTRIES-1:0] load_queue_rob_q,
  input pc_hash_t [LOAD_QUEUE_ENTRIES-1:0] load_queue_pc_hash_q,

  // Replay and commit limit clamp
  output replay_t  order_replay_q,
  output lq_mask_t order_load_queue_hold_q,

  // Kill, line loss and configuration
  input kill_t      core_kill,
  input line_loss_t memory_line_loss,
  input config_t    csr_config_q,

  // Statistics
  output logic order_csr_violation_q,
  output logic order_csr_ordering_q,
  output logic order_csr_line_loss_q
);

  // body

endmodule : els_order
