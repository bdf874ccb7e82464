// ============================================================================
// els_gate_reset_tb.sv : control outputs after reset from unknown state
// ============================================================================

module els_gate_reset_tb;
  import els_config_pkg::*;
  import els_pkg::*;

  localparam int unsigned HALF_PERIOD  = 5;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned SYNC_CYCLES  = 2;
  localparam int unsigned CHECK_CYCLES = 16;

  // ==========================================================================
  // Unit
  // ==========================================================================
  logic                                           clk_i;
  logic                                           rst_ni;
  dispatch_group_t                                core_els_dispatch_i;
  dispatch_status_t                               els_core_dispatch_status_o;
  load_issue_t           [      LOAD_PIPES-1:0]   core_els_load_issue_i;
  logic                  [      LOAD_PIPES-1:0]   els_core_load_issue_allowed_o;
  store_issue_t          [     STORE_PIPES-1:0]   core_els_store_issue_i;
  logic                  [     STORE_PIPES-1:0]   els_core_store_issue_allowed_o;
  store_data_issue_t     [STORE_DATA_PORTS-1:0]   core_els_store_data_i;
  writeback_t            [      LOAD_PIPES-1:0]   els_core_writeback_o;
  address_completion_t   [     STORE_PIPES-1:0]   els_core_address_completion_o;
  data_completion_t      [STORE_DATA_PORTS-1:0]   els_core_data_completion_o;
  commit_t                                        core_els_commit_i;
  commit_limit_t                                  els_core_commit_limit_o;
  logic                                           els_core_head_performing_o;
  kill_t                                          core_els_kill_i;
  replay_t                                        els_core_replay_o;
  load_request_t         [      LOAD_PIPES-1:0]   els_memory_load_request_o;
  load_response_t        [      LOAD_PIPES-1:0]   memory_els_load_response_i;
  translation_request_t  [     STORE_PIPES-1:0]   els_memory_translation_request_o;
  translation_response_t [     STORE_PIPES-1:0]   memory_els_translation_response_i;
  wake_t                                          memory_els_wake_i;
  line_loss_t                                     memory_els_line_loss_i;
  drain_t                                         els_memory_drain_o;
  logic                                           memory_els_drain_ready_i;
  nonspec_request_t                               els_memory_nonspec_request_o;
  logic                                           memory_els_nonspec_ready_i;
  nonspec_response_t                              memory_els_nonspec_response_i;
  reservation_hold_t                              els_memory_reservation_hold_o;
  csr_request_t                                   csr_els_request_i;
  logic                                           els_csr_ready_o;
  csr_response_t                                  els_csr_response_o;

  els_top u_top (
    .clk_i                            (clk_i),
    .rst_ni                           (rst_ni),
    .core_els_dispatch_i              (core_els_dispatch_i),
    .els_core_dispatch_status_o       (els_core_dispatch_status_o),
    .core_els_load_issue_i            (core_els_load_issue_i),
    .els_core_load_issue_allowed_o    (els_core_load_issue_allowed_o),
    .core_els_store_issue_i           (core_els_store_issue_i),
    .els_core_store_issue_allowed_o   (els_core_store_issue_allowed_o),
    .core_els_store_data_i            (core_els_store_data_i),
    .els_core_writeback_o             (els_core_writeback_o),
    .els_core_address_completion_o    (els_core_address_completion_o),
    .els_core_data_completion_o       (els_core_data_completion_o),
    .core_els_commit_i                (core_els_commit_i),
    .els_core_commit_limit_o          (els_core_commit_limit_o),
    .els_core_head_performing_o       (els_core_head_performing_o),
    .core_els_kill_i                  (core_els_kill_i),
    .els_core_replay_o                (els_core_replay_o),
    .els_memory_load_request_o        (els_memory_load_request_o),
    .memory_els_load_response_i       (memory_els_load_response_i),
    .els_memory_translation_request_o (els_memory_translation_request_o),
    .memory_els_translation_response_i(memory_els_translation_response_i),
    .memory_els_wake_i                (memory_els_wake_i),
    .memory_els_line_loss_i           (memory_els_line_loss_i),
    .els_memory_drain_o               (els_memory_drain_o),
    .memory_els_drain_ready_i         (memory_els_drain_ready_i),
    .els_memory_nonspec_request_o     (els_memory_nonspec_request_o),
    .memory_els_nonspec_ready_i       (memory_els_nonspec_ready_i),
    .memory_els_nonspec_response_i    (memory_els_nonspec_response_i),
    .els_memory_reservation_hold_o    (els_memory_reservation_hold_o),
    .csr_els_request_i                (csr_els_request_i),
    .els_csr_ready_o                  (els_csr_ready_o),
    .els_csr_response_o               (els_csr_response_o)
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

  function automatic void expect_value(string name, logic [63:0] actual, logic [63:0] expected,
                                       bit in_reset);
    checked++;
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
    expect_value("els_core_dispatch_status_o.free_loads",
                 64'(els_core_dispatch_status_o.free_loads),
                 in_reset ? 64'd0 : 64'(LOAD_QUEUE_ENTRIES), in_reset);
    expect_value("els_core_dispatch_status_o.free_stores",
                 64'(els_core_dispatch_status_o.free_stores),
                 in_reset ? 64'd0 : 64'(STORE_QUEUE_ENTRIES), in_reset);
    expect_value("els_core_dispatch_status_o.block", 64'(els_core_dispatch_status_o.block),
                 in_reset ? 64'd1 : 64'd0, in_reset);
    if (!in_reset) begin
      expect_value("els_core_dispatch_status_o.load_tail",
                   64'(els_core_dispatch_status_o.load_tail), 64'd0, in_reset);
      expect_value("els_core_dispatch_status_o.store_tail",
                   64'(els_core_dispatch_status_o.store_tail), 64'd0, in_reset);
    end
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      expect_value($sformatf("els_core_load_issue_allowed_o[%0d]", pipe),
                   64'(els_core_load_issue_allowed_o[pipe]), in_reset ? 64'd0 : 64'd1, in_reset);
      expect_value($sformatf("els_core_writeback_o[%0d].valid", pipe),
                   64'(els_core_writeback_o[pipe].valid), 64'd0, in_reset);
      expect_value($sformatf("els_memory_load_request_o[%0d].valid", pipe),
                   64'(els_memory_load_request_o[pipe].valid), 64'd0, in_reset);
    end
    for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
      expect_value($sformatf("els_core_store_issue_allowed_o[%0d]", pipe),
                   64'(els_core_store_issue_allowed_o[pipe]), in_reset ? 64'd0 : 64'd1, in_reset);
      expect_value($sformatf("els_core_address_completion_o[%0d].valid", pipe),
                   64'(els_core_address_completion_o[pipe].valid), 64'd0, in_reset);
      expect_value($sformatf("els_memory_translation_request_o[%0d].valid", pipe),
                   64'(els_memory_translation_request_o[pipe].valid), 64'd0, in_reset);
    end
    for (int port = 0; port < STORE_DATA_PORTS; port++) begin
      expect_value($sformatf("els_core_data_completion_o[%0d].valid", port),
                   64'(els_core_data_completion_o[port].valid), 64'd0, in_reset);
    end
    expect_value("els_core_commit_limit_o.valid", 64'(els_core_commit_limit_o.valid), 64'd0,
                 in_reset);
    expect_value("els_core_head_performing_o", 64'(els_core_head_performing_o), 64'd0, in_reset);
    expect_value("els_core_replay_o.valid", 64'(els_core_replay_o.valid), 64'd0, in_reset);
    expect_value("els_memory_drain_o.valid", 64'(els_memory_drain_o.valid), 64'd0, in_reset);
    expect_value("els_memory_nonspec_request_o.valid", 64'(els_memory_nonspec_request_o.valid),
                 64'd0, in_reset);
    expect_value("els_memory_reservation_hold_o.valid", 64'(els_memory_reservation_hold_o.valid),
                 64'd0, in_reset);
    expect_value("els_csr_ready_o", 64'(els_csr_ready_o), in_reset ? 64'd0 : 64'd1, in_reset);
    expect_value("els_csr_response_o.valid", 64'(els_csr_response_o.valid), 64'd0, in_reset);
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================
  // Inputs are unknown for the whole reset, since the block must ignore them.
  // They go idle one cycle before release.
  task automatic drive_inputs(logic value);
    core_els_dispatch_i               = {$bits(core_els_dispatch_i){value}};
    core_els_load_issue_i             = {$bits(core_els_load_issue_i){value}};
    core_els_store_issue_i            = {$bits(core_els_store_issue_i){value}};
    core_els_store_data_i             = {$bits(core_els_store_data_i){value}};
    core_els_commit_i                 = {$bits(core_els_commit_i){value}};
    core_els_kill_i                   = {$bits(core_els_kill_i){value}};
    memory_els_load_response_i        = {$bits(memory_els_load_response_i){value}};
    memory_els_translation_response_i = {$bits(memory_els_translation_response_i){value}};
    memory_els_wake_i                 = {$bits(memory_els_wake_i){value}};
    memory_els_line_loss_i            = {$bits(memory_els_line_loss_i){value}};
    memory_els_drain_ready_i          = value;
    memory_els_nonspec_ready_i        = value;
    memory_els_nonspec_response_i     = {$bits(memory_els_nonspec_response_i){value}};
    csr_els_request_i                 = {$bits(csr_els_request_i){value}};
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
      $display("els_gate_reset_tb: PASS, %0d checks, every control output known and at its value",
               checked);
    end else begin
      $error("els_gate_reset_tb: FAIL, %0d mismatches in %0d checks", errors, checked);
    end
    $finish;
  end

endmodule : els_gate_reset_tb
