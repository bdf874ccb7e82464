// ============================================================================
// els_dispatch_checker.sv : dispatch allocation and credit assertions
// ============================================================================

module els_dispatch_checker
  import els_config_pkg::*;
  import els_pkg::*;
(
  input logic                         clk_i,
  input logic                         rst_ni,
  input dispatch_group_t              core_dispatch_group,
  input allocation_t      [WIDTH-1:0] dispatch_allocation_a,
  input dispatch_status_t             dispatch_status_q,
  input lq_t                          load_queue_head_q,
  input sq_t                          store_queue_head_q,
  input lq_restore_t                  load_queue_restore_q,
  input sq_restore_t                  store_queue_restore_q,
  input kill_t                        core_kill
);

  // ==========================================================================
  // Index arithmetic
  // ==========================================================================
  // Stepped one entry at a time, so the checker does not share the
  // package's modulo add with the design. The loop bound is a constant so
  // that the proof tools can unroll it.
  function automatic lq_t step_load(input lq_t start, input int unsigned count);
    lq_t result;
    result = start;
    for (int unsigned step = 0; step < WIDTH; step++) begin
      if (step < count) begin
        if (int'(result.index) == LOAD_QUEUE_ENTRIES - 1) begin
          result.index = '0;
          result.wrap  = ~result.wrap;
        end else begin
          result.index = result.index + 1'b1;
        end
      end
    end
    return result;
  endfunction

  function automatic sq_t step_store(input sq_t start, input int unsigned count);
    sq_t result;
    result = start;
    for (int unsigned step = 0; step < WIDTH; step++) begin
      if (step < count) begin
        if (int'(result.index) == STORE_QUEUE_ENTRIES - 1) begin
          result.index = '0;
          result.wrap  = ~result.wrap;
        end else begin
          result.index = result.index + 1'b1;
        end
      end
    end
    return result;
  endfunction

  function automatic int unsigned load_used(input lq_t head, input lq_t tail);
    return (head.wrap == tail.wrap) ? int'(tail.index) - int'(head.index)
                                    : int'(tail.index) + LOAD_QUEUE_ENTRIES - int'(head.index);
  endfunction

  function automatic int unsigned store_used(input sq_t head, input sq_t tail);
    return (head.wrap == tail.wrap) ? int'(tail.index) - int'(head.index)
                                    : int'(tail.index) + STORE_QUEUE_ENTRIES - int'(head.index);
  endfunction

  // ==========================================================================
  // Group model
  // ==========================================================================
  logic        [WIDTH-1:0] model_load;
  logic        [WIDTH-1:0] model_store;
  lq_t         [WIDTH-1:0] model_load_index;
  sq_t         [WIDTH-1:0] model_store_index;
  int unsigned             group_loads;
  int unsigned             group_stores;
  int unsigned             taken_loads;
  int unsigned             taken_stores;
  logic                    killing;
  logic                    group_fits;

  assign killing = core_kill.valid | core_kill.flush;

  always_comb begin
    group_loads  = 0;
    group_stores = 0;
    taken_loads  = 0;
    taken_stores = 0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      model_load[slot] = core_dispatch_group.slot[slot].valid &&
                         core_dispatch_group.slot[slot].kind inside {KIND_LOAD, KIND_FENCE,
                                                                     KIND_AMO, KIND_LR, KIND_SC};
      model_store[slot] = core_dispatch_group.slot[slot].valid &&
                          core_dispatch_group.slot[slot].kind inside {KIND_STORE, KIND_AMO, KIND_SC};
      model_load_index[slot] = step_load(dispatch_status_q.load_tail, group_loads);
      model_store_index[slot] = step_store(dispatch_status_q.store_tail, group_stores);
      group_loads = group_loads + int'(model_load[slot]);
      group_stores = group_stores + int'(model_store[slot]);
      taken_loads = taken_loads + int'(dispatch_allocation_a[slot].load_valid);
      taken_stores = taken_stores + int'(dispatch_allocation_a[slot].store_valid);
    end
  end

  // A group within both credits, with no kill and no block, is accepted
  assign group_fits = !killing && !dispatch_status_q.block &&
                      (group_loads <= int'(dispatch_status_q.free_loads)) &&
                      (group_stores <= int'(dispatch_status_q.free_stores));

  // ==========================================================================
  // Previous cycle
  // ==========================================================================
  // Registered here rather than taken with $past, so that the first cycle
  // after reset compares nothing from inside reset
  logic        started_q;
  logic        killing_q;
  logic        killing_2q;
  lq_t         load_tail_q;
  sq_t         store_tail_q;
  int unsigned taken_loads_q;
  int unsigned taken_stores_q;
  lq_restore_t load_restore_q;
  sq_restore_t store_restore_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q       <= 1'b0;
      killing_q       <= 1'b0;
      killing_2q      <= 1'b0;
      load_tail_q     <= '0;
      store_tail_q    <= '0;
      taken_loads_q   <= 0;
      taken_stores_q  <= 0;
      load_restore_q  <= '0;
      store_restore_q <= '0;
    end else begin
      started_q       <= 1'b1;
      killing_q       <= killing;
      killing_2q      <= killing_q;
      load_tail_q     <= dispatch_status_q.load_tail;
      store_tail_q    <= dispatch_status_q.store_tail;
      taken_loads_q   <= taken_loads;
      taken_stores_q  <= taken_stores;
      load_restore_q  <= load_queue_restore_q;
      store_restore_q <= store_queue_restore_q;
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================

  a_tail_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(dispatch_status_q.load_tail.index) < LOAD_QUEUE_ENTRIES &&
    int'(dispatch_status_q.store_tail.index) < STORE_QUEUE_ENTRIES);

  // The counts come from an older head, so they never exceed the room left
  a_free_loads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(dispatch_status_q.free_loads) + load_used(
    load_queue_head_q, dispatch_status_q.load_tail
  ) <= LOAD_QUEUE_ENTRIES);

  a_free_stores :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(dispatch_status_q.free_stores) +
      store_used(
    store_queue_head_q, dispatch_status_q.store_tail
  ) <= STORE_QUEUE_ENTRIES);

  a_block_after_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(killing_q || killing_2q) || dispatch_status_q.block);

  a_block_only_after_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !dispatch_status_q.block || killing_q || killing_2q);

  // ==========================================================================
  // Allocation
  // ==========================================================================
  a_drop_on_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !killing || (taken_loads == 0 && taken_stores == 0));

  a_drop_on_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !dispatch_status_q.block || (taken_loads == 0 && taken_stores == 0));

  a_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    taken_loads <= int'(dispatch_status_q.free_loads) &&
    taken_stores <= int'(dispatch_status_q.free_stores));

  // A group is taken whole or not at all
  a_whole_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (taken_loads + taken_stores == 0) ||
      (taken_loads == group_loads && taken_stores == group_stores));

  // Every operation of an accepted group takes exactly its own entries, at
  // the tail plus the older slots of its group that take the same queue
  for (genvar slot = 0; slot < WIDTH; slot++) begin : g_slot
    a_load_class :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dispatch_allocation_a[slot].load_valid == (model_load[slot] && group_fits));

    a_store_class :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dispatch_allocation_a[slot].store_valid == (model_store[slot] && group_fits));

    a_load_index :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(model_load[slot] || model_store[slot]) ||
        dispatch_allocation_a[slot].load_index == model_load_index[slot]);

    a_store_index :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(model_load[slot] || model_store[slot]) ||
        dispatch_allocation_a[slot].store_index == model_store_index[slot]);
  end

  // ==========================================================================
  // Tails
  // ==========================================================================
  a_load_tail_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !started_q || load_restore_q.valid ||
      dispatch_status_q.load_tail == step_load(
    load_tail_q, taken_loads_q
  ));

  a_store_tail_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !started_q || store_restore_q.valid ||
      dispatch_status_q.store_tail == step_store(
    store_tail_q, taken_stores_q
  ));

  a_load_restore :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !load_restore_q.valid || dispatch_status_q.load_tail == load_restore_q.tail);

  a_store_restore :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !store_restore_q.valid || dispatch_status_q.store_tail == store_restore_q.tail);

  // A restore lands only while the group port is closed
  a_restore_blocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(load_queue_restore_q.valid || store_queue_restore_q.valid) || dispatch_status_q.block);

  // ==========================================================================
  // Known values
  // ==========================================================================
  // The proof tools have no unknown values, so only simulation checks them
`ifndef FORMAL
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(dispatch_status_q));
`endif

endmodule : els_dispatch_checker

bind els_dispatch els_dispatch_checker u_checker (.*);
