// ============================================================================
// ebr_rename_log.sv : rename log, committed map and ROB head
// ============================================================================

module ebr_rename_log
  import ebr_config_pkg::*;
  import ebr_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Rename group
  // The branch records and free-list head of the group are not logged.
  /* verilator lint_off UNUSEDSIGNAL */
  input rename_group_t             rename_log_group_a,
  /* verilator lint_on UNUSEDSIGNAL */
  input tag_t          [WIDTH-1:0] boq_slot_tag_a,

  // Commit
  input  commit_t                    rob_log_commit,
  output logic    [SLOT_COUNT_W-1:0] log_boq_commit_branches,

  // Walk read port
  input  logic       [ROB_INDEX_W-1:0] walker_log_start,
  output log_entry_t [      WIDTH-1:0] log_walker_entry,

  // Early-recovery read port
  input  logic       [ROB_INDEX_W-1:0] early_log_index_e2,
  output log_entry_t                   log_early_entry_e2,

  // Committed state
  output rob_t           log_walker_rob_head_q,
  output rename_map_t    log_walker_committed_map_q,
  output rename_map_t    log_walker_committed_map_d,
  output freelist_head_t log_walker_committed_head_q,
  output freelist_head_t log_walker_committed_head_d
);

  // ==========================================================================
  // Bank geometry
  // ==========================================================================
  localparam int unsigned ROW_W = $clog2(LOG_BANK_ENTRIES);
  localparam int unsigned LAST_ROW = LOG_BANK_ENTRIES - 1;

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [SLOT_W-1:0] bank_t;

  // Banks are picked by the low index bits, which needs a power-of-two width
  // and a ROB that divides into whole rows.
  if ((1 << SLOT_W) != WIDTH || LOG_BANK_ENTRIES * WIDTH != ROB_ENTRIES) begin : g_geometry_check
    $error("ebr_rename_log: WIDTH must be a power of two dividing ROB_ENTRIES");
  end

  function automatic row_t row_of(input logic [ROB_INDEX_W-1:0] index);
    return row_t'(index >> SLOT_W);
  endfunction

  function automatic row_t row_step(input row_t row);
    return (row == row_t'(LAST_ROW)) ? '0 : row + 1'b1;
  endfunction

  // ==========================================================================
  // Slot to bank steering
  // ==========================================================================
  log_entry_t [WIDTH-1:0] bank_write_entry;
  row_t       [WIDTH-1:0] bank_write_row;
  logic       [WIDTH-1:0] bank_write_enable;

  always_comb begin
    bank_write_entry  = '0;
    bank_write_row    = '0;
    bank_write_enable = '0;
    for (int bank = 0; bank < WIDTH; bank++) begin
      for (int slot = 0; slot < WIDTH; slot++) begin
        if (rename_log_group_a.slot[slot].valid &&
            rename_log_group_a.slot[slot].rob.index[SLOT_W-1:0] == bank_t'(bank)) begin
          bank_write_enable[bank] = 1'b1;
          bank_write_row[bank] = row_of(rename_log_group_a.slot[slot].rob.index);
          bank_write_entry[bank].destination_valid    = rename_log_group_a.slot[slot].destination_valid;
          bank_write_entry[bank].destination_logical  = rename_log_group_a.slot[slot].destination_logical;
          bank_write_entry[bank].destination_physical = rename_log_group_a.slot[slot].destination_physical;
          bank_write_entry[bank].branch = rename_log_group_a.slot[slot].branch;
          bank_write_entry[bank].tag = boq_slot_tag_a[slot];
        end
      end
    end
  end

  // ==========================================================================
  // Log banks
  // ==========================================================================
  // Rows are packed vectors so that synthesis builds flops with a read mux
  // per port instead of inferring a memory.
  log_entry_t [WIDTH-1:0] walk_bank_entry;
  log_entry_t [WIDTH-1:0] commit_bank_entry;
  log_entry_t [WIDTH-1:0] early_bank_entry;
  log_entry_t [WIDTH-1:0] commit_entry;

  for (genvar bank = 0; bank < WIDTH; bank++) begin : g_bank
    log_entry_t [LOG_BANK_ENTRIES-1:0] rows_q;
    row_t                              walk_row;
    row_t                              commit_row;

    for (genvar row = 0; row < LOG_BANK_ENTRIES; row++) begin : g_row
      always_ff @(posedge clk_i) begin
        if (bank_write_enable[bank] && bank_write_row[bank] == row_t'(row)) begin
          rows_q[row] <= bank_write_entry[bank];
        end
      end
    end

    // Banks below the start bank hold the entries of the next row. For the
    // last bank the compare is constant, which lint reports and is intended.
    /* verilator lint_off CMPCONST */
    assign walk_row = (bank_t'(bank) < walker_log_start[SLOT_W-1:0]) ? row_step(
      row_of(walker_log_start)
    ) : row_of(
      walker_log_start
    );
    assign commit_row = (bank_t'(bank) < log_walker_rob_head_q.index[SLOT_W-1:0]) ? row_step(
      row_of(log_walker_rob_head_q.index)
    ) : row_of(
      log_walker_rob_head_q.index
    );
    /* verilator lint_on CMPCONST */

    assign walk_bank_entry[bank] = rows_q[walk_row];
    assign commit_bank_entry[bank] = rows_q[commit_row];
    assign early_bank_entry[bank] = rows_q[row_of(early_log_index_e2)];
  end

  assign log_early_entry_e2 = early_bank_entry[early_log_index_e2[SLOT_W-1:0]];

  // ==========================================================================
  // Age order
  // ==========================================================================
  // Entry 0 of each port is the one at its start index.
  always_comb begin
    for (int position = 0; position < WIDTH; position++) begin
      log_walker_entry[position] =
        walk_bank_entry[bank_t'(walker_log_start[SLOT_W-1:0] + bank_t'(position))];
      commit_entry[position] =
        commit_bank_entry[bank_t'(log_walker_rob_head_q.index[SLOT_W-1:0] + bank_t'(position))];
    end
  end

  // ==========================================================================
  // Commit merge
  // ==========================================================================
  logic [SLOT_COUNT_W-1:0] commit_allocations;

  always_comb begin
    log_walker_committed_map_d = log_walker_committed_map_q;
    commit_allocations         = '0;
    log_boq_commit_branches    = '0;
    for (int position = 0; position < WIDTH; position++) begin
      if (SLOT_COUNT_W'(position) < rob_log_commit.count) begin
        if (commit_entry[position].destination_valid) begin
          log_walker_committed_map_d[commit_entry[position].destination_logical] =
            commit_entry[position].destination_physical;
          commit_allocations = commit_allocations + 1'b1;
        end
        if (commit_entry[position].branch) begin
          log_boq_commit_branches = log_boq_commit_branches + 1'b1;
        end
      end
    end
    log_walker_committed_head_d = freelist_add(log_walker_committed_head_q, commit_allocations);
  end

  // ==========================================================================
  // Committed state registers
  // ==========================================================================
  rob_t head_advanced;
  logic commit_enable;

  assign head_advanced = rob_add(log_walker_rob_head_q, (ROB_INDEX_W + 1)'(rob_log_commit.count));
  assign commit_enable = (rob_log_commit.count != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_walker_rob_head_q <= '0;
    end else if (rob_log_commit.flush) begin
      log_walker_rob_head_q <= rob_log_commit.flush_head;
    end else if (commit_enable) begin
      log_walker_rob_head_q <= head_advanced;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int logical = 0; logical < LOG_REGS; logical++) begin
        log_walker_committed_map_q[logical] <= preg_t'(logical);
      end
      log_walker_committed_head_q <= '0;
    end else if (commit_enable) begin
      log_walker_committed_map_q  <= log_walker_committed_map_d;
      log_walker_committed_head_q <= log_walker_committed_head_d;
    end
  end

endmodule : ebr_rename_log
