// ============================================================================
// ebr_ram_mutant_miter.sv : early recovery against its read-enable mutant
// ============================================================================

module ebr_ram_mutant_miter
  import ebr_config_pkg::*;
  import ebr_pkg::*;
(
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  accepted_event_t                collector_early_event_e1,
  input  collector_config_t              csr_early_config_q,
  input  rob_t                           walker_early_rob_head_q,
  input  log_entry_t                     walker_early_entry_e2,
  input  branch_record_t                 boq_early_record_e2,
  input  branch_state_e                  boq_early_state_e2,
  input  tag_mask_t                      boq_live_q,
  input  branch_record_t                 boq_resolve_record_r2,
  input  recovery_t                      resolve_recovery_r2,
  input  marked_resolution_t [PORTS-1:0] resolve_early_marked_r1,
  input  logic                           rob_flush
);

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // ==========================================================================
  // Two copies on the same inputs
  // ==========================================================================
  rob_t             original_rob_e2;
  tag_t             original_tag_e2;
  early_candidate_t original_candidate_q;
  logic             original_no_record_q;
  rob_t             mutant_rob_e2;
  tag_t             mutant_tag_e2;
  early_candidate_t mutant_candidate_q;
  logic             mutant_no_record_q;

  ebr_early_recovery u_original (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .collector_early_event_e1 (collector_early_event_e1),
    .csr_early_config_q       (csr_early_config_q),
    .walker_early_rob_head_q  (walker_early_rob_head_q),
    .early_walker_rob_e2      (original_rob_e2),
    .walker_early_entry_e2    (walker_early_entry_e2),
    .early_boq_tag_e2         (original_tag_e2),
    .boq_early_record_e2      (boq_early_record_e2),
    .boq_early_state_e2       (boq_early_state_e2),
    .boq_live_q               (boq_live_q),
    .boq_resolve_record_r2    (boq_resolve_record_r2),
    .resolve_recovery_r2      (resolve_recovery_r2),
    .resolve_early_marked_r1  (resolve_early_marked_r1),
    .rob_flush                (rob_flush),
    .early_resolve_candidate_q(original_candidate_q),
    .early_csr_no_record_q    (original_no_record_q)
  );

  ebr_early_recovery_mutant u_mutant (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .collector_early_event_e1 (collector_early_event_e1),
    .csr_early_config_q       (csr_early_config_q),
    .walker_early_rob_head_q  (walker_early_rob_head_q),
    .early_walker_rob_e2      (mutant_rob_e2),
    .walker_early_entry_e2    (walker_early_entry_e2),
    .early_boq_tag_e2         (mutant_tag_e2),
    .boq_early_record_e2      (boq_early_record_e2),
    .boq_early_state_e2       (boq_early_state_e2),
    .boq_live_q               (boq_live_q),
    .boq_resolve_record_r2    (boq_resolve_record_r2),
    .resolve_recovery_r2      (resolve_recovery_r2),
    .resolve_early_marked_r1  (resolve_early_marked_r1),
    .rob_flush                (rob_flush),
    .early_resolve_candidate_q(mutant_candidate_q),
    .early_csr_no_record_q    (mutant_no_record_q)
  );

  // ==========================================================================
  // State correspondence
  // ==========================================================================
  // Every register matches, except the table read registers, which match
  // after a lookup, the only cycle in which early recovery uses them.
  logic same_state;
  logic same_read;

  always_comb begin
    same_state = (u_original.candidate_valid_q     == u_mutant.candidate_valid_q) &&
                 (u_original.candidate_q           == u_mutant.candidate_q) &&
                 (u_original.distance_valid_q      == u_mutant.distance_valid_q) &&
                 (u_original.target_valid_q        == u_mutant.target_valid_q) &&
                 (u_original.lookup_valid_e2_q     == u_mutant.lookup_valid_e2_q) &&
                 (u_original.lookup_e2_q           == u_mutant.lookup_e2_q) &&
                 (u_original.record_state_q        == u_mutant.record_state_q) &&
                 (u_original.record_q              == u_mutant.record_q) &&
                 (u_original.valid_update_q        == u_mutant.valid_update_q) &&
                 (u_original.valid_update_target_q == u_mutant.valid_update_target_q) &&
                 (u_original.valid_update_index_q  == u_mutant.valid_update_index_q) &&
                 (u_original.early_csr_no_record_q == u_mutant.early_csr_no_record_q);
    for (int entry = 0; entry < DISTANCE_ENTRIES; entry++) begin
      if (u_original.u_distance_table.g_flops.memory_q[entry] !=
          u_mutant.u_distance_table.g_flops.memory_q[entry]) begin
        same_state = 1'b0;
      end
    end
    for (int entry = 0; entry < TARGET_ENTRIES; entry++) begin
      if (u_original.u_target_table.g_flops.memory_q[entry] !=
          u_mutant.u_target_table.g_flops.memory_q[entry]) begin
        same_state = 1'b0;
      end
    end

    same_read = !u_original.lookup_valid_e2_q ||
                ((u_original.distance_read_e2 == u_mutant.distance_read_e2) &&
                 (u_original.target_read_e2        == u_mutant.target_read_e2));
  end

  // ==========================================================================
  // Proof obligations
  // ==========================================================================
  // Registers without reset start from the same values in both copies.
  always_comb begin
    if (!started_q) begin
      assume (same_state && same_read);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (same_state);
      assert (same_read);
      assert (original_rob_e2       == mutant_rob_e2);
      assert (original_tag_e2       == mutant_tag_e2);
      assert (original_candidate_q  == mutant_candidate_q);
      assert (original_no_record_q == mutant_no_record_q);
    end
  end

endmodule : ebr_ram_mutant_miter
