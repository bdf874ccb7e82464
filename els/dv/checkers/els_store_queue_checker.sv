// ============================================================================
// els_store_queue_checker.sv : store queue assertions
// ============================================================================

module els_store_queue_checker
  import els_config_pkg::*;
  import els_pkg::*;
(
  input logic                                        clk_i,
  input logic                                        rst_ni,
  input sq_t                                         store_queue_head_q,
  input sq_restore_t                                 store_queue_restore_q,
  input commit_t                                     core_commit,
  input store_slot_t                                 store_queue_store_pipe_slot_s1,
  input logic                                        store_queue_issue_allowed_q,
  input sq_write_t         [        STORE_PIPES-1:0] store_pipe_store_queue_write_s3,
  input store_data_issue_t [   STORE_DATA_PORTS-1:0] core_store_data,
  input data_completion_t  [   STORE_DATA_PORTS-1:0] store_queue_data_completion_q,
  input sq_search_t        [         LOAD_PIPES-1:0] load_pipe_store_queue_search_l2,
  input sq_search_result_t [         LOAD_PIPES-1:0] store_queue_load_pipe_search_l2,
  input sq_pointer_t                                 store_queue_oldest_unknown_q,
  input drain_t                                      store_queue_drain_q,
  input logic                                        memory_drain_ready,
  input sq_head_t                                    store_queue_atomic_head_q,
  input logic                                        atomic_store_queue_release_q,
  input sq_mask_t                                    valid_q,
  input sq_mask_t                                    atomic_q,
  input sq_mask_t                                    committed_q,
  input sq_mask_t                                    address_valid_q,
  input sq_mask_t                                    parked_q,
  input sq_t                                         commit_q,
  input sq_mask_t                                    entry_allocate_a,
  input sq_mask_t                                    entry_squash,
  input sq_mask_t                                    entry_free,
  input sq_mask_t                                    entry_searchable_l2,
  input sq_mask_t                                    entry_unknown_l2,
  input search_address_t   [STORE_QUEUE_ENTRIES-1:0] entry_word_l2,
  input byte_mask_t        [STORE_QUEUE_ENTRIES-1:0] entry_mask_l2,
  input sq_mask_t                                    replay_onehot,
  input logic                                        replay_pick,
  input sq_mask_t                                    restore_onehot,
  input sq_mask_t                                    unknown_onehot,
  input data_completion_t  [   STORE_DATA_PORTS-1:0] data_completion_d,
  input allocation_t       [              WIDTH-1:0] dispatch_allocation_a,
  input kill_t                                       core_kill
);

  localparam int unsigned ENTRIES = STORE_QUEUE_ENTRIES;

  // ==========================================================================
  // Index arithmetic
  // ==========================================================================
  function automatic sq_t step_back(input sq_t position);
    sq_t result;
    result = position;
    if (position.index == '0) begin
      result.index = STORE_INDEX_W'(ENTRIES - 1);
      result.wrap  = ~position.wrap;
    end else begin
      result.index = position.index - 1'b1;
    end
    return result;
  endfunction

  function automatic int unsigned used(input sq_t head, input sq_t tail);
    return (head.wrap == tail.wrap) ? int'(tail.index) - int'(head.index)
                                    : int'(tail.index) + ENTRIES - int'(head.index);
  endfunction

  function automatic sq_t entry_position(input int unsigned entry);
    sq_t position;
    position.index = STORE_INDEX_W'(entry);
    position.wrap  = (position.index >= store_queue_head_q.index) ? store_queue_head_q.wrap
                                                                  : ~store_queue_head_q.wrap;
    return position;
  endfunction

  function automatic data_t lanes(input byte_mask_t mask);
    data_t bits;
    for (int lane = 0; lane < BYTES; lane++) begin
      bits[8*lane+:8] = {8{mask[lane]}};
    end
    return bits;
  endfunction

  // ==========================================================================
  // Half completion record
  // ==========================================================================
  sq_mask_t data_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_done_q <= '0;
    end else begin
      for (int port = 0; port < STORE_DATA_PORTS; port++) begin
        if (data_completion_d[port].valid) begin
          data_done_q[core_store_data[port].index.index] <= 1'b1;
        end
      end
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (entry_allocate_a[entry]) begin
          data_done_q[entry] <= 1'b0;
        end
      end
    end
  end

`ifndef FORMAL
  // ==========================================================================
  // Queue invariants
  // ==========================================================================
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
    {
      valid_q,
      committed_q,
      store_queue_head_q,
      commit_q,
      store_queue_issue_allowed_q,
      store_queue_drain_q.valid,
      store_queue_restore_q.valid
    }
  ));
`endif

  a_index_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(store_queue_head_q.index) < ENTRIES && int'(commit_q.index) < ENTRIES);

  a_commit_after_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used(
    store_queue_head_q, commit_q
  ) <= ENTRIES);

  a_allocate_free_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (entry_allocate_a & valid_q) == '0);

  a_squash_uncommitted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (entry_squash & committed_q) == '0);

  a_free_head_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(entry_free) <= 1);

  a_replay_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(replay_onehot) <= 1);

  a_restore_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(restore_onehot) <= 1);

  a_unknown_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(unknown_onehot) <= 1);

  a_restore_after_squash :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(store_queue_restore_q.valid) || ($past(
    |entry_squash, 2
  )));

  // ==========================================================================
  // Commit and drain
  // ==========================================================================
  a_commit_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(core_commit.stores) <= WIDTH);

  a_drain_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(store_queue_drain_q.valid) || (valid_q[store_queue_head_q.index] &&
                                  committed_q[store_queue_head_q.index] &&
                                  !atomic_q[store_queue_head_q.index]));

  a_drain_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(store_queue_drain_q.valid && !memory_drain_ready) || ((store_queue_drain_q == $past(store_queue_drain_q))));

  // A store leaves only with both halves in
  a_drain_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(store_queue_drain_q.valid) || (data_done_q[store_queue_head_q.index] &&
                                  address_valid_q[store_queue_head_q.index]));

  a_release_atomic_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(atomic_store_queue_release_q) || (valid_q[store_queue_head_q.index] &&
                                     atomic_q[store_queue_head_q.index]));

  a_unknown_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(store_queue_oldest_unknown_q.valid) || (int'(store_queue_oldest_unknown_q.store.index) < ENTRIES));

  a_head_view_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(store_queue_atomic_head_q.valid) || (int'(store_queue_atomic_head_q.index.index) < ENTRIES));

  // ==========================================================================
  // Store data and address halves
  // ==========================================================================
  for (genvar port = 0; port < STORE_DATA_PORTS; port++) begin : g_data
    a_data_live_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(core_store_data[port].valid) || (valid_q[core_store_data[port].index.index]));

    a_data_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(data_completion_d[port].valid) || (!data_done_q[core_store_data[port].index.index]));

    a_data_completion_next :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(store_queue_data_completion_q[port].valid) || ($past(
      core_store_data[port].valid
    )));
  end

  for (genvar pipe = 0; pipe < STORE_PIPES; pipe++) begin : g_write
    a_address_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(store_pipe_store_queue_write_s3[pipe].valid) || (!address_valid_q[store_pipe_store_queue_write_s3[pipe].index.index]));

    // The search of the same cycle sees the address
    a_write_seen :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(store_pipe_store_queue_write_s3[pipe].valid &&
      store_pipe_store_queue_write_s3[pipe].address_valid &&
      store_pipe_store_queue_write_s3[pipe].exception == EXCEPTION_NONE &&
      valid_q[store_pipe_store_queue_write_s3[pipe].index.index]) || (entry_searchable_l2[store_pipe_store_queue_write_s3[pipe].index.index] &&
        entry_word_l2[store_pipe_store_queue_write_s3[pipe].index.index] ==
          store_pipe_store_queue_write_s3[pipe].physical[SEARCH_MSB:3]));
  end

  // ==========================================================================
  // Store replay slot
  // ==========================================================================
  a_slot_after_lowered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(store_queue_store_pipe_slot_s1.valid) || ($past(
    !store_queue_issue_allowed_q
  )));

  a_lowered_for_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(!store_queue_issue_allowed_q) || ($past(
    replay_pick
  )));

  a_pick_parked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (replay_onehot & ~(valid_q & parked_q)) == '0);

  // ==========================================================================
  // Entry shadow
  // ==========================================================================
  // ROB index from dispatch, address from S3 and data from the data port,
  // kept per entry apart from the queue's own storage
  rob_t       [ENTRIES-1:0] shadow_rob_q;
  paddr_t     [ENTRIES-1:0] shadow_physical_q;
  byte_mask_t [ENTRIES-1:0] shadow_mask_q;
  data_t      [ENTRIES-1:0] shadow_data_q;

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < WIDTH; slot++) begin
      if (dispatch_allocation_a[slot].store_valid) begin
        shadow_rob_q[dispatch_allocation_a[slot].store_index.index] <=
          dispatch_allocation_a[slot].slot.rob;
      end
    end
    for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
      if (store_pipe_store_queue_write_s3[pipe].valid &&
          store_pipe_store_queue_write_s3[pipe].address_valid) begin
        shadow_physical_q[store_pipe_store_queue_write_s3[pipe].index.index] <=
          store_pipe_store_queue_write_s3[pipe].physical;
        shadow_mask_q[store_pipe_store_queue_write_s3[pipe].index.index] <=
          store_pipe_store_queue_write_s3[pipe].mask;
      end
    end
    for (int port = 0; port < STORE_DATA_PORTS; port++) begin
      if (core_store_data[port].valid) begin
        shadow_data_q[core_store_data[port].index.index] <= core_store_data[port].data;
      end
    end
  end

  // ==========================================================================
  // Entries kept and allocated once
  // ==========================================================================
  // An entry leaves only when a kill reaches it before commit, or from the
  // head when the memory side accepts it or the sequencer releases it. Live
  // entries always run unbroken from the head.
  logic     drain_accept;
  logic     release_taken;
  sq_mask_t leave_allowed;
  sq_mask_t live_range;

  assign drain_accept = store_queue_drain_q.valid & memory_drain_ready;

  // A release of an entry that a kill squashes in the same cycle is dropped
  assign release_taken = atomic_store_queue_release_q & ~entry_squash[store_queue_head_q.index];

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      leave_allowed[entry] = (!committed_q[entry] && rob_killed(shadow_rob_q[entry], core_kill)) ||
                             (int'(store_queue_head_q.index) == entry &&
                              (drain_accept || atomic_store_queue_release_q));
      live_range[entry] = used(store_queue_head_q, entry_position(entry)) < $countones(valid_q);
    end
  end

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    a_entry_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !$past(valid_q[entry]) || valid_q[entry] || $past(leave_allowed[entry]));
  end

  a_entries_unbroken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q == live_range);

  // ==========================================================================
  // Drain once, in order
  // ==========================================================================
  // The head moves by one entry for each store that leaves, so a store is
  // sent once and the next one sent is the next in program order
  a_drain_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$past(drain_accept || release_taken) ||
    store_queue_head_q == sq_increment($past(store_queue_head_q)));

  a_head_still :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $past(drain_accept || release_taken) ||
    store_queue_head_q == $past(store_queue_head_q));

  a_drain_payload :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !store_queue_drain_q.valid || (
      store_queue_drain_q.address == shadow_physical_q[store_queue_head_q.index] &&
      store_queue_drain_q.mask == shadow_mask_q[store_queue_head_q.index] &&
      ((store_queue_drain_q.data ^ (shadow_data_q[store_queue_head_q.index] <<
        {shadow_physical_q[store_queue_head_q.index][2:0], 3'b000})) &
       lanes(store_queue_drain_q.mask)) == '0));

  // ==========================================================================
  // Forward search
  // ==========================================================================
  // Walked back from the boundary to the head, one entry at a time
  logic [LOAD_PIPES-1:0] model_match;
  sq_t  [LOAD_PIPES-1:0] model_store;
  logic [LOAD_PIPES-1:0] model_unknown;

  always_comb begin
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      sq_t walk;
      walk                = load_pipe_store_queue_search_l2[pipe].boundary;
      model_match[pipe]   = 1'b0;
      model_store[pipe]   = '0;
      model_unknown[pipe] = 1'b0;
      for (int step = 0; step < ENTRIES; step++) begin
        if (walk != store_queue_head_q) begin
          walk = step_back(walk);
          if (entry_unknown_l2[walk.index]) begin
            model_unknown[pipe] = 1'b1;
          end
          if (!model_match[pipe] && entry_searchable_l2[walk.index] &&
              entry_word_l2[walk.index] == load_pipe_store_queue_search_l2[pipe].word &&
              (entry_mask_l2[walk.index] & load_pipe_store_queue_search_l2[pipe].mask) != '0) begin
            model_match[pipe] = 1'b1;
            model_store[pipe] = walk;
          end
        end
      end
    end
  end

  for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_search
    a_search_match :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(load_pipe_store_queue_search_l2[pipe].valid) || (store_queue_load_pipe_search_l2[pipe].match == model_match[pipe]));

    a_search_youngest :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(load_pipe_store_queue_search_l2[pipe].valid && model_match[pipe]) || (store_queue_load_pipe_search_l2[pipe].store == model_store[pipe]));

    a_search_unknown :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(load_pipe_store_queue_search_l2[pipe].valid) || (store_queue_load_pipe_search_l2[pipe].older_unknown == model_unknown[pipe]));
  end

endmodule : els_store_queue_checker

bind els_store_queue els_store_queue_checker u_checker (.*);
