// ============================================================================
// ebr_boq_checker.sv : branch order queue assertions
// ============================================================================

module ebr_boq_checker
  import ebr_config_pkg::*;
  import ebr_pkg::*;
(
  input logic                                clk_i,
  input logic                                rst_ni,
  input rename_group_t                       rename_boq_group_a,
  input cover_t           [       WIDTH-1:0] checkpoint_boq_cover_a,
  input tag_t             [       WIDTH-1:0] boq_slot_tag_a,
  input logic             [ TAG_COUNT_W-1:0] boq_free_tags_q,
  input tag_t                                boq_tail_q,
  input tag_t                                boq_head_q,
  input tag_mask_t                           boq_live_q,
  input tag_t             [       PORTS-1:0] resolve_boq_tag_r1,
  input branch_record_t   [       PORTS-1:0] boq_resolve_record_r1,
  input branch_state_e    [       PORTS-1:0] boq_resolve_state_r1,
  input logic             [       PORTS-1:0] resolve_boq_resolved_r1,
  input tag_t                                resolve_boq_winner_r2,
  input branch_record_t                      boq_resolve_record_r2,
  input recovery_t                           resolve_recovery_r2,
  input logic             [SLOT_COUNT_W-1:0] walker_boq_commit_branches,
  input logic                                rob_flush,
  input branch_position_t                    boq_oldest_unresolved_q,
  input branch_state_e    [        TAGS-1:0] state_q
);

  // ==========================================================================
  // Tag arithmetic
  // ==========================================================================
  // Stepped one tag at a time, so the checker does not share tag_add with
  // the design.
  function automatic tag_t step_tag(input tag_t start, input int unsigned count);
    tag_t result;
    result = start;
    for (int unsigned step = 0; step < count; step++) begin
      if (int'(result.index) == TAGS - 1) begin
        result.index = '0;
        result.wrap  = ~result.wrap;
      end else begin
        result.index = result.index + 1'b1;
      end
    end
    return result;
  endfunction

  function automatic tag_mask_t range_mask(input tag_t first, input tag_t beyond);
    tag_mask_t mask;
    tag_t      walk;
    mask = '0;
    walk = first;
    for (int step = 0; step < TAGS; step++) begin
      if (walk != beyond) begin
        mask[walk.index] = 1'b1;
        walk             = step_tag(walk, 1);
      end
    end
    return mask;
  endfunction

  // ==========================================================================
  // Group model
  // ==========================================================================
  logic        [WIDTH-1:0] slot_allocate;
  tag_t        [WIDTH-1:0] slot_tag_model;
  int unsigned             allocate_count;
  int unsigned             live_count;
  tag_mask_t               live_range;
  tag_mask_t               recovery_keep;
  tag_t                    head_model_d;
  tag_t                    tail_model_d;

  always_comb begin
    allocate_count = 0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      slot_allocate[slot]  = rename_boq_group_a.slot[slot].valid &
                             rename_boq_group_a.slot[slot].branch;
      slot_tag_model[slot] = step_tag(boq_tail_q, allocate_count);
      allocate_count = allocate_count + int'(slot_allocate[slot]);
    end
  end

  assign live_count    = $countones(boq_live_q);
  assign live_range    = range_mask(boq_head_q, boq_tail_q);
  assign recovery_keep = range_mask(boq_head_q, step_tag(resolve_recovery_r2.tag, 1));

  always_comb begin
    head_model_d = step_tag(boq_head_q, int'(walker_boq_commit_branches));
    tail_model_d = step_tag(boq_tail_q, allocate_count);
    if (resolve_recovery_r2.valid) begin
      tail_model_d = step_tag(resolve_recovery_r2.tag, 1);
    end
    if (rob_flush) begin
      head_model_d = boq_tail_q;
      tail_model_d = boq_tail_q;
    end
  end

  // ==========================================================================
  // Shadow records and resolution age
  // ==========================================================================
  branch_record_t       shadow_record[TAGS];
  branch_state_e        shadow_state [TAGS];
  logic           [1:0] resolve_age  [TAGS];
  tag_mask_t            mark_r1;

  always_comb begin
    mark_r1 = '0;
    for (int port = 0; port < PORTS; port++) begin
      if (resolve_boq_resolved_r1[port]) begin
        mark_r1[resolve_boq_tag_r1[port].index] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < TAGS; entry++) begin
        shadow_state[entry] <= STATE_UNRESOLVED;
        resolve_age[entry]  <= 2'd0;
      end
    end else begin
      for (int entry = 0; entry < TAGS; entry++) begin
        if (mark_r1[entry]) begin
          resolve_age[entry] <= 2'd1;
        end else if (resolve_age[entry] != 2'd0 && resolve_age[entry] != 2'd3) begin
          resolve_age[entry] <= resolve_age[entry] + 2'd1;
        end
        if (mark_r1[entry]) begin
          shadow_state[entry] <= STATE_RESOLVED;
        end
      end
      if (resolve_recovery_r2.valid) begin
        shadow_state[resolve_recovery_r2.tag.index] <= resolve_recovery_r2.early ? STATE_MARKED
                                                                               : STATE_RESOLVED;
      end
      for (int slot = 0; slot < WIDTH; slot++) begin
        if (slot_allocate[slot]) begin
          shadow_state[slot_tag_model[slot].index] <= STATE_UNRESOLVED;
          resolve_age[slot_tag_model[slot].index]  <= 2'd0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (resolve_recovery_r2.valid) begin
      shadow_record[resolve_recovery_r2.tag.index].current_taken  <= resolve_recovery_r2.taken;
      shadow_record[resolve_recovery_r2.tag.index].current_target <= resolve_recovery_r2.target;
      if (resolve_recovery_r2.early) begin
        shadow_record[resolve_recovery_r2.tag.index].record <= resolve_recovery_r2.record;
      end
    end
    for (int slot = 0; slot < WIDTH; slot++) begin
      if (slot_allocate[slot]) begin
        shadow_record[slot_tag_model[slot].index] <= '{
          pc: rename_boq_group_a.slot[slot].info.pc,
          kind: rename_boq_group_a.slot[slot].info.kind,
          compressed: rename_boq_group_a.slot[slot].info.compressed,
          predicted_taken: rename_boq_group_a.slot[slot].info.predicted_taken,
          predicted_target: rename_boq_group_a.slot[slot].info.predicted_target,
          current_taken: rename_boq_group_a.slot[slot].info.predicted_taken,
          current_target: rename_boq_group_a.slot[slot].info.predicted_target,
          rob: rename_boq_group_a.slot[slot].rob,
          covering: checkpoint_boq_cover_a[slot],
          folded_history: rename_boq_group_a.slot[slot].info.folded_history,
          frontend: rename_boq_group_a.slot[slot].info.frontend,
          record: '0
        };
      end
    end
  end

  // ==========================================================================
  // Queue invariants
  // ==========================================================================
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
    {boq_free_tags_q, boq_head_q, boq_tail_q, boq_live_q, state_q}
  ));

  a_free_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(boq_free_tags_q) + live_count == TAGS);

  a_live_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) boq_live_q == live_range);

  a_index_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(boq_head_q.index) < TAGS && int'(boq_tail_q.index) < TAGS);

  // Equal indices with different wrap bits is the full queue
  a_head_tail_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (boq_head_q.wrap == boq_tail_q.wrap) ? (boq_head_q.index <= boq_tail_q.index)
                                         : (boq_tail_q.index <= boq_head_q.index));

  a_head_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> boq_head_q == $past(
    head_model_d
  ));

  a_tail_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> boq_tail_q == $past(
    tail_model_d
  ));

  // ==========================================================================
  // Allocation
  // ==========================================================================
  // The top does not pass rename block to the queue, so only the tag credit
  // of the group is checked here.
  a_allocate_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) allocate_count <= int'(boq_free_tags_q));

  for (genvar slot = 0; slot < WIDTH; slot++) begin : g_slot
    a_slot_tag :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_allocate[slot] |-> boq_slot_tag_a[slot] == slot_tag_model[slot]);

    a_allocate_not_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_allocate[slot] |-> !boq_live_q[slot_tag_model[slot].index]);

    a_allocate_squashed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (slot_allocate[slot] && resolve_recovery_r2.valid) |->
        resolve_recovery_r2.squash_mask[slot_tag_model[slot].index]);

    a_allocate_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (slot_allocate[slot] && !resolve_recovery_r2.valid && !rob_flush) |=>
        boq_live_q[$past(
      slot_tag_model[slot].index
    )]);
  end

  // ==========================================================================
  // Resolution
  // ==========================================================================
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    a_resolved_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      resolve_boq_resolved_r1[port] |-> boq_live_q[resolve_boq_tag_r1[port].index]);

    a_record_r1 :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (int'(resolve_boq_tag_r1[port].index) < TAGS && boq_live_q[resolve_boq_tag_r1[port].index])
        |-> boq_resolve_record_r1[port] == shadow_record[resolve_boq_tag_r1[port].index]);

    a_state_r1 :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (int'(resolve_boq_tag_r1[port].index) < TAGS && boq_live_q[resolve_boq_tag_r1[port].index])
        |-> boq_resolve_state_r1[port] == shadow_state[resolve_boq_tag_r1[port].index]);

    for (genvar other = port + 1; other < PORTS; other++) begin : g_other
      a_resolved_once :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(resolve_boq_resolved_r1[port] && resolve_boq_resolved_r1[other] &&
          resolve_boq_tag_r1[port].index == resolve_boq_tag_r1[other].index));
    end
  end

  for (genvar entry = 0; entry < TAGS; entry++) begin : g_entry
    a_state_model :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      boq_live_q[entry] |-> state_q[entry] == shadow_state[entry]);
  end

  // ==========================================================================
  // Recovery
  // ==========================================================================
  a_winner_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    resolve_recovery_r2.valid |-> boq_live_q[resolve_recovery_r2.tag.index]);

  a_winner_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    resolve_recovery_r2.valid |-> resolve_boq_winner_r2 == resolve_recovery_r2.tag);

  a_record_r2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (int'(resolve_boq_winner_r2.index) < TAGS && boq_live_q[resolve_boq_winner_r2.index])
      |-> boq_resolve_record_r2 == shadow_record[resolve_boq_winner_r2.index]);

  a_recovery_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    resolve_recovery_r2.valid |->
      resolve_recovery_r2.rob == shadow_record[resolve_recovery_r2.tag.index].rob &&
      resolve_recovery_r2.covering == shadow_record[resolve_recovery_r2.tag.index].covering);

  a_squash_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    resolve_recovery_r2.valid |-> resolve_recovery_r2.squash_mask == ~recovery_keep);

  a_kill_squashed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    resolve_recovery_r2.valid |=> (boq_live_q & $past(
    resolve_recovery_r2.squash_mask
  )) == '0);

  // ==========================================================================
  // Commit and flush
  // ==========================================================================
  a_commit_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(walker_boq_commit_branches) <= live_count);

  // A branch resolved in cycle t commits in t+3 at the earliest
  for (genvar rank = 0; rank < WIDTH; rank++) begin : g_commit
    logic [TAG_INDEX_W-1:0] commit_index;

    assign commit_index = step_tag(boq_head_q, rank).index;

    a_commit_resolved :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rank < int'(walker_boq_commit_branches)) |->
        state_q[commit_index] == STATE_RESOLVED &&
        resolve_age[commit_index] == 2'd3 &&
        !mark_r1[commit_index]);
  end

  a_flush_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rob_flush |=> boq_live_q == '0 && boq_head_q == boq_tail_q &&
                  int'(boq_free_tags_q) == TAGS);

  // ==========================================================================
  // Oldest unresolved branch
  // ==========================================================================
  // Walked from the head over the shadow state, or the first branch of the
  // group when nothing is pending, and compared one cycle later
  branch_position_t oldest_model;

  always_comb begin
    tag_t walk;
    oldest_model = '0;
    walk         = boq_head_q;
    for (int step = 0; step < TAGS; step++) begin
      if (!oldest_model.valid && boq_live_q[walk.index]
          && shadow_state[walk.index] != STATE_RESOLVED) begin
        oldest_model.valid = 1'b1;
        oldest_model.tag   = walk;
        oldest_model.rob   = shadow_record[walk.index].rob;
      end
      walk = step_tag(walk, 1);
    end

    // With nothing pending, the first branch of the group taken this cycle
    if (!oldest_model.valid) begin
      for (int slot = WIDTH - 1; slot >= 0; slot--) begin
        if (rename_boq_group_a.slot[slot].valid && rename_boq_group_a.slot[slot].branch) begin
          oldest_model.valid = 1'b1;
          oldest_model.tag   = boq_tail_q;
          oldest_model.rob   = rename_boq_group_a.slot[slot].rob;
        end
      end
    end
  end

  a_oldest_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> boq_oldest_unresolved_q.valid == ($past(
    oldest_model.valid
  ) && !$past(
    rob_flush
  )))
  else
    $error(
      "oldest unresolved valid %b, expected %b",
      $sampled(
        boq_oldest_unresolved_q.valid
      ),
      $past(
        oldest_model.valid
      ) && !$past(
        rob_flush
      )
    );

  a_oldest_position :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> !boq_oldest_unresolved_q.valid ||
             (boq_oldest_unresolved_q.tag == $past(
    oldest_model.tag
  ) && boq_oldest_unresolved_q.rob == $past(
    oldest_model.rob
  )))
  else
    $error(
      "oldest unresolved tag %h rob %h, expected tag %h rob %h",
      $sampled(
        boq_oldest_unresolved_q.tag
      ),
      $sampled(
        boq_oldest_unresolved_q.rob
      ),
      $past(
        oldest_model.tag
      ),
      $past(
        oldest_model.rob
      )
    );

  a_oldest_after_reset :
  assert property (@(posedge clk_i) $rose(rst_ni) |-> !boq_oldest_unresolved_q.valid);


  // ==========================================================================
  // Proof invariants
  // ==========================================================================
  // The free count follows from the head and tail alone, which the proofs
  // use instead of a count of the live bits.
  a_free_span :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(boq_free_tags_q) + int'(tag_distance(
    boq_head_q, boq_tail_q
  )) == TAGS);

endmodule : ebr_boq_checker

bind ebr_boq ebr_boq_checker u_checker (.*);
