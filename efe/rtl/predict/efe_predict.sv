// ============================================================================
// efe_predict.sv : prediction pipeline P0 to P2
// ============================================================================

module efe_predict
  import efe_config_pkg::*;
  import efe_pkg::*;
  import efe_predict_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input csr_config_t csr_config_i,

  // Restart from the FTQ, already prioritised
  input restart_t ftq_predict_restart_i,

  // Block written into the FTQ in P2
  output block_prediction_t predict_ftq_block_o,
  input  logic              ftq_predict_ready_i,

  // Training writes and clear walk
  input train_update_t train_predict_update_i,
  input logic          train_predict_clearing_i,

  output predict_events_t predict_csr_events_o
);

  // ==========================================================================
  // Local types
  // ==========================================================================
  typedef struct packed {
    logic [TAGGED_TABLES-1:0][TAGGED_INDEX_W-1:0] index_fold;
    logic [TAGGED_TABLES-1:0][TAGGED_TAG_W-1:0]   tag_fold;
    logic [TAGGED_TABLES-1:0][TAGGED_TAG_W-2:0]   tag_fold_short;
    logic [FOLDED_HISTORY_W-1:0]                  record_fold;
  } folds_t;

  typedef logic [FOLD_GROUPS-1:0][RESTART_SHIFTS-1:0] outgoing_t;

  localparam logic [BIMODAL_COUNTER_W-1:0] BIMODAL_WEAK_NOT_TAKEN = 'd1;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic int unsigned group_length(int unsigned group);
    return (group < TAGGED_TABLES) ? TAGGED_HISTORY[group] : RECORD_HISTORY;
  endfunction

  // Folds after count shifts of bits, bits[0] first
  function automatic folds_t shift_folds(folds_t folds, logic [RESTART_SHIFTS-1:0] bits,
                                         logic [1:0] count, outgoing_t outgoing);
    folds_t result;
    result = folds;
    for (int unsigned shift = 0; shift < RESTART_SHIFTS; shift++) begin
      if (2'(shift) < count) begin
        for (int unsigned table_index = 0; table_index < TAGGED_TABLES; table_index++) begin
          result.index_fold[table_index] = TAGGED_INDEX_W'(fold_shift(
            32'(result.index_fold[table_index]),
            TAGGED_INDEX_W,
            group_length(
              table_index
            ),
            bits[shift],
            outgoing[table_index][shift]
          ));
          result.tag_fold[table_index] = TAGGED_TAG_W'(fold_shift(
            32'(result.tag_fold[table_index]),
            TAGGED_TAG_W,
            group_length(
              table_index
            ),
            bits[shift],
            outgoing[table_index][shift]
          ));
          result.tag_fold_short[table_index] = (TAGGED_TAG_W - 1)'(fold_shift(
            32'(result.tag_fold_short[table_index]),
            TAGGED_TAG_W - 1,
            group_length(
              table_index
            ),
            bits[shift],
            outgoing[table_index][shift]
          ));
        end
        result.record_fold = FOLDED_HISTORY_W'(fold_shift(
          32'(result.record_fold),
          FOLDED_HISTORY_W,
          RECORD_HISTORY,
          bits[shift],
          outgoing[TAGGED_TABLES][shift]
        ));
      end
    end
    return result;
  endfunction

  function automatic logic [PATH_HISTORY_W-1:0] path_update(logic [PATH_HISTORY_W-1:0] path,
                                                            va_t next);
    return PATH_HISTORY_W'({path, 1'b0}) ^ PATH_HISTORY_W'(next >> 1);
  endfunction

  // ==========================================================================
  // Speculative history registers
  // ==========================================================================
  logic     [GLOBAL_HISTORY_BITS-1:0] ghist_q;
  logic     [    GHIST_POINTER_W-1:0] ghist_pointer_q;
  folds_t                             folds_q;
  logic     [     PATH_HISTORY_W-1:0] path_q;

  // ==========================================================================
  // Restart: rebuilt history
  // ==========================================================================
  restart_t                           restart;
  logic                               restart_restore;
  folds_t                             restart_folds_saved;
  folds_t                             restart_folds;
  logic     [     RESTART_SHIFTS-1:0] restart_bits;
  logic     [                    1:0] restart_count;
  logic     [    GHIST_POINTER_W-1:0] restart_pointer;
  logic     [     PATH_HISTORY_W-1:0] restart_path;
  logic                               restart_push;
  logic                               restart_pop;
  vpc_t                               restart_pc;

  assign restart                            = ftq_predict_restart_i;
  assign restart_restore                    = restart.valid && restart.restore;
  assign restart_pc                         = vpc_from_full(restart.pc);

  assign restart_folds_saved.index_fold     = restart.state.index_fold;
  assign restart_folds_saved.tag_fold       = restart.state.tag_fold;
  assign restart_folds_saved.tag_fold_short = restart.state.tag_fold_short;
  assign restart_folds_saved.record_fold    = restart.state.record_fold;

  always_comb begin
    logic stopped;
    logic named_effect;

    // Slots before the named instruction, then the instruction itself
    restart_bits  = '0;
    restart_count = '0;
    stopped       = !restart.named;
    for (int slot = 0; slot < BRANCH_SLOTS; slot++) begin
      if (!stopped && restart.slot[slot].valid
          && (restart.slot[slot].offset < restart.named_offset)) begin
        if (restart.slot[slot].kind == KIND_CONDITIONAL) begin
          restart_bits[restart_count] = restart.slot[slot].taken;
          restart_count               = restart_count + 1'b1;
        end
        stopped = restart.slot[slot].taken;
      end
    end

    named_effect = restart.named && !restart.inclusive;
    if (named_effect && (restart.kind == KIND_CONDITIONAL)) begin
      restart_bits[restart_count] = restart.taken;
      restart_count               = restart_count + 1'b1;
    end

    restart_folds =
      shift_folds(restart_folds_saved, restart_bits, restart_count, restart.state.outgoing);
    restart_pointer = restart.state.ghist_pointer + GHIST_POINTER_W'(restart_count);
    restart_path = restart.state.path_history;
    if (named_effect && restart.taken) begin
      restart_path = path_update(restart.state.path_history, restart_pc.address);
    end

    restart_push = named_effect && csr_config_i.return_stack && (restart.kind == KIND_CALL);
    restart_pop  = named_effect && csr_config_i.return_stack && (restart.kind == KIND_RETURN);
  end

  // ==========================================================================
  // P0: start PC and next-block predictor
  // ==========================================================================
  logic                                                  p0_valid_q;
  vpc_t                                                  p0_pc_q;
  logic                                                  p0_valid;
  vpc_t                                                  p0_pc;
  folds_t                                                p0_folds;
  logic   [    PATH_HISTORY_W-1:0]                       p0_path;
  vpc_t                                                  p0_next;
  logic                                                  p0_next_block_hit;
  logic   [NEXT_BLOCK_INDEX_W-1:0]                       p0_next_block_index;
  vpc_t                                                  p0_next_block_target;

  logic   [NEXT_BLOCK_ENTRIES-1:0]                       next_block_valid_q;
  logic   [NEXT_BLOCK_ENTRIES-1:0][NEXT_BLOCK_TAG_W-1:0] next_block_tag_q;
  vpc_t   [NEXT_BLOCK_ENTRIES-1:0]                       next_block_target_q;
  logic   [NEXT_BLOCK_ENTRIES-1:0]                       next_block_confident_q;

  assign p0_valid = restart.valid || p0_valid_q;
  assign p0_pc    = restart.valid ? restart_pc : p0_pc_q;
  assign p0_folds = restart_restore ? restart_folds : folds_q;
  assign p0_path  = restart_restore ? restart_path : path_q;

  // Lowest matching entry; this search and the next-PC choice close the P0 loop
  always_comb begin
    logic [NEXT_BLOCK_TAG_W-1:0] tag;
    logic                        enable;

    tag = p0_pc.address[NEXT_BLOCK_TAG_W:1];
    enable = csr_config_i.next_block && !train_predict_clearing_i && !p0_pc.noncanonical;
    p0_next_block_hit = 1'b0;
    p0_next_block_index = '0;
    p0_next_block_target = '0;
    for (int entry = NEXT_BLOCK_ENTRIES - 1; entry >= 0; entry--) begin
      if (next_block_valid_q[entry] && (next_block_tag_q[entry] == tag)) begin
        p0_next_block_hit    = enable;
        p0_next_block_index  = NEXT_BLOCK_INDEX_W'(entry);
        p0_next_block_target = next_block_target_q[entry];
      end
    end
    p0_next = p0_next_block_hit ? p0_next_block_target : vpc_window_end(p0_pc);
  end

  // Next-block training. The entry that hit is updated from its current
  // value in flops, not from the value read at prediction, because several
  // trips of a loop are in flight before the first of them trains. A new
  // block whose tag is already held takes that entry.
  next_block_entry_t                          next_block_train;
  logic                                       next_block_match;
  logic                                       next_block_update;
  logic              [NEXT_BLOCK_INDEX_W-1:0] next_block_write_index;
  logic                                       next_block_valid_d;
  logic                                       next_block_confident_d;
  vpc_t                                       next_block_target_d;

  assign next_block_train = train_predict_update_i.next_block_entry;
  assign next_block_update = train_predict_update_i.next_block_write
                           && (train_predict_update_i.next_block_allocate || next_block_match);

  always_comb begin
    next_block_write_index = train_predict_update_i.next_block_index;
    if (train_predict_update_i.next_block_allocate) begin
      for (int entry = NEXT_BLOCK_ENTRIES - 1; entry >= 0; entry--) begin
        if (next_block_valid_q[entry] && (next_block_tag_q[entry] == next_block_train.tag)) begin
          next_block_write_index = NEXT_BLOCK_INDEX_W'(entry);
        end
      end
    end
    next_block_match = next_block_valid_q[next_block_write_index]
                     && (next_block_tag_q[next_block_write_index] == next_block_train.tag);

    next_block_valid_d = next_block_valid_q[next_block_write_index];
    next_block_confident_d = next_block_confident_q[next_block_write_index];
    next_block_target_d = next_block_target_q[next_block_write_index];
    if (train_predict_update_i.next_block_allocate && !next_block_match) begin
      next_block_valid_d     = 1'b1;
      next_block_confident_d = 1'b0;
      next_block_target_d    = next_block_train.target;
    end else if (next_block_match && next_block_train.valid
                 && (next_block_target_d == next_block_train.target)) begin
      next_block_confident_d = 1'b1;
    end else if (next_block_match && next_block_train.valid) begin
      next_block_confident_d = 1'b0;
      if (!next_block_confident_q[next_block_write_index]) begin
        next_block_target_d = next_block_train.target;
      end
    end else if (next_block_match) begin
      next_block_confident_d = 1'b0;
      next_block_valid_d     = next_block_confident_q[next_block_write_index];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_block_valid_q     <= '0;
      next_block_confident_q <= '0;
    end else if (next_block_update) begin
      next_block_valid_q[next_block_write_index]     <= next_block_valid_d;
      next_block_confident_q[next_block_write_index] <= next_block_confident_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (next_block_update) begin
      next_block_tag_q[next_block_write_index]    <= next_block_train.tag;
      next_block_target_q[next_block_write_index] <= next_block_target_d;
    end
  end

  // ==========================================================================
  // Pipeline control
  // ==========================================================================
  logic                          p1_valid_q;
  vpc_t                          p1_pc_q;
  vpc_t                          p1_next_q;
  logic                          p1_next_block_hit_q;
  logic [NEXT_BLOCK_INDEX_W-1:0] p1_next_block_index_q;

  logic                          p2_valid_q;
  vpc_t                          p2_pc_q;
  vpc_t                          p2_next_q;
  logic                          p2_next_block_hit_q;
  logic [NEXT_BLOCK_INDEX_W-1:0] p2_next_block_index_q;

  logic                          advance;
  logic                          p2_fire;
  logic                          p2_override;
  vpc_t                          p2_next;

  // A full FTQ holds P2 and everything behind it
  assign advance = restart.valid || !(p2_valid_q && !ftq_predict_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p0_valid_q <= 1'b0;
      p0_pc_q    <= '0;
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
    end else if (restart.valid) begin
      p0_valid_q <= 1'b1;
      p0_pc_q    <= p0_next;
      p1_valid_q <= 1'b1;
      p2_valid_q <= 1'b0;
    end else if (p2_override) begin
      p0_valid_q <= 1'b1;
      p0_pc_q    <= p2_next;
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
    end else if (advance) begin
      p0_pc_q    <= p0_next;
      p1_valid_q <= p0_valid;
      p2_valid_q <= p1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      p1_pc_q               <= p0_pc;
      p1_next_q             <= p0_next;
      p1_next_block_hit_q   <= p0_next_block_hit;
      p1_next_block_index_q <= p0_next_block_index;
      p2_pc_q               <= p1_pc_q;
      p2_next_q             <= p1_next_q;
      p2_next_block_hit_q   <= p1_next_block_hit_q;
      p2_next_block_index_q <= p1_next_block_index_q;
    end
  end

  // ==========================================================================
  // Predictor tables
  // ==========================================================================
  direction_history_t                        p0_direction_history;
  direction_slot_t    [    BRANCH_SLOTS-1:0] direction_slot_p2;
  direction_meta_t                           direction_meta_p2;
  logic                                      btb_hit_p2;
  logic               [       BTB_WAY_W-1:0] btb_way_p2;
  logic               [       BTB_SET_W-1:0] btb_set_p2;
  btb_slot_t          [    BRANCH_SLOTS-1:0] btb_slot_p2;
  logic                                      indirect_valid_p2;
  vpc_t                                      indirect_target_p2;
  logic               [INDIRECT_INDEX_W-1:0] indirect_index_p2;
  vpc_t                                      ras_top;
  logic               [   RAS_POINTER_W-1:0] ras_pointer;
  logic               [     RAS_DEPTH_W-1:0] ras_depth;
  logic                                      ras_push;
  logic                                      ras_pop;
  vpc_t                                      ras_push_address;

  assign p0_direction_history.index_fold     = p0_folds.index_fold;
  assign p0_direction_history.tag_fold       = p0_folds.tag_fold;
  assign p0_direction_history.tag_fold_short = p0_folds.tag_fold_short;

  efe_btb u_btb (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .advance_i       (advance),
    .lookup_pc_p0_i  (p0_pc),
    .btb_hit_p2_o    (btb_hit_p2),
    .btb_way_p2_o    (btb_way_p2),
    .btb_set_p2_o    (btb_set_p2),
    .btb_slot_p2_o   (btb_slot_p2),
    .write_i         (train_predict_update_i.btb_write),
    .write_way_mask_i(train_predict_update_i.btb_way_mask),
    .write_set_i     (train_predict_update_i.btb_set),
    .write_allocate_i(train_predict_update_i.btb_allocate),
    .write_entry_i   (train_predict_update_i.btb_entry)
  );

  efe_direction u_direction (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .tagged_enable_i    (csr_config_i.tagged_tables),
    .advance_i          (advance),
    .hold_i             (p2_valid_q && !ftq_predict_ready_i),
    .lookup_pc_p0_i     (p0_pc),
    .lookup_history_p0_i(p0_direction_history),
    .direction_slot_p2_o(direction_slot_p2),
    .direction_meta_p2_o(direction_meta_p2),
    .update_i           (train_predict_update_i.direction)
  );

  efe_target u_target (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .ras_top_o                 (ras_top),
    .ras_pointer_o             (ras_pointer),
    .ras_depth_o               (ras_depth),
    .ras_push_i                (ras_push),
    .ras_pop_i                 (ras_pop),
    .ras_push_address_i        (ras_push_address),
    .ras_restore_i             (restart_restore),
    .ras_restore_pointer_i     (restart.state.ras_pointer),
    .ras_restore_top_i         (vpc_from_full(restart.state.ras_top)),
    .ras_restore_depth_i       (restart.state.ras_depth),
    .ras_restore_push_i        (restart_push),
    .ras_restore_pop_i         (restart_pop),
    .ras_restore_push_address_i(vpc_link(vpc_from_full(restart.named_pc), restart.compressed)),
    .advance_i                 (advance),
    .lookup_pc_p0_i            (p0_pc),
    .lookup_path_p0_i          (p0_path),
    .indirect_valid_p2_o       (indirect_valid_p2),
    .indirect_target_p2_o      (indirect_target_p2),
    .indirect_index_p2_o       (indirect_index_p2),
    .indirect_write_i          (train_predict_update_i.indirect_write),
    .indirect_write_index_i    (train_predict_update_i.indirect_index),
    .indirect_write_entry_i    (train_predict_update_i.indirect_entry)
  );

  // ==========================================================================
  // P2: block formation
  // ==========================================================================
  logic                              p2_predicting;
  logic         [  BRANCH_SLOTS-1:0] slot_present;
  logic         [  BRANCH_SLOTS-1:0] slot_taken;
  branch_slot_t [  BRANCH_SLOTS-1:0] p2_slot;
  logic                              p2_taken;
  logic                              p2_taken_slot;
  btb_slot_t                         taken_entry;
  vpc_t                              p2_target;
  vpc_t                              p2_window_end;
  logic                              p2_ras_underflow;
  logic         [RESTART_SHIFTS-1:0] p2_bits;
  logic         [               1:0] p2_count;
  outgoing_t                         p2_outgoing;
  folds_t                            p2_folds;
  logic         [PATH_HISTORY_W-1:0] p2_path;

  // The tables are not trusted during the clear walk or for a flagged start
  assign p2_predicting = !train_predict_clearing_i && !p2_pc_q.noncanonical;
  assign p2_window_end = vpc_window_end(p2_pc_q);

  always_comb begin
    for (int slot = 0; slot < BRANCH_SLOTS; slot++) begin
      slot_present[slot] = p2_predicting && btb_hit_p2 && btb_slot_p2[slot].valid
        && (btb_slot_p2[slot].offset >= p2_pc_q.address[WINDOW_SHIFT-1:1]);
      case (btb_slot_p2[slot].kind)
        KIND_CONDITIONAL: slot_taken[slot] = slot_present[slot] && direction_slot_p2[slot].taken;
        KIND_JUMP, KIND_INDIRECT, KIND_CALL, KIND_RETURN: slot_taken[slot] = slot_present[slot];
        default: slot_taken[slot] = 1'b0;
      endcase
    end

    // First taken slot ends the block
    p2_taken      = |slot_taken;
    p2_taken_slot = !slot_taken[0];
    taken_entry   = btb_slot_p2[p2_taken_slot];

    for (int slot = 0; slot < BRANCH_SLOTS; slot++) begin
      p2_slot[slot].valid = slot_present[slot] && !((slot > 0) && slot_taken[0]);
      p2_slot[slot].offset = btb_slot_p2[slot].offset;
      p2_slot[slot].kind = btb_slot_p2[slot].kind;
      p2_slot[slot].compressed = btb_slot_p2[slot].compressed;
      p2_slot[slot].taken = slot_taken[slot] && !((slot > 0) && slot_taken[0]);
      p2_slot[slot].low_confidence = p2_slot[slot].valid
        && (btb_slot_p2[slot].kind == KIND_CONDITIONAL) && direction_slot_p2[slot].low_confidence;
    end

    // Target
    p2_target = taken_entry.target;
    if ((taken_entry.kind == KIND_RETURN) && csr_config_i.return_stack) begin
      p2_target = ras_top;
    end else if ((taken_entry.kind == KIND_INDIRECT) && csr_config_i.indirect
                 && indirect_valid_p2) begin
      p2_target = indirect_target_p2;
    end
    if (!p2_taken) begin
      p2_target = p2_window_end;
    end
    p2_next = p2_target;

    p2_ras_underflow = p2_taken && (taken_entry.kind == KIND_RETURN)
                     && csr_config_i.return_stack && (ras_depth == '0);

    // History bits of the covered conditional slots
    p2_bits = '0;
    p2_count = '0;
    for (int slot = 0; slot < BRANCH_SLOTS; slot++) begin
      if (p2_slot[slot].valid && (p2_slot[slot].kind == KIND_CONDITIONAL)) begin
        p2_bits[p2_count] = p2_slot[slot].taken;
        p2_count          = p2_count + 1'b1;
      end
    end
  end

  // Bits each fold loses in its next shifts
  always_comb begin
    for (int unsigned group = 0; group < FOLD_GROUPS; group++) begin
      for (int unsigned shift = 0; shift < RESTART_SHIFTS; shift++) begin
        p2_outgoing[group][shift] =
          ghist_q[ghist_pointer_q-GHIST_POINTER_W'(group_length(group)-1-shift)];
      end
    end
  end

  assign p2_folds = shift_folds(folds_q, p2_bits, p2_count, p2_outgoing);
  assign p2_path = p2_taken ? path_update(path_q, p2_next.address) : path_q;

  // Return stack
  assign ras_push         = p2_fire && p2_taken && csr_config_i.return_stack
                          && (taken_entry.kind == KIND_CALL);
  assign ras_pop          = p2_fire && p2_taken && csr_config_i.return_stack
                          && (taken_entry.kind == KIND_RETURN);
  assign ras_push_address = vpc_link(
    vpc_at_offset(p2_pc_q, taken_entry.offset), taken_entry.compressed
  );

  // FTQ write and override
  assign p2_fire = p2_valid_q && !restart.valid && ftq_predict_ready_i;
  assign p2_override = p2_fire && (p2_next != p2_next_q);

  // ==========================================================================
  // History update
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ghist_q         <= '0;
      ghist_pointer_q <= '0;
      folds_q         <= '0;
      path_q          <= '0;
    end else if (restart_restore) begin
      ghist_pointer_q <= restart_pointer;
      folds_q         <= restart_folds;
      path_q          <= restart_path;
      for (int unsigned shift = 0; shift < RESTART_SHIFTS; shift++) begin
        if (2'(shift) < restart_count) begin
          ghist_q[restart.state.ghist_pointer+GHIST_POINTER_W'(shift+1)] <= restart_bits[shift];
        end
      end
    end else if (p2_fire) begin
      ghist_pointer_q <= ghist_pointer_q + GHIST_POINTER_W'(p2_count);
      folds_q         <= p2_folds;
      path_q          <= p2_path;
      for (int unsigned shift = 0; shift < BRANCH_SLOTS; shift++) begin
        if (2'(shift) < p2_count) begin
          ghist_q[ghist_pointer_q+GHIST_POINTER_W'(shift+1)] <= p2_bits[shift];
        end
      end
    end
  end

  // ==========================================================================
  // FTQ block
  // ==========================================================================
  always_comb begin
    block_prediction_t block;

    block.valid                 = p2_valid_q && !restart.valid;
    block.start                 = p2_pc_q;
    block.slot                  = p2_slot;
    block.taken                 = p2_taken;
    block.taken_slot            = p2_taken_slot;
    block.target                = p2_target;
    block.next                  = p2_next;
    block.ras_underflow         = p2_ras_underflow;

    block.state.ghist_pointer   = ghist_pointer_q;
    block.state.index_fold      = folds_q.index_fold;
    block.state.tag_fold        = folds_q.tag_fold;
    block.state.tag_fold_short  = folds_q.tag_fold_short;
    block.state.record_fold     = folds_q.record_fold;
    block.state.outgoing        = p2_outgoing;
    block.state.path_history    = path_q;
    block.state.ras_pointer     = ras_pointer;
    block.state.ras_top         = vpc_full(ras_top);
    block.state.ras_depth       = ras_depth;

    // Training metadata, with neutral values where the tables were not used
    block.meta.direction        = direction_meta_p2;
    block.meta.btb_hit          = btb_hit_p2;
    block.meta.btb_way          = btb_way_p2;
    block.meta.btb_set          = btb_set_p2;
    block.meta.btb_slot         = btb_slot_p2;
    block.meta.next_block_hit   = p2_next_block_hit_q;
    block.meta.next_block_index = p2_next_block_index_q;
    block.meta.indirect_valid   = indirect_valid_p2;
    block.meta.indirect_index   = indirect_index_p2;
    block.meta.indirect_target  = indirect_target_p2;
    if (!p2_predicting) begin
      block.meta.direction.bimodal_counter  = {BRANCH_SLOTS{BIMODAL_WEAK_NOT_TAKEN}};
      block.meta.direction.provider         = '0;
      block.meta.direction.provider_counter = '0;
      block.meta.direction.alternate_taken  = '0;
      block.meta.direction.not_useful       = '0;
      block.meta.btb_hit                    = 1'b0;
      block.meta.btb_way                    = '0;
      block.meta.btb_slot                   = '0;
      block.meta.indirect_valid             = 1'b0;
      block.meta.indirect_target            = '0;
    end

    predict_ftq_block_o = block;
  end

  assign predict_csr_events_o.block_predicted = p2_fire;
  assign predict_csr_events_o.overridden      = p2_override;

endmodule : efe_predict
