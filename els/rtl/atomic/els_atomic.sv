// ============================================================================
// els_atomic.sv : AMO, LR, SC and I/O load sequencer
// ============================================================================

module els_atomic
  import els_config_pkg::*;
  import els_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Queue heads
  input  lq_head_t load_queue_atomic_head_q,
  input  sq_head_t store_queue_atomic_head_q,
  output logic     atomic_store_queue_release_q,

  // Commit, kill and flush
  input  commit_t      core_commit,
  input  kill_t        core_kill,
  output irrevocable_t atomic_irrevocable_q,
  output logic         atomic_head_performing_q,

  // Non-speculative port
  output nonspec_request_t  atomic_nonspec_request_q,
  input  logic              memory_nonspec_ready,
  input  nonspec_response_t memory_nonspec_response,

  // Result into the last load pipe
  output atomic_result_t atomic_load_queue_result_q,
  input  logic           load_queue_atomic_taken_l1,

  // Reservation
  input  line_loss_t        memory_line_loss,
  output reservation_hold_t atomic_reservation_hold_q,

  // Statistics
  output logic atomic_csr_amo_q,
  output logic atomic_csr_sc_failure_q
);

  // body

endmodule : els_atomic
