// ============================================================================
// els_top_checker.sv : queue occupancy and commit against replay
// ============================================================================

module els_top_checker
  import els_config_pkg::*;
  import els_pkg::*;
  import els_load_queue_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Ports
  input commit_t       core_els_commit_i,
  input kill_t         core_els_kill_i,
  input line_loss_t    memory_els_line_loss_i,
  input replay_t       els_core_replay_o,
  input commit_limit_t els_core_commit_limit_o,

  // Dispatch and queue heads
  input dispatch_status_t dispatch_status_q,
  input lq_t              load_queue_head_q,
  input sq_t              store_queue_head_q,

  // Load-queue entries
  input lq_mask_t                            load_valid_q,
  input lq_mask_t                            load_performed_q,
  input lq_mask_t                            load_address_valid_q,
  input lq_mask_t                            load_commit,
  input lq_static_t [LOAD_QUEUE_ENTRIES-1:0] load_static_q,
  input lq_access_t [LOAD_QUEUE_ENTRIES-1:0] load_access_q,

  // Store-queue entries
  input sq_mask_t store_valid_q,
  input sq_mask_t store_allocate_a,
  input sq_mask_t store_squash,
  input sq_mask_t store_free
);

  // ==========================================================================
  // Queue ranges
  // ==========================================================================
  // Entries from the head up to the tail, in queue order
  function automatic lq_mask_t load_range(input lq_t head, input lq_t tail);
    lq_mask_t    range;
    int unsigned used;
    used = (head.wrap == tail.wrap) ? int'(tail.index) - int'(head.index)
                                    : int'(tail.index) + LOAD_QUEUE_ENTRIES - int'(head.index);
    range = '0;
    for (int unsigned step = 0; step < LOAD_QUEUE_ENTRIES; step++) begin
      if (step < used) begin
        range[(int'(head.index)+step)%LOAD_QUEUE_ENTRIES] = 1'b1;
      end
    end
    return range;
  endfunction

  function automatic sq_mask_t store_range(input sq_t head, input sq_t tail);
    sq_mask_t    range;
    int unsigned used;
    used = (head.wrap == tail.wrap) ? int'(tail.index) - int'(head.index)
                                    : int'(tail.index) + STORE_QUEUE_ENTRIES - int'(head.index);
    range = '0;
    for (int unsigned step = 0; step < STORE_QUEUE_ENTRIES; step++) begin
      if (step < used) begin
        range[(int'(head.index)+step)%STORE_QUEUE_ENTRIES] = 1'b1;
      end
    end
    return range;
  endfunction

  lq_mask_t load_expected;
  sq_mask_t store_expected;

  assign load_expected  = load_range(load_queue_head_q, dispatch_status_q.load_tail);
  assign store_expected = store_range(store_queue_head_q, dispatch_status_q.store_tail);

  // ==========================================================================
  // Previous cycle
  // ==========================================================================
  logic     started_q;
  sq_mask_t store_valid_previous;
  sq_mask_t store_allocate_previous;
  sq_mask_t store_leave_previous;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q               <= 1'b0;
      store_valid_previous    <= '0;
      store_allocate_previous <= '0;
      store_leave_previous    <= '0;
    end else begin
      started_q               <= 1'b1;
      store_valid_previous    <= store_valid_q;
      store_allocate_previous <= store_allocate_a;
      store_leave_previous    <= store_squash | store_free;
    end
  end

  // ==========================================================================
  // Occupancy
  // ==========================================================================
  // Live entries never lie past a tail. Once the group port reopens after a
  // kill, the tails have rolled back to the first squashed entry and the
  // live entries fill the range up to them exactly.
  a_load_within_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (load_valid_q & ~load_expected) == '0);

  a_load_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dispatch_status_q.block || load_valid_q == load_expected);

  a_store_within_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (store_valid_q & ~store_expected) == '0);

  a_store_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dispatch_status_q.block || store_valid_q == store_expected);

  a_store_allocate_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (store_allocate_a & store_valid_q) == '0);

  a_store_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (store_valid_previous & ~store_leave_previous & ~store_valid_q) == '0);

  a_store_allocated :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !started_q || (store_valid_q & ~store_valid_previous & ~store_allocate_previous) == '0);

  // ==========================================================================
  // Binding after a line loss
  // ==========================================================================
  // The entries as registered at the end of the loss cycle c are read in
  // c+1. A performed load of the lost line with an older ordering
  // predecessor (an unperformed barrier, or an unperformed load of the line
  // or with no address yet) is unbound. It must never commit, and by c+3 a
  // replay at it or older must have been sent.
  function automatic logic rob_before(input rob_t first, input rob_t second);
    return (first.wrap == second.wrap) ? (first.index < second.index)
                                       : (first.index > second.index);
  endfunction

  function automatic logic rob_reached(input rob_t entry, input kill_t kill);
    return kill.flush ||
      (kill.valid && (kill.inclusive ? !rob_before(entry, kill.rob) : rob_before(kill.rob, entry)));
  endfunction

  line_loss_t loss_q;
  lq_mask_t   load_kind;
  lq_mask_t   barrier_kind;
  lq_mask_t   line_match;
  lq_mask_t   predecessor;
  lq_mask_t   unbound_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loss_q <= '0;
    end else begin
      loss_q <= memory_els_line_loss_i;
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
      load_kind[entry] = load_static_q[entry].kind == KIND_LOAD;
      barrier_kind[entry] = (load_static_q[entry].kind inside {KIND_AMO, KIND_LR, KIND_SC}) ||
        ((load_static_q[entry].kind == KIND_FENCE) &&
         (load_static_q[entry].successor.read || load_static_q[entry].successor.device_input));
      line_match[entry] = load_address_valid_q[entry] &&
                          (load_access_q[entry].physical[PADDR_W-1:6] == loss_q.line);
      predecessor[entry] = load_valid_q[entry] && !load_performed_q[entry] &&
        (barrier_kind[entry] ||
         (load_kind[entry] && (!load_address_valid_q[entry] || line_match[entry])));
    end
  end

  // Walked once in queue order from the head
  always_comb begin
    logic predecessor_seen;
    predecessor_seen = 1'b0;
    unbound_now      = '0;
    for (int unsigned step = 0; step < LOAD_QUEUE_ENTRIES; step++) begin
      int unsigned entry;
      entry = (int'(load_queue_head_q.index) + step) % LOAD_QUEUE_ENTRIES;
      unbound_now[entry] = loss_q.valid && predecessor_seen && load_valid_q[entry] &&
                           load_kind[entry] && load_performed_q[entry] && line_match[entry];
      predecessor_seen |= predecessor[entry];
    end
  end

  // Sent replays
  // The oldest replay sent and not yet answered by a kill that reaches its
  // load covers every younger load
  logic           cover_valid_q;
  rob_t           cover_rob_q;
  lq_mask_t       replayed_now;
  lq_mask_t       replayed_q;
  lq_mask_t       unbound_q;
  logic     [1:0] unbound_age_q [LOAD_QUEUE_ENTRIES];
  logic           replay_live;

  assign replay_live = els_core_replay_o.valid && !rob_reached(
    els_core_replay_o.rob, core_els_kill_i
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cover_valid_q <= 1'b0;
      cover_rob_q   <= '0;
    end else if (replay_live && (!cover_valid_q || rob_before(
        els_core_replay_o.rob, cover_rob_q
      ) || rob_reached(
        cover_rob_q, core_els_kill_i
      ))) begin
      cover_valid_q <= 1'b1;
      cover_rob_q   <= els_core_replay_o.rob;
    end else if (cover_valid_q && rob_reached(cover_rob_q, core_els_kill_i)) begin
      cover_valid_q <= 1'b0;
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
      replayed_now[entry] = els_core_replay_o.valid && load_valid_q[entry] &&
                            (load_static_q[entry].rob == els_core_replay_o.rob);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replayed_q <= '0;
      unbound_q  <= '0;
      for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
        unbound_age_q[entry] <= '0;
      end
    end else begin
      replayed_q <= (replayed_q | replayed_now) & load_valid_q;
      unbound_q  <= (unbound_q | unbound_now) & load_valid_q;
      for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
        if (unbound_now[entry] && !unbound_q[entry]) begin
          unbound_age_q[entry] <= 2'd1;
        end else if (unbound_q[entry] && unbound_age_q[entry] != 2'd3) begin
          unbound_age_q[entry] <= unbound_age_q[entry] + 2'd1;
        end
      end
    end
  end

  // A load is covered when a replay at it or older was sent in this cycle
  // or is still waiting for its kill
  lq_mask_t replay_covered;

  always_comb begin
    for (int unsigned entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
      replay_covered[entry] = (els_core_replay_o.valid &&
                               !rob_before(load_static_q[entry].rob, els_core_replay_o.rob)) ||
        (cover_valid_q && !rob_before(load_static_q[entry].rob, cover_rob_q));
    end
  end

  a_commit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (load_commit & (unbound_now | unbound_q)) == '0);

  a_commit_replayed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (load_commit & (replayed_now | replayed_q)) == '0);

  for (genvar entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin : g_unbound
    a_unbound_replayed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(unbound_q[entry] && load_valid_q[entry] && unbound_age_q[entry] >= 2'd2) ||
        replay_covered[entry]);
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_unbound :
  cover property (@(posedge clk_i) disable iff (!rst_ni) unbound_now != '0);

  // The replay names the unbound load itself, and later that load is the
  // oldest one not yet retired, performed, and still held by the commit
  // limit until the core's kill arrives
  lq_mask_t held;

  always_comb begin
    logic unperformed_seen;
    unperformed_seen = 1'b0;
    held             = '0;
    for (int unsigned step = 0; step < LOAD_QUEUE_ENTRIES; step++) begin
      int unsigned entry;
      entry = (int'(load_queue_head_q.index) + step) % LOAD_QUEUE_ENTRIES;
      held[entry] = !unperformed_seen && load_valid_q[entry] && load_performed_q[entry] &&
        els_core_commit_limit_o.valid &&
        !rob_before(load_static_q[entry].rob, els_core_commit_limit_o.rob);
      unperformed_seen |= load_valid_q[entry] && !load_performed_q[entry];
    end
  end

  c_unbound_replayed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (unbound_q & replayed_now) != '0);

  c_replayed_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (unbound_q & replayed_q & held) != '0);

  c_load_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    load_queue_head_q.wrap && (load_valid_q == '1));

endmodule : els_top_checker

bind els_top els_top_checker u_top_checker (
  .clk_i                  (clk_i),
  .rst_ni                 (rst_sync_n),
  .core_els_commit_i      (core_els_commit_i),
  .core_els_kill_i        (core_els_kill_i),
  .memory_els_line_loss_i (memory_els_line_loss_i),
  .els_core_replay_o      (els_core_replay_o),
  .els_core_commit_limit_o(els_core_commit_limit_o),
  .dispatch_status_q      (dispatch_status_q),
  .load_queue_head_q      (load_queue_head_q),
  .store_queue_head_q     (store_queue_head_q),
  .load_valid_q           (u_load_queue.valid_q),
  .load_performed_q       (u_load_queue.performed_q),
  .load_address_valid_q   (u_load_queue.address_valid_q),
  .load_commit            (u_load_queue.entry_commit),
  .load_static_q          (u_load_queue.static_q),
  .load_access_q          (u_load_queue.access_q),
  .store_valid_q          (u_store_queue.valid_q),
  .store_allocate_a       (u_store_queue.entry_allocate_a),
  .store_squash           (u_store_queue.entry_squash),
  .store_free             (u_store_queue.entry_free)
);
