// ============================================================================
// ebr_walker_tb.sv : random unit testbench of the walker
// ============================================================================

module ebr_walker_tb;

  import ebr_config_pkg::*;
  import ebr_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int DEFAULT_CYCLES = 20000;
  localparam int RESET_CYCLES   = 3;

  int cycles;
  int seed;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic                    clk;
  logic                    rst_n;
  rename_group_t           group;
  tag_t [WIDTH-1:0]        slot_tag;
  commit_t                 commit;
  logic [SLOT_COUNT_W-1:0] commit_branches;
  tag_t                    boq_head;
  recovery_t               recovery;
  logic                    hit_k;
  checkpoint_t             data_k;
  restore_t                restore;
  logic                    block;

  ebr_walker dut (
    .clk_i                      (clk),
    .rst_ni                     (rst_n),
    .rename_walker_group_a      (group),
    .boq_slot_tag_a             (slot_tag),
    .rob_walker_commit          (commit),
    .walker_boq_commit_branches (commit_branches),
    .boq_head_q                 (boq_head),
    .resolve_recovery_r2        (recovery),
    .checkpoint_walker_hit_k    (hit_k),
    .checkpoint_walker_data_k   (data_k),
    .walker_restore_q           (restore),
    .walker_block_q             (block)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // Positions are unbounded sequence numbers, turned into index and wrap bit
  // only at the ports, so the model shares no wrap arithmetic with the design.
  typedef struct {
    bit     destination_valid;
    int     logical;
    int     physical;
    bit     branch;
    int tag_seq;
    bit     cover_valid;
    int owner_tag_seq;
    int owner_rob_seq;
    int     replay;
    int     renamed_cycle;
  } model_entry_t;

  model_entry_t model_log  [ROB_ENTRIES];
  int           map_after  [ROB_ENTRIES][LOG_REGS];
  int           head_after [ROB_ENTRIES];

  int     speculative_map [LOG_REGS];
  int     speculative_head;
  int     committed_map [LOG_REGS];
  int     committed_head;
  int rob_head_seq;
  int rob_tail_seq;
  int tag_next_seq;
  int boq_head_seq;
  int boq_head_seq_at_start;

  // Last checkpoint on the current path
  bit     path_cover_valid;
  int path_owner_tag_seq;
  int path_owner_rob_seq;
  int     path_since;

  // Recovery in progress
  bit     recovery_active;
  int     recovery_cycle;
  int winner_rob_seq;
  int     restore_cycle;
  int     expected_map [LOG_REGS];
  int     expected_head;

  // Base presented in K
  bit          base_pending;
  bit          base_hit;
  checkpoint_t base_data;

  // Restore after a flush
  bit flush_pending;
  int flush_map [LOG_REGS];
  int flush_head;

  // Sparse checkpoints in some phases give walks up to the replay bound
  int checkpoint_percent;

  int cycle;
  int errors;

  // ==========================================================================
  // Coverage counts
  // ==========================================================================
  int count_checkpoint_direct;
  int count_checkpoint_walk;
  int count_committed_walk;
  int count_stale_hit;
  int count_forced_miss;
  int count_abandon;
  int count_abandon_at_delivery;
  int count_same_branch;
  int count_flush;
  int count_flush_busy;
  int count_restore;
  int count_rob_wrap;
  int count_reset;
  int longest_walk;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic rob_t to_rob(input int seq);
    rob_t value;
    value.index = ROB_INDEX_W'(seq % ROB_ENTRIES);
    value.wrap  = 1'((seq / ROB_ENTRIES) % 2);
    return value;
  endfunction

  function automatic tag_t to_tag(input int seq);
    tag_t value;
    value.index = TAG_INDEX_W'(seq % TAGS);
    value.wrap  = 1'((seq / TAGS) % 2);
    return value;
  endfunction

  function automatic int slot_of(input int seq);
    return int'(seq % ROB_ENTRIES);
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic checkpoint_t garbage_checkpoint();
    checkpoint_t value;
    for (int logical = 0; logical < LOG_REGS; logical++) begin
      value.map[logical] = preg_t'($urandom_range(PHYS_REGS - 1));
    end
    value.freelist_head = freelist_head_t'($urandom_range(FREELIST_ENTRIES - 1));
    return value;
  endfunction

  task automatic model_reset();
    for (int logical = 0; logical < LOG_REGS; logical++) begin
      speculative_map[logical] = logical;
      committed_map[logical]   = logical;
    end
    speculative_head   = 0;
    committed_head     = 0;
    rob_head_seq       = 0;
    rob_tail_seq       = 0;
    tag_next_seq       = 0;
    boq_head_seq       = 0;
    path_cover_valid   = 1'b0;
    path_owner_tag_seq = 0;
    path_owner_rob_seq = 0;
    path_since         = 0;
    recovery_active    = 1'b0;
    base_pending       = 1'b0;
    flush_pending      = 1'b0;
  endtask

  // ==========================================================================
  // Output check
  // ==========================================================================
  task automatic check_outputs();
    bit expect_restore;
    bit expect_block;
    int want_map [LOG_REGS];
    int want_head;

    expect_restore = flush_pending || (recovery_active && restore_cycle == cycle);
    expect_block   = recovery_active && cycle > recovery_cycle && cycle < restore_cycle;

    if (restore.valid !== expect_restore) begin
      $error("cycle %0d: restore valid %b, expected %b", cycle, restore.valid, expect_restore);
      errors++;
    end
    if (block !== expect_block) begin
      $error("cycle %0d: block %b, expected %b", cycle, block, expect_block);
      errors++;
    end

    if (expect_restore) begin
      count_restore++;
      want_head = flush_pending ? flush_head : expected_head;
      for (int logical = 0; logical < LOG_REGS; logical++) begin
        want_map[logical] = flush_pending ? flush_map[logical] : expected_map[logical];
        if (int'(restore.map[logical]) != want_map[logical]) begin
          $error("cycle %0d: restored x%0d -> p%0d, expected p%0d", cycle, logical,
                 restore.map[logical], want_map[logical]);
          errors++;
        end
      end
      if (int'(restore.freelist_head) != want_head) begin
        $error("cycle %0d: restored free-list head %0d, expected %0d", cycle,
               restore.freelist_head, want_head);
        errors++;
      end
    end

    if (recovery_active && restore_cycle == cycle) begin
      recovery_active = 1'b0;
    end
    flush_pending = 1'b0;
  endtask

  // ==========================================================================
  // Stimulus and model step
  // ==========================================================================
  int     group_count;
  int     group_branches;
  bit     group_destination [WIDTH];
  int     group_logical [WIDTH];
  int     group_physical [WIDTH];
  bit     group_branch [WIDTH];
  int     commit_count;
  bit     do_flush;
  int flush_seq;
  bit     do_recovery;
  int new_winner_seq;
  int     expected_branches;

  task automatic choose_stimulus();
    int candidates [$];
    int commit_limit;
    int     free_rob;
    int     free_tags;
    bit     busy;
    int     flush_percent;
    int     start_percent;

    busy = recovery_active && cycle < restore_cycle;

    // Flush
    flush_percent = busy ? 3 : 1;
    if (checkpoint_percent < 10) begin
      flush_percent = busy ? 1 : 0;
    end
    do_flush = chance(flush_percent);

    // Recovery start
    do_recovery = 1'b0;
    if (!do_flush) begin
      for (int seq = rob_head_seq; seq < rob_tail_seq; seq++) begin
        if (model_log[slot_of(seq)].branch && model_log[slot_of(seq)].renamed_cycle <= cycle - 2) begin
          candidates.push_back(seq);
        end
      end
      if (!busy) begin
        start_percent = (checkpoint_percent < 10) ? 3 : 8;
      end else if (cycle == restore_cycle - 1) begin
        start_percent = 30;
      end else begin
        start_percent = 10;
      end
      if (candidates.size() != 0 && chance(start_percent)) begin
        do_recovery    = 1'b1;
        new_winner_seq = candidates[$urandom_range(candidates.size() - 1)];
        if (checkpoint_percent < 10 && chance(50)) begin
          new_winner_seq = candidates[candidates.size() - 1];
        end
        if (busy && chance(40)) begin
          foreach (candidates[index]) begin
            if (candidates[index] == winner_rob_seq) begin
              new_winner_seq = winner_rob_seq;
            end
          end
        end
      end
    end

    // Commit, never reaching a branch within two cycles of its recovery
    commit_limit = rob_tail_seq;
    if (recovery_active && cycle <= recovery_cycle + 1 && winner_rob_seq < commit_limit) begin
      commit_limit = winner_rob_seq;
    end
    if (do_recovery && new_winner_seq < commit_limit) begin
      commit_limit = new_winner_seq;
    end
    commit_count = 0;
    if (chance((checkpoint_percent < 10) ? 30 : 60)) begin
      commit_count = $urandom_range(WIDTH);
      if (commit_count > commit_limit - rob_head_seq) begin
        commit_count = commit_limit - rob_head_seq;
      end
    end

    // Flush head, usually the entry after the last commit
    flush_seq = rob_head_seq + commit_count;
    if (do_flush && chance(30)) begin
      flush_seq = flush_seq + $urandom_range(ROB_ENTRIES - 1);
    end

    // Rename group, held off while blocked
    group_count    = 0;
    group_branches = 0;
    free_rob  = ROB_ENTRIES - (rob_tail_seq - rob_head_seq);
    free_tags = TAGS - (tag_next_seq - boq_head_seq);
    if (!busy && chance(70)) begin
      group_count = $urandom_range(WIDTH, 1);
      if (group_count > free_rob) begin
        group_count = free_rob;
      end
    end
    for (int slot = 0; slot < WIDTH; slot++) begin
      group_destination[slot] = chance(70);
      group_logical[slot]     = $urandom_range(LOG_REGS - 1);
      group_physical[slot]    = $urandom_range(PHYS_REGS - 1);
      group_branch[slot]      = 1'b0;
      if (slot < group_count && group_branches < free_tags &&
          (chance(30) || (checkpoint_percent < 10 && path_since + slot + 1 == REPLAY_MAX))) begin
        group_branch[slot] = 1'b1;
        group_branches++;
      end
    end
  endtask

  task automatic drive_inputs();
    int branches_below;

    group          = '0;
    branches_below = 0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      group.slot[slot].valid                = (slot < group_count);
      group.slot[slot].rob                  = to_rob(rob_tail_seq + slot);
      group.slot[slot].destination_valid    = group_destination[slot];
      group.slot[slot].destination_logical  = lreg_t'(group_logical[slot]);
      group.slot[slot].destination_physical = preg_t'(group_physical[slot]);
      group.slot[slot].branch               = group_branch[slot];
      slot_tag[slot]                        = to_tag(tag_next_seq + branches_below);
      if (slot < group_count && group_branch[slot]) begin
        branches_below++;
      end
    end
    group.freelist_head = freelist_head_t'(speculative_head);

    commit.count      = SLOT_COUNT_W'(commit_count);
    commit.flush      = do_flush;
    commit.flush_head = to_rob(flush_seq);

    boq_head = to_tag(boq_head_seq);

    recovery = '0;
    if (do_recovery) begin
      recovery.valid                 = 1'b1;
      recovery.tag                   = to_tag(model_log[slot_of(new_winner_seq)].tag_seq);
      recovery.rob                   = to_rob(new_winner_seq);
      recovery.covering.valid        = model_log[slot_of(new_winner_seq)].cover_valid;
      recovery.covering.id           = CHECKPOINT_W'($urandom_range(CHECKPOINTS - 1));
      recovery.covering.owner        = to_tag(model_log[slot_of(new_winner_seq)].owner_tag_seq);
      recovery.covering.replay       = REPLAY_W'(model_log[slot_of(new_winner_seq)].replay);
      recovery.squash_mask           = tag_mask_t'({$urandom, $urandom, $urandom, $urandom});
      recovery.taken                 = 1'($urandom);
      recovery.target                = {$urandom, $urandom};
    end

    // Outside K the checkpoint port carries whatever the store last read
    if (base_pending) begin
      hit_k  = base_hit;
      data_k = base_data;
    end else begin
      hit_k  = 1'($urandom);
      data_k = garbage_checkpoint();
    end

    expected_branches = 0;
    for (int position = 0; position < commit_count; position++) begin
      if (model_log[slot_of(rob_head_seq + position)].branch) begin
        expected_branches++;
      end
    end
  endtask

  task automatic model_step();
    int seq;
    int     entry;
    bit     checkpoint_taken;
    bit     in_window;
    bit     use_checkpoint;
    int     walk_length;
    int owner_seq;

    base_pending = 1'b0;

    // Commit
    for (int position = 0; position < commit_count; position++) begin
      entry = slot_of(rob_head_seq + position);
      if (model_log[entry].destination_valid) begin
        committed_map[model_log[entry].logical] = model_log[entry].physical;
        committed_head = (committed_head + 1) % FREELIST_ENTRIES;
      end
      if (model_log[entry].branch) begin
        boq_head_seq++;
      end
    end
    if ((rob_head_seq + commit_count) / ROB_ENTRIES != rob_head_seq / ROB_ENTRIES) begin
      count_rob_wrap++;
    end
    rob_head_seq += commit_count;

    // Rename group and checkpoint choice
    checkpoint_taken = 1'b0;
    for (int slot = 0; slot < group_count; slot++) begin
      seq   = rob_tail_seq + slot;
      entry = slot_of(seq);
      path_since++;
      model_log[entry].destination_valid = group_destination[slot];
      model_log[entry].logical           = group_logical[slot];
      model_log[entry].physical          = group_physical[slot];
      model_log[entry].branch            = group_branch[slot];
      model_log[entry].tag_seq           = tag_next_seq;
      model_log[entry].renamed_cycle     = cycle;
      if (group_destination[slot]) begin
        speculative_map[group_logical[slot]] = group_physical[slot];
        speculative_head = (speculative_head + 1) % FREELIST_ENTRIES;
      end
      for (int logical = 0; logical < LOG_REGS; logical++) begin
        map_after[entry][logical] = speculative_map[logical];
      end
      head_after[entry] = speculative_head;
      if (group_branch[slot]) begin
        if (path_since > REPLAY_MAX || (!checkpoint_taken && chance(checkpoint_percent))) begin
          checkpoint_taken   = 1'b1;
          path_cover_valid   = 1'b1;
          path_owner_tag_seq = tag_next_seq;
          path_owner_rob_seq = seq;
          path_since         = 0;
        end
        model_log[entry].cover_valid   = path_cover_valid;
        model_log[entry].owner_tag_seq = path_owner_tag_seq;
        model_log[entry].owner_rob_seq = path_owner_rob_seq;
        model_log[entry].replay        = path_since;
        tag_next_seq++;
      end
    end
    rob_tail_seq += group_count;

    // Recovery start in R2
    if (do_recovery) begin
      entry = slot_of(new_winner_seq);
      if (recovery_active && cycle < restore_cycle) begin
        count_abandon++;
        if (cycle == restore_cycle - 1) begin
          count_abandon_at_delivery++;
        end
        if (new_winner_seq == winner_rob_seq) begin
          count_same_branch++;
        end
      end

      owner_seq = model_log[entry].owner_rob_seq;
      in_window = model_log[entry].cover_valid &&
                  model_log[entry].owner_tag_seq >= boq_head_seq_at_start;
      if (in_window) begin
        base_hit = 1'b1;
        if (new_winner_seq - rob_head_seq + 1 <= REPLAY_MAX && chance(20)) begin
          base_hit = 1'b0;
          count_forced_miss++;
        end
      end else begin
        // A checkpoint is freed one cycle after its owner commits, so the
        // store can still report it for an owner that just left the queue.
        base_hit = model_log[entry].cover_valid &&
                   model_log[entry].owner_tag_seq + WIDTH >= boq_head_seq_at_start && chance(40);
        if (base_hit) begin
          count_stale_hit++;
        end
      end
      if (in_window && base_hit) begin
        for (int logical = 0; logical < LOG_REGS; logical++) begin
          base_data.map[logical] = preg_t'(map_after[slot_of(owner_seq)][logical]);
        end
        base_data.freelist_head = freelist_head_t'(head_after[slot_of(owner_seq)]);
      end else begin
        base_data = garbage_checkpoint();
      end
      base_pending = 1'b1;

      use_checkpoint = in_window && base_hit;
      if (use_checkpoint) begin
        walk_length = model_log[entry].replay;
      end else begin
        walk_length = new_winner_seq - rob_head_seq + 1;
      end
      if (walk_length > REPLAY_MAX) begin
        $error("cycle %0d: testbench chose a walk of %0d entries", cycle, walk_length);
        errors++;
      end
      if (walk_length > longest_walk) begin
        longest_walk = walk_length;
      end
      if (use_checkpoint && walk_length == 0) begin
        count_checkpoint_direct++;
      end else if (use_checkpoint) begin
        count_checkpoint_walk++;
      end else begin
        count_committed_walk++;
      end

      recovery_active = 1'b1;
      recovery_cycle  = cycle;
      winner_rob_seq  = new_winner_seq;
      restore_cycle   = cycle + 2 + (walk_length + WIDTH - 1) / WIDTH;
      for (int logical = 0; logical < LOG_REGS; logical++) begin
        expected_map[logical]    = map_after[entry][logical];
        speculative_map[logical] = map_after[entry][logical];
      end
      expected_head    = head_after[entry];
      speculative_head = head_after[entry];

      // Rename continues after the winner on the winner's own path
      rob_tail_seq       = new_winner_seq + 1;
      tag_next_seq       = model_log[entry].tag_seq + 1;
      path_cover_valid   = model_log[entry].cover_valid;
      path_owner_tag_seq = model_log[entry].owner_tag_seq;
      path_owner_rob_seq = model_log[entry].owner_rob_seq;
      path_since         = model_log[entry].replay;
    end

    // Flush
    if (do_flush) begin
      count_flush++;
      if (recovery_active && cycle < restore_cycle) begin
        count_flush_busy++;
      end
      recovery_active = 1'b0;
      base_pending    = 1'b0;
      flush_pending   = 1'b1;
      for (int logical = 0; logical < LOG_REGS; logical++) begin
        flush_map[logical]       = committed_map[logical];
        speculative_map[logical] = committed_map[logical];
      end
      flush_head         = committed_head;
      speculative_head   = committed_head;
      rob_head_seq       = flush_seq;
      rob_tail_seq       = flush_seq;
      boq_head_seq       = tag_next_seq;
      path_cover_valid   = 1'b0;
      path_since         = 0;
    end
  endtask

  // ==========================================================================
  // Reset in mid-traffic
  // ==========================================================================
  task automatic apply_reset();
    rst_n = 1'b0;
    for (int step = 0; step < RESET_CYCLES; step++) begin
      // Inputs are ignored while reset is held
      group.slot[0].valid = 1'($urandom);
      commit.count        = SLOT_COUNT_W'($urandom_range(WIDTH));
      commit.flush        = 1'($urandom);
      recovery.valid      = 1'($urandom);
      hit_k               = 1'($urandom);
      @(negedge clk);
      if (restore.valid !== 1'b0 || block !== 1'b0) begin
        $error("cycle %0d: restore or block active in reset", cycle);
        errors++;
      end
    end
    rst_n = 1'b1;
    model_reset();
    count_reset++;
  endtask

  // ==========================================================================
  // Main loop
  // ==========================================================================
  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = DEFAULT_CYCLES;
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    errors = 0;
    rst_n  = 1'b0;
    group  = '0;
    commit = '0;
    recovery = '0;
    slot_tag = '0;
    boq_head = '0;
    hit_k    = 1'b0;
    data_k   = '0;
    model_reset();
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < cycles; cycle++) begin
      if (cycle == cycles / 3 || cycle == (2 * cycles) / 3) begin
        apply_reset();
      end

      if (cycle % 1000 == 0) begin
        checkpoint_percent = ((cycle / 1000) % 2 == 0) ? 25 : 2;
      end

      check_outputs();
      boq_head_seq_at_start = boq_head_seq;
      choose_stimulus();
      drive_inputs();
      #1;
      if (int'(commit_branches) != expected_branches) begin
        $error("cycle %0d: %0d committed branches, expected %0d", cycle, commit_branches,
               expected_branches);
        errors++;
      end
      @(posedge clk);
      model_step();
      @(negedge clk);
    end

    // A case that never happened counts as a failure
    $display("restores %0d: checkpoint %0d, checkpoint and walk %0d, committed map %0d",
             count_restore, count_checkpoint_direct, count_checkpoint_walk, count_committed_walk);
    $display("abandons %0d (at delivery %0d, same branch %0d), flushes %0d (busy %0d)",
             count_abandon, count_abandon_at_delivery, count_same_branch, count_flush,
             count_flush_busy);
    $display("stale hits %0d, forced misses %0d, ROB wraps %0d, resets %0d, longest walk %0d",
             count_stale_hit, count_forced_miss, count_rob_wrap, count_reset, longest_walk);
    if (count_checkpoint_direct == 0 || count_checkpoint_walk == 0 || count_committed_walk == 0 ||
        count_abandon_at_delivery == 0 || count_same_branch == 0 || count_flush_busy == 0 ||
        count_stale_hit == 0 || count_forced_miss == 0 || count_rob_wrap == 0 ||
        count_reset == 0 || longest_walk != REPLAY_MAX) begin
      $error("a required case was not reached");
      errors++;
    end

    if (errors != 0) begin
      $display("TEST ebr_walker_tb FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $display("%0d cycles, seed %0d", cycles, seed);
    $display("TEST ebr_walker_tb PASSED");
    $finish;
  end

endmodule : ebr_walker_tb
