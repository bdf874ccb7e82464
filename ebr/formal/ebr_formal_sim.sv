// ============================================================================
// ebr_formal_sim.sv : random stimulus for the proof harness
// ============================================================================

module ebr_formal_sim;

  import ebr_config_pkg::*;
  import ebr_pkg::*;

  localparam int unsigned DEFAULT_CYCLES = 20000;

  // ==========================================================================
  // Clock and reset
  // ==========================================================================
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Choices
  // ==========================================================================
  logic  [SLOT_COUNT_W-1:0]             group_size;
  logic  [WIDTH-1:0]                    branch;
  logic  [WIDTH-1:0]                    destination_valid;
  lreg_t [WIDTH-1:0]                    destination_logical;
  preg_t [WIDTH-1:0]                    destination_physical;
  logic  [WIDTH-1:0][1:0]               kind;
  logic  [WIDTH-1:0]                    predicted_taken;
  logic  [WIDTH-1:0]                    predicted_far;
  logic  [WIDTH-1:0]                    low_confidence;
  logic  [WIDTH-1:0]                    compressed;
  logic  [PORTS-1:0]                    result_valid;
  logic  [PORTS-1:0][TAG_INDEX_W-1:0]   result_index;
  logic  [PORTS-1:0]                    result_taken;
  logic  [PORTS-1:0]                    result_far;
  logic  [SLOT_COUNT_W-1:0]             commit_count;
  logic                                 flush;

  ebr_formal_tb u_harness (
    .clk_i                        (clk),
    .rst_ni                       (rst_n),
    .choice_group_size_i          (group_size),
    .choice_branch_i              (branch),
    .choice_destination_valid_i   (destination_valid),
    .choice_destination_logical_i (destination_logical),
    .choice_destination_physical_i(destination_physical),
    .choice_kind_i                (kind),
    .choice_predicted_taken_i     (predicted_taken),
    .choice_predicted_far_i       (predicted_far),
    .choice_low_confidence_i      (low_confidence),
    .choice_compressed_i          (compressed),
    .choice_result_valid_i        (result_valid),
    .choice_result_index_i        (result_index),
    .choice_result_taken_i        (result_taken),
    .choice_result_far_i          (result_far),
    .choice_commit_count_i        (commit_count),
    .choice_flush_i               (flush)
  );

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Flushes are rare so that tags and checkpoints fill and wrap between them.
  task automatic draw();
    group_size           = SLOT_COUNT_W'($urandom_range(WIDTH, 0));
    branch               = WIDTH'($urandom);
    destination_valid    = WIDTH'($urandom);
    destination_logical  = ($bits(destination_logical))'($urandom);
    destination_physical = ($bits(destination_physical))'($urandom);
    kind                 = ($bits(kind))'($urandom);
    predicted_taken      = WIDTH'($urandom);
    predicted_far        = WIDTH'($urandom);
    low_confidence       = WIDTH'($urandom);
    compressed           = WIDTH'($urandom);
    result_valid         = PORTS'($urandom);
    result_index         = ($bits(result_index))'($urandom);
    result_taken         = PORTS'($urandom);
    result_far           = PORTS'($urandom);
    commit_count         = SLOT_COUNT_W'($urandom_range(WIDTH, 0));
    flush                = ($urandom_range(99, 0) == 0);
  endtask

  int unsigned cycles;
  int unsigned kills;
  int unsigned restores;
  int unsigned flushes;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = DEFAULT_CYCLES;
    end
    kills    = 0;
    restores = 0;
    flushes  = 0;

    // Reset falls just after time zero, because a two-state start at zero has
    // no falling edge to trigger the asynchronous reset.
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    draw();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    repeat (cycles) begin
      @(negedge clk);
      draw();
    end

    $display("ebr_formal_sim: %0d cycles, %0d kills, %0d restores, %0d flushes",
             cycles, kills, restores, flushes);
    // A run without kills and restores exercised none of the recovery checks
    if (kills == 0 || restores == 0 || flushes == 0) begin
      $error("ebr_formal_sim: stimulus reached no recovery");
    end
    $finish;
  end

  always @(posedge clk) begin
    if (u_harness.kill.valid) begin
      kills <= kills + 1;
    end
    if (u_harness.restore.valid) begin
      restores <= restores + 1;
    end
    if (u_harness.flush) begin
      flushes <= flushes + 1;
    end
  end

endmodule : ebr_formal_sim
