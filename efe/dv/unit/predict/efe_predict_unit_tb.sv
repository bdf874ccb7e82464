// ============================================================================
// efe_predict_unit_tb.sv : bring-up test of prediction and training
// ============================================================================

module efe_predict_unit_tb;

  import efe_config_pkg::*;
  import efe_pkg::*;
  import efe_predict_pkg::*;

  logic              clk;
  logic              rst_n;
  csr_config_t       config_bits;
  restart_t          restart;
  block_prediction_t block;
  logic              ftq_ready;
  train_entry_t      train_entry;
  logic              train_ready;
  train_update_t     update;
  logic              clearing;
  predict_events_t   events;

  block_prediction_t written[$];
  int unsigned       overrides;
  int unsigned       errors;

  // ==========================================================================
  // Units under test
  // ==========================================================================
  efe_predict u_predict (
    .clk_i                   (clk),
    .rst_ni                  (rst_n),
    .csr_config_i            (config_bits),
    .ftq_predict_restart_i   (restart),
    .predict_ftq_block_o     (block),
    .ftq_predict_ready_i     (ftq_ready),
    .train_predict_update_i  (update),
    .train_predict_clearing_i(clearing),
    .predict_csr_events_o    (events)
  );

  efe_train u_train (
    .clk_i                   (clk),
    .rst_ni                  (rst_n),
    .csr_config_i            (config_bits),
    .ftq_train_entry_i       (train_entry),
    .train_ftq_ready_o       (train_ready),
    .train_predict_update_o  (update),
    .train_predict_clearing_o(clearing)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // FTQ model: records every accepted block
  always @(posedge clk) begin
    if (rst_n && block.valid && ftq_ready) begin
      written.push_back(block);
    end
    if (rst_n && events.overridden) begin
      overrides++;
    end
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  function automatic vpc_t address(int unsigned value);
    vpc_t pc;
    pc.noncanonical = 1'b0;
    pc.address      = VA_BITS'(value);
    return pc;
  endfunction

  task automatic restart_at(int unsigned pc, block_prediction_t saved, logic restore);
    restart           = '0;
    restart.valid     = 1'b1;
    restart.source    = KILL_CORE;
    restart.pc        = PC_W'(pc);
    restart.restore   = restore;
    restart.state     = saved.state;
    @(posedge clk);
    #1;
    restart = '0;
  endtask

  // Restart after a named instruction of a recorded block
  task automatic restart_after(int unsigned pc, block_prediction_t named_block,
                               int unsigned offset, branch_kind_e kind, logic taken);
    restart              = '0;
    restart.valid        = 1'b1;
    restart.source       = KILL_CORE;
    restart.pc           = PC_W'(pc);
    restart.restore      = 1'b1;
    restart.state        = named_block.state;
    restart.slot         = named_block.slot;
    restart.named        = 1'b1;
    restart.named_offset = OFFSET_W'(offset);
    restart.named_pc     = vpc_full(vpc_at_offset(named_block.start, OFFSET_W'(offset)));
    restart.kind         = kind;
    restart.taken        = taken;
    @(posedge clk);
    #1;
    restart = '0;
  endtask

  // Training of a recorded block with one control transfer
  task automatic train_block(block_prediction_t predicted, int unsigned offset,
                             branch_kind_e kind, logic taken, int unsigned next);
    train_entry                      = '0;
    train_entry.valid                = 1'b1;
    train_entry.start                = predicted.start;
    train_entry.predicted            = predicted.slot;
    train_entry.actual[0].valid      = 1'b1;
    train_entry.actual[0].offset     = OFFSET_W'(offset);
    train_entry.actual[0].kind       = kind;
    train_entry.actual[0].taken      = taken;
    train_entry.next                 = address(next);
    train_entry.state                = predicted.state;
    train_entry.meta                 = predicted.meta;
    while (!train_ready) @(posedge clk);
    @(posedge clk);
    #1;
    train_entry = '0;
    repeat (2) @(posedge clk);
    #1;
  endtask

  function automatic block_prediction_t find(int unsigned start);
    foreach (written[index]) begin
      if (written[index].start == address(start)) begin
        return written[index];
      end
    end
    $error("no block recorded at %h", start);
    errors++;
    return '0;
  endfunction

  task automatic expect_starts(string name, int unsigned starts[$]);
    if (written.size() < starts.size()) begin
      $error("%s: %0d blocks written, %0d expected", name, written.size(), starts.size());
      errors++;
      return;
    end
    foreach (starts[index]) begin
      if (written[index].start != address(starts[index])) begin
        $error("%s: block %0d starts at %h, expected %h", name, index,
               written[index].start.address, starts[index]);
        errors++;
      end
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  block_prediction_t saved;
  block_prediction_t seen;

  initial begin
    errors      = 0;
    overrides   = 0;
    rst_n       = 1'b0;
    ftq_ready   = 1'b1;
    restart     = '0;
    train_entry = '0;
    config_bits = '1;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;

    // Sequential blocks during the clear walk
    written.delete();
    restart_at('h100, '0, 1'b0);
    repeat (5) @(posedge clk);
    #1;
    expect_starts("clear walk", '{'h100, 'h100 + WINDOW_BYTES, 'h100 + 2 * WINDOW_BYTES});
    while (clearing) @(posedge clk);
    #1;

    // A jump learned by the buffer and the next-block predictor
    saved = find('h100);
    train_block(saved, 2, KIND_JUMP, 1'b1, 'h200);
    written.delete();
    overrides = 0;
    restart_at('h100, saved, 1'b1);
    repeat (6) @(posedge clk);
    #1;
    expect_starts("jump", '{'h100, 'h200, 'h200 + WINDOW_BYTES});
    seen = find('h100);
    if (!seen.taken || !seen.slot[0].valid || (seen.next != address('h200))) begin
      $error("jump block not predicted taken to 200");
      errors++;
    end
    if (overrides != 0) begin
      $error("jump held by the next-block predictor overrode");
      errors++;
    end

    // The same jump without the next-block predictor costs an override
    config_bits.next_block = 1'b0;
    written.delete();
    overrides = 0;
    restart_at('h100, saved, 1'b1);
    repeat (6) @(posedge clk);
    #1;
    expect_starts("override", '{'h100, 'h200, 'h200 + WINDOW_BYTES});
    if (overrides != 1) begin
      $error("override count %0d, expected 1", overrides);
      errors++;
    end
    config_bits.next_block = 1'b1;

    // FTQ full holds the pipeline without loss or repeat
    written.delete();
    restart_at('h100, saved, 1'b1);
    @(posedge clk);
    #1;
    ftq_ready = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    ftq_ready = 1'b1;
    repeat (4) @(posedge clk);
    #1;
    expect_starts("hold", '{'h100, 'h200, 'h200 + WINDOW_BYTES, 'h200 + 2 * WINDOW_BYTES});

    // Conditional branch learned taken after a mispredict
    written.delete();
    restart_at('h300, saved, 1'b1);
    repeat (4) @(posedge clk);
    #1;
    seen = find('h300);
    train_block(seen, 1, KIND_CONDITIONAL, 1'b1, 'h340);
    written.delete();
    restart_at('h300, saved, 1'b1);
    repeat (4) @(posedge clk);
    #1;
    seen = find('h300);
    if (!seen.slot[0].valid || (seen.slot[0].kind != KIND_CONDITIONAL) || !seen.taken) begin
      $error("conditional branch not predicted taken after training");
      errors++;
    end
    if (!seen.slot[0].low_confidence) begin
      $error("weak bimodal counter not reported low confidence");
      errors++;
    end
    expect_starts("conditional", '{'h300, 'h340});
    if (seen.state.ghist_pointer + 1'b1 != written[1].state.ghist_pointer) begin
      $error("conditional branch did not shift one history bit");
      errors++;
    end

    // A restart after the taken branch rebuilds the state that P2 made
    begin
      block_prediction_t branch_block;
      block_prediction_t natural;
      branch_block = written[0];
      natural      = written[1];
      written.delete();
      restart_after('h340, branch_block, 1, KIND_CONDITIONAL, 1'b1);
      repeat (4) @(posedge clk);
      #1;
      if (written[0].state != natural.state) begin
        $error("state rebuilt by the restart differs from the state after P2");
        errors++;
      end
    end

    // The first mispredict allocated in table 0, so this one allocates in the
    // next longer table when there is one
    train_block(seen, 1, KIND_CONDITIONAL, 1'b0, 'h300 + WINDOW_BYTES);
    written.delete();
    restart_at('h300, saved, 1'b1);
    repeat (4) @(posedge clk);
    #1;
    seen = find('h300);
    if (seen.meta.direction.provider != TABLE_ID_W'((TAGGED_TABLES > 1) ? 2 : 1)) begin
      $error("no tagged provider after a mispredict, provider %0d", seen.meta.direction.provider);
      errors++;
    end
    if (seen.taken || !seen.slot[0].valid || !seen.slot[0].low_confidence) begin
      $error("allocated row does not predict weakly not taken");
      errors++;
    end

    // Tagged tables disabled fall back to the bimodal counter
    config_bits.tagged_tables = 1'b0;
    written.delete();
    restart_at('h300, saved, 1'b1);
    repeat (4) @(posedge clk);
    #1;
    seen = find('h300);
    if (seen.meta.direction.provider != '0) begin
      $error("tagged provider with tagged tables disabled");
      errors++;
    end
    config_bits.tagged_tables = 1'b1;

    // Call and return through the return stack
    written.delete();
    restart_at('h400, saved, 1'b1);
    repeat (4) @(posedge clk);
    #1;
    seen = find('h400);
    train_block(seen, 0, KIND_CALL, 1'b1, 'h500);
    written.delete();
    restart_at('h500, saved, 1'b1);
    repeat (4) @(posedge clk);
    #1;
    seen = find('h500);
    train_block(seen, 0, KIND_RETURN, 1'b1, 'h604);
    written.delete();
    restart_at('h400, saved, 1'b1);
    repeat (6) @(posedge clk);
    #1;
    expect_starts("call and return", '{'h400, 'h500, 'h404});
    seen = find('h500);
    if (seen.ras_underflow) begin
      $error("return after a call marked underflow");
      errors++;
    end

    // A return at depth zero is marked
    written.delete();
    restart_at('h500, saved, 1'b1);
    repeat (4) @(posedge clk);
    #1;
    seen = find('h500);
    if (!seen.ras_underflow) begin
      $error("return at depth zero not marked underflow");
      errors++;
    end

    if (errors == 0) begin
      $display("PASS efe_predict_unit_tb");
    end else begin
      $display("FAIL efe_predict_unit_tb: %0d errors", errors);
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (20000) @(posedge clk);
    $error("watchdog");
    $finish;
  end

endmodule : efe_predict_unit_tb

bind efe_predict efe_predict_checker u_predict_checker (.*);
bind efe_btb efe_btb_checker u_btb_checker (.*);
bind efe_direction efe_direction_checker u_direction_checker (.*);
bind efe_target efe_target_checker u_target_checker (.*);
bind efe_train efe_train_checker u_train_checker (.*);
