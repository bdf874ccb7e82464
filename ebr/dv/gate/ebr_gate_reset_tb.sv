// ============================================================================
// ebr_gate_reset_tb.sv : control outputs after reset from unknown state
// ============================================================================

module ebr_gate_reset_tb;
  import ebr_config_pkg::*;
  import ebr_pkg::*;

  localparam int unsigned HALF_PERIOD  = 5;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned SYNC_CYCLES  = 2;
  localparam int unsigned CHECK_CYCLES = 16;

  // ==========================================================================
  // Unit
  // ==========================================================================
  logic                             clk_i;
  logic                             rst_ni;
  rename_group_t                    rename_ebr_group_i;
  rename_status_t                   ebr_rename_status_o;
  restore_t                         ebr_rename_restore_o;
  commit_t                          rob_ebr_commit_i;
  resolution_t    [PORTS-1:0]       execute_ebr_result_i;
  kill_t                            ebr_core_kill_o;
  redirect_t                        ebr_fetch_redirect_o;
  event_t         [EVENT_PORTS-1:0] core_ebr_event_i;
  csr_request_t                     csr_ebr_request_i;
  logic                             ebr_csr_ready_o;
  csr_response_t                    ebr_csr_response_o;

  ebr_top u_top (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .rename_ebr_group_i  (rename_ebr_group_i),
    .ebr_rename_status_o (ebr_rename_status_o),
    .ebr_rename_restore_o(ebr_rename_restore_o),
    .rob_ebr_commit_i    (rob_ebr_commit_i),
    .execute_ebr_result_i(execute_ebr_result_i),
    .ebr_core_kill_o     (ebr_core_kill_o),
    .ebr_fetch_redirect_o(ebr_fetch_redirect_o),
    .core_ebr_event_i    (core_ebr_event_i),
    .csr_ebr_request_i   (csr_ebr_request_i),
    .ebr_csr_ready_o     (ebr_csr_ready_o),
    .ebr_csr_response_o  (ebr_csr_response_o)
  );

  initial begin
    clk_i = 1'b0;
    forever #HALF_PERIOD clk_i = ~clk_i;
  end

  // ==========================================================================
  // Checks
  // ==========================================================================
  int unsigned errors;

  function automatic void expect_value(string name, logic [63:0] actual, logic [63:0] expected,
                                       bit in_reset);
    if ($isunknown(actual)) begin
      $error("%s is unknown (%b) %s", name, actual, in_reset ? "in reset" : "after reset");
      errors++;
    end else if (actual !== expected) begin
      $error("%s is %0d, expected %0d %s", name, actual, expected,
             in_reset ? "in reset" : "after reset");
      errors++;
    end
  endfunction

  // Every control output, with its value in reset and after it
  function automatic void check_outputs(bit in_reset);
    expect_value("ebr_rename_status_o.free_tags", 64'(ebr_rename_status_o.free_tags),
                 in_reset ? 64'd0 : 64'(TAGS), in_reset);
    expect_value("ebr_rename_status_o.block", 64'(ebr_rename_status_o.block),
                 in_reset ? 64'd1 : 64'd0, in_reset);
    expect_value("ebr_rename_restore_o.valid", 64'(ebr_rename_restore_o.valid), 64'd0, in_reset);
    expect_value("ebr_core_kill_o.valid", 64'(ebr_core_kill_o.valid), 64'd0, in_reset);
    expect_value("ebr_fetch_redirect_o.valid", 64'(ebr_fetch_redirect_o.valid), 64'd0, in_reset);
    expect_value("ebr_csr_ready_o", 64'(ebr_csr_ready_o), in_reset ? 64'd0 : 64'd1, in_reset);
    expect_value("ebr_csr_response_o.valid", 64'(ebr_csr_response_o.valid), 64'd0, in_reset);
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================
  // Inputs are unknown for the whole reset, since the block must ignore them.
  // They go idle one cycle before release.
  initial begin
    errors               = 0;
    rst_ni               = 1'b0;
    rename_ebr_group_i   = 'x;
    rob_ebr_commit_i     = 'x;
    execute_ebr_result_i = 'x;
    core_ebr_event_i     = 'x;
    csr_ebr_request_i    = 'x;

    for (int unsigned cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk_i);
      check_outputs(1'b1);
    end

    rename_ebr_group_i   = '0;
    rob_ebr_commit_i     = '0;
    execute_ebr_result_i = '0;
    core_ebr_event_i     = '0;
    csr_ebr_request_i    = '0;
    @(negedge clk_i);
    check_outputs(1'b1);
    rst_ni = 1'b1;

    // Two edges of the synchronizer, then the outputs take their idle values
    for (int unsigned cycle = 0; cycle < SYNC_CYCLES + CHECK_CYCLES; cycle++) begin
      @(negedge clk_i);
      if (cycle < SYNC_CYCLES - 1) begin
        check_outputs(1'b1);
      end else begin
        check_outputs(1'b0);
      end
    end

    if (errors == 0) begin
      $display("ebr_gate_reset_tb: PASS, every control output known and at its value");
    end else begin
      $error("ebr_gate_reset_tb: FAIL, %0d mismatches", errors);
    end
    $finish;
  end

endmodule : ebr_gate_reset_tb
