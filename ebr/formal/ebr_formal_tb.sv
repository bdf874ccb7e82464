// ============================================================================
// ebr_formal_tb.sv : proof harness, environment and branch-stream shadow
// ============================================================================

module ebr_formal_tb
  import ebr_config_pkg::*;
  import ebr_pkg::*;
#(
  parameter int unsigned RESULT_WAIT = 4,
  parameter int unsigned COMMIT_WAIT = 2,
  parameter int unsigned LIFE_BOUND  = 20
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,

  // Rename choices
  input  logic            [SLOT_COUNT_W-1:0]   choice_group_size_i,
  input  logic            [WIDTH-1:0]          choice_branch_i,
  input  logic            [WIDTH-1:0]          choice_destination_valid_i,
  input  lreg_t           [WIDTH-1:0]          choice_destination_logical_i,
  input  preg_t           [WIDTH-1:0]          choice_destination_physical_i,
  input  logic            [WIDTH-1:0][1:0]     choice_kind_i,
  input  logic            [WIDTH-1:0]          choice_predicted_taken_i,
  input  logic            [WIDTH-1:0]          choice_predicted_far_i,
  input  logic            [WIDTH-1:0]          choice_low_confidence_i,
  input  logic            [WIDTH-1:0]          choice_compressed_i,

  // Execute choices
  input  logic            [PORTS-1:0]          choice_result_valid_i,
  input  logic            [PORTS-1:0][TAG_INDEX_W-1:0] choice_result_index_i,
  input  logic            [PORTS-1:0]          choice_result_taken_i,
  input  logic            [PORTS-1:0]          choice_result_far_i,

  // ROB choices
  input  logic            [SLOT_COUNT_W-1:0]   choice_commit_count_i,
  input  logic                                 choice_flush_i
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam pc_t         BRANCH_PC     = 64'h0000_0000_0000_0100;
  localparam pc_t         TARGET_NEAR   = 64'h0000_0000_0000_1000;
  localparam pc_t         TARGET_FAR    = 64'h0000_0000_0000_2000;
  localparam int unsigned AGE_W         = $clog2(LIFE_BOUND + 2);
  localparam int unsigned RESTORE_AGE_W = $clog2(RESTORE_LIMIT + 2);
  localparam logic [CSR_ADDRESS_W-1:0] CONTROL_ADDRESS = 12'h000;

  // Kill visible in t+2 and restore no later than t+RESTORE_LIMIT
  localparam int unsigned RESTORE_AGE_MAX = RESTORE_LIMIT - 2;

  // ==========================================================================
  // Reset release
  // ==========================================================================
  // The block ignores its inputs for two edges after rst_ni rises. The next
  // cycle writes the control register, and the environment and the checks
  // start in the cycle after that.
  logic [2:0] release_q;
  logic       configure;
  logic       active;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= '0;
    end else begin
      release_q <= {release_q[1:0], 1'b1};
    end
  end

  assign configure = release_q[1] & ~release_q[2];
  assign active    = release_q[2];

  // ==========================================================================
  // Register setup
  // ==========================================================================
  // The mispredict-under-mispredict event is raised inside the block, so
  // early recovery could act with every event port idle. The setup write
  // clears the early enable and every class enable to keep it out.
  csr_request_t csr_request;

  always_comb begin
    csr_request = '0;
    if (configure) begin
      csr_request.valid   = 1'b1;
      csr_request.write   = 1'b1;
      csr_request.address = CONTROL_ADDRESS;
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
  // Design under test
  // ==========================================================================
  rename_group_t             rename_group;
  rename_status_t            status;
  restore_t                  restore;
  commit_t                   commit;
  resolution_t [PORTS-1:0]   result;
  kill_t                     kill;
  redirect_t                 redirect;
  logic                      csr_ready;
  csr_response_t             csr_response;

  ebr_top u_dut (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .rename_ebr_group_i  (rename_group),
    .ebr_rename_status_o (status),
    .ebr_rename_restore_o(restore),
    .rob_ebr_commit_i    (commit),
    .execute_ebr_result_i(result),
    .ebr_core_kill_o     (kill),
    .ebr_fetch_redirect_o(redirect),
    .core_ebr_event_i    ('0),
    .csr_ebr_request_i   (csr_request),
    .ebr_csr_ready_o     (csr_ready),
    .ebr_csr_response_o  (csr_response)
  );

  // ==========================================================================
  // Model state
  // ==========================================================================
  // ROB
  rob_t                               rob_head_q;
  rob_t                               rob_tail_q;
  logic           [ROB_ENTRIES-1:0]   entry_branch_q;
  tag_t           [ROB_ENTRIES-1:0]   entry_tag_q;
  rename_map_t    [ROB_ENTRIES-1:0]   entry_map_q;
  freelist_head_t [ROB_ENTRIES-1:0]   entry_head_q;
  logic           [1:0]               commit_wait_q;

  // Rename
  rename_map_t                        speculative_map_q;
  freelist_head_t                     speculative_head_q;
  rename_map_t                        committed_map_q;
  freelist_head_t                     committed_head_q;

  // Branch stream
  tag_t                               next_tag_q;
  tag_t                               head_tag_q;
  tag_mask_t                          live_q;
  logic           [TAGS-1:0]          wrap_q;
  rob_t           [TAGS-1:0]          tag_rob_q;
  logic           [TAGS-1:0]          conditional_q;
  logic           [TAGS-1:0]          current_taken_q;
  logic           [TAGS-1:0]          current_far_q;
  logic           [TAGS-1:0]          resulted_q;
  logic           [TAGS-1:0][1:0]     result_age_q;
  logic           [TAGS-1:0][AGE_W-1:0] allocation_age_q;
  tag_mask_t                          squashed_q;
  tag_mask_t                          killed_q;
  tag_mask_t                          killed_before_q;
  logic                               flush_q;

  // Resolution pipeline
  logic           [PORTS-1:0]         mispredict_q;
  tag_t           [PORTS-1:0]         mispredict_tag_q;
  logic           [PORTS-1:0]         mispredict_taken_q;
  logic           [PORTS-1:0]         mispredict_far_q;
  tag_t                               recovery_tag_q;

  // Expected outputs
  logic                               expected_kill_q;
  tag_t                               expected_tag_q;
  rob_t                               expected_rob_q;
  tag_mask_t                          expected_mask_q;
  logic                               pending_restore_q;
  rename_map_t                        pending_map_q;
  freelist_head_t                     pending_head_q;
  logic           [RESTORE_AGE_W-1:0] pending_age_q;

  // Tag lives for the progress bound
  logic           [TAGS-1:0][AGE_W-1:0] dut_live_age_q;
  logic           [TAGS-1:0][AGE_W-1:0] shadow_live_age_q;

  // ==========================================================================
  // Rename group
  // ==========================================================================
  logic [ROB_INDEX_W+1:0]               rob_used;
  logic [SLOT_COUNT_W-1:0]              group_size;
  logic [SLOT_COUNT_W-1:0]              group_branches;
  logic                                 group_accepted;
  rename_map_t                          map_before;
  freelist_head_t                       head_before;
  rename_map_t                          running_map;
  freelist_head_t                       running_head;
  tag_t                                 running_tag;
  rename_map_t    [WIDTH-1:0]           slot_map;
  freelist_head_t [WIDTH-1:0]           slot_head;
  tag_t           [WIDTH-1:0]           slot_tag;
  tag_mask_t                            allocated;

  always_comb begin
    rob_used = (ROB_INDEX_W + 2)'(rob_distance(rob_head_q, rob_tail_q));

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
    if (!active || status.block || TAG_COUNT_W'(group_branches) > status.free_tags) begin
      group_size = '0;
    end
    group_accepted = (group_size != '0);

    // Rename applies a restore before the group of the same cycle
    map_before  = restore.valid ? restore.map : speculative_map_q;
    head_before = restore.valid ? restore.freelist_head : speculative_head_q;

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
      this_slot.destination_physical =
          (choice_destination_physical_i[slot] >= PREG_W'(PHYS_REGS))
          ? choice_destination_physical_i[slot] - PREG_W'((1 << PREG_W) - PHYS_REGS)
          : choice_destination_physical_i[slot];
      this_slot.branch               = choice_branch_i[slot];

      // Branch record
      this_slot.info.pc          = BRANCH_PC;
      this_slot.info.compressed  = choice_compressed_i[slot];
      unique case (choice_kind_i[slot])
        2'd0:    this_slot.info.kind = KIND_CONDITIONAL;
        2'd1:    this_slot.info.kind = KIND_JUMP;
        2'd2:    this_slot.info.kind = KIND_INDIRECT;
        default: this_slot.info.kind = KIND_CALL;
      endcase
      this_slot.info.predicted_taken  = (choice_kind_i[slot] == 2'd0)
                                        ? choice_predicted_taken_i[slot] : 1'b1;
      this_slot.info.predicted_target = choice_predicted_far_i[slot] ? TARGET_FAR
                                                                     : TARGET_NEAR;
      this_slot.info.low_confidence   = choice_low_confidence_i[slot];

      // Map and head after the slot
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
  // Execute results
  // ==========================================================================
  tag_mask_t                  deadline;
  logic [TAG_INDEX_W-1:0]     deadline_first;
  logic [TAG_INDEX_W-1:0]     deadline_second;
  logic [1:0]                 deadline_count;
  logic [PORTS-1:0]           port_valid;
  logic [PORTS-1:0][TAG_INDEX_W-1:0] port_index;
  logic [PORTS-1:0]           port_granted;
  tag_mask_t                  presented;

  always_comb begin
    deadline        = '0;
    deadline_first  = '0;
    deadline_second = '0;
    deadline_count  = '0;
    for (int index = 0; index < TAGS; index++) begin
      deadline[index] = live_q[index] && !resulted_q[index] &&
                        allocation_age_q[index] >= AGE_W'(RESULT_WAIT - 1);
    end
    for (int index = TAGS - 1; index >= 0; index--) begin
      if (deadline[index]) begin
        deadline_second = deadline_first;
        deadline_first  = TAG_INDEX_W'(index);
      end
    end
    for (int index = 0; index < TAGS; index++) begin
      deadline_count = deadline_count + 2'(deadline[index]);
    end

    presented  = '0;
    port_valid = choice_result_valid_i;
    port_index = choice_result_index_i;

`ifdef EBR_FORMAL_FAIR
    // Fairness: a result that reaches its deadline is put on a port. Tags
    // that share a deadline were handed out together, so there are at most
    // WIDTH of them and PORTS is not smaller.
    if (deadline_count == 2'd1 &&
        !(port_valid[0] && port_index[0] == deadline_first) &&
        !(port_valid[1] && port_index[1] == deadline_first)) begin
      if (port_valid[0]) begin
        port_valid[1] = 1'b1;
        port_index[1] = deadline_first;
      end else begin
        port_valid[0] = 1'b1;
        port_index[0] = deadline_first;
      end
    end else if (deadline_count >= 2'd2 &&
                 !(port_valid == '1 && port_index[0] == deadline_second &&
                   port_index[1] == deadline_first)) begin
      port_valid    = '1;
      port_index[0] = deadline_first;
      port_index[1] = deadline_second;
    end
`endif

    for (int port = 0; port < PORTS; port++) begin
      logic [TAG_INDEX_W-1:0] index;
      logic                   allowed;
      index   = port_index[port];
      allowed = !resulted_q[index] &&
                (live_q[index] || squashed_q[index] || killed_before_q[index]);
      if (presented[index]) begin
        allowed = 1'b0;
      end
      port_granted[port]      = active && port_valid[port] && allowed;
      if (port_granted[port]) begin
        presented[index] = 1'b1;
      end
      result[port].valid      = port_granted[port];
      result[port].tag.wrap   = wrap_q[index];
      result[port].tag.index  = index;
      result[port].taken      = conditional_q[index] ? choice_result_taken_i[port] : 1'b1;
      result[port].target     = choice_result_far_i[port] ? TARGET_FAR : TARGET_NEAR;
    end
  end

  // ==========================================================================
  // Commit and flush
  // ==========================================================================
  logic [SLOT_COUNT_W-1:0]    commit_limit;
  logic [SLOT_COUNT_W-1:0]    commit_count;
  tag_mask_t                  committed;
  logic [SLOT_COUNT_W-1:0]    committed_branches;
  rob_t                       rob_head_next;
  rename_map_t                committed_map_next;
  freelist_head_t             committed_head_next;
  logic                       flush;

  always_comb begin
    logic open;
    open         = 1'b1;
    commit_limit = '0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      rob_t entry;
      entry = rob_add(rob_head_q, (ROB_INDEX_W + 1)'(slot));
      if ((ROB_INDEX_W + 2)'(slot) >= rob_used) begin
        open = 1'b0;
      end else if (entry_branch_q[entry.index] &&
                   !(resulted_q[entry_tag_q[entry.index].index] &&
                     result_age_q[entry_tag_q[entry.index].index] == 2'd3)) begin
        open = 1'b0;
      end
      if (open) begin
        commit_limit = SLOT_COUNT_W'(slot + 1);
      end
    end

    commit_count = (choice_commit_count_i > commit_limit) ? commit_limit
                                                          : choice_commit_count_i;
`ifdef EBR_FORMAL_FAIR
    if (commit_wait_q >= 2'(COMMIT_WAIT)) begin
      commit_count = commit_limit;
    end
`endif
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
        if (entry_branch_q[entry.index]) begin
          committed[entry_tag_q[entry.index].index] = 1'b1;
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
  // Shadow resolution and oldest select
  // ==========================================================================
  logic [PORTS-1:0]           wrong_r1;
  logic [PORTS-1:0]           candidate_r2;
  logic                       winner_valid;
  tag_t                       winner_tag;
  logic                       winner_taken;
  logic                       winner_far;
  rob_t                       winner_rob;
  tag_mask_t                  winner_mask;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      logic [TAG_INDEX_W-1:0] index;
      logic                   kept;
      index = result[port].tag.index;
      kept  = result[port].valid && live_q[index] && !flush;
      wrong_r1[port] = kept &&
                       ((result[port].taken != current_taken_q[index]) ||
                        (result[port].taken &&
                         choice_result_far_i[port] != current_far_q[index]));
    end

    // A recovery in progress keeps the older-or-equal candidates only
    for (int port = 0; port < PORTS; port++) begin
      tag_t tag;
      tag = mispredict_tag_q[port];
      candidate_r2[port] = mispredict_q[port] && live_q[tag.index] &&
                           wrap_q[tag.index] == tag.wrap &&
                           !(status.block && tag_older(recovery_tag_q, tag));
    end

    winner_valid = active && !flush && (candidate_r2 != '0);
    winner_tag   = mispredict_tag_q[0];
    winner_taken = mispredict_taken_q[0];
    winner_far   = mispredict_far_q[0];
    for (int port = 1; port < PORTS; port++) begin
      if (candidate_r2[port] &&
          (!candidate_r2[0] || tag_older(mispredict_tag_q[port], winner_tag))) begin
        winner_tag   = mispredict_tag_q[port];
        winner_taken = mispredict_taken_q[port];
        winner_far   = mispredict_far_q[port];
      end
    end
    winner_rob = tag_rob_q[winner_tag.index];

    for (int index = 0; index < TAGS; index++) begin
      tag_t tag;
      tag.wrap  = wrap_q[index];
      tag.index = TAG_INDEX_W'(index);
      winner_mask[index] = !(live_q[index] &&
                             (tag == winner_tag || tag_older(tag, winner_tag)));
    end
  end

  // ==========================================================================
  // Model update
  // ==========================================================================
  tag_mask_t live_next;
  tag_mask_t squashed_now;

  always_comb begin
    live_next    = (live_q & ~committed) | allocated;
    squashed_now = '0;
    if (flush) begin
      squashed_now = live_next;
      live_next    = '0;
    end else if (winner_valid) begin
      squashed_now = live_next & winner_mask;
      live_next    = live_next & ~winner_mask;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rob_head_q         <= '0;
      rob_tail_q         <= '0;
      entry_branch_q     <= '0;
      entry_tag_q        <= '0;
      entry_map_q        <= '0;
      entry_head_q       <= '0;
      commit_wait_q      <= '0;
      for (int register = 0; register < LOG_REGS; register++) begin
        speculative_map_q[register] <= PREG_W'(register);
        committed_map_q[register]   <= PREG_W'(register);
      end
      speculative_head_q <= '0;
      committed_head_q   <= '0;
      next_tag_q         <= '0;
      head_tag_q         <= '0;
      live_q             <= '0;
      wrap_q             <= '0;
      tag_rob_q          <= '0;
      conditional_q      <= '0;
      current_taken_q    <= '0;
      current_far_q      <= '0;
      resulted_q         <= '0;
      result_age_q       <= '0;
      allocation_age_q   <= '0;
      squashed_q         <= '0;
      killed_q           <= '0;
      killed_before_q    <= '0;
      flush_q            <= 1'b0;
      mispredict_q       <= '0;
      mispredict_tag_q   <= '0;
      mispredict_taken_q <= '0;
      mispredict_far_q   <= '0;
      recovery_tag_q     <= '0;
      expected_kill_q    <= 1'b0;
      expected_tag_q     <= '0;
      expected_rob_q     <= '0;
      expected_mask_q    <= '0;
      pending_restore_q  <= 1'b0;
      pending_map_q      <= '0;
      pending_head_q     <= '0;
      pending_age_q      <= '0;
    end else begin
      // Rename model
      if (group_accepted) begin
        speculative_map_q  <= running_map;
        speculative_head_q <= running_head;
      end else if (restore.valid) begin
        speculative_map_q  <= restore.map;
        speculative_head_q <= restore.freelist_head;
      end

      // ROB entries of the group
      for (int slot = 0; slot < WIDTH; slot++) begin
        if (rename_group.slot[slot].valid) begin
          rob_t entry;
          entry = rename_group.slot[slot].rob;
          entry_branch_q[entry.index] <= rename_group.slot[slot].branch;
          entry_tag_q[entry.index]    <= slot_tag[slot];
          entry_map_q[entry.index]    <= slot_map[slot];
          entry_head_q[entry.index]   <= slot_head[slot];
        end
      end

      // Branch records of the group
      for (int slot = 0; slot < WIDTH; slot++) begin
        if (rename_group.slot[slot].valid && rename_group.slot[slot].branch) begin
          logic [TAG_INDEX_W-1:0] index;
          index = slot_tag[slot].index;
          wrap_q[index]          <= slot_tag[slot].wrap;
          tag_rob_q[index]       <= rename_group.slot[slot].rob;
          conditional_q[index]   <= rename_group.slot[slot].info.kind == KIND_CONDITIONAL;
          current_taken_q[index] <= rename_group.slot[slot].info.predicted_taken;
          current_far_q[index]   <= choice_predicted_far_i[slot];
        end
      end

      // Results
      for (int index = 0; index < TAGS; index++) begin
        if (allocated[index]) begin
          resulted_q[index]   <= 1'b0;
          result_age_q[index] <= '0;
        end else if (resulted_q[index] && result_age_q[index] != 2'd3) begin
          result_age_q[index] <= result_age_q[index] + 2'd1;
        end
      end
      for (int port = 0; port < PORTS; port++) begin
        if (result[port].valid && !allocated[result[port].tag.index]) begin
          resulted_q[result[port].tag.index]   <= 1'b1;
          result_age_q[result[port].tag.index] <= 2'd1;
        end
      end

      // Ages
      for (int index = 0; index < TAGS; index++) begin
        if (allocated[index] || !live_next[index]) begin
          allocation_age_q[index] <= '0;
        end else if (allocation_age_q[index] != '1) begin
          allocation_age_q[index] <= allocation_age_q[index] + 1'b1;
        end
      end

      // Resolution pipeline
      mispredict_q <= wrong_r1;
      for (int port = 0; port < PORTS; port++) begin
        mispredict_tag_q[port]   <= result[port].tag;
        mispredict_taken_q[port] <= result[port].taken;
        mispredict_far_q[port]   <= choice_result_far_i[port];
      end

      expected_kill_q <= winner_valid;
      if (winner_valid) begin
        expected_tag_q                     <= winner_tag;
        expected_rob_q                     <= winner_rob;
        expected_mask_q                    <= winner_mask;
        recovery_tag_q                     <= winner_tag;
        current_taken_q[winner_tag.index]  <= winner_taken;
        current_far_q[winner_tag.index]    <= winner_far;
      end

      // Tag accounting
      // Results for a killed tag may come in the two cycles after the
      // squash edge, for a flushed tag only in the one cycle after it.
      live_q          <= live_next;
      squashed_q      <= squashed_now;
      killed_q        <= flush ? '0 : squashed_now;
      killed_before_q <= killed_q;
      flush_q         <= flush;
      // A flush leaves the next tag where it was before a group of the same
      // cycle, so the group's tags are handed out again.
      if (flush) begin
        head_tag_q <= next_tag_q;
      end else begin
        head_tag_q <= tag_add(head_tag_q, TAG_COUNT_W'(committed_branches));
        if (winner_valid) begin
          next_tag_q <= tag_add(winner_tag, TAG_COUNT_W'(1));
        end else begin
          next_tag_q <= running_tag;
        end
      end

      // ROB pointers
      rob_head_q       <= rob_head_next;
      committed_map_q  <= committed_map_next;
      committed_head_q <= committed_head_next;
      if (flush) begin
        rob_tail_q <= rob_head_next;
      end else if (winner_valid) begin
        rob_tail_q <= rob_add(winner_rob, (ROB_INDEX_W + 1)'(1));
      end else begin
        rob_tail_q <= rob_add(rob_tail_q, (ROB_INDEX_W + 1)'(group_size));
      end
      if (active && commit_count < commit_limit) begin
        if (commit_wait_q != '1) begin
          commit_wait_q <= commit_wait_q + 2'd1;
        end
      end else begin
        commit_wait_q <= '0;
      end

      // Expected restore
      if (flush) begin
        pending_restore_q <= 1'b1;
        pending_map_q     <= committed_map_next;
        pending_head_q    <= committed_head_next;
        pending_age_q     <= '0;
      end else if (winner_valid) begin
        pending_restore_q <= 1'b1;
        pending_map_q     <= entry_map_q[winner_rob.index];
        pending_head_q    <= entry_head_q[winner_rob.index];
        pending_age_q     <= '0;
      end else if (restore.valid) begin
        pending_restore_q <= 1'b0;
        pending_age_q     <= '0;
      end else if (pending_restore_q && pending_age_q != '1) begin
        pending_age_q <= pending_age_q + 1'b1;
      end
    end
  end

  // Life of every tag inside the block and in the shadow model
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dut_live_age_q    <= '0;
      shadow_live_age_q <= '0;
    end else begin
      for (int index = 0; index < TAGS; index++) begin
        if (!u_dut.boq_live_q[index]) begin
          dut_live_age_q[index] <= '0;
        end else if (dut_live_age_q[index] != '1) begin
          dut_live_age_q[index] <= dut_live_age_q[index] + 1'b1;
        end
        if (!live_q[index]) begin
          shadow_live_age_q[index] <= '0;
        end else if (shadow_live_age_q[index] != '1) begin
          shadow_live_age_q[index] <= shadow_live_age_q[index] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Property terms
  // ==========================================================================
  logic [TAG_COUNT_W-1:0] live_count;
  logic                   reuse_of_live;
  logic                   life_within_bound;
  logic                   shadow_life_within_bound;
  tag_mask_t              shadow_late;

  always_comb begin
    live_count = '0;
    for (int index = 0; index < TAGS; index++) begin
      live_count = live_count + TAG_COUNT_W'(live_q[index]);
    end

    reuse_of_live = |(allocated & live_q);

    life_within_bound = 1'b1;
    for (int index = 0; index < TAGS; index++) begin
      if (dut_live_age_q[index] > AGE_W'(LIFE_BOUND)) begin
        life_within_bound = 1'b0;
      end
      shadow_late[index] = shadow_live_age_q[index] > AGE_W'(LIFE_BOUND);
    end
    shadow_life_within_bound = (shadow_late == '0);
  end

  // ==========================================================================
  // Inductive invariants
  // ==========================================================================
  // Relations within the shadow model and between it and the block that
  // hold in every reachable state after reset. Induction needs them on top
  // of the properties, and each has a proof task of its own.
  function automatic logic [TAG_INDEX_W:0] tag_offset(input tag_t first, input tag_t second);
    return {second.wrap, second.index} - {first.wrap, first.index};
  endfunction

  function automatic pc_t target_of(input logic far);
    return far ? TARGET_FAR : TARGET_NEAR;
  endfunction

  logic [TAG_INDEX_W:0]   tag_span;
  logic [TAGS-1:0]        expected_wrap;
  tag_mask_t              range_live;
  logic                   invariant_reset;
  logic                   invariant_idle;
  logic                   invariant_setup;
  logic                   invariant_tag_range;
  logic                   invariant_rob_entries;
  logic                   invariant_rob_tags;
  logic                   invariant_rob_links;
  logic                   invariant_rob_pairs;
  logic                   invariant_rob_back;
  logic                   invariant_result_age;
  logic                   invariant_shadow_pipe;
  logic                   invariant_queue;
  logic                   invariant_records;
  logic                   invariant_candidates;
  logic                   invariant_progress;
  logic                   invariant_kill;
  logic                   invariant_log;

  // Tag window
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

    invariant_tag_range = (tag_span <= (TAG_INDEX_W + 1)'(TAGS)) && (live_q == range_live);
    for (int index = 0; index < TAGS; index++) begin
      if (live_q[index] && wrap_q[index] != expected_wrap[index]) begin
        invariant_tag_range = 1'b0;
      end
    end
  end

  // Branches in ROB order carry consecutive tags from the head tag
  // Written entry by entry and tag by tag with wrap-safe compares and no
  // running count, so that each induction step compares neighbours only.
  logic [ROB_ENTRIES-1:0] entry_in_window;
  rob_t [ROB_ENTRIES-1:0] entry_rob;

  always_comb begin
    for (int entry = 0; entry < ROB_ENTRIES; entry++) begin
      entry_rob[entry].index = ROB_INDEX_W'(entry);
      entry_rob[entry].wrap  = (ROB_INDEX_W'(entry) >= rob_head_q.index) ? rob_head_q.wrap
                                                                         : ~rob_head_q.wrap;
      entry_in_window[entry] = (ROB_INDEX_W + 2)'(rob_distance(rob_head_q, entry_rob[entry])) <
                               rob_used;
    end

    // Every branch entry names a live tag, and that tag points back at it
    invariant_rob_entries = (rob_used <= (ROB_INDEX_W + 2)'(ROB_ENTRIES)) &&
                            ((TAG_INDEX_W + 1)'(live_count) == tag_span);
    invariant_rob_back    = 1'b1;
    for (int entry = 0; entry < ROB_ENTRIES; entry++) begin
      tag_t tag;
      tag = entry_tag_q[entry];
      if (entry_in_window[entry] && entry_branch_q[entry]) begin
        if (!live_q[tag.index] || wrap_q[tag.index] != tag.wrap) begin
          invariant_rob_entries = 1'b0;
        end
        if (tag_rob_q[tag.index] != entry_rob[entry]) begin
          invariant_rob_back = 1'b0;
        end
      end
    end

    // Every live tag points at a branch entry that names it
    invariant_rob_tags = 1'b1;
    for (int index = 0; index < TAGS; index++) begin
      tag_t tag;
      rob_t entry;
      tag.wrap  = wrap_q[index];
      tag.index = TAG_INDEX_W'(index);
      entry     = tag_rob_q[index];
      if (live_q[index] &&
          (entry != entry_rob[entry.index] || !entry_in_window[entry.index] ||
           !entry_branch_q[entry.index] || entry_tag_q[entry.index] != tag)) begin
        invariant_rob_tags = 1'b0;
      end
    end

    // Tag order and ROB order agree for every pair of live tags
    invariant_rob_pairs = 1'b1;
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
          invariant_rob_pairs = 1'b0;
        end
      end
    end

    // The tag before a live tag is live and older, with no branch between,
    // and no branch comes before the head tag
    invariant_rob_links = 1'b1;
    for (int index = 0; index < TAGS; index++) begin
      tag_t                   tag;
      logic [TAG_INDEX_W-1:0] previous;
      tag.wrap  = wrap_q[index];
      tag.index = TAG_INDEX_W'(index);
      previous  = TAG_INDEX_W'(index) - 1'b1;
      if (live_q[index]) begin
        if (tag != head_tag_q) begin
          if (!live_q[previous] || !rob_older(tag_rob_q[previous], tag_rob_q[index])) begin
            invariant_rob_links = 1'b0;
          end
          for (int entry = 0; entry < ROB_ENTRIES; entry++) begin
            if (entry_in_window[entry] && entry_branch_q[entry] &&
                rob_older(tag_rob_q[previous], entry_rob[entry]) &&
                rob_older(entry_rob[entry], tag_rob_q[index])) begin
              invariant_rob_links = 1'b0;
            end
          end
        end else begin
          for (int entry = 0; entry < ROB_ENTRIES; entry++) begin
            if (entry_in_window[entry] && entry_branch_q[entry] &&
                rob_older(entry_rob[entry], tag_rob_q[index])) begin
              invariant_rob_links = 1'b0;
            end
          end
        end
      end
    end
  end

  // Results and the shadow R2 stage
  always_comb begin
    invariant_result_age  = 1'b1;
    invariant_shadow_pipe = 1'b1;
    for (int index = 0; index < TAGS; index++) begin
      if (resulted_q[index] != (result_age_q[index] != 2'd0)) begin
        invariant_result_age = 1'b0;
      end
    end
    for (int port = 0; port < PORTS; port++) begin
      if (mispredict_q[port] && live_q[mispredict_tag_q[port].index] &&
          (wrap_q[mispredict_tag_q[port].index] != mispredict_tag_q[port].wrap ||
           result_age_q[mispredict_tag_q[port].index] != 2'd1)) begin
        invariant_shadow_pipe = 1'b0;
      end
    end
    if (mispredict_q == '1 && mispredict_tag_q[0].index == mispredict_tag_q[1].index) begin
      invariant_shadow_pipe = 1'b0;
    end
  end

  // Idle until the environment starts
  always_comb begin
    invariant_idle = active || (live_q == '0 && resulted_q == '0 && squashed_q == '0 &&
                                killed_q == '0 && killed_before_q == '0 && !flush_q &&
                                mispredict_q == '0 && !expected_kill_q && !pending_restore_q &&
                                head_tag_q == '0 && next_tag_q == '0 && recovery_tag_q == '0 &&
                                rob_head_q == '0 && rob_tail_q == '0 && commit_wait_q == '0);
  end

  // Queue records by entry, from the banks
  branch_record_t boq_record[TAGS];

  for (genvar entry = 0; entry < TAGS; entry++) begin : g_boq_record
    assign boq_record[entry] = u_dut.u_boq.g_bank[entry % WIDTH].u_bank.record_q[entry / WIDTH];
  end

  // Block state against the shadow model
  always_comb begin
    invariant_reset = (u_dut.u_reset_sync.sync_q == release_q[1:0]) &&
                      (!release_q[2] || release_q[1]) && (!release_q[1] || release_q[0]);

    invariant_setup = !active || (!u_dut.csr_config_q.early_enable &&
                                  u_dut.csr_config_q.class_enable == '0);

    invariant_queue = (u_dut.u_boq.live_q == live_q) &&
                      (u_dut.u_boq.head_q == head_tag_q) &&
                      (u_dut.u_boq.tail_q == next_tag_q) &&
                      (u_dut.u_boq.free_tags_q == TAG_COUNT_W'(TAGS) - live_count);

    invariant_records = 1'b1;
    for (int index = 0; index < TAGS; index++) begin
      if (live_q[index] &&
          (boq_record[index].current_taken != current_taken_q[index] ||
           boq_record[index].current_target != target_of(current_far_q[index]) ||
           boq_record[index].rob != tag_rob_q[index] ||
           u_dut.u_boq.state_q[index] != (resulted_q[index] ? STATE_RESOLVED
                                                            : STATE_UNRESOLVED))) begin
        invariant_records = 1'b0;
      end
    end

    invariant_candidates = u_dut.u_resolve.candidate_valid_q == mispredict_q;
    for (int port = 0; port < PORTS; port++) begin
      if (mispredict_q[port] &&
          (u_dut.u_resolve.candidate_q[port].tag != mispredict_tag_q[port] ||
           u_dut.u_resolve.candidate_q[port].taken != mispredict_taken_q[port] ||
           u_dut.u_resolve.candidate_q[port].target != target_of(mispredict_far_q[port]) ||
           (live_q[mispredict_tag_q[port].index] &&
            u_dut.u_resolve.candidate_q[port].rob != tag_rob_q[mispredict_tag_q[port].index]))) begin
        invariant_candidates = 1'b0;
      end
    end

    invariant_progress = (u_dut.resolve_kill_q.tag == recovery_tag_q);

    invariant_kill = (u_dut.resolve_kill_q.valid == expected_kill_q) &&
                     (u_dut.resolve_kill_q.tag == expected_tag_q) &&
                     (u_dut.resolve_kill_q.rob == expected_rob_q) &&
                     (u_dut.resolve_kill_q.squash_mask == expected_mask_q) &&
                     !u_dut.resolve_kill_q.early &&
                     (u_dut.frontend_redirect_q.valid == expected_kill_q);
  end

  // Rename log entries inside the ROB window
  logic [ROB_ENTRIES-1:0] log_entry_ok;

  for (genvar entry = 0; entry < ROB_ENTRIES; entry++) begin : g_log_entry
    log_entry_t logged;
    rob_t       position;

    assign logged = u_dut.u_walker.u_rename_log.g_bank[entry % WIDTH].rows_q[entry / WIDTH];

    always_comb begin
      position = rob_head_q;
      position.index = ROB_INDEX_W'(entry);
      if (ROB_INDEX_W'(entry) < rob_head_q.index) begin
        position.wrap = ~rob_head_q.wrap;
      end
      log_entry_ok[entry] = 1'b1;
      if (rob_distance(rob_head_q, position) < (ROB_INDEX_W + 1)'(rob_used)) begin
        log_entry_ok[entry] = (logged.branch == entry_branch_q[entry]);
      end
    end
  end

  assign invariant_log = (u_dut.u_walker.u_rename_log.log_walker_rob_head_q == rob_head_q) &&
                         (log_entry_ok == '1);

  // ==========================================================================
  // Lemmas
  // ==========================================================================
  // The early candidate and the walker's block are cut free in the property
  // tasks, which assume these two facts instead. The lemma task proves them
  // on the whole block.
  logic lemma_early_idle;
  logic lemma_block_tail;

  assign lemma_early_idle = !u_dut.early_resolve_candidate_q.valid;
  assign lemma_block_tail = !u_dut.walker_block_q ||
                            u_dut.u_boq.tail_q == tag_add(u_dut.resolve_kill_q.tag,
                                                          TAG_COUNT_W'(1));

  // Invariant split
  // Each proof task asserts one invariant, or one property, and assumes that
  // every invariant held in the cycle before. With every task passing, the
  // invariants together are inductive, which keeps each solver call small.
  localparam int unsigned INVARIANTS = 17;

  logic [INVARIANTS-1:0] invariant_now;
  logic [INVARIANTS-1:0] invariant_held_q;

  assign invariant_now = {invariant_rob_back,   invariant_rob_pairs,   invariant_log,
                          invariant_kill,       invariant_progress,    invariant_candidates,
                          invariant_records,    invariant_queue,       invariant_shadow_pipe,
                          invariant_result_age, invariant_rob_links,   invariant_rob_tags,
                          invariant_rob_entries, invariant_tag_range,  invariant_setup,
                          invariant_idle,       invariant_reset};

  always_ff @(posedge clk_i) begin
    invariant_held_q <= invariant_now | {INVARIANTS{!rst_ni}};
  end

  // ==========================================================================
  // Life invariants
  // ==========================================================================
  // Under the fairness rules every unresolved tag gets its result at an
  // allocation age of 3, and at most one group's tags share an age, so the
  // two ports always suffice. The tag-life proof needs these on top of the
  // shadow-only invariants above.
  localparam int unsigned LIFE_INVARIANTS = 5;
  localparam int unsigned READY_W = 3;
  localparam logic [INVARIANTS-1:0] SHADOW_INVARIANTS = 17'b1_1000_0001_1111_1010;

  logic                       life_wait;
  logic                       life_result;
  logic                       life_groups;
  logic                       life_age;
  logic                       life_rank;
  logic [LIFE_INVARIANTS-1:0] life_now;
  logic [LIFE_INVARIANTS-1:0] life_held_q;

  always_comb begin
    life_wait   = commit_wait_q <= 2'd2;
    life_result = 1'b1;
    life_groups = 1'b1;
    life_age    = 1'b1;
    for (int index = 0; index < TAGS; index++) begin
      if (live_q[index] && !resulted_q[index] && allocation_age_q[index] > AGE_W'(3)) begin
        life_result = 1'b0;
      end
      if (live_q[index] && allocation_age_q[index] != shadow_live_age_q[index]) begin
        life_age = 1'b0;
      end
    end
    for (int age = 0; age <= 3; age++) begin
      logic [TAG_COUNT_W-1:0] sharing;
      sharing = '0;
      for (int index = 0; index < TAGS; index++) begin
        sharing = sharing + TAG_COUNT_W'(live_q[index] && allocation_age_q[index] == AGE_W'(age));
      end
      if (sharing > TAG_COUNT_W'(WIDTH)) begin
        life_groups = 1'b0;
      end
    end
  end

  // The proof watches one tag, chosen freely and held, which covers every
  // tag and keeps each solver call to one tag's rank. Simulation watches
  // them all.
  tag_mask_t watched;

`ifdef FORMAL
  logic [TAG_INDEX_W-1:0] watched_index_q;

  always_ff @(posedge clk_i) begin
    watched_index_q <= watched_index_q;
  end

  always_comb begin
    watched = '0;
    watched[watched_index_q] = 1'b1;
  end
`else
  assign watched = '1;
`endif

  // Ranking of each live tag
  // Entry k from the ROB head is ready to commit in ready[k] cycles at the
  // latest: 3 minus the result age once resulted, and 6 minus the allocation
  // age before. A tag at position p then commits within rank cycles, the
  // largest of ready[j] + 2 + 3 * ((p - j) / 2) over the entries j up to it,
  // where the run of entries at the head that are ready already counts
  // 2 - commit_wait_q + 3 * (p / 2) instead. Each cycle lowers the rank by at
  // least one, so a tag's age plus its rank never grows.
  logic [ROB_ENTRIES-1:0][READY_W-1:0] entry_ready;
  logic [TAGS-1:0][AGE_W-1:0]          tag_rank;

  always_comb begin
    for (int position = 0; position < ROB_ENTRIES; position++) begin
      rob_t                   entry;
      logic [TAG_INDEX_W-1:0] tag;
      entry = rob_add(rob_head_q, (ROB_INDEX_W + 1)'(position));
      tag   = entry_tag_q[entry.index].index;
      entry_ready[position] = '0;
      if (entry_branch_q[entry.index]) begin
        if (resulted_q[tag]) begin
          entry_ready[position] = READY_W'(2'd3 - result_age_q[tag]);
        end else if (allocation_age_q[tag] < AGE_W'(6)) begin
          entry_ready[position] = READY_W'(AGE_W'(6) - allocation_age_q[tag]);
        end
      end
    end

    for (int index = 0; index < TAGS; index++) begin
      logic [ROB_INDEX_W:0] place;
      logic                 ready_run;
      place           = rob_distance(rob_head_q, tag_rob_q[index]);
      ready_run       = 1'b1;
      tag_rank[index] = '0;
      for (int position = 0; position < ROB_ENTRIES; position++) begin
        logic [AGE_W-1:0] term;
        if ((ROB_INDEX_W + 1)'(position) <= place) begin
          if (entry_ready[position] != '0) begin
            ready_run = 1'b0;
          end
          term = AGE_W'(entry_ready[position]) + AGE_W'(2) +
                 AGE_W'(3) * AGE_W'((place - (ROB_INDEX_W + 1)'(position)) >> 1);
          if (position == 0 && ready_run) begin
            term = AGE_W'(2) - AGE_W'(commit_wait_q) + AGE_W'(3) * AGE_W'(place >> 1);
          end else if (ready_run) begin
            term = '0;
          end
          if (term > tag_rank[index]) begin
            tag_rank[index] = term;
          end
        end
      end
    end

    life_rank = 1'b1;
    for (int index = 0; index < TAGS; index++) begin
      if (live_q[index] && watched[index] &&
          (AGE_W + 1)'(shadow_live_age_q[index]) + (AGE_W + 1)'(tag_rank[index]) >
          (AGE_W + 1)'(LIFE_BOUND - 1)) begin
        life_rank = 1'b0;
      end
    end
  end

  assign life_now = {life_rank, life_age, life_groups, life_result, life_wait};

  always_ff @(posedge clk_i) begin
    life_held_q <= life_now | {LIFE_INVARIANTS{!rst_ni}};
  end

  // ==========================================================================
  // Depth witness
  // ==========================================================================
  // Counts how often tag index 0 is handed out with a new wrap bit, so two
  // counts mean the tags went round twice.
  logic [1:0] tag_wraps_q;
  logic       zero_wrap_q;
  logic       zero_allocated;
  logic       zero_wrap;
  logic       walk_replaying;

  always_comb begin
    zero_allocated = 1'b0;
    zero_wrap      = 1'b0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      if (rename_group.slot[slot].valid && rename_group.slot[slot].branch &&
          slot_tag[slot].index == '0) begin
        zero_allocated = 1'b1;
        zero_wrap      = slot_tag[slot].wrap;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_wraps_q <= '0;
      zero_wrap_q <= 1'b0;
    end else if (zero_allocated && zero_wrap != zero_wrap_q && tag_wraps_q != '1) begin
      tag_wraps_q <= tag_wraps_q + 2'd1;
      zero_wrap_q <= zero_wrap;
    end
  end

  assign walk_replaying = u_dut.u_walker.state_q == 2'd2;

`ifndef EBR_FORMAL_SIM
  // ==========================================================================
  // Environment rules
  // ==========================================================================
  always_comb begin
    if (active) begin
      assume (!(rename_group.slot[1].valid && !rename_group.slot[0].valid));
      assume (rename_group.slot[1].rob == rob_add(rename_group.slot[0].rob,
                                                  (ROB_INDEX_W + 1)'(1)));
      assume (!(status.block && group_accepted));
      assume (TAG_COUNT_W'(group_branches) <= status.free_tags);
      assume (!(result[0].valid && result[1].valid && result[0].tag == result[1].tag));
      assume (commit_count <= commit_limit);
    end
  end

  // ==========================================================================
  // Proof obligations
  // ==========================================================================
`ifdef EBR_PROPERTY_LEMMAS
  always_comb begin
    if (rst_ni) begin
      assert (invariant_reset);
      assert (invariant_setup);
    end
    assert (lemma_early_idle);
    assert (lemma_block_tail);
  end
`elsif EBR_SHADOW_LIFE
  // The block's rename status and restore are cut free, so only the
  // environment and the shadow model remain. The free-tag count is tied to
  // the shadow live set, as the squash task proves, and the invariants that
  // name no block signal are assumed from the cycle before.
  always_comb begin
    assume ((invariant_held_q & SHADOW_INVARIANTS) == SHADOW_INVARIANTS);
    assume (life_held_q == '1);
    if (active) begin
      assume (status.free_tags == TAG_COUNT_W'(TAGS) - live_count);
    end
    if (rst_ni) begin
      assert (life_wait);
      assert (life_result);
      assert (life_groups);
      assert (life_age);
      assert (life_rank);
    end
    assert ((shadow_late & watched) == '0);
  end
`else
  always_comb begin
    assume (lemma_early_idle);
    assume (lemma_block_tail);
  end
`endif

`ifdef EBR_COVER_WRAPS
  always_comb begin
    if (active) begin
      cover (tag_wraps_q == 2'd2 && walk_replaying);
    end
  end
`endif

`ifdef EBR_INVARIANTS
  always_comb begin
    assume (invariant_held_q == '1);
`ifdef EBR_INVARIANT_SELECT
    if (rst_ni) begin
      assert (invariant_now[`EBR_INVARIANT_SELECT]);
    end
`endif
  end
`endif

  always_comb begin
    if (active) begin
`ifdef EBR_PROPERTY_OLDEST
      assert (kill.valid == expected_kill_q);
      assert (!kill.valid || (kill.tag == expected_tag_q && kill.rob == expected_rob_q));
      assert (!kill.early && redirect.valid == kill.valid);
`endif
`ifdef EBR_PROPERTY_SQUASH
      assert (status.free_tags == TAG_COUNT_W'(TAGS) - live_count);
      assert (u_dut.boq_live_q == live_q);
      assert (!kill.valid || kill.squash_mask == expected_mask_q);
`endif
`ifdef EBR_PROPERTY_REUSE
      assert (status.next_tag == next_tag_q);
      assert (!reuse_of_live);
`endif
`ifdef EBR_PROPERTY_RESTORE
      assert (!restore.valid || pending_restore_q);
      assert (!restore.valid || (restore.map == pending_map_q &&
                                 restore.freelist_head == pending_head_q));
`endif
`ifdef EBR_PROPERTY_LIFE
      // The shadow bound is proved on the shadow model alone by the life
      // tasks. The block's tag lives equal the shadow's because the queue
      // invariant ties the live bits together in every cycle.
      assume (shadow_life_within_bound);
      assert (dut_live_age_q == shadow_live_age_q);
      assert (life_within_bound);
`endif
`ifdef EBR_PROPERTY_PROGRESS
      assert (life_within_bound);
      assert (!pending_restore_q || pending_age_q <= RESTORE_AGE_W'(RESTORE_AGE_MAX));
      assert (!flush_q || restore.valid);
`endif
    end
  end

`else
  // ==========================================================================
  // Environment rules in simulation
  // ==========================================================================
  rename_contiguous: assume property (@(posedge clk_i) disable iff (!rst_ni)
    active && rename_group.slot[1].valid |-> rename_group.slot[0].valid);
  rename_credit: assume property (@(posedge clk_i) disable iff (!rst_ni)
    active && group_accepted |-> !status.block && TAG_COUNT_W'(group_branches) <= status.free_tags);
  result_single: assume property (@(posedge clk_i) disable iff (!rst_ni)
    active && result[0].valid && result[1].valid |-> result[0].tag != result[1].tag);
  result_fair: assume property (@(posedge clk_i) disable iff (!rst_ni)
    active |-> deadline_count <= 2'(PORTS));
  commit_resolved: assume property (@(posedge clk_i) disable iff (!rst_ni)
    active |-> commit_count <= commit_limit);

  // ==========================================================================
  // Properties in simulation
  // ==========================================================================
  oldest_kill_valid: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active |-> kill.valid == expected_kill_q);
  oldest_kill_tag: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active && kill.valid |-> kill.tag == expected_tag_q && kill.rob == expected_rob_q);
  oldest_kill_plain: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active |-> !kill.early && redirect.valid == kill.valid);
  oldest_kill_next: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active && winner_valid |=> kill.valid && kill.tag == $past(winner_tag));

  squash_free_count: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active |-> status.free_tags == TAG_COUNT_W'(TAGS) - live_count);
  squash_live_set: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active |-> u_dut.boq_live_q == live_q);
  squash_mask: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active && kill.valid |-> kill.squash_mask == expected_mask_q);

  reuse_next_tag: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active |-> status.next_tag == next_tag_q);
  reuse_free_only: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active && group_accepted |-> !reuse_of_live);

  restore_expected: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active && restore.valid |-> pending_restore_q);
  restore_map: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active && restore.valid |-> restore.map == pending_map_q &&
                      restore.freelist_head == pending_head_q);

  progress_life: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active |-> life_within_bound);
  progress_life_shadow: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active |-> shadow_life_within_bound && dut_live_age_q == shadow_live_age_q);
  progress_restore: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active && pending_restore_q |-> pending_age_q <= RESTORE_AGE_W'(RESTORE_AGE_MAX));
  progress_flush: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active && flush |=> restore.valid);

  // ==========================================================================
  // Invariants and lemmas in simulation
  // ==========================================================================
  lemma_early: assert property (@(posedge clk_i) disable iff (!rst_ni) lemma_early_idle);
  lemma_block: assert property (@(posedge clk_i) disable iff (!rst_ni) lemma_block_tail);

  for (genvar number = 0; number < INVARIANTS; number++) begin : g_invariant
    invariant_holds: assert property (@(posedge clk_i) disable iff (!rst_ni)
      invariant_now[number]);
  end

  for (genvar number = 0; number < LIFE_INVARIANTS; number++) begin : g_life
    life_holds: assert property (@(posedge clk_i) disable iff (!rst_ni) life_now[number]);
  end
`endif

endmodule : ebr_formal_tb
