// ============================================================================
// efe_gate_reset_tb.sv : control outputs after reset from unknown state
// ============================================================================

module efe_gate_reset_tb;
  import efe_config_pkg::*;
  import efe_pkg::*;

  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned SYNC_CYCLES = 2;
  localparam int unsigned CHECK_CYCLES = 16;

  // ==========================================================================
  // Unit
  // ==========================================================================
  logic           clk_i;
  logic           rst_ni;
  uop_group_t     efe_rename_group_o;
  logic           rename_efe_ready_i;
  redirect_t      core_efe_redirect_i;
  flush_t         core_efe_flush_i;
  commit_t        core_efe_commit_i;
  fetch_request_t efe_memory_request_o;
  logic           memory_efe_ready_i;
  fetch_answer_t  memory_efe_answer_i;
  fetch_cancel_t  efe_memory_cancel_o;
  prefetch_t      efe_memory_prefetch_o;
  logic           memory_efe_prefetch_ready_i;
  csr_request_t   csr_efe_request_i;
  logic           efe_csr_ready_o;
  csr_response_t  efe_csr_response_o;

  efe_top u_top (
    .clk_i                      (clk_i),
    .rst_ni                     (rst_ni),
    .efe_rename_group_o         (efe_rename_group_o),
    .rename_efe_ready_i         (rename_efe_ready_i),
    .core_efe_redirect_i        (core_efe_redirect_i),
    .core_efe_flush_i           (core_efe_flush_i),
    .core_efe_commit_i          (core_efe_commit_i),
    .efe_memory_request_o       (efe_memory_request_o),
    .memory_efe_ready_i         (memory_efe_ready_i),
    .memory_efe_answer_i        (memory_efe_answer_i),
    .efe_memory_cancel_o        (efe_memory_cancel_o),
    .efe_memory_prefetch_o      (efe_memory_prefetch_o),
    .memory_efe_prefetch_ready_i(memory_efe_prefetch_ready_i),
    .csr_efe_request_i          (csr_efe_request_i),
    .efe_csr_ready_o            (efe_csr_ready_o),
    .efe_csr_response_o         (efe_csr_response_o)
  );

  initial begin
    clk_i = 1'b0;
    forever #HALF_PERIOD clk_i = ~clk_i;
  end

  // ==========================================================================
  // Checks
  // ==========================================================================
  int unsigned errors;
  int unsigned checked;

  function automatic void expect_value(string name, logic actual, logic expected, bit in_reset);
    checked++;
    if ($isunknown(actual)) begin
      $error("%s is unknown (%b) %s", name, actual, in_reset ? "in reset" : "after reset");
      errors++;
    end else if (actual !== expected) begin
      $error("%s is %b, expected %b %s", name, actual, expected,
             in_reset ? "in reset" : "after reset");
      errors++;
    end
  endfunction

  // Every control output, with its value in reset and after it. Fetch waits
  // for the first flush, so nothing is requested while the inputs stay idle.
  function automatic void check_outputs(bit in_reset);
    for (int slot = 0; slot < WIDTH; slot++) begin
      expect_value($sformatf("efe_rename_group_o[%0d].valid", slot), efe_rename_group_o[slot].valid,
                   1'b0, in_reset);
    end
    expect_value("efe_memory_request_o.valid", efe_memory_request_o.valid, 1'b0, in_reset);
    expect_value("efe_memory_cancel_o.valid", efe_memory_cancel_o.valid, 1'b0, in_reset);
    expect_value("efe_memory_prefetch_o.valid", efe_memory_prefetch_o.valid, 1'b0, in_reset);
    expect_value("efe_csr_ready_o", efe_csr_ready_o, !in_reset, in_reset);
    expect_value("efe_csr_response_o.valid", efe_csr_response_o.valid, 1'b0, in_reset);
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================
  // Inputs are unknown for the whole reset, since the block must ignore them.
  // They go idle one cycle before release.
  task automatic drive_inputs(logic value);
    rename_efe_ready_i          = value;
    core_efe_redirect_i         = {$bits(core_efe_redirect_i) {value}};
    core_efe_flush_i            = {$bits(core_efe_flush_i) {value}};
    core_efe_commit_i           = {$bits(core_efe_commit_i) {value}};
    memory_efe_ready_i          = value;
    memory_efe_answer_i         = {$bits(memory_efe_answer_i) {value}};
    memory_efe_prefetch_ready_i = value;
    csr_efe_request_i           = {$bits(csr_efe_request_i) {value}};
  endtask

  initial begin
    errors  = 0;
    checked = 0;
    rst_ni  = 1'b0;
    drive_inputs(1'bx);

    for (int unsigned cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk_i);
      check_outputs(1'b1);
    end

    drive_inputs(1'b0);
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
      $display("efe_gate_reset_tb: PASS, %0d checks, every control output known and at its value",
               checked);
    end else begin
      $error("efe_gate_reset_tb: FAIL, %0d mismatches in %0d checks", errors, checked);
    end
    $finish;
  end

endmodule : efe_gate_reset_tb
