// ============================================================================
// els_order_checker.sv : ordering unit assertions
// ============================================================================

module els_order_checker
  import els_config_pkg::*;
  import els_pkg::*;
(
  input logic                              clk_i,
  input logic                              rst_ni,
  input lq_mask_t [       STORE_PIPES-1:0] load_queue_order_violation_s4,
  input lq_t                               load_queue_head_q,
  input rob_t     [LOAD_QUEUE_ENTRIES-1:0] load_queue_rob_q,
  input replay_t                           order_replay_q,
  input lq_mask_t                          order_load_queue_hold_q,
  input kill_t                             core_kill,
  input logic                              order_csr_violation_q,
  input logic                              order_csr_ordering_q,
  input lq_mask_t                          entry_killed,
  input lq_mask_t                          loss_mask_q,
  input lq_mask_t                          candidates,
  input lq_mask_t                          pick,
  input logic                              pick_valid,
  input logic                              outstanding_q,
  input rob_t                              outstanding_rob_q,
  input lq_mask_t                          outstanding_mask_q,
  input logic                              clear,
  input logic                              train_q,
  input logic     [WAIT_TABLE_ENTRIES-1:0] wait_table_q
);

  // ==========================================================================
  // Queue-order model
  // ==========================================================================
  // Distance of every entry from the head, computed without the design's
  // pick functions
  function automatic int unsigned distance(input int unsigned entry, input lq_t head);
    return (entry >= int'(head.index)) ? entry - int'(head.index)
                                       : entry + LOAD_QUEUE_ENTRIES - int'(head.index);
  endfunction

  int unsigned oldest_distance;
  int unsigned pick_distance;
  int unsigned pick_entry;

  always_comb begin
    oldest_distance = LOAD_QUEUE_ENTRIES;
    pick_distance   = LOAD_QUEUE_ENTRIES;
    pick_entry      = 0;
    for (int unsigned entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
      if (candidates[entry] && distance(entry, load_queue_head_q) < oldest_distance) begin
        oldest_distance = distance(entry, load_queue_head_q);
      end
      if (pick[entry]) begin
        pick_distance = distance(entry, load_queue_head_q);
        pick_entry    = entry;
      end
    end
  end

  // ==========================================================================
  // Previous cycle
  // ==========================================================================
  // Registered here rather than taken with $past, so that the first cycle
  // after reset compares nothing from inside reset
  logic pick_valid_previous;
  rob_t pick_rob_previous;
  logic outstanding_previous;
  rob_t outstanding_rob_previous;
  logic outstanding_dropped_previous;
  logic clear_previous;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_previous          <= 1'b0;
      pick_rob_previous            <= '0;
      outstanding_previous         <= 1'b0;
      outstanding_rob_previous     <= '0;
      outstanding_dropped_previous <= 1'b0;
      clear_previous               <= 1'b0;
    end else begin
      pick_valid_previous <= pick_valid;
      pick_rob_previous <= load_queue_rob_q[pick_entry];
      outstanding_previous <= outstanding_q;
      outstanding_rob_previous <= outstanding_rob_q;
      outstanding_dropped_previous <= outstanding_q && rob_killed(
        outstanding_rob_q, core_kill
      ) && !pick_valid;
      clear_previous <= clear;
    end
  end

  // ==========================================================================
  // Replay pick
  // ==========================================================================
  a_pick_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((pick & (pick - 1'b1)) == '0));

  a_pick_candidate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((pick & ~candidates) == '0) && (pick_valid == (pick != '0)));

  // A load squashed in the pick cycle is never named
  a_pick_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pick & entry_killed) == '0);

  // Only the oldest candidate replays, one per cycle
  a_pick_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !pick_valid || pick_distance == oldest_distance);

  a_replay_rob :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !pick_valid_previous || (order_replay_q.valid && (order_replay_q.rob == pick_rob_previous)));

  // ==========================================================================
  // Outstanding replay
  // ==========================================================================
  // A replay younger than the outstanding one is never sent
  a_replay_older :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(order_replay_q.valid && outstanding_previous) ||
      rob_older(
    order_replay_q.rob, outstanding_rob_previous
  ));

  a_outstanding_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q ? ((outstanding_mask_q != '0) &&
    ((outstanding_mask_q & (outstanding_mask_q - 1'b1)) == '0)) : (outstanding_mask_q == '0));

  a_outstanding_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (order_load_queue_hold_q & outstanding_mask_q) == outstanding_mask_q);

  a_outstanding_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !outstanding_dropped_previous || !outstanding_q);

  a_replay_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !order_replay_q.valid || (outstanding_q && (outstanding_rob_q == order_replay_q.rob)));

  // ==========================================================================
  // Load-wait table and statistics
  // ==========================================================================
  a_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_previous || wait_table_q == '0);

  a_train :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    train_q == (order_replay_q.valid && (order_replay_q.cause == CAUSE_STORE_LOAD)));

  a_statistics :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(order_csr_violation_q && order_csr_ordering_q) &&
    ((order_csr_violation_q || order_csr_ordering_q) == order_replay_q.valid));

  a_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !order_replay_q.valid ||
      order_csr_violation_q == (order_replay_q.cause == CAUSE_STORE_LOAD));

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_store_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    order_replay_q.valid && order_replay_q.cause == CAUSE_STORE_LOAD);

  c_ordering :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    order_replay_q.valid && order_replay_q.cause == CAUSE_ORDERING);

  c_suppressed :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    outstanding_q && ((load_queue_order_violation_s4[0] | loss_mask_q) != '0) && !pick_valid);

  c_killed_candidate :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (((load_queue_order_violation_s4[0] | loss_mask_q) & entry_killed) != '0));

  // ==========================================================================
  // Known values
  // ==========================================================================
  // The proof tools have no unknown values, so only simulation checks them
`ifndef FORMAL
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
    {order_replay_q.valid, outstanding_q, order_load_queue_hold_q, train_q}
  ));
`endif

endmodule : els_order_checker

bind els_order els_order_checker u_checker (.*);
