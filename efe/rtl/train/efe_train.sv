// ============================================================================
// efe_train.sv : commit-time predictor training and clear walk
// ============================================================================

module efe_train
  import efe_config_pkg::*;
  import efe_pkg::*;
  import efe_predict_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input csr_config_t csr_config_i,

  // Committed entries, one per cycle in order
  input  train_entry_t ftq_train_entry_i,
  output logic         train_ftq_ready_o,

  // Table writes
  output train_update_t train_predict_update_o,
  output logic          train_predict_clearing_o
);

  localparam int unsigned CANDIDATES = 2 * BRANCH_SLOTS;

  // ==========================================================================
  // Clear walk
  // ==========================================================================
  logic                   clearing_q;
  logic [CLEAR_ROW_W-1:0] clear_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clearing_q  <= 1'b1;
      clear_row_q <= '0;
    end else if (clearing_q) begin
      clear_row_q <= clear_row_q + 1'b1;
      if (clear_row_q == CLEAR_ROW_W'(CLEAR_ROWS - 1)) begin
        clearing_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Committed block
  // ==========================================================================
  train_entry_t                     entry;
  predict_meta_t                    meta;
  logic                             trainable;
  logic                             complete;
  logic                             ends_taken;
  branch_slot_t                     taken_transfer;
  logic          [BRANCH_SLOTS-1:0] actual_taken;

  assign entry     = ftq_train_entry_i;
  assign meta      = entry.meta;
  assign trainable = entry.valid && !train_predict_clearing_o && !entry.start.noncanonical;
  assign complete  = trainable && !entry.truncated;

  always_comb begin
    for (int slot = 0; slot < BRANCH_SLOTS; slot++) begin
      actual_taken[slot] = entry.actual[slot].valid && entry.actual[slot].taken;
    end
    ends_taken     = |actual_taken;
    taken_transfer = entry.actual[0];
    for (int slot = BRANCH_SLOTS - 1; slot >= 0; slot--) begin
      if (actual_taken[slot]) begin
        taken_transfer = entry.actual[slot];
      end
    end
  end

  // ==========================================================================
  // Block target buffer entry
  // ==========================================================================
  btb_slot_t  [CANDIDATES-1:0] candidate;
  btb_entry_t                  btb_new;
  logic                        btb_changed;

  always_comb begin
    int unsigned count;

    // The block's transfers, then stored slots past its taken transfer
    for (int slot = 0; slot < BRANCH_SLOTS; slot++) begin
      candidate[slot].valid      = entry.actual[slot].valid;
      candidate[slot].offset     = entry.actual[slot].offset;
      candidate[slot].kind       = entry.actual[slot].kind;
      candidate[slot].compressed = entry.actual[slot].compressed;
      candidate[slot].target     = entry.next;
      for (int stored = 0; stored < BRANCH_SLOTS; stored++) begin
        if (meta.btb_hit && meta.btb_slot[stored].valid
            && (meta.btb_slot[stored].offset == entry.actual[slot].offset)
            && (meta.btb_slot[stored].kind == entry.actual[slot].kind)) begin
          candidate[slot].target = meta.btb_slot[stored].target;
        end
      end
      if (actual_taken[slot]) begin
        candidate[slot].target = entry.next;
      end

      candidate[BRANCH_SLOTS+slot] = meta.btb_slot[slot];
      candidate[BRANCH_SLOTS+slot].valid = meta.btb_hit && meta.btb_slot[slot].valid
        && ends_taken && (meta.btb_slot[slot].offset > taken_transfer.offset);
    end

    // First two valid candidates
    btb_new = '0;
    count   = 0;
    for (int index = 0; index < CANDIDATES; index++) begin
      if (candidate[index].valid && (count < BRANCH_SLOTS)) begin
        btb_new.slot[count] = candidate[index];
        count               = count + 1;
      end
    end
    btb_new.valid = (count != 0);
    btb_new.tag = {
      entry.start.address[WINDOW_SHIFT-1:1],
      entry.start.address[WINDOW_SHIFT+BTB_SET_W+:BTB_TAG_HIGH_W]
    };

    // Compare with the entry read at prediction
    btb_changed = !meta.btb_hit;
    for (int slot = 0; slot < BRANCH_SLOTS; slot++) begin
      if (meta.btb_slot[slot].valid != btb_new.slot[slot].valid) begin
        btb_changed = 1'b1;
      end else if (btb_new.slot[slot].valid && (meta.btb_slot[slot] != btb_new.slot[slot])) begin
        btb_changed = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Next-block predictor
  // ==========================================================================
  logic              [NEXT_BLOCK_INDEX_W-1:0] next_block_pointer_q;
  logic                                       next_block_write;
  logic                                       next_block_allocate;
  logic              [NEXT_BLOCK_INDEX_W-1:0] next_block_index;
  next_block_entry_t                          next_block_entry;

  // The predictor applies the write to the entry's current value: a block
  // that ends at the entry's next PC sets it confident, and a disagreeing
  // block first clears the confidence and only then replaces or invalidates
  // the entry. A block cut short leaves the entry alone, because a loop exit
  // that was predicted taken would otherwise unsettle the entry of the loop.
  always_comb begin
    next_block_write        = 1'b0;
    next_block_allocate     = 1'b0;
    next_block_index        = meta.next_block_index;
    next_block_entry.valid  = ends_taken;
    next_block_entry.tag    = entry.start.address[NEXT_BLOCK_TAG_W:1];
    next_block_entry.target = entry.next;
    if (complete && csr_config_i.next_block) begin
      if (ends_taken && !meta.next_block_hit) begin
        next_block_write    = 1'b1;
        next_block_allocate = 1'b1;
        next_block_index    = next_block_pointer_q;
      end else if (meta.next_block_hit) begin
        next_block_write = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_block_pointer_q <= '0;
    end else if (next_block_allocate) begin
      next_block_pointer_q <= (next_block_pointer_q == NEXT_BLOCK_INDEX_W'(NEXT_BLOCK_ENTRIES - 1))
                            ? '0 : next_block_pointer_q + 1'b1;
    end
  end

  // ==========================================================================
  // Update record
  // ==========================================================================
  train_update_t update;
  train_update_t update_q;

  always_comb begin
    update = '0;

    if (clearing_q) begin
      update.btb_write           = (32'(clear_row_q) < BTB_SETS);
      update.btb_way_mask        = '1;
      update.btb_set             = BTB_SET_W'(clear_row_q);
      update.indirect_write      = (32'(clear_row_q) < INDIRECT_ENTRIES);
      update.indirect_index      = INDIRECT_INDEX_W'(clear_row_q);
      update.direction.clear     = 1'b1;
      update.direction.clear_row = clear_row_q;
    end else begin
      // Block target buffer
      update.btb_write = complete && btb_changed && (meta.btb_hit || btb_new.valid);
      update.btb_way_mask = BTB_WAYS'(1) << meta.btb_way;
      update.btb_set = meta.btb_set;
      update.btb_allocate = !meta.btb_hit;
      update.btb_entry = btb_new;

      // Next-block predictor
      update.next_block_write = next_block_write;
      update.next_block_allocate = next_block_allocate;
      update.next_block_index = next_block_index;
      update.next_block_entry = next_block_entry;

      // Indirect-target table
      update.indirect_write = complete && csr_config_i.indirect && ends_taken
        && (taken_transfer.kind == KIND_INDIRECT)
        && !(meta.indirect_valid && (meta.indirect_target == entry.next));
      update.indirect_index = meta.indirect_index;
      update.indirect_entry.valid = 1'b1;
      update.indirect_entry.target = entry.next;

      // Direction predictor
      update.direction.valid = trainable;
      update.direction.tagged_enable = csr_config_i.tagged_tables;
      update.direction.meta = meta.direction;
      for (int slot = 0; slot < BRANCH_SLOTS; slot++) begin
        update.direction.outcome_valid[slot] = entry.actual[slot].valid
          && (entry.actual[slot].kind == KIND_CONDITIONAL);
        update.direction.outcome_taken[slot] = entry.actual[slot].taken;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q <= '0;
    end else begin
      update_q <= update;
    end
  end

  assign train_predict_update_o   = update_q;
  assign train_predict_clearing_o = clearing_q || update_q.direction.clear;

  // Entries committed during the clear walk are taken and dropped, so the FTQ
  // never fills behind the walk
  assign train_ftq_ready_o        = 1'b1;

endmodule : efe_train
