// ============================================================================
// ebr_restore_tb.sv : restore path harness with per-tag shadow maps
// ============================================================================

module ebr_restore_tb
  import ebr_config_pkg::*;
  import ebr_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 rst_ni,

  // Start choice, taken while reset is low
  input  tag_t                                 choice_first_tag_i,

  // Rename choices
  input  logic            [SLOT_COUNT_W-1:0]   choice_group_size_i,
  input  logic            [WIDTH-1:0]          choice_branch_i,
  input  logic            [WIDTH-1:0]          choice_destination_valid_i,
  input  lreg_t           [WIDTH-1:0]          choice_destination_logical_i,
  input  preg_t           [WIDTH-1:0]          choice_destination_physical_i,
  input  logic            [WIDTH-1:0]          choice_low_confidence_i,

  // Recovery choices
  input  logic                                 choice_recovery_i,
  input  logic            [TAG_INDEX_W-1:0]    choice_recovery_index_i,
  input  logic            [PORTS:0]            choice_leaf_i,
  input  logic                                 choice_read_i,
  input  cover_t          [PORTS:0]            choice_other_covering_i,

  // ROB choices
  input  logic            [SLOT_COUNT_W-1:0]   choice_commit_count_i,
  input  logic                                 choice_flush_i
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int unsigned LEAVES        = PORTS + 1;
  localparam int unsigned RESTORE_AGE_W = $clog2(RESTORE_LIMIT + 2);

  // The R2 stage is the cycle after the resolution, so the restore deadline
  // of t + RESTORE_LIMIT is RESTORE_LIMIT - 1 cycles after R2.
  localparam int unsigned RESTORE_AGE_MAX = RESTORE_LIMIT - 2;

  // ==========================================================================
  // Reset release
  // ==========================================================================
  logic active;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active <= 1'b0;
    end else begin
      active <= 1'b1;
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end
`endif

  // ==========================================================================
  // Units under test
  // ==========================================================================
  rename_group_t                  rename_group;
  tag_t          [WIDTH-1:0]      slot_tag;
  cover_t        [WIDTH-1:0]      slot_cover;
  tag_mask_t                      live_q;
  tag_t                           head_tag_q;
  recovery_t                      recovery;
  logic          [PORTS:0]        winner_onehot;
  logic                           checkpoint_read;
  cover_t        [PORTS:0]        leaf_covering;
  commit_t                        commit;
  restore_t                       restore;
  logic                           block;
  logic                           checkpoint_hit;
  checkpoint_t                    checkpoint_data;
  logic          [SLOT_COUNT_W-1:0] commit_branches;
  log_entry_t                     early_entry;
  rob_t                           early_rob_head;
  logic                           restore_counted;
  logic                           walk_counted;

  ebr_checkpoint_store u_checkpoint_store (
    .clk_i                         (clk_i),
    .rst_ni                        (rst_ni),
    .rename_checkpoint_group_a     (rename_group),
    .boq_slot_tag_a                (slot_tag),
    .checkpoint_boq_cover_a        (slot_cover),
    .boq_live_q                    (live_q),
    .resolve_recovery_r2           (recovery),
    .resolve_winner_onehot_r2      (winner_onehot),
    .resolve_checkpoint_read_r2    (checkpoint_read),
    .resolve_checkpoint_covering_r2(leaf_covering),
    .rob_flush                     (commit.flush),
    .walker_restore_q              (restore),
    .checkpoint_walker_hit_k       (checkpoint_hit),
    .checkpoint_walker_data_k      (checkpoint_data)
  );

  ebr_walker u_walker (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .rename_walker_group_a     (rename_group),
    .boq_slot_tag_a            (slot_tag),
    .rob_walker_commit         (commit),
    .walker_boq_commit_branches(commit_branches),
    .boq_head_q                (head_tag_q),
    .resolve_recovery_r2       (recovery),
    .checkpoint_walker_hit_k   (checkpoint_hit),
    .checkpoint_walker_data_k  (checkpoint_data),
    .early_walker_rob_e2       ('0),
    .walker_early_entry_e2     (early_entry),
    .walker_early_rob_head_q   (early_rob_head),
    .walker_restore_q          (restore),
    .walker_block_q            (block),
    .walker_csr_restore_q      (restore_counted),
    .walker_csr_walk_q         (walk_counted)
  );

  // ==========================================================================
  // Model state
  // ==========================================================================
  // ROB
  rob_t                               rob_head_q;
  rob_t                               rob_tail_q;
  log_entry_t     [ROB_ENTRIES-1:0]   entry_log_q;
  logic           [ROB_ENTRIES-1:0]   written_q;
  rename_map_t    [ROB_ENTRIES-1:0]   entry_map_q;
  freelist_head_t [ROB_ENTRIES-1:0]   entry_head_q;

  // Rename
  rename_map_t                        speculative_map_q;
  freelist_head_t                     speculative_head_q;
  rename_map_t                        committed_map_q;
  freelist_head_t                     committed_head_q;

  // Branch stream, with the map and free-list head right after each branch
  tag_t                               next_tag_q;
  logic           [TAGS-1:0]          wrap_q;
  rob_t           [TAGS-1:0]          tag_rob_q;
  cover_t         [TAGS-1:0]          tag_cover_q;
  rename_map_t    [TAGS-1:0]          tag_map_q;
  freelist_head_t [TAGS-1:0]          tag_head_q;
  tag_mask_t                          resolvable_q;
  tag_t                               winner_before_q;
  logic                               winner_before_valid_q;

  // Expected restore
  logic                               pending_restore_q;
  logic                               pending_flush_q;
  tag_t                               pending_tag_q;
  cover_t                             pending_cover_q;
  rob_t                               pending_rob_q;
  rename_map_t                        pending_map_q;
  freelist_head_t                     pending_head_q;
  logic           [RESTORE_AGE_W-1:0] pending_age_q;

  // ==========================================================================
  // Rename group
  // ==========================================================================
  logic [ROB_INDEX_W+1:0]  rob_used;
  logic [TAG_COUNT_W-1:0]  live_count;
  logic [SLOT_COUNT_W-1:0] group_size;
  logic [SLOT_COUNT_W-1:0] group_branches;
  logic                    group_accepted;
  rename_map_t             map_before;
  freelist_head_t          head_before;
  rename_map_t             running_map;
  freelist_head_t          running_head;
  tag_t                    running_tag;
  rename_map_t [WIDTH-1:0] slot_map;
  freelist_head_t [WIDTH-1:0] slot_head;
  tag_mask_t               allocated;

  always_comb begin
    rob_used   = (ROB_INDEX_W + 2)'(rob_distance(rob_head_q, rob_tail_q));
    live_count = '0;
    for (int index = 0; index < TAGS; index++) begin
      live_count = live_count + TAG_COUNT_W'(live_q[index]);
    end

    group_size = (choice_group_size_i > SLOT_COUNT_W'(WIDTH)) ? SLOT_COUNT_W'(WIDTH)
                                                              : choice_group_size_i;
    if (rob_used + (ROB_INDEX_W + 2)'(group_size) > (ROB_INDEX_W + 2)'(ROB_ENTRIES)) begin
      group_size = '0;
    end

    group_branches = '0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      if (SLOT_COUNT_W'(slot) < group_size && choice_branch_i[slot]) begin
        group_branches = group_branches + 1'b1;
      end
    end

    // Credit and block rules
    if (!active || block || TAG_COUNT_W'(group_branches) > TAG_COUNT_W'(TAGS) - live_count) begin
      group_size = '0;
    end
    group_accepted = (group_size != '0);

    // Rename applies a restore before the group of the same cycle
    map_before  = restore.valid ? pending_map_q : speculative_map_q;
    head_before = restore.valid ? pending_head_q : speculative_head_q;

    running_map  = map_before;
    running_head = head_before;
    running_tag  = next_tag_q;
    allocated    = '0;
    rename_group = '0;
    rename_group.freelist_head = head_before;

    for (int slot = 0; slot < WIDTH; slot++) begin
      rename_slot_t this_slot;
      this_slot = '0;
      this_slot.valid                = SLOT_COUNT_W'(slot) < group_size;
      this_slot.rob                  = rob_add(rob_tail_q, (ROB_INDEX_W + 1)'(slot));
      this_slot.destination_valid    = choice_destination_valid_i[slot];
      this_slot.destination_logical  = choice_destination_logical_i[slot];
      this_slot.destination_physical = choice_destination_physical_i[slot];
      this_slot.branch               = choice_branch_i[slot];
      this_slot.info.kind            = KIND_CONDITIONAL;
      this_slot.info.low_confidence  = choice_low_confidence_i[slot];

      if (this_slot.valid && this_slot.destination_valid) begin
        running_map[this_slot.destination_logical] = this_slot.destination_physical;
        running_head = freelist_add(running_head, SLOT_COUNT_W'(1));
      end
      slot_map[slot]  = running_map;
      slot_head[slot] = running_head;
      slot_tag[slot]  = running_tag;
      if (this_slot.valid && this_slot.branch) begin
        allocated[running_tag.index] = 1'b1;
        running_tag = tag_add(running_tag, TAG_COUNT_W'(1));
      end

      rename_group.slot[slot] = this_slot;
    end
  end

  // ==========================================================================
  // Commit and flush
  // ==========================================================================
  // Commit never passes the winner of this cycle or of the cycle before,
  // because a branch commits no earlier than three cycles after its result.
  logic [SLOT_COUNT_W-1:0] commit_limit;
  logic [SLOT_COUNT_W-1:0] commit_count;
  tag_mask_t               committed;
  logic [SLOT_COUNT_W-1:0] committed_branches;
  rob_t                    rob_head_next;
  rename_map_t             committed_map_next;
  freelist_head_t          committed_head_next;
  logic                    flush;
  logic                    winner_valid;
  tag_t                    winner_tag;

  always_comb begin
    logic open;
    open         = 1'b1;
    commit_limit = '0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      rob_t entry;
      entry = rob_add(rob_head_q, (ROB_INDEX_W + 1)'(slot));
      if ((ROB_INDEX_W + 2)'(slot) >= rob_used) begin
        open = 1'b0;
      end else if (entry_log_q[entry.index].branch &&
                   ((winner_valid && entry_log_q[entry.index].tag == winner_tag) ||
                    (winner_before_valid_q && entry_log_q[entry.index].tag == winner_before_q))) begin
        open = 1'b0;
      end
      if (open) begin
        commit_limit = SLOT_COUNT_W'(slot + 1);
      end
    end

    commit_count = (choice_commit_count_i > commit_limit) ? commit_limit : choice_commit_count_i;
    if (!active) begin
      commit_count = '0;
    end
    flush = active && choice_flush_i;

    committed           = '0;
    committed_branches  = '0;
    committed_map_next  = committed_map_q;
    committed_head_next = committed_head_q;
    for (int slot = 0; slot < WIDTH; slot++) begin
      rob_t entry;
      entry = rob_add(rob_head_q, (ROB_INDEX_W + 1)'(slot));
      if (SLOT_COUNT_W'(slot) < commit_count) begin
        committed_map_next  = entry_map_q[entry.index];
        committed_head_next = entry_head_q[entry.index];
        if (entry_log_q[entry.index].branch) begin
          committed[entry_log_q[entry.index].tag.index] = 1'b1;
          committed_branches = committed_branches + 1'b1;
        end
      end
    end
    rob_head_next = rob_add(rob_head_q, (ROB_INDEX_W + 1)'(commit_count));

    commit.count      = commit_count;
    commit.flush      = flush;
    commit.flush_head = rob_head_next;
  end

  // ==========================================================================
  // Recovery in R2
  // ==========================================================================
  // Any branch that was live in the cycle before may win, because R2 comes
  // two cycles after the allocation at the earliest. Younger ones are
  // squashed by the win, so every later winner is older or the same branch,
  // as the oldest select gives.
  tag_mask_t winner_mask;
  logic      [PORTS:0] leaf;

  always_comb begin
    winner_tag.wrap  = wrap_q[choice_recovery_index_i];
    winner_tag.index = choice_recovery_index_i;
    winner_valid     = active && choice_recovery_i && resolvable_q[choice_recovery_index_i];
  end

  always_comb begin
    leaf = '0;
    for (int number = LEAVES - 1; number >= 0; number--) begin
      if (choice_leaf_i[number]) begin
        leaf = '0;
        leaf[number] = 1'b1;
      end
    end
    if (leaf == '0) begin
      leaf[0] = 1'b1;
    end

    recovery             = '0;
    recovery.valid       = winner_valid && !flush;
    recovery.tag         = winner_tag;
    recovery.rob         = tag_rob_q[choice_recovery_index_i];
    recovery.covering    = tag_cover_q[choice_recovery_index_i];
    winner_onehot        = winner_valid ? leaf : '0;
    checkpoint_read      = winner_valid || choice_read_i;
    for (int number = 0; number < LEAVES; number++) begin
      leaf_covering[number] = leaf[number] ? tag_cover_q[choice_recovery_index_i]
                                           : choice_other_covering_i[number];
    end

    for (int index = 0; index < TAGS; index++) begin
      tag_t tag;
      tag.wrap  = wrap_q[index];
      tag.index = TAG_INDEX_W'(index);
      winner_mask[index] = !(live_q[index] && (tag == winner_tag || tag_older(tag, winner_tag)));
    end
  end

  // ==========================================================================
  // Model update
  // ==========================================================================
  tag_mask_t live_next;
  logic      kill;

  assign kill = winner_valid && !flush;

  always_comb begin
    live_next = (live_q & ~committed) | allocated;
    if (flush) begin
      live_next = '0;
    end else if (kill) begin
      live_next = live_next & ~winner_mask;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      next_tag_q <= choice_first_tag_i;
      head_tag_q <= choice_first_tag_i;
    end else if (flush) begin
      head_tag_q <= next_tag_q;
    end else begin
      head_tag_q <= tag_add(head_tag_q, TAG_COUNT_W'(committed_branches));
      next_tag_q <= kill ? tag_add(winner_tag, TAG_COUNT_W'(1)) : running_tag;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rob_head_q            <= '0;
      rob_tail_q            <= '0;
      entry_log_q           <= '0;
      written_q             <= '0;
      entry_map_q           <= '0;
      entry_head_q          <= '0;
      for (int register = 0; register < LOG_REGS; register++) begin
        speculative_map_q[register] <= PREG_W'(register);
        committed_map_q[register]   <= PREG_W'(register);
      end
      speculative_head_q    <= '0;
      committed_head_q      <= '0;
      live_q                <= '0;
      wrap_q                <= '0;
      tag_rob_q             <= '0;
      tag_cover_q           <= '0;
      tag_map_q             <= '0;
      tag_head_q            <= '0;
      resolvable_q          <= '0;
      winner_before_q       <= '0;
      winner_before_valid_q <= 1'b0;
      pending_restore_q     <= 1'b0;
      pending_flush_q       <= 1'b0;
      pending_tag_q         <= '0;
      pending_cover_q       <= '0;
      pending_rob_q         <= '0;
      pending_map_q         <= '0;
      pending_head_q        <= '0;
      pending_age_q         <= '0;
    end else begin
      // Rename model
      if (group_accepted) begin
        speculative_map_q  <= running_map;
        speculative_head_q <= running_head;
      end else if (restore.valid) begin
        speculative_map_q  <= pending_map_q;
        speculative_head_q <= pending_head_q;
      end

      // ROB entries and branch records of the group
      for (int slot = 0; slot < WIDTH; slot++) begin
        if (rename_group.slot[slot].valid) begin
          rob_t entry;
          entry = rename_group.slot[slot].rob;
          written_q[entry.index]                        <= 1'b1;
          entry_log_q[entry.index].destination_valid    <= rename_group.slot[slot].destination_valid;
          entry_log_q[entry.index].destination_logical  <= rename_group.slot[slot].destination_logical;
          entry_log_q[entry.index].destination_physical <=
              rename_group.slot[slot].destination_physical;
          entry_log_q[entry.index].branch               <= rename_group.slot[slot].branch;
          entry_log_q[entry.index].tag                  <= slot_tag[slot];
          entry_map_q[entry.index]                      <= slot_map[slot];
          entry_head_q[entry.index]                     <= slot_head[slot];
          if (rename_group.slot[slot].branch) begin
            wrap_q[slot_tag[slot].index]      <= slot_tag[slot].wrap;
            tag_rob_q[slot_tag[slot].index]   <= entry;
            tag_cover_q[slot_tag[slot].index] <= slot_cover[slot];
            tag_map_q[slot_tag[slot].index]   <= slot_map[slot];
            tag_head_q[slot_tag[slot].index]  <= slot_head[slot];
          end
        end
      end

      live_q                <= live_next;
      resolvable_q          <= live_next & live_q & ~allocated;
      winner_before_q       <= winner_tag;
      winner_before_valid_q <= winner_valid;

      // ROB pointers
      rob_head_q       <= rob_head_next;
      committed_map_q  <= committed_map_next;
      committed_head_q <= committed_head_next;
      if (flush) begin
        rob_tail_q <= rob_head_next;
      end else if (kill) begin
        rob_tail_q <= rob_add(tag_rob_q[winner_tag.index], (ROB_INDEX_W + 1)'(1));
      end else begin
        rob_tail_q <= rob_add(rob_tail_q, (ROB_INDEX_W + 1)'(group_size));
      end

      // Expected restore
      if (flush) begin
        pending_restore_q <= 1'b1;
        pending_flush_q   <= 1'b1;
        pending_map_q     <= committed_map_next;
        pending_head_q    <= committed_head_next;
        pending_age_q     <= '0;
      end else if (kill) begin
        pending_restore_q <= 1'b1;
        pending_flush_q   <= 1'b0;
        pending_tag_q     <= winner_tag;
        pending_cover_q   <= tag_cover_q[winner_tag.index];
        pending_rob_q     <= tag_rob_q[winner_tag.index];
        pending_map_q     <= tag_map_q[winner_tag.index];
        pending_head_q    <= tag_head_q[winner_tag.index];
        pending_age_q     <= '0;
      end else if (restore.valid) begin
        pending_restore_q <= 1'b0;
        pending_age_q     <= '0;
      end else if (pending_restore_q && pending_age_q != '1) begin
        pending_age_q <= pending_age_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Property terms
  // ==========================================================================
  logic restore_expected;
  logic restore_correct;

  assign restore_expected = !restore.valid || pending_restore_q;
  assign restore_correct  = !restore.valid ||
                            (restore.map == pending_map_q &&
                             restore.freelist_head == pending_head_q);

  // ==========================================================================
  // Inductive invariants
  // ==========================================================================
  // Relations within the shadow model and between it and the three units
  // that hold in every reachable state. Together with the two properties
  // they are inductive in one step.
  function automatic logic [TAG_INDEX_W:0] tag_offset(input tag_t first, input tag_t second);
    return {second.wrap, second.index} - {first.wrap, first.index};
  endfunction

  // Map after laying the logged destinations of length entries from start
  // over base, later entries winning
  function automatic rename_map_t replay_map(input rename_map_t base, input rob_t start,
                                             input logic [ROB_INDEX_W:0] length,
                                             input log_entry_t [ROB_ENTRIES-1:0] entries);
    rename_map_t map;
    map = base;
    for (int step = 0; step < ROB_ENTRIES; step++) begin
      log_entry_t entry;
      entry = entries[ROB_INDEX_W'(start.index + ROB_INDEX_W'(step))];
      if ((ROB_INDEX_W + 1)'(step) < length && entry.destination_valid) begin
        map[entry.destination_logical] = entry.destination_physical;
      end
    end
    return map;
  endfunction

  function automatic freelist_head_t replay_head(input freelist_head_t base, input rob_t start,
                                                 input logic [ROB_INDEX_W:0] length,
                                                 input log_entry_t [ROB_ENTRIES-1:0] entries);
    freelist_head_t head;
    head = base;
    for (int step = 0; step < ROB_ENTRIES; step++) begin
      if ((ROB_INDEX_W + 1)'(step) < length &&
          entries[ROB_INDEX_W'(start.index + ROB_INDEX_W'(step))].destination_valid) begin
        head = freelist_add(head, SLOT_COUNT_W'(1));
      end
    end
    return head;
  endfunction

  function automatic logic range_written(input rob_t start, input logic [ROB_INDEX_W:0] length,
                                         input logic [ROB_ENTRIES-1:0] written);
    logic all;
    all = 1'b1;
    for (int step = 0; step < ROB_ENTRIES; step++) begin
      if ((ROB_INDEX_W + 1)'(step) < length && !written[ROB_INDEX_W'(start.index + ROB_INDEX_W'(step))]) begin
        all = 1'b0;
      end
    end
    return all;
  endfunction

  function automatic logic owner_live(input tag_t tag, input tag_mask_t live,
                                      input logic [TAGS-1:0] wrap);
    return live[tag.index] && wrap[tag.index] == tag.wrap;
  endfunction

  logic [TAG_INDEX_W:0]   tag_span;
  logic [TAGS-1:0]        expected_wrap;
  tag_mask_t              range_live;
  logic [ROB_ENTRIES-1:0] entry_in_window;
  rob_t [ROB_ENTRIES-1:0] entry_rob;
  rename_map_t            window_map;
  freelist_head_t         window_head;
  logic                   invariant_tags;
  logic                   invariant_rob;
  logic                   rob_size_ok;
  logic [ROB_ENTRIES-1:0] rob_bad;
  tag_mask_t              rob_tags_bad;
  tag_mask_t              rob_links_bad;
  tag_mask_t              rob_pairs_bad;
  logic                   invariant_rob_pairs;
  logic [ROB_ENTRIES-1:0] chain_bad;
  tag_mask_t              chain_tags_bad;
  logic                   invariant_rob_tags;
  logic                   invariant_rob_links;
  logic                   invariant_log;
  logic                   invariant_chain;
  logic                   invariant_chain_tags;
  logic                   invariant_rename;
  logic                   invariant_checkpoints;
  logic                   invariant_covers;
  logic                   invariant_walker;
  logic                   covers_pointer;
  logic                   covers_owned;
  logic [TAGS-1:0]        covers_tag_bad;
  logic                   walker_block;
  logic                   walker_base;
  logic                   walker_walk;

  // Tag window and ROB window
  always_comb begin
    tag_span = tag_offset(head_tag_q, next_tag_q);
    for (int index = 0; index < TAGS; index++) begin
      tag_t tag;
      expected_wrap[index] = (TAG_INDEX_W'(index) >= head_tag_q.index) ? head_tag_q.wrap
                                                                      : ~head_tag_q.wrap;
      tag.wrap  = expected_wrap[index];
      tag.index = TAG_INDEX_W'(index);
      range_live[index] = tag_offset(head_tag_q, tag) < tag_span;
    end
    for (int entry = 0; entry < ROB_ENTRIES; entry++) begin
      entry_rob[entry].index = ROB_INDEX_W'(entry);
      entry_rob[entry].wrap  = (ROB_INDEX_W'(entry) >= rob_head_q.index) ? rob_head_q.wrap
                                                                         : ~rob_head_q.wrap;
      entry_in_window[entry] = (ROB_INDEX_W + 2)'(rob_distance(rob_head_q, entry_rob[entry])) <
                               rob_used;
    end

    invariant_tags = (tag_span <= (TAG_INDEX_W + 1)'(TAGS)) && (live_q == range_live) &&
                     ((resolvable_q & ~live_q) == '0) &&
                     ((TAG_INDEX_W + 1)'(live_count) == tag_span);
    for (int index = 0; index < TAGS; index++) begin
      if (live_q[index] && wrap_q[index] != expected_wrap[index]) begin
        invariant_tags = 1'b0;
      end
    end

    // Branch entries and live tags point at each other, in the same order
    rob_bad       = '0;
    rob_tags_bad  = '0;
    rob_links_bad = '0;
    for (int entry = 0; entry < ROB_ENTRIES; entry++) begin
      tag_t tag;
      tag = entry_log_q[entry].tag;
      if (entry_in_window[entry] && entry_log_q[entry].branch &&
          (!owner_live(tag, live_q, wrap_q) || tag_rob_q[tag.index] != entry_rob[entry])) begin
        rob_bad[entry] = 1'b1;
      end
    end
    for (int index = 0; index < TAGS; index++) begin
      tag_t                   tag;
      rob_t                   entry;
      logic [TAG_INDEX_W-1:0] previous;
      tag.wrap  = wrap_q[index];
      tag.index = TAG_INDEX_W'(index);
      entry     = tag_rob_q[index];
      previous  = TAG_INDEX_W'(index) - 1'b1;
      if (live_q[index]) begin
        if (entry != entry_rob[entry.index] || !entry_in_window[entry.index] ||
            !entry_log_q[entry.index].branch || entry_log_q[entry.index].tag != tag) begin
          rob_tags_bad[index] = 1'b1;
        end
        if (tag != head_tag_q &&
            (!live_q[previous] || !rob_older(tag_rob_q[previous], tag_rob_q[index]))) begin
          rob_links_bad[index] = 1'b1;
        end
        for (int entry_index = 0; entry_index < ROB_ENTRIES; entry_index++) begin
          if (entry_in_window[entry_index] && entry_log_q[entry_index].branch &&
              rob_older(entry_rob[entry_index], tag_rob_q[index]) &&
              (tag == head_tag_q || rob_older(tag_rob_q[previous], entry_rob[entry_index]))) begin
            rob_links_bad[index] = 1'b1;
          end
        end
      end
    end

    // Tag order and ROB order agree for every pair of live tags
    rob_pairs_bad = '0;
    for (int first = 0; first < TAGS; first++) begin
      for (int second = 0; second < TAGS; second++) begin
        tag_t first_tag;
        tag_t second_tag;
        first_tag.wrap   = wrap_q[first];
        first_tag.index  = TAG_INDEX_W'(first);
        second_tag.wrap  = wrap_q[second];
        second_tag.index = TAG_INDEX_W'(second);
        if (live_q[first] && live_q[second] &&
            tag_older(first_tag, second_tag) != rob_older(tag_rob_q[first], tag_rob_q[second])) begin
          rob_pairs_bad[first] = 1'b1;
        end
      end
    end

    rob_size_ok         = rob_used <= (ROB_INDEX_W + 2)'(ROB_ENTRIES);
    invariant_rob       = rob_size_ok && rob_bad == '0;
    invariant_rob_tags  = rob_tags_bad == '0;
    invariant_rob_links = rob_links_bad == '0;
    invariant_rob_pairs = rob_pairs_bad == '0;
  end

  // Rename log, committed state and the map chain along the ROB window
  always_comb begin
    invariant_log = (u_walker.u_rename_log.log_walker_rob_head_q == rob_head_q) &&
                    (u_walker.log_walker_committed_map_q == committed_map_q) &&
                    (u_walker.log_walker_committed_head_q == committed_head_q);
    for (int entry = 0; entry < ROB_ENTRIES; entry++) begin
      if (entry_in_window[entry] && !written_q[entry]) begin
        invariant_log = 1'b0;
      end
    end

    chain_bad      = '0;
    chain_tags_bad = '0;
    for (int entry = 0; entry < ROB_ENTRIES; entry++) begin
      rename_map_t    before_map;
      freelist_head_t before_head;
      if (ROB_INDEX_W'(entry) == rob_head_q.index) begin
        before_map  = committed_map_q;
        before_head = committed_head_q;
      end else begin
        before_map  = entry_map_q[ROB_INDEX_W'(entry) - 1'b1];
        before_head = entry_head_q[ROB_INDEX_W'(entry) - 1'b1];
      end
      if (entry_in_window[entry] &&
          (entry_map_q[entry] != replay_map(before_map, entry_rob[entry], 1, entry_log_q) ||
           entry_head_q[entry] != replay_head(before_head, entry_rob[entry], 1, entry_log_q))) begin
        chain_bad[entry] = 1'b1;
      end
    end
    for (int index = 0; index < TAGS; index++) begin
      if (live_q[index] && (tag_map_q[index] != entry_map_q[tag_rob_q[index].index] ||
                            tag_head_q[index] != entry_head_q[tag_rob_q[index].index])) begin
        chain_tags_bad[index] = 1'b1;
      end
    end
    invariant_chain      = chain_bad == '0;
    invariant_chain_tags = chain_tags_bad == '0;

    // Rename side
    if (rob_used == '0) begin
      window_map  = committed_map_q;
      window_head = committed_head_q;
    end else begin
      window_map  = entry_map_q[ROB_INDEX_W'(rob_tail_q.index - 1'b1)];
      window_head = entry_head_q[ROB_INDEX_W'(rob_tail_q.index - 1'b1)];
    end
    invariant_rename = (u_checkpoint_store.group_map == speculative_map_q);
    if (pending_restore_q) begin
      if (pending_map_q != window_map || pending_head_q != window_head) begin
        invariant_rename = 1'b0;
      end
    end else if (speculative_map_q != window_map || speculative_head_q != window_head) begin
      invariant_rename = 1'b0;
    end
  end

  // Log rows outside the generate scope
  logic [ROB_ENTRIES-1:0] log_row_ok;

  for (genvar entry = 0; entry < ROB_ENTRIES; entry++) begin : g_log_row
    assign log_row_ok[entry] = !written_q[entry] ||
        u_walker.u_rename_log.g_bank[entry % WIDTH].rows_q[entry / WIDTH] == entry_log_q[entry];
  end

  // Checkpoints, covering pointer and the covering record of each branch
  checkpoint_t [CHECKPOINTS-1:0] checkpoint_word;

  for (genvar id = 0; id < CHECKPOINTS; id++) begin : g_checkpoint_word
    assign checkpoint_word[id] = u_checkpoint_store.u_checkpoint_ram.g_flops.memory_view[id];
  end

  always_comb begin
    tag_t capture_owner;
    capture_owner = u_checkpoint_store.checkpoint_owner_q[u_checkpoint_store.capture_id_q];

    invariant_checkpoints = 1'b1;
    if (u_checkpoint_store.capture_valid_q && owner_live(capture_owner, live_q, wrap_q) &&
        (u_checkpoint_store.capture_data.map != tag_map_q[capture_owner.index] ||
         u_checkpoint_store.capture_data.freelist_head != tag_head_q[capture_owner.index])) begin
      invariant_checkpoints = 1'b0;
    end
    for (int id = 0; id < CHECKPOINTS; id++) begin
      tag_t owner;
      owner = u_checkpoint_store.checkpoint_owner_q[id];
      // A taken checkpoint outlives its owner by one cycle at most, in which
      // the owner's index is free, so no other branch holds that index.
      if (u_checkpoint_store.checkpoint_valid_q[id] && live_q[owner.index] &&
          wrap_q[owner.index] != owner.wrap) begin
        invariant_checkpoints = 1'b0;
      end
      if (u_checkpoint_store.checkpoint_valid_q[id] && owner_live(owner, live_q, wrap_q) &&
          !(u_checkpoint_store.capture_valid_q && u_checkpoint_store.capture_id_q == id) &&
          (checkpoint_word[id].map != tag_map_q[owner.index] ||
           checkpoint_word[id].freelist_head != tag_head_q[owner.index])) begin
        invariant_checkpoints = 1'b0;
      end
    end
    // At most one taken checkpoint has a live owner, because a second one
    // is only forced REPLAY_MAX + 1 entries past the first
    if (u_checkpoint_store.checkpoint_valid_q == '1 &&
        owner_live(u_checkpoint_store.checkpoint_owner_q[0], live_q, wrap_q) &&
        owner_live(u_checkpoint_store.checkpoint_owner_q[1], live_q, wrap_q)) begin
      invariant_checkpoints = 1'b0;
    end
    if (u_checkpoint_store.replay_count_q > REPLAY_W'(REPLAY_MAX + 1) ||
        (u_walker.state_q == 2'd2 && u_checkpoint_store.capture_valid_q)) begin
      invariant_checkpoints = 1'b0;
    end

    // Covering pointer
    covers_pointer = 1'b1;
    if (u_checkpoint_store.pointer_q.valid &&
        owner_live(u_checkpoint_store.pointer_q.owner, live_q, wrap_q) &&
        (!u_checkpoint_store.checkpoint_valid_q[u_checkpoint_store.pointer_q.id] ||
         u_checkpoint_store.checkpoint_owner_q[u_checkpoint_store.pointer_q.id] !=
         u_checkpoint_store.pointer_q.owner ||
         (ROB_INDEX_W + 1)'(u_checkpoint_store.replay_count_q) + 1'b1 !=
         rob_distance(tag_rob_q[u_checkpoint_store.pointer_q.owner.index], rob_tail_q))) begin
      covers_pointer = 1'b0;
    end

    // The pointer names a tag handed out at most REPLAY_MAX branches ago,
    // and no more branches than logged entries have followed it. While both
    // checkpoints are taken, the pointer's owner is live, so the replay
    // count is exact and a forced checkpoint is never needed.
    if (u_checkpoint_store.pointer_q.valid &&
        (tag_offset(u_checkpoint_store.pointer_q.owner, next_tag_q) == '0 ||
         tag_offset(u_checkpoint_store.pointer_q.owner, next_tag_q) - 1'b1 >
         (TAG_INDEX_W + 1)'(u_checkpoint_store.replay_count_q) ||
         tag_offset(u_checkpoint_store.pointer_q.owner, next_tag_q) >
         (TAG_INDEX_W + 1)'(REPLAY_MAX + 1))) begin
      covers_pointer = 1'b0;
    end
    if (u_checkpoint_store.checkpoint_valid_q == '1 && !block &&
        !(u_checkpoint_store.pointer_q.valid &&
          owner_live(u_checkpoint_store.pointer_q.owner, live_q, wrap_q))) begin
      covers_pointer = 1'b0;
    end

    covers_owned = 1'b1;
    for (int id = 0; id < CHECKPOINTS; id++) begin
      if (u_checkpoint_store.checkpoint_valid_q[id] &&
          owner_live(u_checkpoint_store.checkpoint_owner_q[id], live_q, wrap_q) &&
          (!(u_checkpoint_store.pointer_q.valid && u_checkpoint_store.pointer_q.id == id &&
             u_checkpoint_store.pointer_q.owner == u_checkpoint_store.checkpoint_owner_q[id]) ||
           tag_cover_q[u_checkpoint_store.checkpoint_owner_q[id].index] !=
           cover_t'{valid: 1'b1, id: CHECKPOINT_W'(id),
                    owner: u_checkpoint_store.checkpoint_owner_q[id], replay: '0})) begin
        covers_owned = 1'b0;
      end
    end

    covers_tag_bad = '0;
    for (int index = 0; index < TAGS; index++) begin
      tag_t   tag;
      cover_t covering;
      tag.wrap  = wrap_q[index];
      tag.index = TAG_INDEX_W'(index);
      covering  = tag_cover_q[index];
      if (live_q[index] && covering.replay > REPLAY_W'(REPLAY_MAX + 1)) begin
        covers_tag_bad[index] = 1'b1;
      end
      // A branch renamed after a checkpoint that is still owned is covered
      // by it
      for (int id = 0; id < CHECKPOINTS; id++) begin
        tag_t owner;
        owner = u_checkpoint_store.checkpoint_owner_q[id];
        if (live_q[index] && u_checkpoint_store.checkpoint_valid_q[id] &&
            owner_live(owner, live_q, wrap_q) && !tag_older(tag, owner) &&
            !(covering.valid && covering.id == CHECKPOINT_W'(id) && covering.owner == owner)) begin
          covers_tag_bad[index] = 1'b1;
        end
      end
      if (live_q[index] && covering.valid &&
          (covering.replay > REPLAY_W'(REPLAY_MAX) ||
           tag_offset(covering.owner, tag) > (TAG_INDEX_W + 1)'(covering.replay))) begin
        covers_tag_bad[index] = 1'b1;
      end
      if (live_q[index] && covering.valid && owner_live(covering.owner, live_q, wrap_q) &&
          !tag_older(tag, covering.owner) &&
          (!u_checkpoint_store.checkpoint_valid_q[covering.id] ||
           u_checkpoint_store.checkpoint_owner_q[covering.id] != covering.owner ||
           (ROB_INDEX_W + 1)'(covering.replay) !=
           rob_distance(tag_rob_q[covering.owner.index], tag_rob_q[index]))) begin
        covers_tag_bad[index] = 1'b1;
      end
    end

    invariant_covers = covers_pointer && covers_owned && covers_tag_bad == '0;
  end

  // Restore engine
  always_comb begin
    walker_block = (block == (u_walker.state_q != 2'd0)) && !(block && restore.valid) &&
                   (pending_restore_q == (block || restore.valid));
    if (u_walker.state_q != 2'd0 &&
        (!pending_restore_q || pending_flush_q ||
         rob_tail_q != rob_add(pending_rob_q, (ROB_INDEX_W + 1)'(1)))) begin
      walker_block = 1'b0;
    end

    walker_base = 1'b1;
    if (u_walker.state_q == 2'd1 &&
        (u_walker.winner_rob_q != pending_rob_q ||
         u_walker.base_length_k > (ROB_INDEX_W + 1)'(ROB_ENTRIES) ||
         !range_written(u_walker.base_start_k, u_walker.base_length_k, written_q) ||
         replay_map(u_walker.base_map_k, u_walker.base_start_k, u_walker.base_length_k,
                    entry_log_q) != pending_map_q ||
         replay_head(u_walker.base_head_k, u_walker.base_start_k, u_walker.base_length_k,
                     entry_log_q) != pending_head_q)) begin
      walker_base = 1'b0;
    end

    walker_walk = 1'b1;
    if (u_walker.state_q == 2'd2 &&
        (u_walker.walk_remaining_q == '0 ||
         u_walker.walk_remaining_q > (ROB_INDEX_W + 1)'(ROB_ENTRIES) ||
         !range_written(u_walker.walk_pointer_q, u_walker.walk_remaining_q, written_q) ||
         replay_map(u_walker.work_map_q, u_walker.walk_pointer_q, u_walker.walk_remaining_q,
                    entry_log_q) != pending_map_q ||
         replay_head(u_walker.work_head_q, u_walker.walk_pointer_q, u_walker.walk_remaining_q,
                     entry_log_q) != pending_head_q)) begin
      walker_walk = 1'b0;
    end
    if (u_walker.state_q == 2'd3) begin
      walker_block = 1'b0;
    end

    invariant_walker = walker_block && walker_base && walker_walk;
  end

  // Invariant split
  // Each induction task asserts one term and assumes that every term held in
  // the cycle before, so all of them together are inductive.
  localparam int unsigned RESTORE_TERMS = 13;
  localparam logic [RESTORE_TERMS-1:0] SHADOW_TERMS = 13'b1_0110_0000_0110;

  logic [RESTORE_TERMS-1:0] restore_now;
  logic [RESTORE_TERMS-1:0] restore_held_q;

  assign restore_now = {invariant_rob_pairs,
                        invariant_chain_tags, invariant_rob_links, invariant_rob_tags,
                        invariant_walker,     invariant_covers,    invariant_checkpoints,
                        invariant_rename,     invariant_chain,
                        invariant_log && log_row_ok == '1, invariant_rob, invariant_tags,
                        restore_expected && restore_correct};

  always_ff @(posedge clk_i) begin
    restore_held_q <= restore_now | {RESTORE_TERMS{!rst_ni}};
  end

  // The ROB and chain terms are asserted for one entry or tag index, a free
  // constant, which covers every index and keeps each solver call small.
  // Their assumptions from the cycle before still cover every index.
  logic [RESTORE_TERMS-1:0] restore_watched;

`ifdef FORMAL
  logic [ROB_INDEX_W-1:0] watched_index_q;

  always_ff @(posedge clk_i) begin
    watched_index_q <= watched_index_q;
  end

  always_comb begin
    restore_watched     = restore_now;
    restore_watched[2]  = rob_size_ok && !rob_bad[watched_index_q];
    restore_watched[4]  = !chain_bad[watched_index_q];
    restore_watched[9]  = !rob_tags_bad[watched_index_q];
    restore_watched[10] = !rob_links_bad[watched_index_q];
    restore_watched[11] = !chain_tags_bad[watched_index_q];
    restore_watched[12] = !rob_pairs_bad[watched_index_q];
  end

  // Finer split of the covering and walker terms, asserted one part at a
  // time while the whole terms stay assumed
  logic [5:0] restore_part;

  assign restore_part = {walker_walk, walker_base, walker_block,
                         !covers_tag_bad[TAG_INDEX_W'(watched_index_q)], covers_owned,
                         covers_pointer};
`else
  assign restore_watched = restore_now;
`endif

  // ==========================================================================
  // Depth witnesses
  // ==========================================================================
  // The base of each walk is kept until its restore, which a cover then
  // checks for the longest replay and for a tag or ROB wraparound
  logic                 walk_base;
  logic                 walk_done;
  logic                 walk_checkpoint_q;
  logic [ROB_INDEX_W:0] walk_length_q;
  rob_t                 walk_start_q;

  assign walk_base           = u_walker.state_q == 2'd1 && !flush && !kill;
  assign walk_done           = restore.valid && walk_counted && !pending_flush_q;

  always_ff @(posedge clk_i) begin
    if (walk_base) begin
      walk_checkpoint_q <= u_walker.use_checkpoint_k;
      walk_length_q     <= u_walker.base_length_k;
      walk_start_q      <= u_walker.base_start_k;
    end
  end

`ifndef FORMAL
  // ==========================================================================
  // Environment rules in simulation
  // ==========================================================================
  rename_unblocked: assume property (@(posedge clk_i) disable iff (!rst_ni)
    active && group_accepted |-> !block);
  commit_allowed: assume property (@(posedge clk_i) disable iff (!rst_ni)
    active |-> commit_count <= commit_limit);

  // ==========================================================================
  // Properties in simulation
  // ==========================================================================
  restore_pending: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active && restore.valid |-> pending_restore_q);
  restore_map: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active && restore.valid |-> restore.map == pending_map_q &&
                                restore.freelist_head == pending_head_q);
  restore_deadline: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active && pending_restore_q |-> pending_age_q <= RESTORE_AGE_W'(RESTORE_AGE_MAX));

  // ==========================================================================
  // Invariants in simulation
  // ==========================================================================
  invariant_tags_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active |-> invariant_tags);
  invariant_rob_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active |-> invariant_rob && invariant_rob_tags && invariant_rob_links && invariant_rob_pairs);
  invariant_log_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active |-> invariant_log && log_row_ok == '1);
  invariant_chain_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active |-> invariant_chain && invariant_chain_tags);
  invariant_rename_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active |-> invariant_rename);
  invariant_checkpoints_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active |-> invariant_checkpoints);
  invariant_covers_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active |-> invariant_covers);
  invariant_walker_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active |-> invariant_walker);
`else
`ifdef EBR_RESTORE_LENGTH
  function automatic logic length_selected(input logic [ROB_INDEX_W:0] length);
    return (`EBR_RESTORE_LENGTH < 9) ? length == (ROB_INDEX_W + 1)'(`EBR_RESTORE_LENGTH)
                                     : length >= (ROB_INDEX_W + 1)'(9);
  endfunction
`endif

  // ==========================================================================
  // Environment rules
  // ==========================================================================
  always_comb begin
    if (active) begin
      assume (!(block && group_accepted));
      assume (commit_count <= commit_limit);
    end
  end

  // ==========================================================================
  // Proof obligations
  // ==========================================================================
  always_comb begin
    if (rst_ni) begin
`ifdef EBR_RESTORE_SELECT
`ifdef EBR_RESTORE_SHADOW
      // The tag and ROB terms follow from each other alone
      assume ((restore_held_q & SHADOW_TERMS) == SHADOW_TERMS);
`else
      assume (restore_held_q == '1);
`endif
      assert (restore_watched[`EBR_RESTORE_SELECT]);
`endif
`ifdef EBR_RESTORE_PART
      assume (restore_held_q == '1);
`ifdef EBR_RESTORE_LENGTH
      // One replay length per task, so that each replay unrolls to a
      // constant number of log entries. Length 9 stands for 9 and more.
      if ((`EBR_RESTORE_PART == 4 && length_selected(u_walker.base_length_k)) ||
          (`EBR_RESTORE_PART == 5 && length_selected(u_walker.walk_remaining_q))) begin
        assert (restore_part[`EBR_RESTORE_PART]);
      end
`else
      assert (restore_part[`EBR_RESTORE_PART]);
`endif
`endif
`ifdef EBR_RESTORE_COVER
      cover (walk_done && walk_checkpoint_q && walk_length_q == (ROB_INDEX_W + 1)'(REPLAY_MAX));
      cover (walk_done && !walk_checkpoint_q && walk_length_q == (ROB_INDEX_W + 1)'(REPLAY_MAX));
      cover (walk_done && walk_checkpoint_q && pending_cover_q.owner.wrap != pending_tag_q.wrap);
      cover (walk_done && !walk_checkpoint_q && head_tag_q.wrap != pending_tag_q.wrap);
      cover (walk_done && walk_start_q.wrap != pending_rob_q.wrap &&
             walk_length_q == (ROB_INDEX_W + 1)'(REPLAY_MAX));
`endif
    end
  end
`endif

endmodule : ebr_restore_tb
