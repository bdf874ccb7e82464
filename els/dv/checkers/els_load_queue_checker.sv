// ============================================================================
// els_load_queue_checker.sv : load queue assertions
// ============================================================================

module els_load_queue_checker
  import els_config_pkg::*;
  import els_pkg::*;
  import els_load_queue_pkg::*;
(
  input logic                                      clk_i,
  input logic                                      rst_ni,
  input allocation_t      [             WIDTH-1:0] dispatch_allocation_a,
  input lq_t                                       load_queue_head_q,
  input lq_restore_t                               load_queue_restore_q,
  input irrevocable_t                              atomic_irrevocable_q,
  input nonspec_request_t                          atomic_nonspec_request_q,
  input logic                                      memory_nonspec_ready,
  input load_slot_t                                load_queue_load_pipe_slot_l1,
  input logic                                      load_queue_issue_allowed_q,
  input atomic_result_t                            atomic_load_queue_result_q,
  input logic                                      load_queue_atomic_taken_l1,
  input lq_mask_t         [       STORE_PIPES-1:0] load_queue_order_violation_s4,
  input loss_snapshot_t                            load_queue_order_loss_c1,
  input lq_mask_t                                  order_load_queue_hold_q,
  input commit_limit_t                             load_queue_commit_limit_q,
  input lq_head_t                                  load_queue_atomic_head_q,
  input lq_mask_t                                  valid_q,
  input lq_mask_t                                  performed_q,
  input lq_mask_t                                  entry_allocate_a,
  input lq_mask_t                                  entry_commit,
  input lq_mask_t                                  entry_squash,
  input lq_mask_t                                  entry_fence_perform,
  input lq_mask_t                                  entry_sequencer_perform,
  input lq_static_t       [LOAD_QUEUE_ENTRIES-1:0] static_q,
  input park_e            [LOAD_QUEUE_ENTRIES-1:0] park_q
);

  // ==========================================================================
  // Queue positions
  // ==========================================================================
  // Stepped one entry at a time, so the checker does not share the
  // package's modulo add with the design
  function automatic lq_t step_load(input lq_t start, input int unsigned count);
    lq_t result;
    result = start;
    for (int unsigned step = 0; step < count; step++) begin
      if (int'(result.index) == LOAD_QUEUE_ENTRIES - 1) begin
        result.index = '0;
        result.wrap  = ~result.wrap;
      end else begin
        result.index = result.index + 1'b1;
      end
    end
    return result;
  endfunction

  function automatic int unsigned previous_entry(input int unsigned entry);
    return (entry == 0) ? LOAD_QUEUE_ENTRIES - 1 : entry - 1;
  endfunction

  logic [LOAD_QUEUE_ENTRIES-1:0] allocated_by_slots;
  logic                          valid_contiguous;
  logic                          valid_after_head;
  logic                          parked_unperformed;

  always_comb begin
    allocated_by_slots = '0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      if (dispatch_allocation_a[slot].load_valid) begin
        allocated_by_slots[dispatch_allocation_a[slot].load_index.index] = 1'b1;
      end
    end
  end

  // Live entries run from the head without a gap
  always_comb begin
    valid_contiguous   = 1'b1;
    valid_after_head   = 1'b1;
    parked_unperformed = 1'b1;
    for (int unsigned entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
      if (valid_q[entry] && (entry != int'(load_queue_head_q.index)) && !valid_q[previous_entry(
          entry
        )]) begin
        valid_contiguous = 1'b0;
      end
      if (valid_q[entry] && lq_older(
          '{wrap: static_q[entry].wrap, index: LOAD_INDEX_W'(entry)}, load_queue_head_q
        )) begin
        valid_after_head = 1'b0;
      end
      if (valid_q[entry] && (park_q[entry] != PARK_NONE) && (park_q[entry] != PARK_SEQUENCER) &&
          performed_q[entry]) begin
        parked_unperformed = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Queue invariants
  // ==========================================================================
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
    {
      load_queue_head_q,
      valid_q,
      performed_q,
      load_queue_restore_q.valid,
      load_queue_load_pipe_slot_l1.valid,
      load_queue_issue_allowed_q,
      load_queue_commit_limit_q.valid,
      load_queue_atomic_head_q.valid
    }
  ));

  a_head_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(load_queue_head_q.index) < LOAD_QUEUE_ENTRIES);

  a_restore_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_queue_restore_q.valid |-> int'(load_queue_restore_q.tail.index) < LOAD_QUEUE_ENTRIES);

  a_valid_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_contiguous);

  a_valid_after_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_after_head);

  // ==========================================================================
  // Allocation, commit and squash
  // ==========================================================================
  a_allocate_free_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (entry_allocate_a & valid_q) == '0);

  a_allocate_every_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_allocate_a == allocated_by_slots);

  a_commit_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (entry_commit & ~valid_q) == '0);

  a_commit_performed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (entry_commit & ~performed_q) == '0);

  // A load that a check in flight may replay never commits. In c+1 of a
  // line loss that is a matching load behind an ordering predecessor.
  lq_mask_t loss_unbound;

  assign loss_unbound = load_queue_order_loss_c1.performed_match & lq_any_older(
    load_queue_order_loss_c1.predecessor, load_queue_head_q.index
  );

  a_commit_unchecked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (entry_commit & (order_load_queue_hold_q | loss_unbound)) == '0);

  for (genvar port = 0; port < STORE_PIPES; port++) begin : g_violation
    a_commit_unviolated :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (entry_commit & load_queue_order_violation_s4[port]) == '0);
  end

  a_irrevocable_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    atomic_irrevocable_q.valid |-> !entry_squash[atomic_irrevocable_q.load.index]);

  // The oldest squashed entry is registered one cycle after the kill
  // An operation accepted in the kill cycle is already irrevocable
  a_accepted_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    atomic_nonspec_request_q.valid && memory_nonspec_ready |->
      !entry_squash[load_queue_head_q.index]);

  a_restore_after_squash :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (entry_squash != '0) |-> ##2 load_queue_restore_q.valid);

  // ==========================================================================
  // Performing and parking
  // ==========================================================================
  // Fences perform in program order, one per cycle
  a_fence_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(entry_fence_perform));

  a_fence_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (entry_fence_perform & ~valid_q) == '0);

  a_sequencer_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(entry_sequencer_perform));

  a_parked_unperformed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) parked_unperformed);

  // ==========================================================================
  // Slot of the last load pipe
  // ==========================================================================
  a_slot_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_queue_load_pipe_slot_l1.valid |-> !$past(
    load_queue_issue_allowed_q
  ));

  a_taken_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_queue_atomic_taken_l1 |-> $past(
    atomic_load_queue_result_q.valid
  ) && (load_queue_load_pipe_slot_l1.index == $past(
    atomic_load_queue_result_q.index
  )));

  lq_mask_t valid_previous;
  lq_mask_t performed_previous;

  always_ff @(posedge clk_i) begin
    valid_previous     <= valid_q;
    performed_previous <= performed_q;
  end

  a_replay_parked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_queue_load_pipe_slot_l1.valid && !load_queue_load_pipe_slot_l1.sequencer |->
      valid_previous[load_queue_load_pipe_slot_l1.index.index] &&
      !performed_previous[load_queue_load_pipe_slot_l1.index.index]);

  // The sequencer's result is taken once
  a_taken_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_queue_atomic_taken_l1 |=> !load_queue_atomic_taken_l1);

  // ==========================================================================
  // Commit limit
  // ==========================================================================
  a_limit_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (valid_q & ~performed_q) != '0 |=> load_queue_commit_limit_q.valid);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_replay_slot :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    load_queue_load_pipe_slot_l1.valid && !load_queue_load_pipe_slot_l1.sequencer);

  c_sequencer_slot :
  cover property (@(posedge clk_i) disable iff (!rst_ni) load_queue_atomic_taken_l1);

  c_fence_perform :
  cover property (@(posedge clk_i) disable iff (!rst_ni) entry_fence_perform != '0);

  c_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) valid_q == '1);

  c_restore :
  cover property (@(posedge clk_i) disable iff (!rst_ni) load_queue_restore_q.valid);

endmodule : els_load_queue_checker

bind els_load_queue els_load_queue_checker u_checker (.*);
