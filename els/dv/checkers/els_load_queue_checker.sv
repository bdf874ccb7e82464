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
  input park_e            [LOAD_QUEUE_ENTRIES-1:0] park_q,
  input lq_access_t       [LOAD_QUEUE_ENTRIES-1:0] access_q,
  input commit_t                                   core_commit,
  input kill_t                                     core_kill,
  input wake_t                                     memory_wake,
  input sq_t                                       store_queue_head_q,
  input sq_mask_t                                  store_queue_data_valid_q,
  input sq_pointer_t                               store_queue_oldest_unknown_q,
  input lq_write_t        [        LOAD_PIPES-1:0] load_pipe_load_queue_write_l3,
  input lq_mask_t         [        LOAD_PIPES-1:0] entry_write_l3,

  // Replay scheduler state
  input lq_mask_t                            park_ready,
  input lq_mask_t                            park_woken_q,
  input logic     [$clog2(RETRY_CYCLES)-1:0] park_retry_q             [LOAD_QUEUE_ENTRIES],
  input lq_mask_t                            park_replay_pick_q,
  input logic                                park_replay_reserved_q,
  input logic                                park_sequencer_reserved_q
);

  // ==========================================================================
  // Queue positions
  // ==========================================================================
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
  // Previous cycle
  // ==========================================================================
  // Registered here rather than taken with $past, so that the first cycle
  // after reset compares nothing from inside reset
  logic                 started_q;
  lq_mask_t             valid_previous;
  lq_mask_t             performed_previous;
  lq_mask_t             commit_previous;
  lq_mask_t             squash_previous;
  lq_mask_t             allocate_previous;
  logic           [1:0] squash_seen_q;
  logic                 issue_allowed_previous;
  atomic_result_t       result_previous;
  logic                 taken_previous;
  logic                 unperformed_previous;
  lq_t                  head_previous;
  commit_t              commit_previous_count;
  wake_t                wake_previous;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q              <= 1'b0;
      valid_previous         <= '0;
      performed_previous     <= '0;
      commit_previous        <= '0;
      squash_previous        <= '0;
      allocate_previous      <= '0;
      squash_seen_q          <= '0;
      issue_allowed_previous <= 1'b1;
      result_previous        <= '0;
      taken_previous         <= 1'b0;
      unperformed_previous   <= 1'b0;
      head_previous          <= '0;
      commit_previous_count  <= '0;
      wake_previous          <= '0;
    end else begin
      started_q              <= 1'b1;
      valid_previous         <= valid_q;
      performed_previous     <= performed_q;
      commit_previous        <= entry_commit;
      squash_previous        <= entry_squash;
      allocate_previous      <= entry_allocate_a;
      squash_seen_q          <= {squash_seen_q[0], entry_squash != '0};
      issue_allowed_previous <= load_queue_issue_allowed_q;
      result_previous        <= atomic_load_queue_result_q;
      taken_previous         <= load_queue_atomic_taken_l1;
      unperformed_previous   <= (valid_q & ~performed_q) != '0;
      head_previous          <= load_queue_head_q;
      commit_previous_count  <= core_commit;
      wake_previous          <= memory_wake;
    end
  end

  // ==========================================================================
  // Commit and kill model
  // ==========================================================================
  // The entries that retire are the first commit count from the head, and a
  // kill reaches every entry younger than its ROB index (or equal, when
  // inclusive) except the sequencer's irrevocable operation
  function automatic logic rob_before(input rob_t first, input rob_t second);
    return (first.wrap == second.wrap) ? (first.index < second.index)
                                       : (first.index > second.index);
  endfunction

  function automatic lq_t step_one(input lq_t position);
    lq_t result;
    result = position;
    if (int'(position.index) == LOAD_QUEUE_ENTRIES - 1) begin
      result.index = '0;
      result.wrap  = ~position.wrap;
    end else begin
      result.index = position.index + 1'b1;
    end
    return result;
  endfunction

  lq_mask_t commit_model;
  lq_t      head_model;
  lq_mask_t killed_model;
  lq_mask_t irrevocable_model;

  always_comb begin
    lq_t walk;
    commit_model = '0;
    walk         = load_queue_head_q;
    for (int rank = 0; rank < WIDTH; rank++) begin
      if (rank < int'(core_commit.loads)) begin
        commit_model[walk.index] = 1'b1;
        walk                     = step_one(walk);
      end
    end
  end

  always_comb begin
    head_model = head_previous;
    for (int rank = 0; rank < WIDTH; rank++) begin
      if (rank < int'(commit_previous_count.loads)) begin
        head_model = step_one(head_model);
      end
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
      killed_model[entry] = core_kill.flush ||
        (core_kill.valid && (core_kill.inclusive ? !rob_before(static_q[entry].rob, core_kill.rob) :
        rob_before(core_kill.rob, static_q[entry].rob)));
      irrevocable_model[entry] = (atomic_irrevocable_q.valid &&
                                  (int'(atomic_irrevocable_q.load.index) == entry)) ||
        (atomic_nonspec_request_q.valid && memory_nonspec_ready &&
         (int'(load_queue_head_q.index) == entry));
    end
  end

  // ==========================================================================
  // Queue invariants
  // ==========================================================================

  a_head_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(load_queue_head_q.index) < LOAD_QUEUE_ENTRIES);

  a_restore_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !load_queue_restore_q.valid || int'(load_queue_restore_q.tail.index) < LOAD_QUEUE_ENTRIES);

  a_valid_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_contiguous);

  a_valid_after_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_after_head);

  // ==========================================================================
  // Allocation, commit and squash
  // ==========================================================================
  // No entry is allocated twice
  a_allocate_free_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (entry_allocate_a & valid_q) == '0);

  a_allocate_every_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_allocate_a == allocated_by_slots);

  // No entry is lost, and none appears without an allocation
  a_entry_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (valid_previous & ~commit_previous & ~squash_previous & ~valid_q) == '0);

  a_entry_allocated :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !started_q || (valid_q & ~valid_previous & ~allocate_previous) == '0);

  a_commit_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_commit == commit_model);

  a_head_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !started_q || load_queue_head_q == head_model);

  a_commit_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (entry_commit & ~valid_q) == '0);

  a_commit_performed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (entry_commit & ~performed_q) == '0);

  // A kill squashes exactly the live entries it reaches
  a_squash_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    entry_squash == (valid_q & ~entry_commit & killed_model & ~irrevocable_model));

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
    !atomic_irrevocable_q.valid || !entry_squash[atomic_irrevocable_q.load.index]);

  // The oldest squashed entry is registered one cycle after the kill
  // An operation accepted in the kill cycle is already irrevocable
  a_accepted_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(atomic_nonspec_request_q.valid && memory_nonspec_ready) ||
      !entry_squash[load_queue_head_q.index]);

  a_restore_after_squash :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !squash_seen_q[1] || load_queue_restore_q.valid);

  // ==========================================================================
  // Performing and parking
  // ==========================================================================
  // Fences perform in program order, one per cycle
  a_fence_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((entry_fence_perform & (entry_fence_perform - 1'b1)) == '0));

  a_fence_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (entry_fence_perform & ~valid_q) == '0);

  a_sequencer_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((entry_sequencer_perform & (entry_sequencer_perform - 1'b1)) == '0));

  a_parked_unperformed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) parked_unperformed);

  // ==========================================================================
  // Slot of the last load pipe
  // ==========================================================================
  a_slot_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !load_queue_load_pipe_slot_l1.valid || !issue_allowed_previous);

  a_taken_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !load_queue_atomic_taken_l1 ||
      (result_previous.valid &&
       (load_queue_load_pipe_slot_l1.index == result_previous.index)));

  a_replay_parked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(load_queue_load_pipe_slot_l1.valid && !load_queue_load_pipe_slot_l1.sequencer) ||
      (valid_previous[load_queue_load_pipe_slot_l1.index.index] &&
       !performed_previous[load_queue_load_pipe_slot_l1.index.index]));

  // The sequencer's result is taken once
  a_taken_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(taken_previous && load_queue_atomic_taken_l1));

  // ==========================================================================
  // Wake to reissue
  // ==========================================================================
  // A parked load is awake from the cycle its wake event is presented, or
  // its store condition holds, or it parks with the event of its L2 or L3
  // cycle. It must then enter L1 of the last load pipe within WAKE_BOUND
  // cycles. Each older load may take the slot once and one sequencer
  // result may go first. A kill or flush, a second sequencer result or a
  // second issue of an older load starts the count again.
  localparam int unsigned WAKE_BOUND = LOAD_QUEUE_ENTRIES + 3;
  localparam int unsigned AGE_W = $clog2(WAKE_BOUND + 2);
  localparam int unsigned PARKED_W = $clog2(RETRY_CYCLES + 1);

  function automatic logic wake_event(input park_e park, input handle_t handle, input wake_t wake);
    case (park)
      PARK_FILL:   return wake.fill[handle];
      PARK_REFILL: return wake.refill;
      PARK_RETRY:  return wake.fill != '0;
      default:     return 1'b0;
    endcase
  endfunction

  function automatic logic store_at_or_after(input sq_t store, input sq_t boundary);
    return (store.wrap == boundary.wrap) ? (store.index >= boundary.index)
                                         : (store.index < boundary.index);
  endfunction

  logic                    slot_replay;
  logic                    killing;
  lq_mask_t                entry_issue;
  lq_mask_t                entry_written;
  park_e                   entry_written_park  [LOAD_QUEUE_ENTRIES];
  handle_t                 entry_written_handle[LOAD_QUEUE_ENTRIES];
  lq_mask_t                entry_parked;
  lq_mask_t                entry_condition;
  lq_mask_t                waiting_q;
  logic     [   AGE_W-1:0] wait_age_q          [LOAD_QUEUE_ENTRIES];
  logic     [PARKED_W-1:0] parked_age_q        [LOAD_QUEUE_ENTRIES];
  lq_mask_t                restart;
  lq_mask_t                older_issue;
  lq_mask_t                issued_since_q      [LOAD_QUEUE_ENTRIES];
  lq_mask_t                taken_since_q;

  assign slot_replay = load_queue_load_pipe_slot_l1.valid && !load_queue_load_pipe_slot_l1.sequencer;
  assign killing = core_kill.valid || core_kill.flush;

  always_comb begin
    for (int unsigned entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
      entry_issue[entry] = slot_replay && (int'(load_queue_load_pipe_slot_l1.index.index) == entry);
      entry_written[entry] = 1'b0;
      entry_written_park[entry] = PARK_NONE;
      entry_written_handle[entry] = '0;
      for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
        if (entry_write_l3[pipe][entry]) begin
          entry_written[entry]        = 1'b1;
          entry_written_park[entry]   = load_pipe_load_queue_write_l3[pipe].park;
          entry_written_handle[entry] = load_pipe_load_queue_write_l3[pipe].handle;
        end
      end
      entry_parked[entry] = valid_q[entry] && (park_q[entry] != PARK_NONE) &&
                            (park_q[entry] != PARK_SEQUENCER);
      case (park_q[entry])
        PARK_STORE_DRAIN: begin
          entry_condition[entry] = !store_at_or_after(access_q[entry].store, store_queue_head_q);
        end
        PARK_STORE_DATA: begin
          entry_condition[entry] = store_queue_data_valid_q[access_q[entry].store.index] ||
            !store_at_or_after(access_q[entry].store, store_queue_head_q);
        end
        PARK_ADDRESSES: begin
          entry_condition[entry] = !store_queue_oldest_unknown_q.valid ||
            store_at_or_after(store_queue_oldest_unknown_q.store, static_q[entry].store_boundary);
        end
        PARK_RETRY: begin
          entry_condition[entry] = (parked_age_q[entry] == PARKED_W'(RETRY_CYCLES)) ||
            wake_event(park_q[entry], access_q[entry].handle, memory_wake);
        end
        default: begin
          entry_condition[entry] = wake_event(park_q[entry], access_q[entry].handle, memory_wake);
        end
      endcase
    end
  end

  // An older load is one between the head and the waiting entry
  always_comb begin
    for (int unsigned entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
      int unsigned issued;
      int unsigned issued_rank;
      int unsigned entry_rank;
      issued = int'(load_queue_load_pipe_slot_l1.index.index);
      issued_rank = (issued >= int'(load_queue_head_q.index)) ?
        issued - int'(load_queue_head_q.index) :
        issued + LOAD_QUEUE_ENTRIES - int'(load_queue_head_q.index);
      entry_rank = (entry >= int'(load_queue_head_q.index)) ?
        entry - int'(load_queue_head_q.index) :
        entry + LOAD_QUEUE_ENTRIES - int'(load_queue_head_q.index);
      older_issue[entry] = slot_replay && (issued_rank < entry_rank);
      restart[entry] = killing || (older_issue[entry] && issued_since_q[entry][issued]) ||
        (load_queue_atomic_taken_l1 && taken_since_q[entry]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
        wait_age_q[entry]     <= '0;
        parked_age_q[entry]   <= '0;
        issued_since_q[entry] <= '0;
      end
      taken_since_q <= '0;
    end else begin
      for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
        // Awake until issued
        if (!valid_q[entry] || entry_commit[entry] || entry_squash[entry]) begin
          waiting_q[entry] <= 1'b0;
        end else if (entry_written[entry]) begin
          waiting_q[entry] <= (entry_written_park[entry] != PARK_NONE) &&
            (entry_written_park[entry] != PARK_SEQUENCER) &&
            (wake_event(entry_written_park[entry], entry_written_handle[entry], memory_wake) ||
            wake_event(entry_written_park[entry], entry_written_handle[entry], wake_previous));
        end else if (waiting_q[entry]) begin
          if (entry_issue[entry]) begin
            waiting_q[entry] <= 1'b0;
          end
        end else if (entry_parked[entry] && entry_condition[entry]) begin
          waiting_q[entry] <= 1'b1;
        end

        // Cycles parked, for the retry wake
        if (!valid_q[entry] || entry_commit[entry] || entry_squash[entry]) begin
          parked_age_q[entry] <= '0;
        end else if (entry_written[entry]) begin
          parked_age_q[entry] <= PARKED_W'(1);
        end else if (entry_parked[entry] && parked_age_q[entry] != PARKED_W'(RETRY_CYCLES)) begin
          parked_age_q[entry] <= parked_age_q[entry] + 1'b1;
        end

        // Age of the wait, and the issues and sequencer results since its
        // start, the cycle of the start included
        if (!waiting_q[entry] || entry_written[entry] || restart[entry]) begin
          wait_age_q[entry]     <= AGE_W'(1);
          issued_since_q[entry] <= entry_issue;
          taken_since_q[entry]  <= load_queue_atomic_taken_l1;
        end else begin
          if (wait_age_q[entry] != AGE_W'(WAKE_BOUND + 1)) begin
            wait_age_q[entry] <= wait_age_q[entry] + 1'b1;
          end
          issued_since_q[entry] <= issued_since_q[entry] | entry_issue;
          taken_since_q[entry]  <= taken_since_q[entry] | load_queue_atomic_taken_l1;
        end
      end
    end
  end

  for (genvar entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin : g_wake
    // Invariants of the bound: a waiting load is ready for the scheduler or
    // on its way to L1, and the scheduler's retry count matches the age here
    a_wake_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !waiting_q[entry] || park_ready[entry] || entry_issue[entry] ||
        (park_replay_reserved_q && !park_sequencer_reserved_q && park_replay_pick_q[entry]));

    a_retry_age :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(valid_q[entry] && (park_q[entry] == PARK_RETRY) && !park_woken_q[entry]) ||
        (parked_age_q[entry] == PARKED_W'(park_retry_q[entry]) + 1'b1));

    a_wake_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !waiting_q[entry] || (wait_age_q[entry] <= AGE_W'(WAKE_BOUND)));

    // The bound is reached, so it is exact. Without a sequencer result in
    // the wait the load issues one cycle earlier at most.
    c_wake_bound :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      waiting_q[entry] && entry_issue[entry] && (wait_age_q[entry] == AGE_W'(WAKE_BOUND)));

    c_wake_replays :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      waiting_q[entry] && entry_issue[entry] && !taken_since_q[entry] &&
        (wait_age_q[entry] == AGE_W'(WAKE_BOUND - 1)));
  end

  // ==========================================================================
  // Commit limit
  // ==========================================================================
  a_limit_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !unperformed_previous || load_queue_commit_limit_q.valid);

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

  c_wake_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (waiting_q & entry_issue) != '0);

  // ==========================================================================
  // Known values
  // ==========================================================================
  // The proof tools have no unknown values, so only simulation checks them
`ifndef FORMAL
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
`endif

endmodule : els_load_queue_checker

bind els_load_queue els_load_queue_checker u_checker (
  .*,
  .park_ready               (u_park.ready),
  .park_woken_q             (u_park.woken_q),
  .park_retry_q             (u_park.retry_q),
  .park_replay_pick_q       (u_park.replay_pick_q),
  .park_replay_reserved_q   (u_park.replay_reserved_q),
  .park_sequencer_reserved_q(u_park.sequencer_reserved_q)
);
