// ============================================================================
// ebr_restore_sim.sv : random stimulus for the restore path harness
// ============================================================================

module ebr_restore_sim;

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
  tag_t                                first_tag;
  logic  [SLOT_COUNT_W-1:0]            group_size;
  logic  [WIDTH-1:0]                   branch;
  logic  [WIDTH-1:0]                   destination_valid;
  lreg_t [WIDTH-1:0]                   destination_logical;
  preg_t [WIDTH-1:0]                   destination_physical;
  logic  [WIDTH-1:0]                   low_confidence;
  logic                                recovery;
  logic  [TAG_INDEX_W-1:0]             recovery_index;
  logic  [PORTS:0]                     leaf;
  logic                                read;
  cover_t [PORTS:0]                    other_covering;
  logic  [SLOT_COUNT_W-1:0]            commit_count;
  logic                                flush;

  ebr_restore_tb u_harness (
    .clk_i                        (clk),
    .rst_ni                       (rst_n),
    .choice_first_tag_i           (first_tag),
    .choice_group_size_i          (group_size),
    .choice_branch_i              (branch),
    .choice_destination_valid_i   (destination_valid),
    .choice_destination_logical_i (destination_logical),
    .choice_destination_physical_i(destination_physical),
    .choice_low_confidence_i      (low_confidence),
    .choice_recovery_i            (recovery),
    .choice_recovery_index_i      (recovery_index),
    .choice_leaf_i                (leaf),
    .choice_read_i                (read),
    .choice_other_covering_i      (other_covering),
    .choice_commit_count_i        (commit_count),
    .choice_flush_i               (flush)
  );

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Recoveries, flushes, commits and low-confidence branches are rare, so
  // that walks run to the end and the ROB fills behind one checkpoint.
  task automatic draw();
    first_tag            = tag_t'($urandom);
    group_size           = SLOT_COUNT_W'($urandom_range(WIDTH, 0));
    branch               = WIDTH'($urandom) & WIDTH'($urandom);
    destination_valid    = WIDTH'($urandom);
    destination_logical  = ($bits(destination_logical))'($urandom);
    destination_physical = ($bits(destination_physical))'($urandom);
    low_confidence       = WIDTH'($urandom) & WIDTH'($urandom) & WIDTH'($urandom);
    recovery             = ($urandom_range(7, 0) == 0);
    recovery_index       = TAG_INDEX_W'($urandom);
    leaf                 = ($bits(leaf))'($urandom);
    read                 = 1'($urandom);
    other_covering       = ($bits(other_covering))'({$urandom, $urandom});
    commit_count         = ($urandom_range(2, 0) == 0) ? SLOT_COUNT_W'($urandom_range(WIDTH, 0)) : '0;
    flush                = ($urandom_range(199, 0) == 0);
  endtask

  int unsigned cycles;
  int unsigned restores;
  int unsigned walks;
  int unsigned longest_walks;
  int unsigned flushes;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = DEFAULT_CYCLES;
    end
    restores      = 0;
    walks         = 0;
    longest_walks = 0;
    flushes       = 0;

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

    $display("ebr_restore_sim: %0d cycles, %0d restores, %0d walks, %0d of %0d entries, %0d flushes",
             cycles, restores, walks, longest_walks, REPLAY_MAX, flushes);
    if (restores == 0 || walks == 0 || longest_walks == 0 || flushes == 0) begin
      $error("ebr_restore_sim: stimulus reached no walk of every kind");
    end
    $finish;
  end

  always @(posedge clk) begin
    if (u_harness.restore.valid) begin
      restores <= restores + 1;
    end
    if (u_harness.walk_counted) begin
      walks <= walks + 1;
    end
    if (u_harness.walk_done && u_harness.walk_length_q == (ROB_INDEX_W + 1)'(REPLAY_MAX)) begin
      longest_walks <= longest_walks + 1;
    end
    if (u_harness.flush) begin
      flushes <= flushes + 1;
    end
  end

endmodule : ebr_restore_sim
