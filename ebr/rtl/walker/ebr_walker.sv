// ============================================================================
// ebr_walker.sv : restore engine over the rename log
// ============================================================================

module ebr_walker
  import ebr_config_pkg::*;
  import ebr_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Rename group
  input rename_group_t             rename_walker_group_a,
  input tag_t          [WIDTH-1:0] boq_slot_tag_a,

  // Commit
  input  commit_t                    rob_walker_commit,
  output logic    [SLOT_COUNT_W-1:0] walker_boq_commit_branches,
  input  tag_t                       boq_head_q,

  // Recovery
  // Squash mask, direction and target belong to the queue and fetch.
  /* verilator lint_off UNUSEDSIGNAL */
  input recovery_t   resolve_recovery_r2,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic        checkpoint_walker_hit_k,
  input checkpoint_t checkpoint_walker_data_k,

  // Early recovery
  input  rob_t       early_walker_rob_e2,
  output log_entry_t walker_early_entry_e2,
  output rob_t       walker_early_rob_head_q,

  // Restore
  output restore_t walker_restore_q,
  output logic     walker_block_q,

  // Statistics
  output logic walker_csr_restore_q,
  output logic walker_csr_walk_q
);

  // ==========================================================================
  // Types
  // ==========================================================================
  localparam int unsigned LENGTH_W = ROB_INDEX_W + 1;

  typedef logic [LENGTH_W-1:0] length_t;

  typedef enum logic [1:0] {
    WALK_IDLE   = 2'd0,
    WALK_BASE   = 2'd1,
    WALK_REPLAY = 2'd2
  } walk_state_e;

  function automatic rob_t rob_subtract(input rob_t entry, input logic [REPLAY_W-1:0] step);
    rob_t result;
    if ({1'b0, entry.index} >= (ROB_INDEX_W + 1)'(step)) begin
      result.index = ROB_INDEX_W'({1'b0, entry.index} - (ROB_INDEX_W + 1)'(step));
      result.wrap  = entry.wrap;
    end else begin
      result.index = ROB_INDEX_W'({1'b0, entry.index} + (ROB_INDEX_W + 1)'(ROB_ENTRIES) -
                                  (ROB_INDEX_W + 1)'(step));
      result.wrap = ~entry.wrap;
    end
    return result;
  endfunction

  // ==========================================================================
  // Rename log
  // ==========================================================================
  rob_t                       walk_pointer_q;
  log_entry_t     [WIDTH-1:0] log_walker_entry;
  rob_t                       log_walker_rob_head_q;
  rename_map_t                log_walker_committed_map_q;
  rename_map_t                log_walker_committed_map_d;
  freelist_head_t             log_walker_committed_head_q;
  freelist_head_t             log_walker_committed_head_d;

  ebr_rename_log u_rename_log (
    .clk_i                      (clk_i),
    .rst_ni                     (rst_ni),
    .rename_log_group_a         (rename_walker_group_a),
    .boq_slot_tag_a             (boq_slot_tag_a),
    .rob_log_commit             (rob_walker_commit),
    .log_boq_commit_branches    (walker_boq_commit_branches),
    .walker_log_start           (walk_pointer_q.index),
    .log_walker_entry           (log_walker_entry),
    .early_log_index_e2         (early_walker_rob_e2.index),
    .log_early_entry_e2         (walker_early_entry_e2),
    .log_walker_rob_head_q      (log_walker_rob_head_q),
    .log_walker_committed_map_q (log_walker_committed_map_q),
    .log_walker_committed_map_d (log_walker_committed_map_d),
    .log_walker_committed_head_q(log_walker_committed_head_q),
    .log_walker_committed_head_d(log_walker_committed_head_d)
  );

  assign walker_early_rob_head_q = log_walker_rob_head_q;

  // ==========================================================================
  // R2 capture
  // ==========================================================================
  walk_state_e                state_q;
  rob_t                       winner_rob_q;
  logic                       owner_in_window_q;
  rob_t                       checkpoint_start_q;
  logic        [REPLAY_W-1:0] checkpoint_replay_q;

  logic                       start_r2;
  logic                       owner_in_window_r2;
  rob_t                       checkpoint_start_r2;

  assign start_r2 = resolve_recovery_r2.valid & ~rob_walker_commit.flush;

  assign owner_in_window_r2 = ~tag_older(
    resolve_recovery_r2.covering.owner, boq_head_q
  ) & ~tag_older(
    resolve_recovery_r2.tag, resolve_recovery_r2.covering.owner
  );

  assign checkpoint_start_r2 = rob_subtract(
    rob_add(resolve_recovery_r2.rob, (ROB_INDEX_W + 1)'(1)), resolve_recovery_r2.covering.replay
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      winner_rob_q        <= '0;
      owner_in_window_q   <= 1'b0;
      checkpoint_start_q  <= '0;
      checkpoint_replay_q <= '0;
    end else if (start_r2) begin
      winner_rob_q        <= resolve_recovery_r2.rob;
      owner_in_window_q   <= owner_in_window_r2;
      checkpoint_start_q  <= checkpoint_start_r2;
      checkpoint_replay_q <= resolve_recovery_r2.covering.replay;
    end
  end

  // ==========================================================================
  // Base choice in K
  // ==========================================================================
  logic           use_checkpoint_k;
  rename_map_t    base_map_k;
  freelist_head_t base_head_k;
  rob_t           base_start_k;
  length_t        base_length_k;
  logic           base_done_k;

  assign use_checkpoint_k = checkpoint_walker_hit_k & owner_in_window_q;

  always_comb begin
    if (use_checkpoint_k) begin
      base_map_k    = checkpoint_walker_data_k.map;
      base_head_k   = checkpoint_walker_data_k.freelist_head;
      base_start_k  = checkpoint_start_q;
      base_length_k = length_t'(checkpoint_replay_q);
    end else begin
      base_map_k    = log_walker_committed_map_q;
      base_head_k   = log_walker_committed_head_q;
      base_start_k  = log_walker_rob_head_q;
      base_length_k = rob_distance(log_walker_rob_head_q, winner_rob_q) + 1'b1;
    end
  end

  assign base_done_k = (base_length_k == '0);

  // ==========================================================================
  // Replay merge
  // ==========================================================================
  rename_map_t                       work_map_q;
  freelist_head_t                    work_head_q;
  length_t                           walk_remaining_q;

  rename_map_t                       merged_map;
  freelist_head_t                    merged_head;
  logic           [SLOT_COUNT_W-1:0] merged_allocations;
  logic                              walk_last;

  // Later positions overwrite earlier ones, so the youngest write to a
  // logical register wins.
  always_comb begin
    merged_map         = work_map_q;
    merged_allocations = '0;
    for (int position = 0; position < WIDTH; position++) begin
      if (length_t'(position) < walk_remaining_q && log_walker_entry[position].destination_valid) begin
        merged_map[log_walker_entry[position].destination_logical] =
          log_walker_entry[position].destination_physical;
        merged_allocations = merged_allocations + 1'b1;
      end
    end
    merged_head = freelist_add(work_head_q, merged_allocations);
  end

  assign walk_last = (walk_remaining_q <= length_t'(WIDTH));

  // ==========================================================================
  // Sequencing
  // ==========================================================================
  walk_state_e state_d;
  logic        block_d;
  logic        restore_load;
  logic        work_load;
  logic        restore_counted_k;
  logic        walk_counted_k;

  always_comb begin
    state_d           = state_q;
    block_d           = walker_block_q;
    restore_load      = 1'b0;
    work_load         = 1'b0;
    restore_counted_k = 1'b0;
    walk_counted_k    = 1'b0;

    // A flush is older than any recovery, and a new start abandons the
    // restore that would have been loaded in the same cycle.
    if (rob_walker_commit.flush) begin
      state_d      = WALK_IDLE;
      block_d      = 1'b0;
      restore_load = 1'b1;
    end else if (start_r2) begin
      state_d = WALK_BASE;
      block_d = 1'b1;
    end else begin
      case (state_q)
        WALK_BASE: begin
          if (base_done_k) begin
            state_d           = WALK_IDLE;
            block_d           = 1'b0;
            restore_load      = 1'b1;
            restore_counted_k = 1'b1;
          end else begin
            state_d   = WALK_REPLAY;
            work_load = 1'b1;
          end
        end
        WALK_REPLAY: begin
          if (walk_last) begin
            state_d        = WALK_IDLE;
            block_d        = 1'b0;
            restore_load   = 1'b1;
            walk_counted_k = 1'b1;
          end else begin
            work_load = 1'b1;
          end
        end
        default: begin
          state_d = WALK_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= WALK_IDLE;
      walker_block_q <= 1'b0;
    end else begin
      state_q        <= state_d;
      walker_block_q <= block_d;
    end
  end

  // ==========================================================================
  // Statistics
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walker_csr_restore_q <= 1'b0;
      walker_csr_walk_q    <= 1'b0;
    end else begin
      walker_csr_restore_q <= restore_counted_k;
      walker_csr_walk_q    <= walk_counted_k;
    end
  end

  // ==========================================================================
  // Working map
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_pointer_q   <= '0;
      walk_remaining_q <= '0;
    end else if (work_load) begin
      if (state_q == WALK_BASE) begin
        walk_pointer_q   <= base_start_k;
        walk_remaining_q <= base_length_k;
      end else begin
        walk_pointer_q   <= rob_add(walk_pointer_q, (ROB_INDEX_W + 1)'(WIDTH));
        walk_remaining_q <= walk_remaining_q - length_t'(WIDTH);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (work_load) begin
      if (state_q == WALK_BASE) begin
        work_map_q  <= base_map_k;
        work_head_q <= base_head_k;
      end else begin
        work_map_q  <= merged_map;
        work_head_q <= merged_head;
      end
    end
  end

  // ==========================================================================
  // Restore output
  // ==========================================================================
  logic           restore_valid_q;
  rename_map_t    restore_map_q;
  freelist_head_t restore_head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_valid_q <= 1'b0;
    end else begin
      restore_valid_q <= restore_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (restore_load) begin
      if (rob_walker_commit.flush) begin
        restore_map_q  <= log_walker_committed_map_d;
        restore_head_q <= log_walker_committed_head_d;
      end else if (state_q == WALK_BASE) begin
        restore_map_q  <= base_map_k;
        restore_head_q <= base_head_k;
      end else begin
        restore_map_q  <= merged_map;
        restore_head_q <= merged_head;
      end
    end
  end

  assign walker_restore_q.valid         = restore_valid_q;
  assign walker_restore_q.map           = restore_map_q;
  assign walker_restore_q.freelist_head = restore_head_q;

endmodule : ebr_walker
