// ============================================================================
// ebr_cover_points.sv : test plan cover points of the recovery unit
// ============================================================================

module ebr_cover_points
  import ebr_config_pkg::*;
  import ebr_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Ports and allocation
  input rename_group_t                   rename_group_a,
  input tag_t          [      WIDTH-1:0] boq_slot_tag_a,
  input restore_t                        ebr_rename_restore_o,
  input commit_t                         rob_ebr_commit_i,
  input resolution_t   [      PORTS-1:0] execute_ebr_result_i,
  input kill_t                           ebr_core_kill_o,
  input redirect_t                       ebr_fetch_redirect_o,
  input event_t        [EVENT_PORTS-1:0] core_ebr_event_i,

  // Internal state
  input collector_config_t                          csr_config_q,
  input tag_t                                       boq_head_q,
  input tag_t                                       boq_tail_q,
  input tag_mask_t                                  boq_live_q,
  input branch_record_t    [        PORTS-1:0]      boq_resolve_record_r1,
  input branch_state_e     [        PORTS-1:0]      boq_resolve_state_r1,
  input branch_position_t                           boq_oldest_unresolved_q,
  input rob_t                                       walker_early_rob_head_q,
  input early_candidate_t                           early_resolve_candidate_q,
  input branch_state_e                              boq_resolve_early_state_r2,
  input log_entry_t                                 walker_early_entry_e2,
  input branch_state_e                              boq_early_state_e2,
  input logic              [              1:0]      walk_state,
  input logic              [  CHECKPOINTS-1:0]      checkpoint_valid,
  input logic              [EVENT_RECORDS-1:0][1:0] record_state,
  input logic                                       lookup_valid_e2,
  input logic                                       lookup_enable_e2,
  input distance_entry_t                            lookup_entry_e2,
  input logic                                       target_in_window_e2,
  input logic                                       nested_event_valid
);

  // ==========================================================================
  // Encodings
  // ==========================================================================
  // Walker and record states as the RTL encodes them
  localparam logic [1:0] WALK_IDLE = 2'd0;
  localparam logic [1:0] WALK_REPLAY = 2'd2;
  localparam logic [1:0] RECORD_FREE = 2'd0;

  // ==========================================================================
  // Age helpers
  // ==========================================================================
  function automatic logic tag_before(input tag_t first, input tag_t second);
    return (first.wrap == second.wrap) ? (first.index < second.index)
                                       : (first.index > second.index);
  endfunction

  function automatic logic rob_before(input rob_t first, input rob_t second);
    return (first.wrap == second.wrap) ? (first.index < second.index)
                                       : (first.index > second.index);
  endfunction

  logic flush;
  assign flush = rob_ebr_commit_i.flush;

  // ==========================================================================
  // Mispredicts in R1 and R2
  // ==========================================================================
  // A result is counted when its tag is live and unresolved or marked, and
  // it differs from the branch's current direction or taken target.
  logic        [PORTS-1:0] result_open_r1;
  logic        [PORTS-1:0] result_wrong_r1;
  logic        [PORTS-1:0] mispredict_r1;
  int unsigned             mispredict_count_r1;

  always_comb begin
    mispredict_count_r1 = 0;
    for (int port = 0; port < PORTS; port++) begin
      result_open_r1[port]  = execute_ebr_result_i[port].valid
                            & boq_live_q[execute_ebr_result_i[port].tag.index]
                            & (boq_resolve_state_r1[port] != STATE_RESOLVED);
      result_wrong_r1[port] = execute_ebr_result_i[port].taken
                            ? (!boq_resolve_record_r1[port].current_taken
                               || execute_ebr_result_i[port].target
                                  != boq_resolve_record_r1[port].current_target)
                            : boq_resolve_record_r1[port].current_taken;
      mispredict_r1[port] = result_open_r1[port] & result_wrong_r1[port];
      mispredict_count_r1 += int'(mispredict_r1[port] & ~flush);
    end
  end

  logic [PORTS-1:0] mispredict_r2;
  tag_t [PORTS-1:0] mispredict_tag_r2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mispredict_r2 <= '0;
    end else begin
      mispredict_r2 <= mispredict_r1 & {PORTS{~flush}};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < PORTS; port++) begin
      mispredict_tag_r2[port] <= execute_ebr_result_i[port].tag;
    end
  end

  // ==========================================================================
  // Early candidate meeting an older mispredict
  // ==========================================================================
  logic candidate_open_r2;
  logic older_mispredict_r2;
  logic early_meets_older;

  assign candidate_open_r2 = early_resolve_candidate_q.valid
                           & boq_live_q[early_resolve_candidate_q.tag.index]
                           & (boq_resolve_early_state_r2 == STATE_UNRESOLVED);

  always_comb begin
    older_mispredict_r2 = 1'b0;
    for (int port = 0; port < PORTS; port++) begin
      if (mispredict_r2[port] && boq_live_q[mispredict_tag_r2[port].index] && tag_before(
          mispredict_tag_r2[port], early_resolve_candidate_q.tag
        )) begin
        older_mispredict_r2 = 1'b1;
      end
    end
  end

  assign early_meets_older = candidate_open_r2 & older_mispredict_r2 & ~flush;

  // ==========================================================================
  // Kill during a walk
  // ==========================================================================
  logic [1:0] walk_state_q;
  logic       progress_valid_q;
  tag_t       progress_tag_q;
  logic       older_kill_in_walk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_state_q     <= WALK_IDLE;
      progress_valid_q <= 1'b0;
      progress_tag_q   <= '0;
    end else begin
      walk_state_q <= walk_state;
      if (flush) begin
        progress_valid_q <= 1'b0;
      end else if (ebr_core_kill_o.valid) begin
        progress_valid_q <= 1'b1;
        progress_tag_q   <= ebr_core_kill_o.tag;
      end
    end
  end

  // The walker state of the R2 cycle shows whether the walk was still running
  // when the later recovery was chosen.
  assign older_kill_in_walk = ebr_core_kill_o.valid & progress_valid_q
                            & (walk_state_q == WALK_REPLAY)
                            & tag_before(
    ebr_core_kill_o.tag, progress_tag_q
  );

  // ==========================================================================
  // Walk length
  // ==========================================================================
  // A restore after a walk of n entries comes 1 + ceil(n / W) cycles after
  // its kill. Each length class maps to its own range of those cycles.
  int unsigned since_kill_q;
  logic        kill_open_q;
  logic        replayed_q;
  logic        walk_done;
  int unsigned walk_cycles;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_kill_q <= 0;
      kill_open_q  <= 1'b0;
      replayed_q   <= 1'b0;
    end else if (flush) begin
      kill_open_q <= 1'b0;
    end else if (ebr_core_kill_o.valid) begin
      since_kill_q <= 1;
      kill_open_q  <= 1'b1;
      replayed_q   <= 1'b0;
    end else if (kill_open_q) begin
      since_kill_q <= since_kill_q + 1;
      replayed_q   <= replayed_q | (walk_state == WALK_REPLAY);
      if (ebr_rename_restore_o.valid) kill_open_q <= 1'b0;
    end
  end

  assign walk_done   = kill_open_q & ebr_rename_restore_o.valid & replayed_q & ~flush
                     & ~ebr_core_kill_o.valid;
  assign walk_cycles = since_kill_q - 1;

  function automatic logic walk_in(input int unsigned shortest, input int unsigned longest);
    return walk_cycles >= (shortest + WIDTH - 1) / WIDTH
        && walk_cycles <= (longest + WIDTH - 1) / WIDTH;
  endfunction

  // ==========================================================================
  // Marked branches
  // ==========================================================================
  logic [TAGS-1:0] marked_q;
  logic [TAGS-1:0] marked_taken_q;
  pc_t  [TAGS-1:0] marked_target_q;
  logic            early_confirmed;
  logic            early_undone;

  always_comb begin
    early_confirmed = 1'b0;
    for (int port = 0; port < PORTS; port++) begin
      if (execute_ebr_result_i[port].valid && !flush
          && marked_q[execute_ebr_result_i[port].tag.index]
          && execute_ebr_result_i[port].taken
             == marked_taken_q[execute_ebr_result_i[port].tag.index]
          && (!execute_ebr_result_i[port].taken
              || execute_ebr_result_i[port].target
                 == marked_target_q[execute_ebr_result_i[port].tag.index])) begin
        early_confirmed = 1'b1;
      end
    end
  end

  assign early_undone = ebr_core_kill_o.valid & ~ebr_core_kill_o.early
                      & marked_q[ebr_core_kill_o.tag.index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marked_q <= '0;
    end else if (flush) begin
      marked_q <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (execute_ebr_result_i[port].valid
            && execute_ebr_result_i[port].taken
               == marked_taken_q[execute_ebr_result_i[port].tag.index]
            && (!execute_ebr_result_i[port].taken
                || execute_ebr_result_i[port].target
                   == marked_target_q[execute_ebr_result_i[port].tag.index])) begin
          marked_q[execute_ebr_result_i[port].tag.index] <= 1'b0;
        end
      end
      if (ebr_core_kill_o.valid) begin
        for (int index = 0; index < TAGS; index++) begin
          if (ebr_core_kill_o.squash_mask[index]) marked_q[index] <= 1'b0;
        end
        marked_q[ebr_core_kill_o.tag.index] <= ebr_core_kill_o.early;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ebr_core_kill_o.valid && ebr_core_kill_o.early) begin
      marked_taken_q[ebr_core_kill_o.tag.index]  <= ebr_fetch_redirect_o.taken;
      marked_target_q[ebr_core_kill_o.tag.index] <= ebr_fetch_redirect_o.pc;
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  logic [EVENT_CLASSES-1:0] class_accepted;
  logic [EVENT_CLASSES-1:0] class_filtered;
  logic                     null_over_limit;
  logic                     tlb_under_threshold;
  logic                     accepted_event;
  logic                     false_alarm;

  always_comb begin
    class_accepted      = '0;
    class_filtered      = '0;
    null_over_limit     = 1'b0;
    tlb_under_threshold = 1'b0;
    false_alarm         = 1'b0;
    for (int port = 0; port < EVENT_PORTS; port++) begin
      event_t event_port;
      logic   inside_limit;
      logic   enabled;
      event_port   = core_ebr_event_i[port];
      enabled      = csr_config_q.class_enable[event_port.event_class];
      inside_limit = 1'b1;
      if (event_port.event_class == EVENT_NULL_PAGE) begin
        inside_limit = event_port.address < csr_config_q.null_page_limit;
      end
      if (event_port.event_class == EVENT_TLB_MISSES) begin
        inside_limit = event_port.tlb_misses >= csr_config_q.tlb_threshold;
      end
      if (event_port.valid && event_port.event_class != EVENT_MISPREDICT_NESTED) begin
        if (enabled && inside_limit) begin
          class_accepted[event_port.event_class] = 1'b1;
          if (!flush && (!boq_oldest_unresolved_q.valid || !rob_before(
              boq_oldest_unresolved_q.rob, event_port.rob
            ))) begin
            false_alarm = 1'b1;
          end
        end else begin
          class_filtered[event_port.event_class] = 1'b1;
        end
        if (enabled && !inside_limit && event_port.event_class == EVENT_NULL_PAGE) begin
          null_over_limit = 1'b1;
        end
        if (enabled && !inside_limit && event_port.event_class == EVENT_TLB_MISSES) begin
          tlb_under_threshold = 1'b1;
        end
      end
    end
    if (nested_event_valid) begin
      class_accepted[EVENT_MISPREDICT_NESTED] = csr_config_q.class_enable[EVENT_MISPREDICT_NESTED];
      class_filtered[EVENT_MISPREDICT_NESTED] = !csr_config_q.class_enable[EVENT_MISPREDICT_NESTED];
    end
  end

  assign accepted_event = |class_accepted;

  // ==========================================================================
  // Return-stack underflow on the wrong path
  // ==========================================================================
  logic ras_open_q;
  rob_t ras_rob_q;
  logic ras_event;
  logic ras_repaired;

  always_comb begin
    ras_event = 1'b0;
    for (int port = 0; port < EVENT_PORTS; port++) begin
      if (core_ebr_event_i[port].valid
          && core_ebr_event_i[port].event_class == EVENT_RAS_UNDERFLOW
          && csr_config_q.class_enable[EVENT_RAS_UNDERFLOW]) begin
        ras_event = 1'b1;
      end
    end
  end

  assign ras_repaired = ras_open_q & ebr_core_kill_o.valid & ebr_fetch_redirect_o.valid
                      & rob_before(
    ebr_core_kill_o.rob, ras_rob_q
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ras_open_q <= 1'b0;
      ras_rob_q  <= '0;
    end else if (flush || ras_repaired) begin
      ras_open_q <= 1'b0;
    end else if (ras_event && !ras_open_q) begin
      ras_open_q <= 1'b1;
      for (int port = EVENT_PORTS - 1; port >= 0; port--) begin
        if (core_ebr_event_i[port].valid
            && core_ebr_event_i[port].event_class == EVENT_RAS_UNDERFLOW) begin
          ras_rob_q <= core_ebr_event_i[port].rob;
        end
      end
    end else if (ras_open_q && rob_before(ras_rob_q, walker_early_rob_head_q)) begin
      ras_open_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Predicted targets
  // ==========================================================================
  logic prediction_e2;

  assign prediction_e2 = lookup_valid_e2 & lookup_enable_e2 & lookup_entry_e2.valid
                       & (lookup_entry_e2.confidence >= 2) & target_in_window_e2 & ~flush;

  // ==========================================================================
  // Checkpoints, tags and records
  // ==========================================================================
  int unsigned       free_checkpoints;
  logic              low_confidence_branch;
  logic              tags_straddle;
  logic              records_full;
  logic        [1:0] tag_wrap_end;
  logic        [1:0] rob_wrap_end;

  always_comb begin
    free_checkpoints = 0;
    for (int id = 0; id < CHECKPOINTS; id++) free_checkpoints += int'(!checkpoint_valid[id]);
  end

  always_comb begin
    low_confidence_branch = 1'b0;
    tag_wrap_end          = '0;
    rob_wrap_end          = '0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      if (rename_group_a.slot[slot].valid) begin
        if (rename_group_a.slot[slot].branch) begin
          low_confidence_branch |= rename_group_a.slot[slot].info.low_confidence;
          if (int'(boq_slot_tag_a[slot].index) == TAGS - 1) begin
            tag_wrap_end[boq_slot_tag_a[slot].wrap] = 1'b1;
          end
        end
        if (int'(rename_group_a.slot[slot].rob.index) == ROB_ENTRIES - 1) begin
          rob_wrap_end[rename_group_a.slot[slot].rob.wrap] = 1'b1;
        end
      end
    end
  end

  assign tags_straddle = (boq_head_q.wrap != boq_tail_q.wrap) && (boq_tail_q.index != '0);

  always_comb begin
    records_full = 1'b1;
    for (int record = 0; record < EVENT_RECORDS; record++) begin
      if (record_state[record] == RECORD_FREE) records_full = 1'b0;
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================
  default clocking cover_clock @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // recovery meetings
  c_older_mispredict_during_walk :
  cover property (older_kill_in_walk);
  c_older_mispredict_with_early :
  cover property (early_meets_older);
  c_early_undone :
  cover property (early_undone);
  c_early_confirmed :
  cover property (early_confirmed);

  // events that must not recover
  c_false_alarm :
  cover property (false_alarm);
  c_target_not_branch :
  cover property (prediction_e2 & ~walker_early_entry_e2.branch);
  c_target_resolved :
  cover property (prediction_e2 & walker_early_entry_e2.branch
                                                   & boq_live_q[walker_early_entry_e2.tag.index]
                                                   & (boq_early_state_e2 == STATE_RESOLVED));

  // checkpoints and return stack
  c_checkpoints_exhausted_wrap :
  cover property (low_confidence_branch & tags_straddle & (free_checkpoints <= CHECKPOINT_RESERVE));
  c_ras_underflow_repaired :
  cover property (ras_repaired);

  // event classes, accepted and filtered
  c_null_page_accepted :
  cover property (class_accepted[0]);
  c_null_page_filtered :
  cover property (class_filtered[0]);
  c_read_only_store_accepted :
  cover property (class_accepted[1]);
  c_read_only_store_filtered :
  cover property (class_filtered[1]);
  c_out_of_range_accepted :
  cover property (class_accepted[2]);
  c_out_of_range_filtered :
  cover property (class_filtered[2]);
  c_tlb_misses_accepted :
  cover property (class_accepted[3]);
  c_tlb_misses_filtered :
  cover property (class_filtered[3]);
  c_nested_accepted :
  cover property (class_accepted[4]);
  c_nested_filtered :
  cover property (class_filtered[4]);
  c_ras_underflow_accepted :
  cover property (class_accepted[5]);
  c_ras_underflow_filtered :
  cover property (class_filtered[5]);
  c_misaligned_fetch_accepted :
  cover property (class_accepted[6]);
  c_misaligned_fetch_filtered :
  cover property (class_filtered[6]);
  c_divide_by_zero_accepted :
  cover property (class_accepted[7]);
  c_divide_by_zero_filtered :
  cover property (class_filtered[7]);
  c_null_page_over_limit :
  cover property (null_over_limit);
  c_tlb_under_threshold :
  cover property (tlb_under_threshold);

  // mispredicts in one cycle, up to the build's port count
  c_mispredicts_1 :
  cover property (mispredict_count_r1 == 1);
  c_mispredicts_2 :
  cover property (mispredict_count_r1 == 2);
  if (PORTS >= 3) begin : g_three_ports
    c_mispredicts_3 :
    cover property (mispredict_count_r1 == 3);
  end
  if (PORTS >= 4) begin : g_four_ports
    c_mispredicts_4 :
    cover property (mispredict_count_r1 == 4);
  end

  // flush in each stage
  c_flush_in_r1 :
  cover property (flush & |mispredict_r1);
  c_flush_in_r2 :
  cover property (flush & |mispredict_r2);
  c_flush_in_walk :
  cover property (flush & (walk_state != WALK_IDLE));
  c_flush_in_e1 :
  cover property (flush & accepted_event);
  c_flush_in_e2 :
  cover property (flush & lookup_valid_e2);
  c_flush_in_early_r2 :
  cover property (flush & early_resolve_candidate_q.valid);

  // walk length classes of 1-8, 9-16, 17-32 and 33-64 entries
  c_walk_1_to_8 :
  cover property (walk_done && walk_in(1, 8));
  c_walk_9_to_16 :
  cover property (walk_done && walk_in(9, 16));
  c_walk_17_to_32 :
  cover property (walk_done && walk_in(17, 32));
  c_walk_33_to_64 :
  cover property (walk_done && walk_in(33, 64));

  // wraparound and full pools
  c_tag_wrap_0 :
  cover property (tag_wrap_end[0]);
  c_tag_wrap_1 :
  cover property (tag_wrap_end[1]);
  c_rob_wrap_0 :
  cover property (rob_wrap_end[0]);
  c_rob_wrap_1 :
  cover property (rob_wrap_end[1]);
  c_records_full :
  cover property (records_full);
  c_records_full_lookup :
  cover property (records_full & lookup_valid_e2);

endmodule : ebr_cover_points

bind ebr_top ebr_cover_points u_cover_points (
  .clk_i                     (clk_i),
  .rst_ni                    (rst_sync_n),
  .rename_group_a            (rename_group_a),
  .boq_slot_tag_a            (boq_slot_tag_a),
  .ebr_rename_restore_o      (ebr_rename_restore_o),
  .rob_ebr_commit_i          (rob_ebr_commit_i),
  .execute_ebr_result_i      (execute_ebr_result_i),
  .ebr_core_kill_o           (ebr_core_kill_o),
  .ebr_fetch_redirect_o      (ebr_fetch_redirect_o),
  .core_ebr_event_i          (core_ebr_event_i),
  .csr_config_q              (csr_config_q),
  .boq_head_q                (boq_head_q),
  .boq_tail_q                (boq_tail_q),
  .boq_live_q                (boq_live_q),
  .boq_resolve_record_r1     (boq_resolve_record_r1),
  .boq_resolve_state_r1      (boq_resolve_state_r1),
  .boq_oldest_unresolved_q   (boq_oldest_unresolved_q),
  .walker_early_rob_head_q   (walker_early_rob_head_q),
  .early_resolve_candidate_q (early_resolve_candidate_q),
  .boq_resolve_early_state_r2(boq_resolve_early_state_r2),
  .walker_early_entry_e2     (walker_early_entry_e2),
  .boq_early_state_e2        (boq_early_state_e2),
  .walk_state                (u_walker.state_q),
  .checkpoint_valid          (u_checkpoint_store.checkpoint_valid_q),
  .record_state              (u_early_recovery.record_state_q),
  .lookup_valid_e2           (u_early_recovery.lookup_valid_e2_q),
  .lookup_enable_e2          (u_early_recovery.lookup_e2_q.enable),
  .lookup_entry_e2           (u_early_recovery.entry_e2),
  .target_in_window_e2       (u_early_recovery.in_window_e2),
  .nested_event_valid        (u_event_collector.nested_event_q.valid)
);
