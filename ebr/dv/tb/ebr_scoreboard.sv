// ============================================================================
// ebr_scoreboard.sv : compares ebr_top outputs with the reference model
// ============================================================================

module ebr_scoreboard
  import ebr_config_pkg::*;
  import ebr_pkg::*;
  import ebr_ref_model_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  rename_group_t            rename_ebr_group_i,
  input  rename_status_t           ebr_rename_status_o,
  input  restore_t                 ebr_rename_restore_o,
  input  commit_t                  rob_ebr_commit_i,
  input  resolution_t [PORTS-1:0]  execute_ebr_result_i,
  input  kill_t                    ebr_core_kill_o,
  input  redirect_t                ebr_fetch_redirect_o,
  input  event_t [EVENT_PORTS-1:0] core_ebr_event_i,
  input  csr_request_t             csr_ebr_request_i,
  input  logic                     ebr_csr_ready_o,
  input  csr_response_t            ebr_csr_response_o
);

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  ebr_ref_model model;
  int unsigned  compare_count;
  int unsigned  mismatch_count;
  longint       cycle_count;
  int           reset_stage;
  bit           reset_seen;
  bit           compare_ready;
  bit           in_reset_now;
  bit           in_reset_next;
  bit           early_model;

  initial begin
    model             = new();
    model.trace       = $test$plusargs("model_trace");
    early_model       = $test$plusargs("ebr_early_model");
    model.early_model = early_model;
    compare_count     = 0;
    mismatch_count    = 0;
    cycle_count       = 0;
    reset_stage       = 0;
    reset_seen        = 1'b0;
    compare_ready     = 1'b0;
  end

  // A run that made no compare counts as one mismatch
  function automatic int unsigned mismatches();
    return mismatch_count + ((compare_count == 0) ? 1 : 0);
  endfunction

  function automatic int unsigned compares();
    return compare_count;
  endfunction

  // --------------------------------------------------------------------------
  // Field compare
  // --------------------------------------------------------------------------
  function automatic void compare_field(input string field,
                                        input logic [1023:0] expected,
                                        input logic [1023:0] seen);
    compare_count++;
    if (seen !== expected) begin
      mismatch_count++;
      $error("SCOREBOARD cycle %0d %s expected %0h seen %0h", cycle_count, field, expected, seen);
    end
  endfunction

  function automatic void compare_map(input rename_map_t expected, input rename_map_t seen);
    compare_count++;
    if (seen !== expected) begin
      mismatch_count++;
      for (int register = 0; register < LOG_REGS; register++) begin
        if (seen[register] !== expected[register]) begin
          $error("SCOREBOARD cycle %0d restore.map[%0d] expected %0d seen %0d",
                 cycle_count, register, expected[register], seen[register]);
        end
      end
    end
  endfunction

  function automatic void compare_outputs();
    compare_field("status.free_tags", 1024'(model.expected_status.free_tags),
                  1024'(ebr_rename_status_o.free_tags));
    // Reset defines only free tags, block, ready and the valid bits
    if (!model.reset_expected) begin
      compare_field("status.next_tag", 1024'(model.expected_status.next_tag),
                    1024'(ebr_rename_status_o.next_tag));
    end
    compare_field("status.block", 1024'(model.expected_status.block),
                  1024'(ebr_rename_status_o.block));
    // Without the event and register model, ready is defined in reset only
    if (early_model || model.reset_expected) begin
      compare_field("csr_ready", 1024'(model.expected_csr_ready), 1024'(ebr_csr_ready_o));
    end
    if (early_model) begin
      compare_field("csr_response.valid", 1024'(model.expected_csr_response.valid),
                    1024'(ebr_csr_response_o.valid));
      if (model.expected_csr_response.valid && ebr_csr_response_o.valid === 1'b1) begin
        compare_field("csr_response.data", 1024'(model.expected_csr_response.data),
                      1024'(ebr_csr_response_o.data));
      end
    end

    compare_field("restore.valid", 1024'(model.expected_restore.valid),
                  1024'(ebr_rename_restore_o.valid));
    if (model.expected_restore.valid && ebr_rename_restore_o.valid === 1'b1) begin
      compare_map(model.expected_restore.map, ebr_rename_restore_o.map);
      compare_field("restore.freelist_head", 1024'(model.expected_restore.freelist_head),
                    1024'(ebr_rename_restore_o.freelist_head));
    end

    compare_field("kill.valid", 1024'(model.expected_kill.valid), 1024'(ebr_core_kill_o.valid));
    if (model.expected_kill.valid && ebr_core_kill_o.valid === 1'b1) begin
      compare_field("kill.tag", 1024'(model.expected_kill.tag), 1024'(ebr_core_kill_o.tag));
      compare_field("kill.rob", 1024'(model.expected_kill.rob), 1024'(ebr_core_kill_o.rob));
      compare_field("kill.squash_mask", 1024'(model.expected_kill.squash_mask),
                    1024'(ebr_core_kill_o.squash_mask));
      compare_field("kill.early", 1024'(model.expected_kill.early), 1024'(ebr_core_kill_o.early));
    end

    compare_field("redirect.valid", 1024'(model.expected_redirect.valid),
                  1024'(ebr_fetch_redirect_o.valid));
    if (model.expected_redirect.valid && ebr_fetch_redirect_o.valid === 1'b1) begin
      compare_field("redirect.pc", 1024'(model.expected_redirect.pc),
                    1024'(ebr_fetch_redirect_o.pc));
      compare_field("redirect.frontend", 1024'(model.expected_redirect.frontend),
                    1024'(ebr_fetch_redirect_o.frontend));
      compare_field("redirect.kind", 1024'(model.expected_redirect.kind),
                    1024'(ebr_fetch_redirect_o.kind));
      compare_field("redirect.taken", 1024'(model.expected_redirect.taken),
                    1024'(ebr_fetch_redirect_o.taken));
    end
  endfunction

  function automatic void report_violations();
    while (model.violation_queue.size() > 0) begin
      mismatch_count++;
      $error("SCOREBOARD cycle %0d rule: %s", cycle_count, model.violation_queue.pop_front());
    end
  endfunction

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  // The block leaves reset two edges after rst_ni rises, as its synchronizer
  // does, and the model follows the same count.
  always @(negedge rst_ni) begin
    reset_stage   = 0;
    reset_seen    = 1'b1;
    compare_ready = 1'b1;
    if (model != null) begin
      model.clear();
      model.set_outputs(1'b1);
    end
  end

  // --------------------------------------------------------------------------
  // Compare, then advance the model
  // --------------------------------------------------------------------------
  // A reset held from time zero gives no falling edge, so it is also taken
  // from the level at the clock. The flops then reset only at this edge, and
  // the compare starts one cycle later.
  always @(posedge clk_i) begin
    if (rst_ni !== 1'b1) reset_seen = 1'b1;
    if (reset_seen) begin
      in_reset_now = (rst_ni !== 1'b1) || (reset_stage < 2);

      if (compare_ready) begin
        compare_outputs();
        if (!in_reset_now) model.check_kill(ebr_core_kill_o);
      end
      report_violations();

      if (rst_ni !== 1'b1) reset_stage = 0;
      else if (reset_stage < 2) reset_stage++;
      in_reset_next = (rst_ni !== 1'b1) || (reset_stage < 2);

      model.step(rename_ebr_group_i, rob_ebr_commit_i, execute_ebr_result_i, core_ebr_event_i,
                 csr_ebr_request_i, in_reset_now, in_reset_next);
      report_violations();
      compare_ready = 1'b1;
      cycle_count++;
    end
  end

  // --------------------------------------------------------------------------
  // Summary
  // --------------------------------------------------------------------------
  final begin
    if (compare_count == 0) $display("SCOREBOARD no compare was made");
    $display("SCOREBOARD compares=%0d mismatches=%0d", compare_count, mismatches());
  end

endmodule : ebr_scoreboard
