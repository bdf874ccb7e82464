// ============================================================================
// ebr_frontend_repair_checker.sv : fetch redirect assertions
// ============================================================================

module ebr_frontend_repair_checker
  import ebr_config_pkg::*;
  import ebr_pkg::*;
(
  input logic                     clk_i,
  input logic                     rst_ni,
  input recovery_t                resolve_recovery_r2,
  input logic           [PORTS:0] resolve_winner_onehot_r2,
  input pc_t            [PORTS:0] resolve_frontend_pc_r2,
  input logic           [PORTS:0] resolve_frontend_compressed_r2,
  input branch_record_t           boq_resolve_record_r2,
  input redirect_t                frontend_redirect_q
);

  localparam int unsigned LEAVES = PORTS + 1;

  // ==========================================================================
  // Reference redirect
  // ==========================================================================
  pc_t expected_pc;

  always_comb begin
    if (resolve_recovery_r2.taken) begin
      expected_pc = resolve_recovery_r2.target;
    end else if (boq_resolve_record_r2.compressed) begin
      expected_pc = boq_resolve_record_r2.pc + 64'd2;
    end else begin
      expected_pc = boq_resolve_record_r2.pc + 64'd4;
    end
  end

  // ==========================================================================
  // Pulse
  // ==========================================================================
  // The arbiter's checker ties kill valid to the same recovery one cycle
  // later, which together with these two holds redirect valid equal to kill valid.
  a_redirect_after_recovery :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    resolve_recovery_r2.valid |=> frontend_redirect_q.valid
  );

  a_redirect_only_after_recovery :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !resolve_recovery_r2.valid |=> !frontend_redirect_q.valid
  );

  // Checked from the edge after reset is seen, because a reset that starts
  // low at time zero gives the flop no falling edge to act on.
  a_redirect_reset :
  assert property (@(posedge clk_i) !rst_ni |=> !frontend_redirect_q.valid);

  // ==========================================================================
  // Payload
  // ==========================================================================
  a_redirect_payload :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    resolve_recovery_r2.valid |=> frontend_redirect_q.pc == $past(
    expected_pc
  ) && frontend_redirect_q.frontend == $past(
    boq_resolve_record_r2.frontend
  ) && frontend_redirect_q.kind == $past(
    boq_resolve_record_r2.kind
  ) && frontend_redirect_q.taken == $past(
    resolve_recovery_r2.taken
  ))
  else $error("redirect pc %h, expected %h", $sampled(frontend_redirect_q.pc), $past(expected_pc));

  // ==========================================================================
  // Leaves
  // ==========================================================================
  // The fall-through is added per leaf of the select, the early candidate
  // last, and the winner's leaf must carry the winner's own PC.
  a_winner_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resolve_recovery_r2.valid |-> $onehot(
    resolve_winner_onehot_r2
  ))
  else $error("winner leaves %b", $sampled(resolve_winner_onehot_r2));

  // The expected fall-through is registered here instead of taken with
  // $past, which Verilator evaluated wrongly on this generate-local net.
  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
    pc_t leaf_next_pc;
    pc_t leaf_next_pc_q;

    assign leaf_next_pc = resolve_frontend_pc_r2[leaf]
                        + (resolve_frontend_compressed_r2[leaf] ? 64'd2 : 64'd4);

    always_ff @(posedge clk_i) begin
      leaf_next_pc_q <= leaf_next_pc;
    end

    a_leaf_record :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      resolve_recovery_r2.valid && resolve_winner_onehot_r2[leaf]
      |-> resolve_frontend_pc_r2[leaf] == boq_resolve_record_r2.pc
       && resolve_frontend_compressed_r2[leaf] == boq_resolve_record_r2.compressed
    )
    else
      $error(
        "leaf %0d won with pc %h, winner record pc %h",
        leaf,
        $sampled(
          resolve_frontend_pc_r2[leaf]
        ),
        $sampled(
          boq_resolve_record_r2.pc
        )
      );

    a_leaf_redirect :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      resolve_recovery_r2.valid && resolve_winner_onehot_r2[leaf] && !resolve_recovery_r2.taken
      |=> frontend_redirect_q.pc == leaf_next_pc_q
    )
    else
      $error(
        "leaf %0d redirect pc %h, expected %h",
        leaf,
        $sampled(
          frontend_redirect_q.pc
        ),
        $sampled(
          leaf_next_pc_q
        )
      );
  end

endmodule : ebr_frontend_repair_checker

bind ebr_frontend_repair ebr_frontend_repair_checker u_frontend_repair_checker (
  .clk_i                         (clk_i),
  .rst_ni                        (rst_ni),
  .resolve_recovery_r2           (resolve_recovery_r2),
  .resolve_winner_onehot_r2      (resolve_winner_onehot_r2),
  .resolve_frontend_pc_r2        (resolve_frontend_pc_r2),
  .resolve_frontend_compressed_r2(resolve_frontend_compressed_r2),
  .boq_resolve_record_r2         (boq_resolve_record_r2),
  .frontend_redirect_q           (frontend_redirect_q)
);
