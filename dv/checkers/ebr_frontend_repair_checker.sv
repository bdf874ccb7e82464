// ============================================================================
// ebr_frontend_repair_checker.sv : fetch redirect assertions
// ============================================================================

module ebr_frontend_repair_checker
  import ebr_config_pkg::*;
  import ebr_pkg::*;
(
  input logic           clk_i,
  input logic           rst_ni,
  input recovery_t      resolve_recovery_r2,
  input branch_record_t boq_resolve_record_r2,
  input redirect_t      frontend_redirect_q
);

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
  a_redirect_after_recovery : assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    resolve_recovery_r2.valid |=> frontend_redirect_q.valid
  );

  a_redirect_only_after_recovery : assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !resolve_recovery_r2.valid |=> !frontend_redirect_q.valid
  );

  // Checked from the edge after reset is seen, because a reset that starts
  // low at time zero gives the flop no falling edge to act on.
  a_redirect_reset : assert property (
    @(posedge clk_i)
    !rst_ni |=> !frontend_redirect_q.valid
  );

  // ==========================================================================
  // Payload
  // ==========================================================================
  a_redirect_payload : assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    resolve_recovery_r2.valid |=> frontend_redirect_q.pc == $past(expected_pc)
                               && frontend_redirect_q.frontend
                                  == $past(boq_resolve_record_r2.frontend)
                               && frontend_redirect_q.kind == $past(boq_resolve_record_r2.kind)
                               && frontend_redirect_q.taken == $past(resolve_recovery_r2.taken)
  ) else $error("redirect pc %h, expected %h",
                $sampled(frontend_redirect_q.pc), $past(expected_pc));

endmodule : ebr_frontend_repair_checker

bind ebr_frontend_repair ebr_frontend_repair_checker u_frontend_repair_checker (
  .clk_i                (clk_i),
  .rst_ni               (rst_ni),
  .resolve_recovery_r2  (resolve_recovery_r2),
  .boq_resolve_record_r2(boq_resolve_record_r2),
  .frontend_redirect_q  (frontend_redirect_q)
);
