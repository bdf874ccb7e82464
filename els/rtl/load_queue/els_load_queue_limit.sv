// ============================================================================
// els_load_queue_limit.sv : fence performing and commit limit
// ============================================================================

module els_load_queue_limit
  import els_config_pkg::*;
  import els_pkg::*;
  import els_load_queue_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Entry state
  input lq_t                                 load_queue_head_q,
  input lq_mask_t                            valid_q,
  input lq_mask_t                            performed_q,
  input lq_static_t [LOAD_QUEUE_ENTRIES-1:0] static_q,
  input lq_mask_t                            entry_squash,
  input sq_t                                 store_queue_head_q,

  // Group of this cycle
  input allocation_t [WIDTH-1:0] dispatch_allocation_a,

  // Checks in flight
  input lq_mask_t       [STORE_PIPES-1:0] load_queue_order_violation_s4,
  input loss_snapshot_t                   load_queue_order_loss_c1,
  input lq_mask_t                         order_load_queue_hold_q,

  // Fences and commit limit
  output lq_mask_t      entry_fence_perform,
  output commit_limit_t load_queue_commit_limit_q
);

  // ==========================================================================
  // Fences
  // ==========================================================================
  // Fences that order reads are the only fences still unperformed after
  // dispatch. One performs when every older entry has performed and, when
  // it orders earlier writes or output, every older store has drained.
  lq_mask_t unperformed;
  lq_mask_t oldest_unperformed;

  assign unperformed        = valid_q & ~performed_q;
  assign oldest_unperformed = lq_oldest(unperformed, load_queue_head_q.index);

  always_comb begin
    for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
      entry_fence_perform[entry] = oldest_unperformed[entry] &&
        (static_q[entry].kind == KIND_FENCE) && !entry_squash[entry] &&
        (!(static_q[entry].predecessor.write | static_q[entry].predecessor.device_output) ||
        sq_at_or_after(store_queue_head_q, static_q[entry].store_boundary));
    end
  end

  // ==========================================================================
  // Commit limit
  // ==========================================================================
  // The limit stops at the oldest unperformed entry, and also at every load
  // that a violation or line-loss check may still replay.
  lq_mask_t held;
  lq_mask_t limit_oldest;
  rob_t     limit_rob;

  always_comb begin
    held = unperformed | load_queue_order_loss_c1.performed_match | order_load_queue_hold_q;
    for (int port = 0; port < STORE_PIPES; port++) begin
      held |= load_queue_order_violation_s4[port];
    end
    held &= valid_q;
  end

  assign limit_oldest = lq_oldest(held, load_queue_head_q.index);

  always_comb begin
    limit_rob = '0;
    for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
      if (limit_oldest[entry]) begin
        limit_rob |= static_q[entry].rob;
      end
    end
  end

  // First unperformed operation of the group
  // With no entry held, the limit must still cover a fence dispatched in
  // this cycle, which the core counts as complete at once.
  logic group_found_a;
  rob_t group_rob_a;

  always_comb begin
    group_found_a = 1'b0;
    group_rob_a   = '0;
    for (int slot = WIDTH - 1; slot >= 0; slot--) begin
      if (dispatch_allocation_a[slot].load_valid && !performs_at_dispatch(
          dispatch_allocation_a[slot].slot.kind,
          (
            dispatch_allocation_a[slot].slot.successor.read | 
            dispatch_allocation_a[slot].slot.successor.device_input)
        )) begin
        group_found_a = 1'b1;
        group_rob_a   = dispatch_allocation_a[slot].slot.rob;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_queue_commit_limit_q <= '0;
    end else if (|held) begin
      load_queue_commit_limit_q.valid <= 1'b1;
      load_queue_commit_limit_q.rob   <= limit_rob;
    end else begin
      load_queue_commit_limit_q.valid <= group_found_a;
      load_queue_commit_limit_q.rob   <= group_rob_a;
    end
  end

endmodule : els_load_queue_limit
