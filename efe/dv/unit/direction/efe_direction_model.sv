// ============================================================================
// efe_direction_model.sv : cycle model of the direction predictor
// ============================================================================

package efe_direction_model_pkg;

  import efe_config_pkg::*;
  import efe_pkg::*;
  import efe_predict_pkg::*;

  localparam int unsigned INDEX_W = TAGGED_INDEX_W;
  localparam int unsigned TAG_W = TAGGED_TAG_W;
  localparam int unsigned COUNTER_MAX_BIMODAL = 3;
  localparam int unsigned COUNTER_MAX_TAGGED = 7;

  typedef logic [BRANCH_SLOTS-1:0][BIMODAL_COUNTER_W-1:0] bimodal_row_t;
  typedef logic [BRANCH_SLOTS-1:0][TAGGED_COUNTER_W-1:0] counter_pair_t;

  // Bimodal row as the clear walk writes it
  localparam bimodal_row_t BIMODAL_CLEAR = {BRANCH_SLOTS{BIMODAL_COUNTER_W'(1)}};

  // --------------------------------------------------------------------------
  // Index and tag
  // --------------------------------------------------------------------------
  function automatic logic [BIMODAL_INDEX_W-1:0] bimodal_index(vpc_t pc);
    return pc.address[BIMODAL_INDEX_W:1];
  endfunction

  function automatic logic [INDEX_W-1:0] tagged_index(vpc_t pc, direction_history_t history,
                                                      int table_id);
    return pc.address[INDEX_W:1] ^ pc.address[2*INDEX_W:INDEX_W+1] ^ history.index_fold[table_id];
  endfunction

  function automatic logic [TAG_W-1:0] tagged_tag(vpc_t pc, direction_history_t history,
                                                  int table_id);
    return pc.address[TAG_W:1] ^ history.tag_fold[table_id] ^
      {history.tag_fold_short[table_id], 1'b0};
  endfunction

  // Saturating step toward the outcome
  function automatic int unsigned counter_step(int unsigned value, bit taken, int unsigned limit);
    if (taken) return (value == limit) ? value : value + 1;
    return (value == 0) ? value : value - 1;
  endfunction

  // --------------------------------------------------------------------------
  // Model
  // --------------------------------------------------------------------------
  class efe_direction_model;

    // Tables
    bimodal_row_t bimodal[BIMODAL_ENTRIES];
    tagged_row_t tagged_rows[TAGGED_TABLES][TAGGED_ENTRIES];
    logic [BRANCH_SLOTS-1:0] useful[TAGGED_TABLES][TAGGED_ENTRIES];
    int unsigned allocation_fails;

    // Block in P1 and the rows read for it in the cycle before
    bit p1_valid;
    vpc_t p1_pc;
    direction_history_t p1_history;
    bimodal_row_t read_bimodal;
    tagged_row_t read_tagged[TAGGED_TABLES];

    // Expected P2 outputs
    bit p2_valid;
    int p2_alternate;
    vpc_t p2_pc;
    direction_slot_t [BRANCH_SLOTS-1:0] p2_slot;
    direction_meta_t p2_meta;

    // Counts for the report
    int unsigned forwarded_reads;
    int unsigned allocations;
    int unsigned failed_allocations;
    int unsigned useful_clears;
    int unsigned useful_clears_with_change;

    function new();
      for (int row = 0; row < BIMODAL_ENTRIES; row++) bimodal[row] = BIMODAL_CLEAR;
      for (int table_id = 0; table_id < TAGGED_TABLES; table_id++)
        for (int row = 0; row < TAGGED_ENTRIES; row++) tagged_rows[table_id][row] = '0;
      reset();
    endfunction

    // Reset clears the flops. The tables keep their contents until the clear walk.
    function void reset();
      for (int table_id = 0; table_id < TAGGED_TABLES; table_id++)
      for (int row = 0; row < TAGGED_ENTRIES; row++) useful[table_id][row] = '0;
      allocation_fails = 0;
      p1_valid         = 1'b0;
      p2_valid         = 1'b0;
    endfunction

    // ------------------------------------------------------------------------
    // Lookup of the block in P1
    // ------------------------------------------------------------------------
    function void evaluate(bit tagged_enable);
      bit            hit              [TAGGED_TABLES];
      int            provider;
      int            alternate;
      counter_pair_t provider_counter;

      p2_meta                 = '0;
      p2_meta.bimodal_index   = bimodal_index(p1_pc);
      p2_meta.bimodal_counter = read_bimodal;
      provider                = 0;
      alternate               = 0;
      for (int table_id = 0; table_id < TAGGED_TABLES; table_id++) begin
        logic [INDEX_W-1:0] index;
        index = tagged_index(p1_pc, p1_history, table_id);
        p2_meta.index[table_id] = index;
        p2_meta.tag[table_id] = tagged_tag(p1_pc, p1_history, table_id);
        p2_meta.not_useful[table_id] = (useful[table_id][index] == '0);
        hit[table_id] = tagged_enable &&
          read_tagged[table_id].valid && (read_tagged[table_id].tag == p2_meta.tag[table_id]);
        if (hit[table_id]) begin
          alternate = provider;
          provider  = table_id + 1;
        end
      end

      p2_meta.provider = TABLE_ID_W'(provider);
      p2_alternate     = alternate;
      provider_counter = '0;
      if (provider != 0) provider_counter = read_tagged[provider-1].counter;
      p2_meta.provider_counter = provider_counter;

      for (int slot = 0; slot < BRANCH_SLOTS; slot++) begin
        if (provider == 0) begin
          p2_slot[slot].taken          = p2_meta.bimodal_counter[slot] >= 2;
          p2_slot[slot].low_confidence = p2_meta.bimodal_counter[slot] inside {2'd1, 2'd2};
        end else begin
          p2_slot[slot].taken          = provider_counter[slot] >= 4;
          p2_slot[slot].low_confidence = provider_counter[slot] inside {3'd3, 3'd4};
        end
        if (provider == 0 || alternate == 0)
          p2_meta.alternate_taken[slot] = p2_meta.bimodal_counter[slot] >= 2;
        else p2_meta.alternate_taken[slot] = read_tagged[alternate-1].counter[slot] >= 4;
      end
    endfunction

    // ------------------------------------------------------------------------
    // Bimodal row of the block in P2
    // ------------------------------------------------------------------------
    // The row is read in the cycle before each cycle that shows the result,
    // so it sees the tables after the edge and changes while a block waits.
    function void refresh_bimodal();
      logic [BIMODAL_INDEX_W-1:0] index;
      index                   = bimodal_index(p2_pc);
      p2_meta.bimodal_index   = index;
      p2_meta.bimodal_counter = bimodal[index];
      for (int slot = 0; slot < BRANCH_SLOTS; slot++) begin
        if (p2_meta.provider == 0) begin
          p2_slot[slot].taken          = p2_meta.bimodal_counter[slot] >= 2;
          p2_slot[slot].low_confidence = p2_meta.bimodal_counter[slot] inside {2'd1, 2'd2};
        end
        if (p2_meta.provider == 0 || p2_alternate == 0)
          p2_meta.alternate_taken[slot] = p2_meta.bimodal_counter[slot] >= 2;
      end
    endfunction

    // ------------------------------------------------------------------------
    // Writes of one cycle, applied at its end
    // ------------------------------------------------------------------------
    typedef struct {
      int unsigned table_id;
      int unsigned row;
      int unsigned slot;
      bit          value;
    } useful_change_t;

    bit                                   bimodal_write;
    logic           [BIMODAL_INDEX_W-1:0] bimodal_write_index;
    bimodal_row_t                         bimodal_write_row;
    bit                                   tagged_write        [TAGGED_TABLES];
    logic           [        INDEX_W-1:0] tagged_write_index  [TAGGED_TABLES];
    tagged_row_t                          tagged_write_row    [TAGGED_TABLES];
    bit                                   clear_write;
    int unsigned                          clear_row;
    useful_change_t                       useful_changes      [            $];
    bit                                   useful_clear_all;

    // ------------------------------------------------------------------------
    // One clock cycle
    // ------------------------------------------------------------------------
    // Inputs are those of the cycle. On return the model holds the state
    // after the edge that ends it.
    function void step(bit advance, vpc_t lookup_pc, direction_history_t lookup_history,
                       bit tagged_enable, direction_update_t update);
      vpc_t               next_pc;
      direction_history_t next_history;
      bit                 moved;
      bit                 held;

      bimodal_write    = 1'b0;
      clear_write      = 1'b0;
      useful_clear_all = 1'b0;
      useful_changes.delete();
      for (int table_id = 0; table_id < TAGGED_TABLES; table_id++) tagged_write[table_id] = 1'b0;

      // Writes of this cycle
      if (update.clear) begin
        clear_write = 1'b1;
        clear_row   = update.clear_row;
      end else if (update.valid) begin
        train(update);
      end

      // P1 to P2, or the block in P2 held
      moved = advance && p1_valid;
      held  = p2_valid && !advance;
      if (moved) begin
        evaluate(tagged_enable);
        p2_pc    = p1_pc;
        p2_valid = 1'b1;
      end

      // Edge
      if (clear_write) begin
        if (clear_row < BIMODAL_ENTRIES) bimodal[clear_row] = BIMODAL_CLEAR;
        for (int table_id = 0; table_id < TAGGED_TABLES; table_id++)
        if (clear_row < TAGGED_ENTRIES) tagged_rows[table_id][clear_row] = '0;
      end
      if (bimodal_write) bimodal[bimodal_write_index] = bimodal_write_row;
      for (int table_id = 0; table_id < TAGGED_TABLES; table_id++)
      if (tagged_write[table_id])
        tagged_rows[table_id][tagged_write_index[table_id]] = tagged_write_row[table_id];
      foreach (useful_changes[change])
      useful[useful_changes[change].table_id][useful_changes[change].row][useful_changes[change].slot] =
          useful_changes[change].value;
      if (useful_clear_all)
        for (int table_id = 0; table_id < TAGGED_TABLES; table_id++)
        for (int row = 0; row < TAGGED_ENTRIES; row++) useful[table_id][row] = '0;

      // Rows read for the block that is in P1 next cycle. A row written in
      // the read cycle is forwarded, so the read sees the tables after the
      // edge.
      next_pc      = advance ? lookup_pc : p1_pc;
      next_history = advance ? lookup_history : p1_history;
      if (advance || p1_valid) begin
        logic [BIMODAL_INDEX_W-1:0] index;
        index        = bimodal_index(next_pc);
        read_bimodal = bimodal[index];
        if ((bimodal_write && bimodal_write_index == index) || (clear_write && clear_row == index))
          forwarded_reads++;
        for (int table_id = 0; table_id < TAGGED_TABLES; table_id++) begin
          logic [INDEX_W-1:0] row;
          row                   = tagged_index(next_pc, next_history, table_id);
          read_tagged[table_id] = tagged_rows[table_id][row];
          if ((tagged_write[table_id] && tagged_write_index[table_id] == row) ||
              (clear_write && clear_row == row))
            forwarded_reads++;
        end
      end
      p1_pc      = next_pc;
      p1_history = next_history;
      if (advance) p1_valid = 1'b1;

      if (moved || held) refresh_bimodal();
    endfunction

    // ------------------------------------------------------------------------
    // Training rules
    // ------------------------------------------------------------------------
    function void train(direction_update_t update);
      direction_meta_t                    meta;
      int                                 provider;
      logic            [BRANCH_SLOTS-1:0] predicted;
      bit                                 mispredicted;

      meta         = update.meta;
      provider     = int'(meta.provider);
      mispredicted = 1'b0;
      for (int slot = 0; slot < BRANCH_SLOTS; slot++) begin
        predicted[slot] = (provider == 0) ? meta.bimodal_counter[slot][1]
                                          : meta.provider_counter[slot][2];
        if (update.outcome_valid[slot] && predicted[slot] != update.outcome_taken[slot])
          mispredicted = 1'b1;
      end

      // Bimodal provider
      if (provider == 0) begin
        bimodal_row_t row;
        row = meta.bimodal_counter;
        for (int slot = 0; slot < BRANCH_SLOTS; slot++)
        if (update.outcome_valid[slot])
          row[slot] = BIMODAL_COUNTER_W'(counter_step(
            row[slot], update.outcome_taken[slot], COUNTER_MAX_BIMODAL
          ));
        if (row != meta.bimodal_counter) begin
          bimodal_write       = 1'b1;
          bimodal_write_index = meta.bimodal_index;
          bimodal_write_row   = row;
        end
      end

      if (!update.tagged_enable) return;

      // Tagged provider
      if (provider != 0) begin
        int            table_id;
        counter_pair_t counters;
        int unsigned   row;
        table_id = provider - 1;
        row      = meta.index[table_id];
        counters = meta.provider_counter;
        for (int slot = 0; slot < BRANCH_SLOTS; slot++) begin
          if (!update.outcome_valid[slot]) continue;
          counters[slot] = TAGGED_COUNTER_W
            '(counter_step(counters[slot], update.outcome_taken[slot], COUNTER_MAX_TAGGED));
          if (predicted[slot] != meta.alternate_taken[slot])
            useful_changes.push_back('{table_id, row, slot,
                                     predicted[slot] == update.outcome_taken[slot]});
        end
        if (counters != meta.provider_counter) begin
          tagged_write[table_id]             = 1'b1;
          tagged_write_index[table_id]       = meta.index[table_id];
          tagged_write_row[table_id].valid   = 1'b1;
          tagged_write_row[table_id].tag     = meta.tag[table_id];
          tagged_write_row[table_id].counter = counters;
        end
      end

      // Allocation into the shortest longer table with a free row
      if (mispredicted && provider < TAGGED_TABLES) begin
        bit allocated;
        allocated = 1'b0;
        for (int table_id = provider; table_id < TAGGED_TABLES; table_id++) begin
          if (allocated || !meta.not_useful[table_id]) continue;
          allocated                        = 1'b1;
          tagged_write[table_id]           = 1'b1;
          tagged_write_index[table_id]     = meta.index[table_id];
          tagged_write_row[table_id].valid = 1'b1;
          tagged_write_row[table_id].tag   = meta.tag[table_id];
          for (int slot = 0; slot < BRANCH_SLOTS; slot++) begin
            tagged_write_row[table_id].counter[slot] =
              (update.outcome_valid[slot] && update.outcome_taken[slot]) ? 3'd4 : 3'd3;
            useful_changes.push_back('{table_id, meta.index[table_id], slot, 1'b0});
          end
          allocations++;
        end

        // Failed allocation; the wrap clears every useful bit
        if (!allocated) begin
          failed_allocations++;
          allocation_fails = (allocation_fails + 1) % 256;
          if (allocation_fails == 0) begin
            useful_clears++;
            if (useful_changes.size() != 0) useful_clears_with_change++;
            useful_clear_all = 1'b1;
          end
        end
      end
    endfunction

  endclass : efe_direction_model

endpackage : efe_direction_model_pkg
