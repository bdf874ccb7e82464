// ============================================================================
// ebr_resolve.sv : resolution intake, oldest mispredict select and kill
// ============================================================================

module ebr_resolve
  import ebr_config_pkg::*;
  import ebr_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Resolution ports
  input resolution_t [PORTS-1:0] execute_resolve_result_r1,

  // Branch order queue
  output tag_t           [PORTS-1:0] resolve_boq_tag_r1,
  input  branch_record_t [PORTS-1:0] boq_resolve_record_r1,
  input  branch_state_e  [PORTS-1:0] boq_resolve_state_r1,
  output logic           [PORTS-1:0] resolve_boq_resolved_r1,
  input  tag_mask_t                  boq_live_q,
  input  tag_t                       boq_head_q,
  output tag_t                       resolve_boq_winner_r2,

  // Early recovery
  input  early_candidate_t               early_resolve_candidate_q,
  output tag_t                           resolve_boq_early_tag_r2,
  input  branch_record_t                 boq_resolve_early_record_r2,
  input  branch_state_e                  boq_resolve_early_state_r2,
  output marked_resolution_t [PORTS-1:0] resolve_early_marked_r1,

  // Commit
  input logic rob_flush,

  // Recovery and kill
  output recovery_t resolve_recovery_r2,
  output kill_t     resolve_kill_q,

  // Leaves for the early restore read and redirect, the early candidate last
  output logic   [PORTS:0] resolve_winner_onehot_r2,
  output logic             resolve_checkpoint_read_r2,
  output cover_t [PORTS:0] resolve_checkpoint_covering_r2,
  output pc_t    [PORTS:0] resolve_frontend_pc_r2,
  output logic   [PORTS:0] resolve_frontend_compressed_r2,

  // Statistics, registered once
  output logic                     resolve_csr_mispredict_q,
  output logic                     resolve_csr_early_q,
  output logic [EVENT_COUNT_W-1:0] resolve_csr_confirmed_q,
  output logic                     resolve_csr_undone_q
);

  // ==========================================================================
  // Types and leaves
  // ==========================================================================
  // The select has one leaf per port and the early candidate after them.
  localparam int unsigned LEAVES = PORTS + 1;
  localparam int unsigned EARLY_LEAF = PORTS;

  typedef struct packed {
    tag_t   tag;
    rob_t   rob;
    cover_t covering;
    logic   taken;
    pc_t    target;
    pc_t    pc;
    logic   compressed;
    logic   marked;
  } candidate_t;

  // ==========================================================================
  // R1: intake and mispredict check
  // ==========================================================================
  logic [2**TAG_INDEX_W-1:0] live_padded;
  logic [         PORTS-1:0] intake_r1;
  logic [         PORTS-1:0] mispredict_r1;
  logic [         PORTS-1:0] candidate_load_r1;

  // Indices past the last tag read as not live
  assign live_padded = (2 ** TAG_INDEX_W)'(boq_live_q);

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      resolve_boq_tag_r1[port] = execute_resolve_result_r1[port].tag;
    end
  end

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      intake_r1[port] = execute_resolve_result_r1[port].valid
                      & live_padded[execute_resolve_result_r1[port].tag.index]
                      & ((boq_resolve_state_r1[port] == STATE_UNRESOLVED)
                      |  (boq_resolve_state_r1[port] == STATE_MARKED))
                      & ~rob_flush;

      mispredict_r1[port] = (execute_resolve_result_r1[port].taken
                             != boq_resolve_record_r1[port].current_taken)
                          | (execute_resolve_result_r1[port].taken
                             & boq_resolve_record_r1[port].current_taken
                             & (execute_resolve_result_r1[port].target
                                != boq_resolve_record_r1[port].current_target));

      candidate_load_r1[port] = intake_r1[port] & mispredict_r1[port];
    end
  end

  assign resolve_boq_resolved_r1 = intake_r1;

  // Results of marked branches, checked against the new path
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      resolve_early_marked_r1[port].valid   = intake_r1[port]
                                            & (boq_resolve_state_r1[port] == STATE_MARKED);
      resolve_early_marked_r1[port].record = boq_resolve_record_r1[port].record;
      resolve_early_marked_r1[port].tag = execute_resolve_result_r1[port].tag;
      resolve_early_marked_r1[port].correct = ~mispredict_r1[port];
      resolve_early_marked_r1[port].kind = boq_resolve_record_r1[port].kind;
      resolve_early_marked_r1[port].target = execute_resolve_result_r1[port].target;
    end
  end

  // ==========================================================================
  // R2 candidate registers
  // ==========================================================================
  logic       [PORTS-1:0] candidate_valid_q;
  candidate_t [PORTS-1:0] candidate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_valid_q <= '0;
    end else begin
      candidate_valid_q <= candidate_load_r1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < PORTS; port++) begin
      if (candidate_load_r1[port]) begin
        candidate_q[port].tag        <= execute_resolve_result_r1[port].tag;
        candidate_q[port].rob        <= boq_resolve_record_r1[port].rob;
        candidate_q[port].covering   <= boq_resolve_record_r1[port].covering;
        candidate_q[port].taken      <= execute_resolve_result_r1[port].taken;
        candidate_q[port].target     <= execute_resolve_result_r1[port].target;
        candidate_q[port].pc         <= boq_resolve_record_r1[port].pc;
        candidate_q[port].compressed <= boq_resolve_record_r1[port].compressed;
        candidate_q[port].marked     <= boq_resolve_state_r1[port] == STATE_MARKED;
      end
    end
  end

  // ==========================================================================
  // R2: port leaves
  // ==========================================================================
  logic [PORTS-1:0] eligible_r2;

  // There is no separate filter against the recovery in progress. Its R2
  // edge squashed every younger tag and rename stays blocked until its
  // restore, so the live check drops those. A mispredict on the recovery's
  // own branch stays live and is kept.
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      eligible_r2[port] = candidate_valid_q[port] & live_padded[candidate_q[port].tag.index];
    end
  end

  // ==========================================================================
  // R2: early leaf
  // ==========================================================================
  logic       early_result_r2;
  logic       early_evidence_squashed_r2;
  logic       early_kept_r2;
  candidate_t early_leaf_r2;

  assign resolve_boq_early_tag_r2 = early_resolve_candidate_q.tag;

  // A result for the target in this cycle wins over the candidate, and a
  // kept older port mispredict squashes the event that raised it.
  always_comb begin
    early_result_r2            = 1'b0;
    early_evidence_squashed_r2 = 1'b0;
    for (int port = 0; port < PORTS; port++) begin
      early_result_r2 |= execute_resolve_result_r1[port].valid
                       & (execute_resolve_result_r1[port].tag == early_resolve_candidate_q.tag);
      early_evidence_squashed_r2 |= eligible_r2[port] & rob_older(
        candidate_q[port].rob, early_resolve_candidate_q.event_rob
      );
    end
  end

  assign early_kept_r2 = early_resolve_candidate_q.valid
                       & live_padded[early_resolve_candidate_q.tag.index]
                       & (boq_resolve_early_state_r2 == STATE_UNRESOLVED)
                       & ~early_result_r2
                       & ~early_evidence_squashed_r2;

  always_comb begin
    early_leaf_r2.tag        = early_resolve_candidate_q.tag;
    early_leaf_r2.rob        = boq_resolve_early_record_r2.rob;
    early_leaf_r2.covering   = boq_resolve_early_record_r2.covering;
    early_leaf_r2.taken      = early_resolve_candidate_q.taken;
    early_leaf_r2.target     = early_resolve_candidate_q.target;
    early_leaf_r2.pc         = boq_resolve_early_record_r2.pc;
    early_leaf_r2.compressed = boq_resolve_early_record_r2.compressed;
    early_leaf_r2.marked     = 1'b0;
  end

  // Leaves of the select
  candidate_t [LEAVES-1:0] leaf_r2;
  logic       [LEAVES-1:0] leaf_eligible_r2;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      leaf_r2[port]          = candidate_q[port];
      leaf_eligible_r2[port] = eligible_r2[port];
    end
    leaf_r2[EARLY_LEAF]          = early_leaf_r2;
    leaf_eligible_r2[EARLY_LEAF] = early_kept_r2;
  end

  // ==========================================================================
  // R2: oldest select
  // ==========================================================================
  // Every pair of leaves is compared straight from the registers, in
  // parallel with the live checks, so the one-hot winner is two gates behind
  // eligibility. Of two equal tags the lower leaf wins, which puts a port
  // result ahead of the early candidate.
  logic [LEAVES-1:0][LEAVES-1:0] beats_r2;
  logic [LEAVES-1:0]             winner_onehot_r2;

  always_comb begin
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      for (int other = 0; other < LEAVES; other++) begin
        if (other < leaf) begin
          beats_r2[leaf][other] = tag_older(leaf_r2[leaf].tag, leaf_r2[other].tag);
        end else if (other > leaf) begin
          beats_r2[leaf][other] = ~tag_older(leaf_r2[other].tag, leaf_r2[leaf].tag);
        end else begin
          beats_r2[leaf][other] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      winner_onehot_r2[leaf] = leaf_eligible_r2[leaf];
      for (int other = 0; other < LEAVES; other++) begin
        winner_onehot_r2[leaf] &= ~leaf_eligible_r2[other] | beats_r2[leaf][other];
      end
    end
  end

  // ==========================================================================
  // R2: winner payload
  // ==========================================================================
  candidate_t winner_r2;
  logic       winner_valid_r2;
  logic       winner_early_r2;
  tag_t       winner_tag_r2;

  always_comb begin
    winner_r2 = '0;
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      winner_r2 |= leaf_r2[leaf] & {$bits(candidate_t) {winner_onehot_r2[leaf]}};
    end
  end

  assign winner_valid_r2       = |leaf_eligible_r2;
  assign winner_early_r2       = winner_onehot_r2[EARLY_LEAF];
  assign winner_tag_r2         = winner_r2.tag;
  assign resolve_boq_winner_r2 = winner_tag_r2;

  // ==========================================================================
  // R2: squash mask
  // ==========================================================================
  tag_mask_t              squash_mask_r2;
  tag_mask_t [LEAVES-1:0] leaf_squash_mask_r2;

  // Every index outside the circular range from the head to the winner is
  // squashed, including free indices that rename may fill in this cycle.
  // Each leaf forms its mask from its own registered tag beside the select,
  // so only the one-hot pick follows the select.
  function automatic tag_mask_t squash_outside(input logic [TAG_INDEX_W-1:0] winner,
                                               input logic [TAG_INDEX_W-1:0] head);
    logic range_split;
    logic from_head;
    logic to_winner;
    range_split = winner < head;
    for (int index = 0; index < TAGS; index++) begin
      from_head             = TAG_INDEX_W'(index) >= head;
      to_winner             = TAG_INDEX_W'(index) <= winner;
      squash_outside[index] = range_split ? ~(from_head | to_winner) : ~(from_head & to_winner);
    end
  endfunction

  always_comb begin
    squash_mask_r2 = '0;
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      leaf_squash_mask_r2[leaf] = squash_outside(leaf_r2[leaf].tag.index, boq_head_q.index);
      squash_mask_r2 |= leaf_squash_mask_r2[leaf] & {TAGS{winner_onehot_r2[leaf]}};
    end
  end

  // ==========================================================================
  // R2: recovery
  // ==========================================================================
  always_comb begin
    resolve_recovery_r2.valid       = winner_valid_r2 & ~rob_flush;
    resolve_recovery_r2.tag         = winner_tag_r2;
    resolve_recovery_r2.rob         = winner_r2.rob;
    resolve_recovery_r2.covering    = winner_r2.covering;
    resolve_recovery_r2.squash_mask = squash_mask_r2;
    resolve_recovery_r2.taken       = winner_r2.taken;
    resolve_recovery_r2.target      = winner_r2.target;
    resolve_recovery_r2.early       = winner_early_r2;
    resolve_recovery_r2.record      = early_resolve_candidate_q.record;
  end

  // ==========================================================================
  // R2: leaves for other units
  // ==========================================================================
  // The checkpoint RAM is read in every cycle with a candidate, before the
  // winner is known, and the address is picked by the one-hot winner. The
  // redirect adds each leaf's instruction length alongside the select.
  assign resolve_winner_onehot_r2   = winner_onehot_r2;
  assign resolve_checkpoint_read_r2 = (|candidate_valid_q) | early_resolve_candidate_q.valid;

  always_comb begin
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      resolve_checkpoint_covering_r2[leaf] = leaf_r2[leaf].covering;
      resolve_frontend_pc_r2[leaf]         = leaf_r2[leaf].pc;
      resolve_frontend_compressed_r2[leaf] = leaf_r2[leaf].compressed;
    end
  end

  // ==========================================================================
  // Kill register
  // ==========================================================================
  // The payload is reset as well as the valid bit, so every kill output is
  // known from the first cycle after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resolve_kill_q <= '0;
    end else begin
      resolve_kill_q.valid <= resolve_recovery_r2.valid;
      if (resolve_recovery_r2.valid) begin
        resolve_kill_q.tag         <= winner_tag_r2;
        resolve_kill_q.rob         <= winner_r2.rob;
        resolve_kill_q.squash_mask <= squash_mask_r2;
        resolve_kill_q.early       <= winner_early_r2;
      end
    end
  end

  // ==========================================================================
  // Statistics
  // ==========================================================================
  logic                     undone_r2;
  logic [EVENT_COUNT_W-1:0] confirmed_r1;

  // A marked branch is undone when its own mispredict wins R2
  always_comb begin
    undone_r2 = 1'b0;
    for (int port = 0; port < PORTS; port++) begin
      undone_r2 |= winner_onehot_r2[port] & candidate_q[port].marked;
    end
  end

  // A marked result on its new path is confirmed unless the winner of the
  // same cycle squashes it. A live tag is squashed exactly when it is younger
  // than the winner, so one tag compare per port replaces a read of the
  // squash mask.
  always_comb begin
    logic confirmed;
    confirmed_r1 = '0;
    for (int port = 0; port < PORTS; port++) begin
      confirmed    = resolve_early_marked_r1[port].valid
                   & resolve_early_marked_r1[port].correct
                   & ~(winner_valid_r2
                     & tag_older(winner_tag_r2, execute_resolve_result_r1[port].tag));
      confirmed_r1 = confirmed_r1 + EVENT_COUNT_W'(confirmed);
    end
  end

  // Registered once, so every counter runs one cycle behind its stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resolve_csr_mispredict_q <= 1'b0;
      resolve_csr_early_q      <= 1'b0;
      resolve_csr_confirmed_q  <= '0;
      resolve_csr_undone_q     <= 1'b0;
    end else begin
      resolve_csr_mispredict_q <= resolve_recovery_r2.valid & ~winner_early_r2;
      resolve_csr_early_q      <= resolve_recovery_r2.valid & winner_early_r2;
      resolve_csr_confirmed_q  <= confirmed_r1;
      resolve_csr_undone_q     <= resolve_recovery_r2.valid & undone_r2;
    end
  end

endmodule : ebr_resolve
