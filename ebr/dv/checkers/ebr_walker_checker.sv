// ============================================================================
// ebr_walker_checker.sv : restore timing and block assertions
// ============================================================================

module ebr_walker_checker
  import ebr_config_pkg::*;
  import ebr_pkg::*;
(
  input logic                 clk_i,
  input logic                 rst_ni,
  input logic                 rob_walker_flush,
  input logic                 resolve_walker_start_r2,
  input logic                 walker_base_k,
  input logic [ROB_INDEX_W:0] walker_length_k,
  input logic                 walker_restore_valid_q,
  input logic                 walker_block_q,
  input logic                 walker_csr_restore_q,
  input logic                 walker_csr_walk_q
);

  // ==========================================================================
  // Restore tracking
  // ==========================================================================
  localparam int unsigned COUNT_W = 8;

  logic               tracking_q;
  logic [COUNT_W-1:0] since_start_q;
  logic               expected_known_q;
  logic [COUNT_W-1:0] expected_cycles_q;
  logic               start;
  logic               flush;

  assign flush = rob_walker_flush;
  assign start = resolve_walker_start_r2 & ~flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q        <= 1'b0;
      since_start_q     <= '0;
      expected_known_q  <= 1'b0;
      expected_cycles_q <= '0;
    end else if (flush) begin
      tracking_q       <= 1'b0;
      expected_known_q <= 1'b0;
    end else if (start) begin
      tracking_q       <= 1'b1;
      since_start_q    <= COUNT_W'(1);
      expected_known_q <= 1'b0;
    end else if (tracking_q) begin
      if (walker_restore_valid_q) begin
        tracking_q       <= 1'b0;
        expected_known_q <= 1'b0;
      end else begin
        since_start_q <= since_start_q + 1'b1;
      end
      if (walker_base_k && !expected_known_q) begin
        expected_known_q  <= 1'b1;
        expected_cycles_q <= COUNT_W'(2 + (int'(walker_length_k) + WIDTH - 1) / WIDTH);
      end
    end
  end

  // ==========================================================================
  // Restore timing
  // ==========================================================================
  a_restore_on_time :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    tracking_q && expected_known_q && since_start_q == expected_cycles_q |-> walker_restore_valid_q
  )
  else $error("walker: restore missing at start + %0d", expected_cycles_q);

  a_restore_not_early :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    tracking_q && walker_restore_valid_q |-> expected_known_q && since_start_q == expected_cycles_q
  )
  else $error("walker: restore at start + %0d, expected %0d", since_start_q, expected_cycles_q);

  a_restore_limit :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    tracking_q |-> since_start_q <= COUNT_W'(RESTORE_LIMIT - 1)
  )
  else $error("walker: restore later than %0d cycles after the start", RESTORE_LIMIT - 1);

  a_replay_bound :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    walker_base_k && !flush |-> walker_length_k <= (ROB_INDEX_W + 1)'(REPLAY_MAX)
  )
  else $error("walker: replay of %0d entries", walker_length_k);

  // ==========================================================================
  // Block and restore pulse
  // ==========================================================================
  a_block_falls_with_restore :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
    walker_block_q
  ) |-> walker_restore_valid_q)
  else $error("walker: block fell without a restore");

  a_block_rises_on_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(walker_block_q) |-> $past(start))
  else $error("walker: block rose without a start");

  a_no_idle_restore :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walker_restore_valid_q |-> $past(
    walker_block_q || flush
  ))
  else $error("walker: restore while idle");

  a_no_block_after_flush :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    flush |=> !walker_block_q && walker_restore_valid_q
  )
  else $error("walker: flush not followed by a restore");

  a_restore_after_walk :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    walker_restore_valid_q |-> !walker_block_q
  )
  else $error("walker: restore pulse while a walk is in progress");

  a_single_pulse :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    walker_restore_valid_q && !flush |=> !walker_restore_valid_q
  )
  else $error("walker: restore held for two cycles");

  // ==========================================================================
  // Statistics
  // ==========================================================================
  // The registered pulses line up with the restore pulse of a recovery. A
  // restore two cycles after the start replayed no entry.
  a_recovery_restore_counted :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    tracking_q && walker_restore_valid_q
    |-> (walker_csr_restore_q != walker_csr_walk_q)
        && (walker_csr_restore_q == (since_start_q == COUNT_W'(2)))
  )
  else
    $error(
      "walker: restore counted as checkpoint %b walk %b at start + %0d",
      $sampled(
        walker_csr_restore_q
      ),
      $sampled(
        walker_csr_walk_q
      ),
      $sampled(
        since_start_q
      )
    );

  a_count_only_with_restore :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    walker_csr_restore_q || walker_csr_walk_q |-> tracking_q && walker_restore_valid_q
  )
  else $error("walker: restore statistics pulse without a recovery restore");

endmodule : ebr_walker_checker

bind ebr_walker ebr_walker_checker u_walker_checker (
  .clk_i                  (clk_i),
  .rst_ni                 (rst_ni),
  .rob_walker_flush       (rob_walker_commit.flush),
  .resolve_walker_start_r2(resolve_recovery_r2.valid),
  .walker_base_k          (state_q == WALK_BASE),
  .walker_length_k        (base_length_k),
  .walker_restore_valid_q (walker_restore_q.valid),
  .walker_block_q         (walker_block_q),
  .walker_csr_restore_q   (walker_csr_restore_q),
  .walker_csr_walk_q      (walker_csr_walk_q)
);
