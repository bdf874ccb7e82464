// ============================================================================
// ebr_rename_log_checker.sv : rename log write and commit assertions
// ============================================================================

module ebr_rename_log_checker
  import ebr_config_pkg::*;
  import ebr_pkg::*;
(
  input logic                             clk_i,
  input logic                             rst_ni,
  // Only slot valid bits and ROB indices are checked here.
  /* verilator lint_off UNUSEDSIGNAL */
  input rename_group_t                    rename_log_group_a,
  /* verilator lint_on UNUSEDSIGNAL */
  input commit_t                          rob_log_commit,
  input logic          [SLOT_COUNT_W-1:0] log_boq_commit_branches,
  input rob_t                             log_walker_rob_head_q
);

  // ==========================================================================
  // Written end of the log
  // ==========================================================================
  // The end is the entry after the last one written. A kill does not move it
  // back, so the check only bounds commit by what was ever written.
  rob_t                    written_end_q;
  rob_t                    group_end;
  logic                    group_valid;
  logic                    group_ordered;
  logic [SLOT_COUNT_W-1:0] group_count;

  always_comb begin
    group_count   = '0;
    group_ordered = 1'b1;
    for (int slot = 0; slot < WIDTH; slot++) begin
      if (rename_log_group_a.slot[slot].valid) begin
        group_count = group_count + 1'b1;
        if (SLOT_COUNT_W'(slot) >= group_count || rename_log_group_a.slot[slot].rob != rob_add(
            rename_log_group_a.slot[0].rob, (ROB_INDEX_W + 1)'(slot)
          )) begin
          group_ordered = 1'b0;
        end
      end
    end
    group_valid = (group_count != '0);
    group_end   = rob_add(rename_log_group_a.slot[0].rob, (ROB_INDEX_W + 1)'(group_count));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_end_q <= '0;
    end else if (rob_log_commit.flush) begin
      written_end_q <= rob_log_commit.flush_head;
    end else if (group_valid) begin
      written_end_q <= group_end;
    end
  end

  // ==========================================================================
  // Group shape
  // ==========================================================================
  a_group_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) group_valid |-> group_ordered)
  else $error("rename log: group slots not contiguous or not consecutive");

  // ==========================================================================
  // Commit
  // ==========================================================================
  a_commit_width :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    rob_log_commit.count <= SLOT_COUNT_W'(WIDTH)
  )
  else $error("rename log: commit count %0d", rob_log_commit.count);

  a_commit_written :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (ROB_INDEX_W + 1)'(rob_log_commit.count) <= rob_distance(
    log_walker_rob_head_q, written_end_q
  ))
  else $error("rename log: commit passes the written entries");

  a_head_step :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !rob_log_commit.flush |=>
      log_walker_rob_head_q == rob_add(
    $past(log_walker_rob_head_q), (ROB_INDEX_W + 1)'($past(rob_log_commit.count))
  ))
  else $error("rename log: ROB head moved by more than the commit count");

  a_head_flush :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    rob_log_commit.flush |=> log_walker_rob_head_q == $past(
    rob_log_commit.flush_head
  ))
  else $error("rename log: ROB head not set by the flush");

  a_branches_bounded :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    log_boq_commit_branches <= rob_log_commit.count
  )
  else $error("rename log: more committed branches than entries");

endmodule : ebr_rename_log_checker

bind ebr_rename_log ebr_rename_log_checker u_rename_log_checker (
  .clk_i                  (clk_i),
  .rst_ni                 (rst_ni),
  .rename_log_group_a     (rename_log_group_a),
  .rob_log_commit         (rob_log_commit),
  .log_boq_commit_branches(log_boq_commit_branches),
  .log_walker_rob_head_q  (log_walker_rob_head_q)
);
