// ============================================================================
// els_atomic_checker.sv : atomic sequencer assertions
// ============================================================================

module els_atomic_checker
  import els_config_pkg::*;
  import els_pkg::*;
(
  input logic              clk_i,
  input logic              rst_ni,
  input lq_head_t          load_queue_atomic_head_q,
  input logic              atomic_store_queue_release_q,
  input commit_t           core_commit,
  input kill_t             core_kill,
  input irrevocable_t      atomic_irrevocable_q,
  input logic              atomic_head_performing_q,
  input nonspec_request_t  atomic_nonspec_request_q,
  input logic              memory_nonspec_ready,
  input nonspec_response_t memory_nonspec_response,
  input atomic_result_t    atomic_load_queue_result_q,
  input logic              load_queue_atomic_taken_l1,
  input reservation_hold_t atomic_reservation_hold_q
);

  // ==========================================================================
  // Reset window
  // ==========================================================================
  // The block still ignores its inputs at the edge on which its synchronized
  // reset rises, so the assertions start one edge later.
  logic out_of_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Port model
  // ==========================================================================
  logic          accepted;
  logic          outstanding_q;
  nonspec_kind_e outstanding_kind_q;
  logic          locked_data_q;
  int unsigned   hold_cycles_q;

  assign accepted = atomic_nonspec_request_q.valid && memory_nonspec_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q      <= 1'b0;
      outstanding_kind_q <= NONSPEC_LOCKED_READ;
    end else if (accepted) begin
      outstanding_q      <= 1'b1;
      outstanding_kind_q <= atomic_nonspec_request_q.kind;
    end else if (memory_nonspec_response.valid) begin
      outstanding_q <= 1'b0;
    end
  end

  // Read data of a locked read that did not fault, one cycle on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_data_q <= 1'b0;
    end else begin
      locked_data_q <= memory_nonspec_response.valid && outstanding_q &&
        outstanding_kind_q == NONSPEC_LOCKED_READ && !memory_nonspec_response.fault;
    end
  end

  // Cycles of hold since the last LR read was accepted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_cycles_q <= 0;
    end else if (accepted && atomic_nonspec_request_q.kind == NONSPEC_LR_READ) begin
      hold_cycles_q <= 0;
    end else if (atomic_reservation_hold_q.valid) begin
      hold_cycles_q <= hold_cycles_q + 1;
    end
  end

  // ==========================================================================
  // Non-speculative port
  // ==========================================================================
  a_one_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !out_of_reset_q)
    outstanding_q |-> !atomic_nonspec_request_q.valid);

  a_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !out_of_reset_q)
    memory_nonspec_response.valid |-> outstanding_q);

  // Only a kill may withdraw a request, and only the first of an operation
  a_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !out_of_reset_q)
    atomic_nonspec_request_q.valid && !memory_nonspec_ready && !core_kill.valid &&
    !core_kill.flush |=> atomic_nonspec_request_q.valid && $stable(
    atomic_nonspec_request_q
  ));

  a_unlocking_write_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !out_of_reset_q)
    atomic_nonspec_request_q.valid && !memory_nonspec_ready &&
    atomic_nonspec_request_q.kind == NONSPEC_UNLOCKING_WRITE
    |=> atomic_nonspec_request_q.valid && $stable(
    atomic_nonspec_request_q
  ));

  a_unlock_two_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !out_of_reset_q)
    locked_data_q |=> atomic_nonspec_request_q.valid &&
    atomic_nonspec_request_q.kind == NONSPEC_UNLOCKING_WRITE);

  a_request_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !out_of_reset_q)
    atomic_nonspec_request_q.valid |-> !$isunknown(
    {atomic_nonspec_request_q.kind, atomic_nonspec_request_q.address, atomic_nonspec_request_q.size}
  ));

  // ==========================================================================
  // Irrevocable operation
  // ==========================================================================
  logic fault_seen_q;

  a_head_performing_is_irrevocable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !out_of_reset_q)
    atomic_irrevocable_q.valid |-> atomic_head_performing_q);

  a_head_performing_without_shield_only_after_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !out_of_reset_q)
    atomic_head_performing_q && !atomic_irrevocable_q.valid |-> fault_seen_q);

  a_irrevocable_store_in_operation :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !out_of_reset_q)
    atomic_irrevocable_q.store_valid |-> atomic_irrevocable_q.valid);

  a_irrevocable_after_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !out_of_reset_q) $rose(
    atomic_irrevocable_q.valid
  ) |-> $past(
    accepted
  ));

  // A faulted operation gives up its shield once the fault has been written back

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_seen_q <= 1'b0;
    end else if (memory_nonspec_response.valid && memory_nonspec_response.fault) begin
      fault_seen_q <= 1'b1;
    end else if (!atomic_head_performing_q) begin
      fault_seen_q <= 1'b0;
    end
  end

  a_irrevocable_survives_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !out_of_reset_q)
    atomic_irrevocable_q.valid && core_commit.loads == '0 && !fault_seen_q
    |=> atomic_irrevocable_q.valid);

  a_head_performing_until_retire_or_squash :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !out_of_reset_q)
    atomic_head_performing_q && core_commit.loads == '0 && !core_kill.flush && !core_kill.valid
    |=> atomic_head_performing_q);

  a_release_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !out_of_reset_q)
    atomic_store_queue_release_q |=> !atomic_store_queue_release_q);

  // ==========================================================================
  // Result
  // ==========================================================================
  a_result_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !out_of_reset_q)
    atomic_load_queue_result_q.valid && !load_queue_atomic_taken_l1 && !core_kill.valid &&
    !core_kill.flush |=> atomic_load_queue_result_q.valid && $stable(
    atomic_load_queue_result_q
  ));

  a_taken_needs_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !out_of_reset_q)
    load_queue_atomic_taken_l1 |-> atomic_load_queue_result_q.valid);

  a_result_for_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !out_of_reset_q)
    atomic_load_queue_result_q.valid && load_queue_atomic_head_q.valid
    |-> atomic_load_queue_result_q.index == load_queue_atomic_head_q.index);

  // ==========================================================================
  // Reservation hold
  // ==========================================================================
  a_hold_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !out_of_reset_q)
    atomic_reservation_hold_q.valid |-> hold_cycles_q < RESERVATION_HOLD_CYCLES);

  a_hold_after_lr :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !out_of_reset_q) $rose(
    atomic_reservation_hold_q.valid
  ) |-> $past(
    accepted && atomic_nonspec_request_q.kind == NONSPEC_LR_READ
  ));

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_amo :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !out_of_reset_q)
    accepted && atomic_nonspec_request_q.kind == NONSPEC_UNLOCKING_WRITE);

  c_sc_success :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !out_of_reset_q)
    memory_nonspec_response.valid && outstanding_kind_q == NONSPEC_CONDITIONAL_WRITE &&
    memory_nonspec_response.success);

  c_flush_while_irrevocable :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !out_of_reset_q)
    atomic_irrevocable_q.valid && core_kill.flush);

  c_hold_expires :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !out_of_reset_q) $fell(
    atomic_reservation_hold_q.valid
  ) && hold_cycles_q == RESERVATION_HOLD_CYCLES);

endmodule : els_atomic_checker

bind els_atomic els_atomic_checker u_checker (
  .clk_i                       (clk_i),
  .rst_ni                      (rst_ni),
  .load_queue_atomic_head_q    (load_queue_atomic_head_q),
  .atomic_store_queue_release_q(atomic_store_queue_release_q),
  .core_commit                 (core_commit),
  .core_kill                   (core_kill),
  .atomic_irrevocable_q        (atomic_irrevocable_q),
  .atomic_head_performing_q    (atomic_head_performing_q),
  .atomic_nonspec_request_q    (atomic_nonspec_request_q),
  .memory_nonspec_ready        (memory_nonspec_ready),
  .memory_nonspec_response     (memory_nonspec_response),
  .atomic_load_queue_result_q  (atomic_load_queue_result_q),
  .load_queue_atomic_taken_l1  (load_queue_atomic_taken_l1),
  .atomic_reservation_hold_q   (atomic_reservation_hold_q)
);
