// ============================================================================
// ebr_boq.sv : branch order queue
// ============================================================================

module ebr_boq
  import ebr_config_pkg::*;
  import ebr_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Allocation
  input  rename_group_t             rename_boq_group_a,
  input  cover_t        [WIDTH-1:0] checkpoint_boq_cover_a,
  output tag_t          [WIDTH-1:0] boq_slot_tag_a,

  // Queue status
  output logic      [TAG_COUNT_W-1:0] boq_free_tags_q,
  output tag_t                        boq_tail_q,
  output tag_t                        boq_head_q,
  output tag_mask_t                   boq_live_q,

  // Resolution reads
  input  tag_t           [PORTS-1:0] resolve_boq_tag_r1,
  output branch_record_t [PORTS-1:0] boq_resolve_record_r1,
  output branch_state_e  [PORTS-1:0] boq_resolve_state_r1,
  input  logic           [PORTS-1:0] resolve_boq_resolved_r1,
  input  tag_t                       resolve_boq_winner_r2,
  output branch_record_t             boq_resolve_record_r2,

  // Early-recovery reads
  input  tag_t             early_boq_tag_e2,
  output branch_record_t   boq_early_record_e2,
  output branch_state_e    boq_early_state_e2,
  input  tag_t             resolve_boq_early_tag_r2,
  output branch_record_t   boq_resolve_early_record_r2,
  output branch_state_e    boq_resolve_early_state_r2,
  output branch_position_t boq_oldest_unresolved_q,

  // Recovery, commit and flush
  input recovery_t                    resolve_recovery_r2,
  input logic      [SLOT_COUNT_W-1:0] walker_boq_commit_branches,
  input logic                         rob_flush
);

  // ==========================================================================
  // Banking
  // ==========================================================================
  // Records are banked by the low tag bits. A group's tags are consecutive,
  // so each bank takes at most one write per cycle and the slot mux sits in
  // front of the banks, not in front of every entry. WIDTH must be a power
  // of two that divides TAGS to keep the low bits across the wrap.
  if ((WIDTH < 2) || ((WIDTH & (WIDTH - 1)) != 0) || ((TAGS % WIDTH) != 0)) begin : g_bank_check
    $error("ebr_boq: WIDTH must be a power of two that divides TAGS");
  end

  typedef logic [SLOT_W-1:0] bank_t;

  // ==========================================================================
  // Storage
  // ==========================================================================
  branch_state_e [       TAGS-1:0] state_q;
  tag_mask_t                       live_q;
  tag_t                            head_q;
  tag_t                            tail_q;
  logic          [TAG_COUNT_W-1:0] free_tags_q;

  assign boq_live_q      = live_q;
  assign boq_head_q      = head_q;
  assign boq_tail_q      = tail_q;
  assign boq_free_tags_q = free_tags_q;

  // ==========================================================================
  // Allocation
  // ==========================================================================
  logic           [       WIDTH-1:0] slot_allocate_a;
  logic           [SLOT_COUNT_W-1:0] slot_rank_a      [WIDTH];
  logic           [SLOT_COUNT_W-1:0] allocate_count_a;
  branch_record_t [       WIDTH-1:0] slot_record_a;

  // Rank within the group
  // Each slot counts the branches before it on its own, so no carry runs
  // from slot to slot.
  always_comb begin
    for (int slot = 0; slot < WIDTH; slot++) begin
      slot_allocate_a[slot] = rename_boq_group_a.slot[slot].valid &
                              rename_boq_group_a.slot[slot].branch;
    end
    for (int slot = 0; slot < WIDTH; slot++) begin
      slot_rank_a[slot] =
        SLOT_COUNT_W'($countones(slot_allocate_a & ((WIDTH'(1) << slot) - WIDTH'(1))));
    end
    allocate_count_a = SLOT_COUNT_W'($countones(slot_allocate_a));
  end

  // Tags after the tail, from registered state only
  tag_t [WIDTH-1:0] tail_step;

  always_comb begin
    for (int step = 0; step < WIDTH; step++) begin
      tail_step[step] = tag_add(tail_q, TAG_COUNT_W'(step));
    end
  end

  // Slot tags
  always_comb begin
    for (int slot = 0; slot < WIDTH; slot++) begin
      boq_slot_tag_a[slot] = tail_step[bank_t'(slot_rank_a[slot])];
    end
  end

  // New records
  always_comb begin
    for (int slot = 0; slot < WIDTH; slot++) begin
      slot_record_a[slot].pc               = rename_boq_group_a.slot[slot].info.pc;
      slot_record_a[slot].kind             = rename_boq_group_a.slot[slot].info.kind;
      slot_record_a[slot].compressed       = rename_boq_group_a.slot[slot].info.compressed;
      slot_record_a[slot].predicted_taken  = rename_boq_group_a.slot[slot].info.predicted_taken;
      slot_record_a[slot].predicted_target = rename_boq_group_a.slot[slot].info.predicted_target;
      slot_record_a[slot].current_taken    = rename_boq_group_a.slot[slot].info.predicted_taken;
      slot_record_a[slot].current_target   = rename_boq_group_a.slot[slot].info.predicted_target;
      slot_record_a[slot].rob              = rename_boq_group_a.slot[slot].rob;
      slot_record_a[slot].covering         = checkpoint_boq_cover_a[slot];
      slot_record_a[slot].folded_history   = rename_boq_group_a.slot[slot].info.folded_history;
      slot_record_a[slot].frontend         = rename_boq_group_a.slot[slot].info.frontend;
      slot_record_a[slot].record           = '0;
    end
  end

  // Bank write ports
  // Each bank takes the slot whose rank is the bank's distance from the
  // tail, so the slot select compares the rank with a registered value.
  logic           [SLOT_COUNT_W-1:0] bank_rank    [WIDTH];
  logic           [       WIDTH-1:0] bank_slot_a  [WIDTH];
  logic           [       WIDTH-1:0] bank_write_a;
  branch_record_t                    bank_record_a[WIDTH];

  always_comb begin
    for (int bank = 0; bank < WIDTH; bank++) begin
      bank_rank[bank]     = SLOT_COUNT_W'(bank_t'(bank_t'(bank) - tail_q.index[SLOT_W-1:0]));
      bank_record_a[bank] = '0;
      for (int slot = 0; slot < WIDTH; slot++) begin
        bank_slot_a[bank][slot] = slot_allocate_a[slot] & (slot_rank_a[slot] == bank_rank[bank]);
        bank_record_a[bank] = bank_record_a[bank] |
          (slot_record_a[slot] & {$bits(branch_record_t) {bank_slot_a[bank][slot]}});
      end
      bank_write_a[bank] = |bank_slot_a[bank];
    end
  end

  // Entries the group can reach
  // These are the next WIDTH tags from the tail that are free, taken from
  // registered state.
  tag_mask_t entry_window;

  always_comb begin
    entry_window = '0;
    for (int step = 0; step < WIDTH; step++) begin
      if (TAG_COUNT_W'(step) < free_tags_q) begin
        entry_window[tail_step[step].index] = 1'b1;
      end
    end
  end

  // Entry write enables
  // Records of the whole window are written whenever the group allocates,
  // which keeps the rank count off the record enables. An entry that no slot
  // lands in is free and takes zeros, and no free record is read.
  tag_mask_t entry_allocate_a;
  tag_mask_t entry_open_a;

  always_comb begin
    for (int entry = 0; entry < TAGS; entry++) begin
      entry_allocate_a[entry] = entry_window[entry] & bank_write_a[bank_t'(entry)];
      entry_open_a[entry]     = entry_window[entry] & (|slot_allocate_a);
    end
  end

  // ==========================================================================
  // Resolution and recovery marks
  // ==========================================================================
  tag_mask_t entry_resolved_r1;
  tag_mask_t entry_winner_r2;
  tag_mask_t entry_squash_r2;

  always_comb begin
    entry_resolved_r1 = '0;
    for (int port = 0; port < PORTS; port++) begin
      if (resolve_boq_resolved_r1[port]) begin
        entry_resolved_r1[resolve_boq_tag_r1[port].index] = 1'b1;
      end
    end
  end

  always_comb begin
    entry_winner_r2 = '0;
    entry_squash_r2 = '0;
    if (resolve_recovery_r2.valid) begin
      entry_winner_r2[resolve_recovery_r2.tag.index] = 1'b1;
      entry_squash_r2                                = resolve_recovery_r2.squash_mask;
    end
  end

  // ==========================================================================
  // Commit
  // ==========================================================================
  tag_mask_t entry_commit;
  tag_t      commit_tag   [WIDTH];

  always_comb begin
    entry_commit = '0;
    for (int rank = 0; rank < WIDTH; rank++) begin
      commit_tag[rank] = tag_add(head_q, TAG_COUNT_W'(rank));
      if (SLOT_COUNT_W'(rank) < walker_boq_commit_branches) begin
        entry_commit[commit_tag[rank].index] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Queue control
  // ==========================================================================
  tag_mask_t                   live_d;
  tag_t                        head_d;
  tag_t                        tail_d;
  logic      [TAG_COUNT_W-1:0] free_tags_d;
  logic      [TAG_COUNT_W-1:0] free_after_recovery;
  logic                        live_enable;
  logic                        head_enable;
  logic                        tail_enable;
  logic                        free_enable;
  logic                        commit_any;

  assign commit_any = |walker_boq_commit_branches;

  // Live bits
  // Allocations in a kill cycle lie outside the kept range, so the squash
  // mask drops them without a separate gate.
  always_comb begin
    live_d = (live_q | entry_allocate_a) & ~entry_commit & ~entry_squash_r2;
    if (rob_flush) begin
      live_d = '0;
    end
  end

  assign live_enable = rob_flush | resolve_recovery_r2.valid | commit_any | (|slot_allocate_a);

  // Head and tail
  always_comb begin
    head_d = tag_add(head_q, TAG_COUNT_W'(walker_boq_commit_branches));
    if (rob_flush) begin
      head_d = tail_q;
    end
  end

  assign head_enable = rob_flush | commit_any;

  always_comb begin
    tail_d = tag_add(tail_q, TAG_COUNT_W'(allocate_count_a));
    if (resolve_recovery_r2.valid) begin
      tail_d = tag_add(resolve_recovery_r2.tag, TAG_COUNT_W'(1));
    end
  end

  assign tail_enable = ~rob_flush & (resolve_recovery_r2.valid | (|slot_allocate_a));

  // Free count
  // After a kill the live tags are the head (after commit) up to the winner,
  // so the count comes from the winner's distance and not from a popcount of
  // the mask, which would sit behind the late oldest select.
  assign free_after_recovery = TAG_COUNT_W'(TAGS - 1) +
                               TAG_COUNT_W'(walker_boq_commit_branches) -
                               tag_distance(
    head_q, resolve_recovery_r2.tag
  );

  always_comb begin
    free_tags_d = free_tags_q + TAG_COUNT_W'(walker_boq_commit_branches) -
                  TAG_COUNT_W'(allocate_count_a);
    if (resolve_recovery_r2.valid) begin
      free_tags_d = free_after_recovery;
    end
    if (rob_flush) begin
      free_tags_d = TAG_COUNT_W'(TAGS);
    end
  end

  assign free_enable = live_enable;

  // Control flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q      <= '0;
      head_q      <= '0;
      tail_q      <= '0;
      free_tags_q <= TAG_COUNT_W'(TAGS);
    end else begin
      if (live_enable) begin
        live_q <= live_d;
      end
      if (head_enable) begin
        head_q <= head_d;
      end
      if (tail_enable) begin
        tail_q <= tail_d;
      end
      if (free_enable) begin
        free_tags_q <= free_tags_d;
      end
    end
  end

  // ==========================================================================
  // Branch state
  // ==========================================================================
  // A mark on a tag that the same edge squashes still lands, which is
  // harmless because the tag is dead and allocation rewrites its state.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {TAGS{STATE_UNRESOLVED}};
    end else begin
      for (int entry = 0; entry < TAGS; entry++) begin
        if (entry_allocate_a[entry]) begin
          state_q[entry] <= STATE_UNRESOLVED;
        end else if (entry_winner_r2[entry] && resolve_recovery_r2.early) begin
          state_q[entry] <= STATE_MARKED;
        end else if (entry_resolved_r1[entry] || entry_winner_r2[entry]) begin
          state_q[entry] <= STATE_RESOLVED;
        end
      end
    end
  end

  // ==========================================================================
  // Record banks
  // ==========================================================================
  // Each bank holds the entries of one write port. A read selects the row in
  // every bank and then the bank. The bank number is a parameter, so each
  // bank is a module of its own that synthesis builds in place, with the
  // timing of the whole design, rather than once for all banks.
  typedef logic [BOQ_ROW_W-1:0] row_t;

  // An index past the last entry reads entry 0, so that simulation and the
  // netlist agree when TAGS is not a power of two.
  function automatic logic [TAG_INDEX_W-1:0] read_entry(input logic [TAG_INDEX_W-1:0] index);
    return (32'(index) < TAGS) ? index : '0;
  endfunction

  function automatic row_t row_of(input logic [TAG_INDEX_W-1:0] entry);
    return row_t'(entry >> SLOT_W);
  endfunction

  logic           [      PORTS-1:0][TAG_INDEX_W-1:0] resolve_entry_r1;
  logic           [TAG_INDEX_W-1:0]                  winner_entry_r2;
  logic           [TAG_INDEX_W-1:0]                  early_entry_e2;
  logic           [TAG_INDEX_W-1:0]                  resolve_early_entry_r2;
  row_t           [      PORTS-1:0]                  resolve_row_r1;
  row_t                                              winner_row_r2;
  row_t                                              early_row_e2;
  row_t                                              resolve_early_row_r2;
  branch_record_t [      PORTS-1:0]                  bank_resolve_record_r1      [WIDTH];
  branch_record_t                                    bank_winner_record_r2       [WIDTH];
  branch_record_t                                    bank_early_record_e2        [WIDTH];
  branch_record_t                                    bank_resolve_early_record_r2[WIDTH];
  rob_t                                              bank_oldest_rob             [WIDTH];
  tag_mask_t                                         oldest_onehot;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      resolve_entry_r1[port] = read_entry(resolve_boq_tag_r1[port].index);
      resolve_row_r1[port]   = row_of(resolve_entry_r1[port]);
    end
  end

  assign winner_entry_r2        = read_entry(resolve_boq_winner_r2.index);
  assign early_entry_e2         = read_entry(early_boq_tag_e2.index);
  assign resolve_early_entry_r2 = read_entry(resolve_boq_early_tag_r2.index);
  assign winner_row_r2          = row_of(winner_entry_r2);
  assign early_row_e2           = row_of(early_entry_e2);
  assign resolve_early_row_r2   = row_of(resolve_early_entry_r2);

  for (genvar bank = 0; bank < WIDTH; bank++) begin : g_bank
    ebr_boq_bank #(
      .BANK(bank)
    ) u_bank (
      .clk_i                           (clk_i),
      .boq_bank_open_a                 (entry_open_a),
      .boq_bank_record_a               (bank_record_a[bank]),
      .boq_bank_winner_r2              (entry_winner_r2),
      .resolve_bank_taken_r2           (resolve_recovery_r2.taken),
      .resolve_bank_target_r2          (resolve_recovery_r2.target),
      .resolve_bank_early_r2           (resolve_recovery_r2.early),
      .resolve_bank_record_r2          (resolve_recovery_r2.record),
      .boq_bank_resolve_row_r1         (resolve_row_r1),
      .bank_boq_resolve_record_r1      (bank_resolve_record_r1[bank]),
      .boq_bank_winner_row_r2          (winner_row_r2),
      .bank_boq_winner_record_r2       (bank_winner_record_r2[bank]),
      .boq_bank_early_row_e2           (early_row_e2),
      .bank_boq_early_record_e2        (bank_early_record_e2[bank]),
      .boq_bank_resolve_early_row_r2   (resolve_early_row_r2),
      .bank_boq_resolve_early_record_r2(bank_resolve_early_record_r2[bank]),
      .boq_bank_oldest                 (oldest_onehot),
      .bank_boq_oldest_rob             (bank_oldest_rob[bank])
    );
  end

  // Bank select
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      boq_resolve_record_r1[port] = bank_resolve_record_r1[bank_t'(resolve_entry_r1[port])][port];
      boq_resolve_state_r1[port]  = state_q[read_entry(resolve_boq_tag_r1[port].index)];
    end
    boq_resolve_record_r2       = bank_winner_record_r2[bank_t'(winner_entry_r2)];
    boq_early_record_e2         = bank_early_record_e2[bank_t'(early_entry_e2)];
    boq_early_state_e2          = state_q[read_entry(early_boq_tag_e2.index)];
    boq_resolve_early_record_r2 = bank_resolve_early_record_r2[bank_t'(resolve_early_entry_r2)];
    boq_resolve_early_state_r2  = state_q[read_entry(resolve_boq_early_tag_r2.index)];
  end

  // ==========================================================================
  // Oldest unresolved branch
  // ==========================================================================
  // The search reads the registered queue state only and its result is
  // registered, so the collector sees the state at the start of the previous
  // cycle. This keeps the result ports and the late kill off the search.
  tag_mask_t                   pending;
  tag_mask_t                   upper_pending;
  tag_mask_t                   lower_pending;
  logic                        upper_found;
  logic      [TAG_INDEX_W-1:0] oldest_index;
  rob_t                        oldest_rob;

  // Entries from the head index up are older than those below it
  always_comb begin
    for (int entry = 0; entry < TAGS; entry++) begin
      pending[entry]       = live_q[entry] & (state_q[entry] != STATE_RESOLVED);
      upper_pending[entry] = pending[entry] & (TAG_INDEX_W'(entry) >= head_q.index);
      lower_pending[entry] = pending[entry] & (TAG_INDEX_W'(entry) < head_q.index);
    end
  end

  // Lowest set bit, by groups of eight, so no carry chain runs along the
  // entries
  function automatic tag_mask_t lowest_set(input tag_mask_t bits);
    localparam int unsigned GROUP = 8;
    localparam int unsigned GROUPS = (TAGS + GROUP - 1) / GROUP;
    logic      [GROUPS*GROUP-1:0] padded;
    logic      [      GROUPS-1:0] group_any;
    logic                         group_before;
    logic                         bit_before;
    tag_mask_t                    first;
    padded           = '0;
    padded[TAGS-1:0] = bits;
    for (int group = 0; group < GROUPS; group++) begin
      group_any[group] = |padded[group*GROUP+:GROUP];
    end
    for (int group = 0; group < GROUPS; group++) begin
      group_before = 1'b0;
      for (int lower = 0; lower < group; lower++) begin
        group_before |= group_any[lower];
      end
      bit_before = 1'b0;
      for (int offset = 0; offset < GROUP; offset++) begin
        if (group * GROUP + offset < TAGS) begin
          first[group*GROUP+offset] = bits[group*GROUP+offset] & ~group_before & ~bit_before;
          bit_before |= bits[group*GROUP+offset];
        end
      end
    end
    return first;
  endfunction

  assign upper_found   = |upper_pending;
  assign oldest_onehot = upper_found ? lowest_set(upper_pending) : lowest_set(lower_pending);

  always_comb begin
    oldest_index = '0;
    for (int entry = 0; entry < TAGS; entry++) begin
      if (oldest_onehot[entry]) begin
        oldest_index |= TAG_INDEX_W'(entry);
      end
    end
    oldest_rob = '0;
    for (int bank = 0; bank < WIDTH; bank++) begin
      oldest_rob |= bank_oldest_rob[bank];
    end
  end

  // First branch of the group
  // With nothing pending, the group's first branch is the oldest one. It
  // takes the tail tag, so only its ROB index is selected from the slots.
  logic group_found_a;
  rob_t group_rob_a;

  always_comb begin
    group_found_a = |slot_allocate_a;
    group_rob_a   = '0;
    for (int slot = WIDTH - 1; slot >= 0; slot--) begin
      if (slot_allocate_a[slot]) begin
        group_rob_a = rename_boq_group_a.slot[slot].rob;
      end
    end
  end

  // Nothing is seen in the cycle after a flush
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boq_oldest_unresolved_q <= '0;
    end else if (|pending) begin
      boq_oldest_unresolved_q.valid     <= ~rob_flush;
      boq_oldest_unresolved_q.tag.index <= oldest_index;
      boq_oldest_unresolved_q.tag.wrap  <= upper_found ? head_q.wrap : ~head_q.wrap;
      boq_oldest_unresolved_q.rob       <= oldest_rob;
    end else begin
      boq_oldest_unresolved_q.valid <= group_found_a & ~rob_flush;
      boq_oldest_unresolved_q.tag   <= tail_q;
      boq_oldest_unresolved_q.rob   <= group_rob_a;
    end
  end

endmodule : ebr_boq
