// ============================================================================
// ebr_checkpoint_store_checker.sv : checkpoint store assertions
// ============================================================================

module ebr_checkpoint_store_checker
  import ebr_config_pkg::*;
  import ebr_pkg::*;
(
  input logic                         clk_i,
  input logic                         rst_ni,
  input logic                         forced_any_a,
  input logic                         free_any_a,
  input logic                         allocate_a,
  input logic      [ CHECKPOINTS-1:0] allocate_mask_a,
  input logic      [ CHECKPOINTS-1:0] checkpoint_valid_q,
  input logic                         read_enable_r2,
  input logic      [CHECKPOINT_W-1:0] read_address_r2,
  input logic                         write_enable,
  input logic      [CHECKPOINT_W-1:0] write_address,
  input recovery_t                    resolve_recovery_r2,
  input logic      [         PORTS:0] resolve_winner_onehot_r2,
  input cover_t    [         PORTS:0] resolve_checkpoint_covering_r2,
  input logic      [         PORTS:0] candidate_hit_r2,
  input logic                         checkpoint_walker_hit_k,
  input tag_mask_t                    boq_live_q,
  input tag_t      [ CHECKPOINTS-1:0] checkpoint_owner_q
);

  localparam int unsigned LEAVES = PORTS + 1;

  default clocking checker_clock @(posedge clk_i);
  endclocking

  // The store's flops use this reset asynchronously. Here it only disables
  // the properties, so no flop is built from it.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // ==========================================================================
  // Allocation
  // ==========================================================================
  forced_finds_free :
  assert property (forced_any_a |-> free_any_a)
  else $error("forced checkpoint found none free");

  one_allocation_mask :
  assert property ($onehot0(allocate_mask_a))
  else $error("more than one checkpoint allocated in a cycle");

  one_allocation_valid :
  assert property ($countones(checkpoint_valid_q & ~$past(checkpoint_valid_q)) <= 1)
  else $error("more than one valid bit rose in a cycle");

  allocation_from_free :
  assert property ((allocate_mask_a & checkpoint_valid_q) == '0)
  else $error("checkpoint allocated while valid");

  // A taken checkpoint is released in the cycle after its owner's index
  // leaves the queue, before that index can be handed out again
  logic [2**TAG_INDEX_W-1:0] live_padded;

  assign live_padded = (2 ** TAG_INDEX_W)'(boq_live_q);

  for (genvar id = 0; id < CHECKPOINTS; id++) begin : g_release
    released_after_owner :
    assert property (
      checkpoint_valid_q[id] && !live_padded[checkpoint_owner_q[id].index]
      |=> !checkpoint_valid_q[id]
    )
    else $error("checkpoint %0d outlived its owner", id);
  end

  valid_count_bound :
  assert property ($countones(checkpoint_valid_q) <= CHECKPOINTS)
  else $error("valid checkpoints exceed the store");

  // ==========================================================================
  // Checkpoint RAM
  // ==========================================================================
  // The RAM returns no defined data for a read that meets the write
  meeting_never_hits :
  assert property (
    read_enable_r2 && write_enable && (read_address_r2 == write_address)
    |=> !checkpoint_walker_hit_k
  )
  else $error("restore hit on a checkpoint read while it was written");

  // The read starts before the winner is known and must still be the winner's
  read_is_winner :
  assert property (
    resolve_recovery_r2.valid && resolve_recovery_r2.covering.valid
    |-> read_enable_r2 && (read_address_r2 == resolve_recovery_r2.covering.id)
  )
  else
    $error(
      "checkpoint read at %0d, winner covered by %0d",
      $sampled(
        read_address_r2
      ),
      $sampled(
        resolve_recovery_r2.covering.id
      )
    );

  // Every leaf of the select, the early candidate included, reads its own
  // covering checkpoint when it wins
  winner_onehot :
  assert property ($onehot0(resolve_winner_onehot_r2))
  else $error("winner leaves %b not one-hot", $sampled(resolve_winner_onehot_r2));

  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
    read_is_leaf :
    assert property (
      resolve_recovery_r2.valid && resolve_winner_onehot_r2[leaf]
      |-> read_enable_r2
       && (read_address_r2 == resolve_checkpoint_covering_r2[leaf].id)
       && (resolve_recovery_r2.covering == resolve_checkpoint_covering_r2[leaf])
    )
    else
      $error(
        "leaf %0d won, checkpoint read at %0d, leaf covered by %0d",
        leaf,
        $sampled(
          read_address_r2
        ),
        $sampled(
          resolve_checkpoint_covering_r2[leaf].id
        )
      );

    hit_is_leaf :
    assert property (
      resolve_recovery_r2.valid && resolve_winner_onehot_r2[leaf]
      |=> checkpoint_walker_hit_k == $past(
      candidate_hit_r2[leaf]
    ))
    else $error("restore hit differs from the hit check of leaf %0d", leaf);
  end

  capture_after_allocation :
  assert property (write_enable |-> $past(allocate_a))
  else $error("capture without an allocation in the previous cycle");

  hit_was_read :
  assert property (checkpoint_walker_hit_k |-> $past(read_enable_r2))
  else $error("restore hit without a RAM read");

endmodule : ebr_checkpoint_store_checker

bind ebr_checkpoint_store ebr_checkpoint_store_checker u_checkpoint_store_checker (
  .clk_i                         (clk_i),
  .rst_ni                        (rst_ni),
  .forced_any_a                  (forced_any_a),
  .free_any_a                    (free_any_a),
  .allocate_a                    (allocate_a),
  .allocate_mask_a               (allocate_mask_a),
  .checkpoint_valid_q            (checkpoint_valid_q),
  .read_enable_r2                (restore_read_r2),
  .read_address_r2               (restore_address_r2),
  .write_enable                  (capture_valid_q),
  .write_address                 (capture_id_q),
  .resolve_recovery_r2           (resolve_recovery_r2),
  .resolve_winner_onehot_r2      (resolve_winner_onehot_r2),
  .resolve_checkpoint_covering_r2(resolve_checkpoint_covering_r2),
  .candidate_hit_r2              (candidate_hit_r2),
  .checkpoint_walker_hit_k       (checkpoint_walker_hit_k),
  .boq_live_q                    (boq_live_q),
  .checkpoint_owner_q            (checkpoint_owner_q)
);
