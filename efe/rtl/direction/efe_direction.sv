// ============================================================================
// efe_direction.sv : bimodal and tagged direction predictor
// ============================================================================

module efe_direction
  import efe_config_pkg::*;
  import efe_pkg::*;
  import efe_predict_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic tagged_enable_i,

  // Lookup of the block in P0, result in P2
  input  logic                                  advance_i,
  input  logic                                  hold_i,
  input  vpc_t                                  lookup_pc_p0_i,
  input  direction_history_t                    lookup_history_p0_i,
  output direction_slot_t    [BRANCH_SLOTS-1:0] direction_slot_p2_o,
  output direction_meta_t                       direction_meta_p2_o,

  // Training and clear walk
  input direction_update_t update_i
);

  localparam int unsigned BIMODAL_ROW_W = BRANCH_SLOTS * BIMODAL_COUNTER_W;
  localparam int unsigned TAGGED_ROW_W = $bits(tagged_row_t);
  localparam bit BIMODAL_MACROS = MACROS && (BIMODAL_ENTRIES * BIMODAL_ROW_W > 4096);
  localparam bit TAGGED_MACROS = MACROS && (TAGGED_ENTRIES * TAGGED_ROW_W > 4096);
  localparam logic [BIMODAL_COUNTER_W-1:0] BIMODAL_WEAK_NOT_TAKEN = 'd1;
  localparam logic [TAGGED_COUNTER_W-1:0] TAGGED_WEAK_NOT_TAKEN = 'd3;
  localparam logic [TAGGED_COUNTER_W-1:0] TAGGED_WEAK_TAKEN = 'd4;

  // ==========================================================================
  // Counter helpers
  // ==========================================================================
  function automatic logic [BIMODAL_COUNTER_W-1:0] bimodal_step(
    logic [BIMODAL_COUNTER_W-1:0] counter, logic taken);
    if (taken) begin
      return (&counter) ? counter : counter + 1'b1;
    end
    return (counter == '0) ? counter : counter - 1'b1;
  endfunction

  function automatic logic [TAGGED_COUNTER_W-1:0] tagged_step(logic [TAGGED_COUNTER_W-1:0] counter,
                                                              logic taken);
    if (taken) begin
      return (&counter) ? counter : counter + 1'b1;
    end
    return (counter == '0) ? counter : counter - 1'b1;
  endfunction

  function automatic logic bimodal_weak(logic [BIMODAL_COUNTER_W-1:0] counter);
    return counter[1] ^ counter[0];
  endfunction

  function automatic logic tagged_weak(logic [TAGGED_COUNTER_W-1:0] counter);
    return (counter == TAGGED_WEAK_NOT_TAKEN) || (counter == TAGGED_WEAK_TAKEN);
  endfunction

  // ==========================================================================
  // P0 index and tag hashes
  // ==========================================================================
  logic [BIMODAL_INDEX_W-1:0]                     bimodal_index_p0;
  logic [  TAGGED_TABLES-1:0][TAGGED_INDEX_W-1:0] tagged_index_p0;
  logic [  TAGGED_TABLES-1:0][  TAGGED_TAG_W-1:0] tagged_tag_p0;

  assign bimodal_index_p0 = lookup_pc_p0_i.address[BIMODAL_INDEX_W:1];

  always_comb begin
    for (int table_index = 0; table_index < TAGGED_TABLES; table_index++) begin
      tagged_index_p0[table_index] = lookup_pc_p0_i.address[TAGGED_INDEX_W:1]
        ^ lookup_pc_p0_i.address[2*TAGGED_INDEX_W:TAGGED_INDEX_W+1]
        ^ lookup_history_p0_i.index_fold[table_index];
      tagged_tag_p0[table_index] = lookup_pc_p0_i.address[TAGGED_TAG_W:1]
        ^ lookup_history_p0_i.tag_fold[table_index]
        ^ {lookup_history_p0_i.tag_fold_short[table_index], 1'b0};
    end
  end

  // ==========================================================================
  // P1 address registers
  // ==========================================================================
  // A held pipeline reads the P1 block's rows again, because read data lasts
  // one cycle.
  logic [BIMODAL_INDEX_W-1:0]                     bimodal_index_p1_q;
  logic [  TAGGED_TABLES-1:0][TAGGED_INDEX_W-1:0] tagged_index_p1_q;
  logic [  TAGGED_TABLES-1:0][  TAGGED_TAG_W-1:0] tagged_tag_p1_q;
  logic [BIMODAL_INDEX_W-1:0]                     bimodal_read_index;
  logic [  TAGGED_TABLES-1:0][TAGGED_INDEX_W-1:0] tagged_read_index;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      bimodal_index_p1_q <= bimodal_index_p0;
      tagged_index_p1_q  <= tagged_index_p0;
      tagged_tag_p1_q    <= tagged_tag_p0;
    end
  end

  assign tagged_read_index = advance_i ? tagged_index_p0 : tagged_index_p1_q;

  // ==========================================================================
  // Training writes
  // ==========================================================================
  logic                                                       bimodal_write;
  logic        [  BIMODAL_INDEX_W-1:0]                        bimodal_write_index;
  logic        [     BRANCH_SLOTS-1:0][BIMODAL_COUNTER_W-1:0] bimodal_write_row;
  logic        [    TAGGED_TABLES-1:0]                        tagged_write;
  logic        [    TAGGED_TABLES-1:0][   TAGGED_INDEX_W-1:0] tagged_write_index;
  tagged_row_t [    TAGGED_TABLES-1:0]                        tagged_write_row;
  logic        [    TAGGED_TABLES-1:0][     BRANCH_SLOTS-1:0] useful_write;
  logic        [    TAGGED_TABLES-1:0][     BRANCH_SLOTS-1:0] useful_value;
  logic                                                       useful_clear;
  logic                                                       allocation_failed;
  logic        [ALLOCATION_FAIL_W-1:0]                        allocation_fail_q;

  logic        [     BRANCH_SLOTS-1:0]                        predicted_taken;
  logic        [     BRANCH_SLOTS-1:0]                        mispredicted;
  logic        [     BRANCH_SLOTS-1:0][BIMODAL_COUNTER_W-1:0] bimodal_next;
  logic        [     BRANCH_SLOTS-1:0][ TAGGED_COUNTER_W-1:0] provider_next;
  logic        [    TAGGED_TABLES-1:0]                        allocation_candidate;
  logic        [    TAGGED_TABLES-1:0]                        allocation_table;
  logic                                                       provider_tagged;

  always_comb begin
    direction_meta_t meta;
    logic            found;

    meta            = update_i.meta;
    provider_tagged = (meta.provider != '0) && update_i.tagged_enable;

    // Directions as predicted, and the first wrong one
    for (int slot = 0; slot < BRANCH_SLOTS; slot++) begin
      predicted_taken[slot] = (meta.provider == '0) ? meta.bimodal_counter[slot][1]
                                                    : meta.provider_counter[slot][2];
      mispredicted[slot] = update_i.outcome_valid[slot]
        & (predicted_taken[slot] != update_i.outcome_taken[slot]);
    end

    // Counter steps
    for (int slot = 0; slot < BRANCH_SLOTS; slot++) begin
      bimodal_next[slot]  = meta.bimodal_counter[slot];
      provider_next[slot] = meta.provider_counter[slot];
      if (update_i.outcome_valid[slot]) begin
        bimodal_next[slot] = bimodal_step(meta.bimodal_counter[slot], update_i.outcome_taken[slot]);
        provider_next[slot] =
          tagged_step(meta.provider_counter[slot], update_i.outcome_taken[slot]);
      end
    end

    // Bimodal row
    bimodal_write       = 1'b0;
    bimodal_write_index = meta.bimodal_index;
    bimodal_write_row   = bimodal_next;
    if (update_i.clear) begin
      bimodal_write       = (32'(update_i.clear_row) < BIMODAL_ENTRIES);
      bimodal_write_index = update_i.clear_row[BIMODAL_INDEX_W-1:0];
      bimodal_write_row   = {BRANCH_SLOTS{BIMODAL_WEAK_NOT_TAKEN}};
    end else if (update_i.valid && (meta.provider == '0)) begin
      bimodal_write = (bimodal_next != meta.bimodal_counter);
    end

    // Allocation into the shortest longer table that is not useful
    for (int table_index = 0; table_index < TAGGED_TABLES; table_index++) begin
      allocation_candidate[table_index] = (TABLE_ID_W'(table_index) >= meta.provider)
                                        & meta.not_useful[table_index];
    end
    allocation_table = '0;
    found            = 1'b0;
    for (int table_index = 0; table_index < TAGGED_TABLES; table_index++) begin
      if (allocation_candidate[table_index] && !found) begin
        allocation_table[table_index] = 1'b1;
        found                         = 1'b1;
      end
    end
    if (!(update_i.valid && update_i.tagged_enable && (|mispredicted)) || update_i.clear) begin
      allocation_table = '0;
    end
    allocation_failed = update_i.valid && update_i.tagged_enable && !update_i.clear
                      && (|mispredicted) && !found
                      && (meta.provider < TABLE_ID_W'(TAGGED_TABLES));

    // Tagged rows and useful bits
    for (int table_index = 0; table_index < TAGGED_TABLES; table_index++) begin
      tagged_write[table_index]       = 1'b0;
      tagged_write_index[table_index] = meta.index[table_index];
      tagged_write_row[table_index]   = '0;
      useful_write[table_index]       = '0;
      useful_value[table_index]       = '0;
      if (update_i.clear) begin
        tagged_write[table_index]       = (32'(update_i.clear_row) < TAGGED_ENTRIES);
        tagged_write_index[table_index] = update_i.clear_row[TAGGED_INDEX_W-1:0];
      end else if (update_i.valid && provider_tagged
                   && (meta.provider == TABLE_ID_W'(table_index + 1))) begin
        tagged_write[table_index]             = (provider_next != meta.provider_counter);
        tagged_write_row[table_index].valid   = 1'b1;
        tagged_write_row[table_index].tag     = meta.tag[table_index];
        tagged_write_row[table_index].counter = provider_next;
        for (int slot = 0; slot < BRANCH_SLOTS; slot++) begin
          useful_write[table_index][slot] = update_i.outcome_valid[slot]
            & (meta.alternate_taken[slot] != predicted_taken[slot]);
          useful_value[table_index][slot] = (predicted_taken[slot] == update_i.outcome_taken[slot]);
        end
      end else if (allocation_table[table_index]) begin
        tagged_write[table_index]           = 1'b1;
        tagged_write_row[table_index].valid = 1'b1;
        tagged_write_row[table_index].tag   = meta.tag[table_index];
        for (int slot = 0; slot < BRANCH_SLOTS; slot++) begin
          tagged_write_row[table_index].counter[slot] =
            (update_i.outcome_valid[slot] && update_i.outcome_taken[slot]) ? TAGGED_WEAK_TAKEN
                                                                          : TAGGED_WEAK_NOT_TAKEN;
        end
        useful_write[table_index] = '1;
        useful_value[table_index] = '0;
      end
    end
  end

  // Every 2^ALLOCATION_FAIL_W failed allocations clear every useful bit
  assign useful_clear = allocation_failed && (&allocation_fail_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allocation_fail_q <= '0;
    end else if (allocation_failed) begin
      allocation_fail_q <= allocation_fail_q + 1'b1;
    end
  end

  // ==========================================================================
  // Tables
  // ==========================================================================
  logic [BIMODAL_ROW_W-1:0] bimodal_read_row;
  logic                     bimodal_collision;

  efe_ram_1r1w #(
    .DEPTH (BIMODAL_ENTRIES),
    .WIDTH (BIMODAL_ROW_W),
    .MACROS(BIMODAL_MACROS)
  ) u_bimodal (
    .clk_i          (clk_i),
    .read_enable_i  (1'b1),
    .read_address_i (bimodal_read_index),
    .read_data_o    (bimodal_read_row),
    .write_enable_i (bimodal_write),
    .write_address_i(bimodal_write_index),
    .write_data_i   (bimodal_write_row)
  );

  // A read of the row written in the same cycle takes the written row. The
  // rows are compared a cycle later, off the restart path into the read
  // address.
  logic                       bimodal_write_q;
  logic [BIMODAL_INDEX_W-1:0] bimodal_write_index_q;
  logic [BIMODAL_INDEX_W-1:0] bimodal_read_index_q;
  logic [  BIMODAL_ROW_W-1:0] bimodal_write_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bimodal_write_q <= 1'b0;
    end else begin
      bimodal_write_q <= bimodal_write;
    end
  end

  always_ff @(posedge clk_i) begin
    bimodal_write_index_q <= bimodal_write_index;
    bimodal_write_row_q   <= bimodal_write_row;
    bimodal_read_index_q  <= bimodal_read_index;
  end

  assign bimodal_collision = bimodal_write_q && (bimodal_write_index_q == bimodal_read_index_q);

  tagged_row_t [TAGGED_TABLES-1:0]                                       tagged_read_row;
  tagged_row_t [TAGGED_TABLES-1:0]                                       tagged_row_p1;
  logic        [TAGGED_TABLES-1:0]                                       tagged_collision;
  logic        [TAGGED_TABLES-1:0][TAGGED_ENTRIES-1:0][BRANCH_SLOTS-1:0] useful_q;

  for (genvar table_index = 0; table_index < TAGGED_TABLES; table_index++) begin : g_table
    efe_ram_1r1w #(
      .DEPTH (TAGGED_ENTRIES),
      .WIDTH (TAGGED_ROW_W),
      .MACROS(TAGGED_MACROS)
    ) u_tagged (
      .clk_i          (clk_i),
      .read_enable_i  (1'b1),
      .read_address_i (tagged_read_index[table_index]),
      .read_data_o    (tagged_read_row[table_index]),
      .write_enable_i (tagged_write[table_index]),
      .write_address_i(tagged_write_index[table_index]),
      .write_data_i   (tagged_write_row[table_index])
    );

    logic                             write_q;
    logic        [TAGGED_INDEX_W-1:0] write_index_q;
    logic        [TAGGED_INDEX_W-1:0] read_index_q;
    tagged_row_t                      write_row_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_q <= 1'b0;
      end else begin
        write_q <= tagged_write[table_index];
      end
    end

    always_ff @(posedge clk_i) begin
      write_index_q <= tagged_write_index[table_index];
      write_row_q   <= tagged_write_row[table_index];
      read_index_q  <= tagged_read_index[table_index];
    end

    assign tagged_collision[table_index] = write_q && (write_index_q == read_index_q);
    assign tagged_row_p1[table_index] = tagged_collision[table_index] ? write_row_q
                                                                     : tagged_read_row[table_index];
  end

  // Useful bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      useful_q <= '0;
    end else if (useful_clear) begin
      useful_q <= '0;
    end else begin
      for (int table_index = 0; table_index < TAGGED_TABLES; table_index++) begin
        for (int slot = 0; slot < BRANCH_SLOTS; slot++) begin
          if (useful_write[table_index][slot]) begin
            useful_q[table_index][tagged_write_index[table_index]][slot] <=
              useful_value[table_index][slot];
          end
        end
      end
    end
  end

  // ==========================================================================
  // P1 tag compare, provider and alternate
  // ==========================================================================
  logic [TAGGED_TABLES-1:0]                       tagged_hit_p1;
  logic [TAGGED_TABLES-1:0]                       not_useful_p1;
  logic [   TABLE_ID_W-1:0]                       provider_p1;
  logic [ BRANCH_SLOTS-1:0][TAGGED_COUNTER_W-1:0] provider_counter_p1;
  logic                                           alternate_tagged_p1;
  logic [ BRANCH_SLOTS-1:0]                       alternate_taken_p1;

  always_comb begin
    for (int table_index = 0; table_index < TAGGED_TABLES; table_index++) begin
      tagged_hit_p1[table_index] = tagged_enable_i && tagged_row_p1[table_index].valid
        && (tagged_row_p1[table_index].tag == tagged_tag_p1_q[table_index]);
      not_useful_p1[table_index] = ~|useful_q[table_index][tagged_index_p1_q[table_index]];
    end

    // Longest hit provides, the next longest hit is the alternate
    provider_p1         = '0;
    provider_counter_p1 = '0;
    for (int table_index = 0; table_index < TAGGED_TABLES; table_index++) begin
      if (tagged_hit_p1[table_index]) begin
        provider_p1         = TABLE_ID_W'(table_index + 1);
        provider_counter_p1 = tagged_row_p1[table_index].counter;
      end
    end

    alternate_tagged_p1 = 1'b0;
    alternate_taken_p1  = '0;
    for (int table_index = TAGGED_TABLES - 1; table_index >= 0; table_index--) begin
      if (tagged_hit_p1[table_index] && (TABLE_ID_W'(table_index + 1) < provider_p1)
          && !alternate_tagged_p1) begin
        alternate_tagged_p1 = 1'b1;
        for (int slot = 0; slot < BRANCH_SLOTS; slot++) begin
          alternate_taken_p1[slot] = tagged_row_p1[table_index].counter[slot][2];
        end
      end
    end
  end

  // ==========================================================================
  // P2 registers
  // ==========================================================================
  logic [BIMODAL_INDEX_W-1:0]                       bimodal_index_p2_q;
  logic [  TAGGED_TABLES-1:0][  TAGGED_INDEX_W-1:0] tagged_index_p2_q;
  logic [  TAGGED_TABLES-1:0][    TAGGED_TAG_W-1:0] tagged_tag_p2_q;
  logic [     TABLE_ID_W-1:0]                       provider_p2_q;
  logic [   BRANCH_SLOTS-1:0][TAGGED_COUNTER_W-1:0] provider_counter_p2_q;
  logic                                             alternate_tagged_p2_q;
  logic [   BRANCH_SLOTS-1:0]                       alternate_taken_p2_q;
  logic [  TAGGED_TABLES-1:0]                       not_useful_p2_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      bimodal_index_p2_q    <= bimodal_index_p1_q;
      tagged_index_p2_q     <= tagged_index_p1_q;
      tagged_tag_p2_q       <= tagged_tag_p1_q;
      provider_p2_q         <= provider_p1;
      provider_counter_p2_q <= provider_counter_p1;
      alternate_tagged_p2_q <= alternate_tagged_p1;
      alternate_taken_p2_q  <= alternate_taken_p1;
      not_useful_p2_q       <= not_useful_p1;
    end
  end

  // The bimodal row is read with the P1 index, or again with the P2 index
  // while P2 holds, and used in P2. This keeps the restart out of the
  // address of its many macros.
  assign bimodal_read_index = hold_i ? bimodal_index_p2_q : bimodal_index_p1_q;

  // ==========================================================================
  // P2 direction and confidence
  // ==========================================================================
  logic [BRANCH_SLOTS-1:0][BIMODAL_COUNTER_W-1:0] bimodal_counter_p2;

  assign bimodal_counter_p2 = bimodal_collision ? bimodal_write_row_q : bimodal_read_row;

  always_comb begin
    for (int slot = 0; slot < BRANCH_SLOTS; slot++) begin
      if (provider_p2_q == '0) begin
        direction_slot_p2_o[slot].taken          = bimodal_counter_p2[slot][1];
        direction_slot_p2_o[slot].low_confidence = bimodal_weak(bimodal_counter_p2[slot]);
      end else begin
        direction_slot_p2_o[slot].taken          = provider_counter_p2_q[slot][2];
        direction_slot_p2_o[slot].low_confidence = tagged_weak(provider_counter_p2_q[slot]);
      end
    end

    direction_meta_p2_o.bimodal_index    = bimodal_index_p2_q;
    direction_meta_p2_o.bimodal_counter  = bimodal_counter_p2;
    direction_meta_p2_o.index            = tagged_index_p2_q;
    direction_meta_p2_o.tag              = tagged_tag_p2_q;
    direction_meta_p2_o.provider         = provider_p2_q;
    direction_meta_p2_o.provider_counter = provider_counter_p2_q;
    direction_meta_p2_o.not_useful       = not_useful_p2_q;
    for (int slot = 0; slot < BRANCH_SLOTS; slot++) begin
      direction_meta_p2_o.alternate_taken[slot] = alternate_tagged_p2_q
                                                ? alternate_taken_p2_q[slot]
                                                : bimodal_counter_p2[slot][1];
    end
  end

endmodule : efe_direction
