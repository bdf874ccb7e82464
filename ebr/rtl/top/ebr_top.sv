// ============================================================================
// ebr_top.sv : branch resolution and recovery unit, top level
// ============================================================================

module ebr_top
  import ebr_config_pkg::*;
  import ebr_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Rename
  input  rename_group_t  rename_ebr_group_i,
  output rename_status_t ebr_rename_status_o,
  output restore_t       ebr_rename_restore_o,

  // Commit
  input commit_t rob_ebr_commit_i,

  // Resolution
  input resolution_t [PORTS-1:0] execute_ebr_result_i,

  // Kill and redirect
  output kill_t     ebr_core_kill_o,
  output redirect_t ebr_fetch_redirect_o,

  // Wrong-path events
  input event_t [EVENT_PORTS-1:0] core_ebr_event_i,

  // Register port
  input  csr_request_t  csr_ebr_request_i,
  output logic          ebr_csr_ready_o,
  output csr_response_t ebr_csr_response_o
);

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic rst_sync_n;

  ebr_reset_sync u_reset_sync (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .rst_sync_no(rst_sync_n)
  );

  // ==========================================================================
  // Internal nets
  // ==========================================================================
  rename_group_t                          rename_group_a;
  logic                                   rob_flush;

  tag_t               [        WIDTH-1:0] boq_slot_tag_a;
  cover_t             [        WIDTH-1:0] checkpoint_boq_cover_a;
  logic               [  TAG_COUNT_W-1:0] boq_free_tags_q;
  tag_t                                   boq_tail_q;
  tag_t                                   boq_head_q;
  tag_mask_t                              boq_live_q;

  tag_t               [        PORTS-1:0] resolve_boq_tag_r1;
  branch_record_t     [        PORTS-1:0] boq_resolve_record_r1;
  branch_state_e      [        PORTS-1:0] boq_resolve_state_r1;
  logic               [        PORTS-1:0] resolve_boq_resolved_r1;
  tag_t                                   resolve_boq_winner_r2;
  branch_record_t                         boq_resolve_record_r2;
  recovery_t                              resolve_recovery_r2;
  kill_t                                  resolve_kill_q;
  logic               [          PORTS:0] resolve_winner_onehot_r2;
  logic                                   resolve_checkpoint_read_r2;
  cover_t             [          PORTS:0] resolve_checkpoint_covering_r2;
  pc_t                [          PORTS:0] resolve_frontend_pc_r2;
  logic               [          PORTS:0] resolve_frontend_compressed_r2;
  logic                                   resolve_csr_mispredict_q;
  logic                                   resolve_csr_early_q;
  logic               [EVENT_COUNT_W-1:0] resolve_csr_confirmed_q;
  logic                                   resolve_csr_undone_q;

  logic                                   checkpoint_walker_hit_k;
  checkpoint_t                            checkpoint_walker_data_k;

  logic               [ SLOT_COUNT_W-1:0] walker_boq_commit_branches;
  restore_t                               walker_restore_q;
  logic                                   walker_block_q;

  redirect_t                              frontend_redirect_q;

  collector_config_t                      csr_config_q;
  branch_position_t                       boq_oldest_unresolved_q;
  accepted_event_t                        collector_early_event_e1;
  logic                                   collector_csr_false_alarm_q;
  logic               [EVENT_COUNT_W-1:0] collector_csr_dropped_q;

  rob_t                                   walker_early_rob_head_q;
  rob_t                                   early_walker_rob_e2;
  log_entry_t                             walker_early_entry_e2;
  tag_t                                   early_boq_tag_e2;
  branch_record_t                         boq_early_record_e2;
  branch_state_e                          boq_early_state_e2;
  tag_t                                   resolve_boq_early_tag_r2;
  branch_record_t                         boq_resolve_early_record_r2;
  branch_state_e                          boq_resolve_early_state_r2;
  marked_resolution_t [        PORTS-1:0] resolve_early_marked_r1;
  early_candidate_t                       early_resolve_candidate_q;
  logic                                   early_csr_no_record_q;

  logic                                   walker_csr_restore_q;
  logic                                   walker_csr_walk_q;
  logic                                   csr_ready_q;
  csr_response_t                          csr_response_q;
  statistics_t                            unit_csr_statistics;

  // ==========================================================================
  // Intake gating
  // ==========================================================================
  // A group sent against the credit rules is refused here as well as flagged
  // by the checker, so a misbehaving rename cannot corrupt the queue.
  always_comb begin
    rename_group_a = rename_ebr_group_i;
    for (int slot = 0; slot < WIDTH; slot++) begin
      rename_group_a.slot[slot].valid = rename_ebr_group_i.slot[slot].valid & ~walker_block_q;
    end
  end

  assign rob_flush = rob_ebr_commit_i.flush;

  // ==========================================================================
  // Branch order queue
  // ==========================================================================
  ebr_boq u_boq (
    .clk_i                      (clk_i),
    .rst_ni                     (rst_sync_n),
    .rename_boq_group_a         (rename_group_a),
    .checkpoint_boq_cover_a     (checkpoint_boq_cover_a),
    .boq_slot_tag_a             (boq_slot_tag_a),
    .boq_free_tags_q            (boq_free_tags_q),
    .boq_tail_q                 (boq_tail_q),
    .boq_head_q                 (boq_head_q),
    .boq_live_q                 (boq_live_q),
    .resolve_boq_tag_r1         (resolve_boq_tag_r1),
    .boq_resolve_record_r1      (boq_resolve_record_r1),
    .boq_resolve_state_r1       (boq_resolve_state_r1),
    .resolve_boq_resolved_r1    (resolve_boq_resolved_r1),
    .resolve_boq_winner_r2      (resolve_boq_winner_r2),
    .boq_resolve_record_r2      (boq_resolve_record_r2),
    .early_boq_tag_e2           (early_boq_tag_e2),
    .boq_early_record_e2        (boq_early_record_e2),
    .boq_early_state_e2         (boq_early_state_e2),
    .resolve_boq_early_tag_r2   (resolve_boq_early_tag_r2),
    .boq_resolve_early_record_r2(boq_resolve_early_record_r2),
    .boq_resolve_early_state_r2 (boq_resolve_early_state_r2),
    .boq_oldest_unresolved_q    (boq_oldest_unresolved_q),
    .resolve_recovery_r2        (resolve_recovery_r2),
    .walker_boq_commit_branches (walker_boq_commit_branches),
    .rob_flush                  (rob_flush)
  );

  // ==========================================================================
  // Checkpoint store
  // ==========================================================================
  ebr_checkpoint_store u_checkpoint_store (
    .clk_i                         (clk_i),
    .rst_ni                        (rst_sync_n),
    .rename_checkpoint_group_a     (rename_group_a),
    .boq_slot_tag_a                (boq_slot_tag_a),
    .checkpoint_boq_cover_a        (checkpoint_boq_cover_a),
    .boq_live_q                    (boq_live_q),
    .resolve_recovery_r2           (resolve_recovery_r2),
    .resolve_winner_onehot_r2      (resolve_winner_onehot_r2),
    .resolve_checkpoint_read_r2    (resolve_checkpoint_read_r2),
    .resolve_checkpoint_covering_r2(resolve_checkpoint_covering_r2),
    .rob_flush                     (rob_flush),
    .walker_restore_q              (walker_restore_q),
    .checkpoint_walker_hit_k       (checkpoint_walker_hit_k),
    .checkpoint_walker_data_k      (checkpoint_walker_data_k)
  );

  // ==========================================================================
  // Rename log and restore engine
  // ==========================================================================
  ebr_walker u_walker (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_sync_n),
    .rename_walker_group_a     (rename_group_a),
    .boq_slot_tag_a            (boq_slot_tag_a),
    .rob_walker_commit         (rob_ebr_commit_i),
    .walker_boq_commit_branches(walker_boq_commit_branches),
    .boq_head_q                (boq_head_q),
    .resolve_recovery_r2       (resolve_recovery_r2),
    .checkpoint_walker_hit_k   (checkpoint_walker_hit_k),
    .checkpoint_walker_data_k  (checkpoint_walker_data_k),
    .early_walker_rob_e2       (early_walker_rob_e2),
    .walker_early_entry_e2     (walker_early_entry_e2),
    .walker_early_rob_head_q   (walker_early_rob_head_q),
    .walker_restore_q          (walker_restore_q),
    .walker_block_q            (walker_block_q),
    .walker_csr_restore_q      (walker_csr_restore_q),
    .walker_csr_walk_q         (walker_csr_walk_q)
  );

  // ==========================================================================
  // Resolution arbiter
  // ==========================================================================
  ebr_resolve u_resolve (
    .clk_i                         (clk_i),
    .rst_ni                        (rst_sync_n),
    .execute_resolve_result_r1     (execute_ebr_result_i),
    .resolve_boq_tag_r1            (resolve_boq_tag_r1),
    .boq_resolve_record_r1         (boq_resolve_record_r1),
    .boq_resolve_state_r1          (boq_resolve_state_r1),
    .resolve_boq_resolved_r1       (resolve_boq_resolved_r1),
    .boq_live_q                    (boq_live_q),
    .boq_head_q                    (boq_head_q),
    .resolve_boq_winner_r2         (resolve_boq_winner_r2),
    .early_resolve_candidate_q     (early_resolve_candidate_q),
    .resolve_boq_early_tag_r2      (resolve_boq_early_tag_r2),
    .boq_resolve_early_record_r2   (boq_resolve_early_record_r2),
    .boq_resolve_early_state_r2    (boq_resolve_early_state_r2),
    .resolve_early_marked_r1       (resolve_early_marked_r1),
    .rob_flush                     (rob_flush),
    .resolve_recovery_r2           (resolve_recovery_r2),
    .resolve_kill_q                (resolve_kill_q),
    .resolve_winner_onehot_r2      (resolve_winner_onehot_r2),
    .resolve_checkpoint_read_r2    (resolve_checkpoint_read_r2),
    .resolve_checkpoint_covering_r2(resolve_checkpoint_covering_r2),
    .resolve_frontend_pc_r2        (resolve_frontend_pc_r2),
    .resolve_frontend_compressed_r2(resolve_frontend_compressed_r2),
    .resolve_csr_mispredict_q      (resolve_csr_mispredict_q),
    .resolve_csr_early_q           (resolve_csr_early_q),
    .resolve_csr_confirmed_q       (resolve_csr_confirmed_q),
    .resolve_csr_undone_q          (resolve_csr_undone_q)
  );

  // ==========================================================================
  // Front-end repair
  // ==========================================================================
  ebr_frontend_repair u_frontend_repair (
    .clk_i                         (clk_i),
    .rst_ni                        (rst_sync_n),
    .resolve_recovery_r2           (resolve_recovery_r2),
    .resolve_winner_onehot_r2      (resolve_winner_onehot_r2),
    .resolve_frontend_pc_r2        (resolve_frontend_pc_r2),
    .resolve_frontend_compressed_r2(resolve_frontend_compressed_r2),
    .boq_resolve_record_r2         (boq_resolve_record_r2),
    .frontend_redirect_q           (frontend_redirect_q)
  );

  // ==========================================================================
  // Wrong-path event collector
  // ==========================================================================
  ebr_event_collector u_event_collector (
    .clk_i                      (clk_i),
    .rst_ni                     (rst_sync_n),
    .core_collector_event_e1    (core_ebr_event_i),
    .csr_collector_config_q     (csr_config_q),
    .boq_oldest_unresolved_q    (boq_oldest_unresolved_q),
    .resolve_recovery_r2        (resolve_recovery_r2),
    .boq_resolve_record_r2      (boq_resolve_record_r2),
    .rob_flush                  (rob_flush),
    .collector_early_event_e1   (collector_early_event_e1),
    .collector_csr_false_alarm_q(collector_csr_false_alarm_q),
    .collector_csr_dropped_q    (collector_csr_dropped_q)
  );

  // ==========================================================================
  // Early-recovery control
  // ==========================================================================
  ebr_early_recovery u_early_recovery (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_sync_n),
    .collector_early_event_e1 (collector_early_event_e1),
    .csr_early_config_q       (csr_config_q),
    .walker_early_rob_head_q  (walker_early_rob_head_q),
    .early_walker_rob_e2      (early_walker_rob_e2),
    .walker_early_entry_e2    (walker_early_entry_e2),
    .early_boq_tag_e2         (early_boq_tag_e2),
    .boq_early_record_e2      (boq_early_record_e2),
    .boq_early_state_e2       (boq_early_state_e2),
    .boq_live_q               (boq_live_q),
    .boq_resolve_record_r2    (boq_resolve_record_r2),
    .resolve_recovery_r2      (resolve_recovery_r2),
    .resolve_early_marked_r1  (resolve_early_marked_r1),
    .rob_flush                (rob_flush),
    .early_resolve_candidate_q(early_resolve_candidate_q),
    .early_csr_no_record_q    (early_csr_no_record_q)
  );

  // ==========================================================================
  // Statistics
  // ==========================================================================
  // The units register their own pulses, and each counter runs one cycle
  // behind its stage.
  always_comb begin
    unit_csr_statistics.mispredict         = resolve_csr_mispredict_q;
    unit_csr_statistics.restore_checkpoint = walker_csr_restore_q;
    unit_csr_statistics.walk               = walker_csr_walk_q;
    unit_csr_statistics.early_recovery     = resolve_csr_early_q;
    unit_csr_statistics.early_confirmed    = resolve_csr_confirmed_q;
    unit_csr_statistics.early_undone       = resolve_csr_undone_q;
    unit_csr_statistics.false_alarm        = collector_csr_false_alarm_q;
    unit_csr_statistics.events_dropped     = collector_csr_dropped_q;
    unit_csr_statistics.record_unavailable = early_csr_no_record_q;
  end

  // ==========================================================================
  // Register block
  // ==========================================================================
  ebr_csr u_csr (
    .clk_i              (clk_i),
    .rst_ni             (rst_sync_n),
    .csr_ebr_request_i  (csr_ebr_request_i),
    .csr_ready_q        (csr_ready_q),
    .csr_response_q     (csr_response_q),
    .csr_config_q       (csr_config_q),
    .unit_csr_statistics(unit_csr_statistics)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================
  // Output flops hold their after-reset values; one gate each forces the
  // in-reset values while the synchronized reset is low.
  assign ebr_rename_status_o.free_tags = boq_free_tags_q & {TAG_COUNT_W{rst_sync_n}};
  assign ebr_rename_status_o.next_tag  = boq_tail_q;
  assign ebr_rename_status_o.block     = walker_block_q | ~rst_sync_n;
  always_comb begin
    ebr_rename_restore_o       = walker_restore_q;
    ebr_rename_restore_o.valid = walker_restore_q.valid & rst_sync_n;
    ebr_core_kill_o            = resolve_kill_q;
    ebr_core_kill_o.valid      = resolve_kill_q.valid & rst_sync_n;
    ebr_fetch_redirect_o       = frontend_redirect_q;
    ebr_fetch_redirect_o.valid = frontend_redirect_q.valid & rst_sync_n;
  end

  assign ebr_csr_ready_o = csr_ready_q & rst_sync_n;
  always_comb begin
    ebr_csr_response_o       = csr_response_q;
    ebr_csr_response_o.valid = csr_response_q.valid & rst_sync_n;
  end

endmodule : ebr_top
