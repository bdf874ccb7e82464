// ============================================================================
// ebr_checkpoint_store.sv : rename checkpoints, policy and restore read
// ============================================================================

module ebr_checkpoint_store
  import ebr_config_pkg::*;
  import ebr_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Rename group
  input  rename_group_t             rename_checkpoint_group_a,
  input  tag_t          [WIDTH-1:0] boq_slot_tag_a,
  output cover_t        [WIDTH-1:0] checkpoint_boq_cover_a,
  input  tag_mask_t                 boq_live_q,

  // Recovery and restore
  input  recovery_t             resolve_recovery_r2,
  input  logic        [PORTS:0] resolve_winner_onehot_r2,
  input  logic                  resolve_checkpoint_read_r2,
  input  cover_t      [PORTS:0] resolve_checkpoint_covering_r2,
  input  logic                  rob_flush,
  input  restore_t              walker_restore_q,
  output logic                  checkpoint_walker_hit_k,
  output checkpoint_t           checkpoint_walker_data_k
);

  // ==========================================================================
  // Types and constants
  // ==========================================================================
  localparam int unsigned CHECKPOINT_BITS = $bits(checkpoint_t);
  localparam int unsigned REPLAY_SUM_W = REPLAY_W + SLOT_COUNT_W;
  localparam logic [REPLAY_W-1:0] REPLAY_SATURATED = REPLAY_W'(REPLAY_MAX + 1);

  typedef struct packed {
    logic                    valid;
    logic [CHECKPOINT_W-1:0] id;
    tag_t                    owner;
  } pointer_t;

  typedef struct packed {
    lreg_t logical;
    preg_t physical;
  } destination_t;

  // ==========================================================================
  // State
  // ==========================================================================
  logic           [    REPLAY_W-1:0]               replay_count_q;
  pointer_t                                        pointer_q;
  logic           [ CHECKPOINTS-1:0]               checkpoint_valid_q;
  tag_t           [ CHECKPOINTS-1:0]               checkpoint_owner_q;
  rename_map_t                                     speculative_map_q;

  logic                                            capture_valid_q;
  logic           [CHECKPOINT_W-1:0]               capture_id_q;
  logic           [      SLOT_W-1:0]               capture_slot_q;
  freelist_head_t                                  capture_freelist_head_q;
  logic           [       WIDTH-1:0]               group_write_q;
  destination_t   [       WIDTH-1:0]               group_destination_q;

  // ==========================================================================
  // Group decode (cycle a)
  // ==========================================================================
  logic           [       WIDTH-1:0]               slot_branch_a;
  logic           [       WIDTH-1:0]               slot_forced_a;
  logic           [       WIDTH-1:0]               slot_low_confidence_a;
  logic           [       WIDTH-1:0][REPLAY_W-1:0] slot_replay_a;
  logic           [SLOT_COUNT_W-1:0]               group_count_a;

  always_comb begin
    group_count_a = '0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      logic [REPLAY_SUM_W-1:0] replay_sum;

      slot_branch_a[slot] = rename_checkpoint_group_a.slot[slot].valid &
                            rename_checkpoint_group_a.slot[slot].branch;
      slot_low_confidence_a[slot] = slot_branch_a[slot] &
                                    rename_checkpoint_group_a.slot[slot].info.low_confidence;

      replay_sum = REPLAY_SUM_W'(replay_count_q) + REPLAY_SUM_W'(slot + 1);
      slot_forced_a[slot] = slot_branch_a[slot] & (replay_sum > REPLAY_SUM_W'(REPLAY_MAX));
      slot_replay_a[slot] = (replay_sum > REPLAY_SUM_W'(REPLAY_MAX + 1)) ? REPLAY_SATURATED
                                                                         : REPLAY_W'(replay_sum);

      group_count_a = group_count_a + SLOT_COUNT_W'(rename_checkpoint_group_a.slot[slot].valid);
    end
  end

  // ==========================================================================
  // Free checkpoints
  // ==========================================================================
  logic [       CHECKPOINTS-1:0] free_mask_a;
  logic [CHECKPOINT_COUNT_W-1:0] free_count_a;
  logic                          free_any_a;
  logic [      CHECKPOINT_W-1:0] free_id_a;

  assign free_mask_a = ~checkpoint_valid_q;

  always_comb begin
    free_count_a = '0;
    free_any_a   = 1'b0;
    free_id_a    = '0;
    for (int id = CHECKPOINTS - 1; id >= 0; id--) begin
      free_count_a = free_count_a + CHECKPOINT_COUNT_W'(free_mask_a[id]);
      if (free_mask_a[id]) begin
        free_any_a = 1'b1;
        free_id_a  = CHECKPOINT_W'(id);
      end
    end
  end

  // ==========================================================================
  // Checkpoint policy
  // ==========================================================================
  logic              forced_any_a;
  logic [SLOT_W-1:0] forced_slot_a;
  logic              low_confidence_any_a;
  logic [SLOT_W-1:0] low_confidence_slot_a;
  logic              reserve_clear_a;
  logic              allocate_a;
  logic [SLOT_W-1:0] chosen_slot_a;
  tag_t              chosen_tag_a;

  // First forced branch and first low-confidence branch
  always_comb begin
    forced_any_a          = 1'b0;
    forced_slot_a         = '0;
    low_confidence_any_a  = 1'b0;
    low_confidence_slot_a = '0;
    for (int slot = WIDTH - 1; slot >= 0; slot--) begin
      if (slot_forced_a[slot]) begin
        forced_any_a  = 1'b1;
        forced_slot_a = SLOT_W'(slot);
      end
      if (slot_low_confidence_a[slot]) begin
        low_confidence_any_a  = 1'b1;
        low_confidence_slot_a = SLOT_W'(slot);
      end
    end
  end

  assign reserve_clear_a = free_count_a > CHECKPOINT_COUNT_W'(CHECKPOINT_RESERVE);
  assign allocate_a      = free_any_a & (forced_any_a | (low_confidence_any_a & reserve_clear_a));
  assign chosen_slot_a   = forced_any_a ? forced_slot_a : low_confidence_slot_a;
  assign chosen_tag_a    = boq_slot_tag_a[chosen_slot_a];

  // Covering checkpoint per slot
  always_comb begin
    for (int slot = 0; slot < WIDTH; slot++) begin
      if (allocate_a && (SLOT_W'(slot) == chosen_slot_a)) begin
        checkpoint_boq_cover_a[slot].valid  = 1'b1;
        checkpoint_boq_cover_a[slot].id     = free_id_a;
        checkpoint_boq_cover_a[slot].owner  = boq_slot_tag_a[slot];
        checkpoint_boq_cover_a[slot].replay = '0;
      end else if (allocate_a && (SLOT_W'(slot) > chosen_slot_a)) begin
        checkpoint_boq_cover_a[slot].valid  = 1'b1;
        checkpoint_boq_cover_a[slot].id     = free_id_a;
        checkpoint_boq_cover_a[slot].owner  = chosen_tag_a;
        checkpoint_boq_cover_a[slot].replay = REPLAY_W'(slot) - REPLAY_W'(chosen_slot_a);
      end else begin
        checkpoint_boq_cover_a[slot].valid  = pointer_q.valid;
        checkpoint_boq_cover_a[slot].id     = pointer_q.id;
        checkpoint_boq_cover_a[slot].owner  = pointer_q.owner;
        checkpoint_boq_cover_a[slot].replay = slot_replay_a[slot];
      end
    end
  end

  // ==========================================================================
  // Replay counter and covering pointer
  // ==========================================================================
  logic     [REPLAY_SUM_W-1:0] group_replay_sum_a;
  logic     [    REPLAY_W-1:0] replay_count_next;
  logic                        replay_count_enable;
  pointer_t                    pointer_next;
  logic                        pointer_enable;

  assign group_replay_sum_a = REPLAY_SUM_W'(replay_count_q) + REPLAY_SUM_W'(group_count_a);

  // Flush, then recovery, then the group of this cycle, which either of
  // the two squashes
  always_comb begin
    if (rob_flush) begin
      replay_count_next = '0;
    end else if (resolve_recovery_r2.valid) begin
      replay_count_next = resolve_recovery_r2.covering.replay;
    end else if (allocate_a) begin
      replay_count_next = REPLAY_W'(group_count_a) - REPLAY_W'(chosen_slot_a) - REPLAY_W'(1);
    end else if (group_replay_sum_a > REPLAY_SUM_W'(REPLAY_MAX + 1)) begin
      replay_count_next = REPLAY_SATURATED;
    end else begin
      replay_count_next = REPLAY_W'(group_replay_sum_a);
    end
  end

  always_comb begin
    if (rob_flush) begin
      pointer_next = '0;
    end else if (resolve_recovery_r2.valid) begin
      pointer_next.valid = resolve_recovery_r2.covering.valid;
      pointer_next.id    = resolve_recovery_r2.covering.id;
      pointer_next.owner = resolve_recovery_r2.covering.owner;
    end else begin
      pointer_next.valid = 1'b1;
      pointer_next.id    = free_id_a;
      pointer_next.owner = chosen_tag_a;
    end
  end

  assign replay_count_enable = rob_flush | resolve_recovery_r2.valid | (group_count_a != '0);
  assign pointer_enable      = rob_flush | resolve_recovery_r2.valid | allocate_a;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_count_q <= '0;
    end else if (replay_count_enable) begin
      replay_count_q <= replay_count_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
    end else if (pointer_enable) begin
      pointer_q <= pointer_next;
    end
  end

  // ==========================================================================
  // Valid bits and owners
  // ==========================================================================
  logic [2**TAG_INDEX_W-1:0] live_padded;
  logic [   CHECKPOINTS-1:0] allocate_mask_a;
  logic [   CHECKPOINTS-1:0] release_mask;
  logic [   CHECKPOINTS-1:0] checkpoint_valid_next;
  logic                      checkpoint_valid_enable;

  // Pad to a power of two so no index can pass the end
  assign live_padded = (2 ** TAG_INDEX_W)'(boq_live_q);

  // Owners are released one cycle after their tag leaves the queue, which
  // is before the tag can be handed out again.
  always_comb begin
    for (int id = 0; id < CHECKPOINTS; id++) begin
      allocate_mask_a[id] = allocate_a & (free_id_a == CHECKPOINT_W'(id));
      release_mask[id]    = checkpoint_valid_q[id] & ~live_padded[checkpoint_owner_q[id].index];
    end
  end

  always_comb begin
    if (rob_flush) begin
      checkpoint_valid_next = '0;
    end else begin
      checkpoint_valid_next = (checkpoint_valid_q & ~release_mask) | allocate_mask_a;
    end
  end

  assign checkpoint_valid_enable = rob_flush | allocate_a | (release_mask != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checkpoint_valid_q <= '0;
    end else if (checkpoint_valid_enable) begin
      checkpoint_valid_q <= checkpoint_valid_next;
    end
  end

  for (genvar id = 0; id < CHECKPOINTS; id++) begin : g_owner
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        checkpoint_owner_q[id] <= '0;
      end else if (allocate_mask_a[id]) begin
        checkpoint_owner_q[id] <= chosen_tag_a;
      end
    end
  end

  // ==========================================================================
  // Registered group
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_valid_q <= 1'b0;
    end else begin
      capture_valid_q <= allocate_a;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_id_q            <= '0;
      capture_slot_q          <= '0;
      capture_freelist_head_q <= '0;
    end else if (allocate_a) begin
      capture_id_q            <= free_id_a;
      capture_slot_q          <= chosen_slot_a;
      capture_freelist_head_q <= rename_checkpoint_group_a.freelist_head;
    end
  end

  logic         [WIDTH-1:0] slot_write_a;
  destination_t [WIDTH-1:0] slot_destination_a;

  always_comb begin
    for (int slot = 0; slot < WIDTH; slot++) begin
      slot_write_a[slot] = rename_checkpoint_group_a.slot[slot].valid &
                           rename_checkpoint_group_a.slot[slot].destination_valid;
      slot_destination_a[slot].logical = rename_checkpoint_group_a.slot[slot].destination_logical;
      slot_destination_a[slot].physical = rename_checkpoint_group_a.slot[slot].destination_physical;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_write_q <= '0;
    end else begin
      group_write_q <= slot_write_a;
    end
  end

  for (genvar slot = 0; slot < WIDTH; slot++) begin : g_group
    always_ff @(posedge clk_i) begin
      if (slot_write_a[slot]) begin
        group_destination_q[slot] <= slot_destination_a[slot];
      end
    end
  end

  // ==========================================================================
  // Capture and map update (cycle a+1)
  // ==========================================================================
  rename_map_t                    group_map;
  rename_map_t                    capture_map;
  logic        [SLOT_COUNT_W-1:0] capture_writes;
  checkpoint_t                    capture_data;
  logic                           speculative_map_enable;

  // The map still holds the state before the group, so the snapshot is that
  // map with slots up to the owner laid over it, later slots winning.
  always_comb begin
    group_map      = speculative_map_q;
    capture_map    = speculative_map_q;
    capture_writes = '0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      if (group_write_q[slot]) begin
        group_map[group_destination_q[slot].logical] = group_destination_q[slot].physical;
        if (SLOT_W'(slot) <= capture_slot_q) begin
          capture_map[group_destination_q[slot].logical] = group_destination_q[slot].physical;
          capture_writes                                 = capture_writes + SLOT_COUNT_W'(1);
        end
      end
    end
  end

  assign capture_data.map           = capture_map;
  assign capture_data.freelist_head = freelist_add(capture_freelist_head_q, capture_writes);

  // A restore replaces the map and drops the registered group, which the
  // recovery behind the restore has squashed.
  assign speculative_map_enable     = walker_restore_q.valid | (group_write_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int logical = 0; logical < LOG_REGS; logical++) begin
        speculative_map_q[logical] <= PREG_W'(logical);
      end
    end else if (speculative_map_enable) begin
      speculative_map_q <= walker_restore_q.valid ? walker_restore_q.map : group_map;
    end
  end

  // ==========================================================================
  // Restore read (R2)
  // ==========================================================================
  localparam int unsigned LEAVES = PORTS + 1;

  logic [2**CHECKPOINT_W-1:0] valid_padded;
  tag_t [2**CHECKPOINT_W-1:0] owner_padded;
  logic [         LEAVES-1:0] candidate_hit_r2;
  logic                       restore_read_r2;
  logic [   CHECKPOINT_W-1:0] restore_address_r2;
  logic                       restore_hit_r2;
  logic                       unused_recovery;

  // Fields used by other units only
  assign unused_recovery = ^{resolve_recovery_r2.tag,
                             resolve_recovery_r2.rob,
                             resolve_recovery_r2.squash_mask,
                             resolve_recovery_r2.taken,
                             resolve_recovery_r2.target,
                             walker_restore_q.freelist_head};

  // Ids past the last checkpoint read as not valid
  assign valid_padded = (2 ** CHECKPOINT_W)'(checkpoint_valid_q);

  always_comb begin
    owner_padded = '0;
    for (int id = 0; id < CHECKPOINTS; id++) begin
      owner_padded[id] = checkpoint_owner_q[id];
    end
  end

  // Hit check per leaf of the oldest select (the ports, then the early
  // candidate), alongside the select. A covering id that meets the capture
  // write never hits: that checkpoint was allocated after every candidate
  // renamed, and the RAM returns no defined data for it.
  always_comb begin
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      candidate_hit_r2[leaf] =
        resolve_checkpoint_covering_r2[leaf].valid &
        valid_padded[resolve_checkpoint_covering_r2[leaf].id] &
        (owner_padded[resolve_checkpoint_covering_r2[leaf].id]
         == resolve_checkpoint_covering_r2[leaf].owner) &
        ~(capture_valid_q & (capture_id_q == resolve_checkpoint_covering_r2[leaf].id));
    end
  end

  assign restore_hit_r2 = resolve_recovery_r2.valid & ~rob_flush &
                          ((candidate_hit_r2 & resolve_winner_onehot_r2) != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checkpoint_walker_hit_k <= 1'b0;
    end else begin
      checkpoint_walker_hit_k <= restore_hit_r2;
    end
  end

  // The read starts before the winner is known and is never held back for
  // the capture write, to keep the select off the read enable.
  assign restore_read_r2 = resolve_checkpoint_read_r2;

  always_comb begin
    restore_address_r2 = '0;
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      restore_address_r2 |= resolve_checkpoint_covering_r2[leaf].id &
                            {CHECKPOINT_W{resolve_winner_onehot_r2[leaf]}};
    end
  end

  // ==========================================================================
  // Checkpoint RAM
  // ==========================================================================
  ebr_ram_1r1w #(
    .DEPTH (CHECKPOINTS),
    .WIDTH (CHECKPOINT_BITS),
    .MACROS(CHECKPOINT_MACROS)
  ) u_checkpoint_ram (
    .clk_i          (clk_i),
    .read_enable_i  (restore_read_r2),
    .read_address_i (restore_address_r2),
    .read_data_o    (checkpoint_walker_data_k),
    .write_enable_i (capture_valid_q),
    .write_address_i(capture_id_q),
    .write_data_i   (capture_data)
  );

endmodule : ebr_checkpoint_store
