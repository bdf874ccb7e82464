// ============================================================================
// ebr_tb_early.svh : wrong-path event and early recovery tests of ebr_tb
// ============================================================================

  // ==========================================================================
  // Scenario labels
  // ==========================================================================
  localparam int BRANCH_LABEL  = 1;
  localparam int EVENT_LABEL   = 2;
  localparam int OLDER_LABEL   = 3;
  localparam int LATER_LABEL   = 4;
  localparam int GUARD_LABEL   = 5;
  localparam int NESTED_LABEL  = 10;
  localparam int RECORD_LABEL  = 20;
  localparam int EVENT_FILLER  = 6;

  ebr_rob_entry    target_branch;
  ebr_rob_entry    event_entry;
  ebr_rob_entry    older_branch;
  ebr_rob_entry    guard_branch;
  ebr_directed_instruction event_template;
  longint unsigned event_cycle;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic ebr_directed_instruction add_labelled_alu(int label);
    ebr_directed_instruction inst = directed.add_writer(9);
    inst.label = label;
    return inst;
  endfunction

  // Twenty resolved branches fix the folded history, and the rebase fixes
  // the PC, so every round of a shape reads the same table entry.
  function automatic void add_history_prefix();
    for (int i = 0; i < FOLD_LENGTH; i++) begin
      void'(directed.add_branch(1'b0, PREDICT_CORRECT, CONFIDENCE_HIGH, 1));
    end
  endfunction

  // Shape of one round:
  //   prefix, [guard G], B, [older W], filler, E, filler
  // B is taken and predicted not taken when mispredicted, or not taken and
  // predicted not taken when correct, so its history bit and the PCs after
  // it are the same either way.
  task automatic early_setup(bit mispredicted, bit with_older, bit with_guard,
                             bit hold_commit, bit with_later = 1'b0);
    start_case(-1);
    directed.rebase();
    core.commit_hold = hold_commit;
    add_history_prefix();
    if (with_guard) begin
      void'(directed.add_held(GUARD_LABEL, 1'b0, PREDICT_CORRECT, CONFIDENCE_HIGH));
      for (int i = 0; i < 8; i++) void'(add_labelled_alu(RECORD_LABEL + i));
    end
    void'(directed.add_held(BRANCH_LABEL, mispredicted, PREDICT_CORRECT, CONFIDENCE_HIGH));
    if (mispredicted) begin
      directed.script[directed.script.size() - 1].predict_mode = PREDICT_WRONG;
      if (with_later) begin
        directed.add_alu(EVENT_FILLER, 1'b1);
        void'(add_labelled_alu(LATER_LABEL));
        directed.add_alu(WIDTH, 1'b1);
      end
      directed.build_wrong = 1'b1;
    end
    if (with_older) begin
      directed.add_alu(2, 1'b1);
      void'(directed.add_held(OLDER_LABEL, 1'b0, PREDICT_WRONG, CONFIDENCE_HIGH));
      directed.build_wrong = 1'b1;
    end
    directed.add_alu(EVENT_FILLER, 1'b1);
    event_template = add_labelled_alu(EVENT_LABEL);
    directed.add_alu(2 * WIDTH, 1'b1);

    wait_label(BRANCH_LABEL, target_branch);
    wait_label(EVENT_LABEL, event_entry);
    if (with_older) wait_label(OLDER_LABEL, older_branch);
    if (with_guard) wait_label(GUARD_LABEL, guard_branch);
    settle_prefix();
  endtask

  // Every prefix branch resolves first, so B is the oldest open branch
  task automatic settle_prefix();
    repeat (FOLD_LENGTH / PORTS + 4) @(posedge clk_i);
  endtask

  task automatic resolve_and_wait(ebr_rob_entry entry);
    int unsigned kills_before = core.kills;
    int unsigned waited       = 0;
    core.execute.force_outcome(0, entry);
    while (core.kills == kills_before && waited < 8) begin
      @(posedge clk_i);
      waited++;
    end
    wait_recovery_done();
  endtask

  // The event goes out in the next step, cycle e
  function automatic void raise_event(ebr_rob_entry entry, ebr_pkg::event_class_e event_class =
                                      ebr_pkg::EVENT_NULL_PAGE, longint unsigned address = 64'h10);
    core.events.force_entry(entry, event_class, address);
    event_cycle = ebr_cycle + 1;
  endfunction

  // An aliasing instruction: another ROB entry with the trained PC and history
  function automatic void raise_alias(ebr_rob_entry entry, ebr_rob_entry trained);
    ebr_pkg::event_t offered = core.events.form(entry);
    offered.event_class    = ebr_pkg::EVENT_NULL_PAGE;
    offered.address        = 64'h10;
    offered.pc             = trained.inst.pc;
    offered.folded_history = trained.folded_history;
    core.events.force_event(EVENT_PORT_LOAD_STORE, offered);
    event_cycle = ebr_cycle + 1;
  endfunction

  // Training round: the event, then B resolves against its prediction, so
  // its kill squashes the event's instruction.
  task automatic train_round(bit with_older = 1'b0, bit with_guard = 1'b0);
    early_setup(1'b1, with_older, with_guard, 1'b0);
    raise_event(event_entry);
    repeat (4) @(posedge clk_i);
    core.execute.force_outcome(0, target_branch);
    repeat (4) @(posedge clk_i);
    finish_case();
  endtask

  task automatic expect_early(string label, ebr_rob_entry branch, int unsigned kills_before,
                              bit expected);
    int unsigned seen = core.early_kills - kills_before;
    if (!expected) begin
      require(seen == 0, $sformatf("%s: %0d early recoveries, expected none", label, seen));
      return;
    end
    require(seen >= 1, $sformatf("%s: no early recovery", label));
    if (seen >= 1) begin
      require(core.last_early_entry == branch,
              $sformatf("%s: early recovery of tag %s, expected %s", label,
                        tag_text(core.last_early_entry.tag), tag_text(branch.tag)));
      require(core.last_early_cycle == event_cycle + 3,
              $sformatf("%s: event in cycle %0d, early kill in cycle %0d", label, event_cycle,
                        core.last_early_cycle));
    end
  endtask

  task automatic wait_early(int unsigned kills_before, int unsigned limit);
    int unsigned waited = 0;
    while (core.early_kills == kills_before && waited < limit) begin
      @(posedge clk_i);
      waited++;
    end
  endtask

  // Counters go through the register port, and the scoreboard compares
  // every response with the reference model.
  task automatic read_counters();
    wait_registers();
    for (int number = 0; number < CSR_COUNTERS; number++) begin
      core.csr.read(core.csr.counter_address(number));
    end
    core.csr.read(CSR_CONTROL);
    core.csr.read(CSR_NULL_PAGE_LIMIT);
    core.csr.read(CSR_THRESHOLDS);
    wait_registers();
  endtask

  task automatic wait_registers();
    int unsigned waited = 0;
    while (!core.csr.idle()) begin
      @(posedge clk_i);
      if (++waited > CASE_TIMEOUT) begin
        ebr_fail("register requests were never accepted");
        end_test();
      end
    end
    @(posedge clk_i);
  endtask

  task automatic read_register(int unsigned address, output logic [63:0] data);
    wait_registers();
    core.csr.read(address);
    wait_registers();
    data = core.csr.last_data.exists(address) ? core.csr.last_data[address] : 'x;
  endtask

  // ==========================================================================
  // early_undo: early recovery of a correctly predicted branch
  // ==========================================================================
  // Each case retrains the entry, then flips a correct branch and resolves it
  // at an offset from the early kill. Offset 1 is the cycle after the kill,
  // and later offsets fall in the walk of the twenty prefix entries.
  task automatic undo_case(int offset);
    int unsigned     kills_before;
    int unsigned     undone_before;
    string           label = $sformatf("early_undo offset %0d", offset);

    train_round();
    early_setup(1'b0, 1'b0, 1'b0, 1'b1);
    kills_before  = core.early_kills;
    undone_before = core.early_undone;
    raise_event(event_entry);
    wait_until_next_step(event_cycle + 3 + 64'(offset));
    core.execute.force_outcome(0, target_branch);
    repeat (RESTORE_LIMIT + 4) @(posedge clk_i);
    wait_recovery_done();
    expect_early(label, target_branch, kills_before, 1'b1);
    require(core.early_undone == undone_before + 1,
            $sformatf("%s: the wrong early guess was not undone", label));
    finish_case();
  endtask

  task automatic test_early_undo();
    int unsigned kills_before;
    int          walk = ceil_div(FOLD_LENGTH + 1, WIDTH);

    train_round();
    for (int offset = 1; offset <= walk + 2; offset++) undo_case(offset);

    // Wrong guesses lower the confidence below the prediction threshold
    train_round();
    for (int round = 0; round < 3; round++) begin
      early_setup(1'b0, 1'b0, 1'b0, 1'b0);
      kills_before = core.early_kills;
      raise_event(event_entry);
      repeat (6) @(posedge clk_i);
      core.execute.force_outcome(0, target_branch);
      repeat (6) @(posedge clk_i);
      expect_early($sformatf("early_undo repeated guess %0d", round), target_branch,
                   kills_before, round == 0);
      finish_case();
    end
    $display("FIGURE early_undo_offsets %0d", walk + 2);
    read_counters();
  endtask

  // ==========================================================================
  // early_meeting: older mispredict around the early select
  // ==========================================================================
  // W sits between B and E. Its result at offset -1, 0 or 1 from the event
  // cycle makes its recovery meet the candidate in E1, E2 or R2, which drops
  // the candidate. At offset 2 the early kill goes first and squashes W.
  task automatic meeting_case(int offset);
    int unsigned kills_before;
    string       label = $sformatf("early_meeting older at offset %0d", offset);
    bit          early_expected = offset >= 2;

    train_round(1'b1);
    early_setup(1'b1, 1'b1, 1'b0, 1'b0);
    kills_before = core.early_kills;
    kill_log.delete();
    if (offset < 0) begin
      core.execute.force_outcome(0, older_branch);
      @(posedge clk_i);
      raise_event(event_entry);
    end else begin
      raise_event(event_entry);
      wait_until_next_step(event_cycle + 64'(offset));
      core.execute.force_outcome(0, older_branch);
    end
    repeat (RESTORE_LIMIT + 4) @(posedge clk_i);
    wait_recovery_done();
    expect_early(label, target_branch, kills_before, early_expected);
    if (!early_expected) begin
      require(kill_log.size() == 1 && kill_log[0].tag == older_branch.tag,
              $sformatf("%s: %0d kills, expected one of the older branch", label,
                        kill_log.size()));
    end else begin
      require(!older_branch.result_presented || older_branch.squashed,
              $sformatf("%s: the older branch survived the early kill", label));
    end
    finish_case();
  endtask

  // B's own result in the select cycle wins over the candidate
  task automatic resolution_in_select();
    int unsigned kills_before;
    string       label = "early_meeting resolution in the select cycle";

    train_round(1'b1);
    early_setup(1'b1, 1'b1, 1'b0, 1'b0);
    kills_before = core.early_kills;
    kill_log.delete();
    raise_event(event_entry);
    wait_until_next_step(event_cycle + 2);
    core.execute.force_outcome(0, target_branch);
    repeat (RESTORE_LIMIT + 4) @(posedge clk_i);
    wait_recovery_done();
    expect_early(label, target_branch, kills_before, 1'b0);
    require(kill_log.size() == 1 && kill_log[0].tag == target_branch.tag &&
            kill_log[0].cycle == event_cycle + 4,
            $sformatf("%s: expected one normal kill of the target branch", label));
    finish_case();
  endtask

  task automatic test_early_meeting();
    train_round(1'b1);
    for (int offset = -1; offset <= 2; offset++) meeting_case(offset);
    resolution_in_select();
    read_counters();
  endtask

  // ==========================================================================
  // early_targets: events that must not recover
  // ==========================================================================
  task automatic quiet_case(string label, int shape);
    int unsigned kills_before;
    ebr_rob_entry trained;

    train_round();
    case (shape)
      // no older unresolved branch: every branch resolves first
      0: begin
        early_setup(1'b0, 1'b0, 1'b0, 1'b0);
        trained = event_entry;
        core.execute.force_outcome(0, target_branch);
        repeat (4) @(posedge clk_i);
      end
      // distance lands on the instruction after B, no branch
      1: begin
        early_setup(1'b1, 1'b0, 1'b0, 1'b0);
        trained      = event_entry;
        event_entry  = rob_neighbour(event_entry, 1);
      end
      // distance lands on B, already resolved, under an open guard branch
      2: begin
        train_round(1'b0, 1'b1);
        train_round(1'b0, 1'b1);
        early_setup(1'b0, 1'b0, 1'b1, 1'b0);
        trained = event_entry;
        core.execute.force_outcome(0, target_branch);
        repeat (3) @(posedge clk_i);
      end
      // distance lands before the ROB head, B being the head
      default: begin
        early_setup(1'b1, 1'b0, 1'b0, 1'b0);
        trained = event_entry;
        while (core.rob.head != target_branch.rob) @(posedge clk_i);
        event_entry = rob_neighbour(target_branch, 1);
      end
    endcase
    kills_before = core.early_kills;
    if (event_entry == trained) raise_event(event_entry);
    else raise_alias(event_entry, trained);
    repeat (8) @(posedge clk_i);
    expect_early(label, target_branch, kills_before, 1'b0);
    finish_case();
  endtask

  // A second event for the branch that an early recovery has marked
  task automatic marked_case();
    int unsigned  kills_before;
    ebr_rob_entry later;
    ebr_rob_entry trained;

    train_round();
    early_setup(1'b1, 1'b0, 1'b0, 1'b0, 1'b1);
    trained      = event_entry;
    kills_before = core.early_kills;
    raise_event(event_entry);
    wait_early(kills_before, 8);
    expect_early("early_targets first event", target_branch, kills_before, 1'b1);
    if (core.early_kills == kills_before) begin
      finish_case();
      return;
    end
    wait_recovery_done();
    wait_label(LATER_LABEL, later);
    kills_before = core.early_kills;
    raise_alias(later, trained);
    repeat (8) @(posedge clk_i);
    expect_early("early_targets marked branch", target_branch, kills_before, 1'b0);
    finish_case();
  endtask

  task automatic test_early_targets();
    string labels[4] = '{"early_targets false alarm", "early_targets non-branch",
                         "early_targets resolved branch", "early_targets outside the window"};

    train_round();
    foreach (labels[shape]) quiet_case(labels[shape], shape);
    marked_case();
    read_counters();
  endtask

  // ==========================================================================
  // records_full: every record held by correct-path TLB events
  // ==========================================================================
  task automatic test_records_full();
    int unsigned  kills_before;
    ebr_rob_entry holder;

    train_round(1'b0, 1'b1);
    train_round(1'b0, 1'b1);
    for (int round = 0; round < 2; round++) begin
      early_setup(1'b1, 1'b0, 1'b1, 1'b0);
      for (int i = 0; i < 8; i++) begin
        wait_label(RECORD_LABEL + i, holder);
        core.events.force_entry(holder, ebr_pkg::EVENT_TLB_MISSES, 0, 15);
        @(posedge clk_i);
      end
      kills_before = core.early_kills;
      raise_event(event_entry);
      wait_early(kills_before, 8);
      expect_early($sformatf("records_full round %0d", round), target_branch, kills_before,
                   1'b1);
      finish_case();
    end
    read_counters();
  endtask

  // ==========================================================================
  // nested_mispredict: three mispredicts under an unresolved branch
  // ==========================================================================
  task automatic nested_round(int round);
    ebr_rob_entry nested[3];
    int unsigned  kills_before;

    start_case(-1);
    directed.rebase();
    add_history_prefix();
    void'(directed.add_held(BRANCH_LABEL, 1'b1, PREDICT_WRONG, CONFIDENCE_HIGH));
    directed.build_wrong = 1'b1;
    for (int i = 0; i < 3; i++) begin
      directed.add_alu(3, 1'b1);
      void'(directed.add_held(NESTED_LABEL + i, 1'b0, PREDICT_WRONG, CONFIDENCE_HIGH));
    end
    directed.add_alu(2 * WIDTH, 1'b1);
    wait_label(BRANCH_LABEL, target_branch);
    for (int i = 0; i < 3; i++) wait_label(NESTED_LABEL + i, nested[i]);

    settle_prefix();

    // youngest first, so each kill leaves the older ones live
    kills_before = core.early_kills;
    for (int i = 2; i >= 0; i--) begin
      @(posedge clk_i);
      resolve_and_wait(nested[i]);
      // The class 4 event enters E1 in the kill cycle itself
      event_cycle = nested[i].resolve_cycle + 2;
    end
    repeat (6) @(posedge clk_i);
    if (round < 2) begin
      expect_early($sformatf("nested_mispredict training %0d", round), target_branch,
                   kills_before, 1'b0);
      core.execute.force_outcome(0, target_branch);
    end else begin
      expect_early("nested_mispredict trained", target_branch, kills_before, 1'b1);
    end
    repeat (4) @(posedge clk_i);
    finish_case();
  endtask

  task automatic test_nested_mispredict();
    for (int round = 0; round < 3; round++) nested_round(round);
    read_counters();
  endtask

  // ==========================================================================
  // ras_underflow: wrong-path returns empty the return stack
  // ==========================================================================
  task automatic ras_round(int round);
    ebr_directed_instruction inst;
    ebr_rob_entry            correct_return;
    int unsigned             underflows = core.events.per_class[ebr_pkg::EVENT_RAS_UNDERFLOW];
    int unsigned             kills_before;

    start_case(-1);
    directed.rebase();
    add_history_prefix();
    void'(directed.add_kind(ebr_pkg::KIND_CALL));
    void'(directed.add_held(BRANCH_LABEL, 1'b1, PREDICT_WRONG, CONFIDENCE_HIGH));
    directed.add_alu(2, 1'b1);
    inst = directed.add_kind(ebr_pkg::KIND_RETURN);
    inst.label = LATER_LABEL;
    directed.add_alu(WIDTH, 1'b1);
    directed.build_wrong = 1'b1;
    directed.add_alu(2, 1'b1);
    for (int i = 0; i < 2; i++) begin
      inst      = directed.add_kind(ebr_pkg::KIND_RETURN);
      inst.held = 1'b1;
    end
    directed.add_alu(2 * WIDTH, 1'b1);
    wait_label(BRANCH_LABEL, target_branch);
    kills_before = core.early_kills;
    repeat (12) @(posedge clk_i);
    require(core.events.per_class[ebr_pkg::EVENT_RAS_UNDERFLOW] > underflows,
            $sformatf("ras_underflow round %0d: no underflow event from fetch", round));
    if (round < 2 || core.early_kills == kills_before) core.execute.force_outcome(0, target_branch);
    repeat (4) @(posedge clk_i);
    wait_recovery_done();
    wait_label(LATER_LABEL, correct_return);
    require(!correct_return.wrong_successor,
            $sformatf("ras_underflow round %0d: the correct-path return mispredicted", round));
    if (round == 2) begin
      require(core.early_kills > kills_before,
              "ras_underflow: the trained underflow gave no early recovery");
    end
    finish_case();
  endtask

  task automatic test_ras_underflow();
    for (int round = 0; round < 3; round++) ras_round(round);
    read_counters();
  endtask

  // ==========================================================================
  // null_trap: correct-path null-page access
  // ==========================================================================
  task automatic null_case(bit older_branch_open, bit trained);
    ebr_directed_instruction inst;
    int unsigned             traps_before;
    string label = $sformatf("null_trap older branch %0d trained %0d", older_branch_open, trained);

    if (trained) train_round();
    if (older_branch_open) begin
      early_setup(1'b0, 1'b0, 1'b0, 1'b0);
      event_template.exception = 1'b1;
    end else begin
      start_case(-1);
      directed.rebase();
      add_history_prefix();
      directed.add_alu(EVENT_FILLER, 1'b1);
      inst           = add_labelled_alu(EVENT_LABEL);
      inst.exception = 1'b1;
      directed.add_alu(2 * WIDTH, 1'b1);
      wait_label(EVENT_LABEL, event_entry);
    end
    traps_before = core.traps;
    // The instruction was fetched before its template was marked, so the
    // renamed copy is marked too. A refetch after an undo takes the template.
    if (older_branch_open) event_entry.inst.exception = 1'b1;
    raise_event(event_entry);
    repeat (6) @(posedge clk_i);
    if (older_branch_open) core.execute.force_outcome(0, target_branch);
    core.execute.release_held = 1'b1;
    repeat (40) @(posedge clk_i);
    core.execute.release_held = 1'b0;
    require(core.traps == traps_before + 1,
            $sformatf("%s: %0d traps, expected one at commit", label, core.traps - traps_before));
    finish_case();
  endtask

  task automatic test_null_trap();
    for (int shape = 0; shape < 4; shape++) null_case(shape[1], shape[0]);
    read_counters();
  endtask

  // ==========================================================================
  // event_classes: filters and register writes
  // ==========================================================================
  // With nothing in flight every accepted event is a false alarm, so the
  // FALSE_ALARMS count tells which events passed the filters.
  logic [63:0] expected_false_alarms;

  task automatic class_event(ebr_pkg::event_class_e event_class, longint unsigned address,
                             int unsigned tlb_misses, bit accepted, string label,
                             bit with_write = 1'b0, logic [63:0] control = '0);
    ebr_pkg::event_t offered = '0;
    logic [63:0]     seen;

    wait_registers();
    offered.event_class    = event_class;
    offered.rob.index      = ROB_INDEX_W'(random.below(ROB_ENTRIES));
    offered.pc             = random.next64();
    offered.folded_history = FOLDED_HISTORY_W'(random.next64());
    offered.address        = address;
    offered.tlb_misses     = TLB_MISS_W'(tlb_misses);
    core.events.force_event(core.events.port_of(event_class, random.below(2)), offered);
    if (with_write) core.csr.write(CSR_CONTROL, control);
    @(posedge clk_i);
    if (accepted) expected_false_alarms++;
    repeat (2) @(posedge clk_i);
    read_register(CSR_FALSE_ALARMS, seen);
    require(seen === expected_false_alarms,
            $sformatf("event_classes %s: FALSE_ALARMS %0d, expected %0d", label, seen,
                      expected_false_alarms));
  endtask

  task automatic test_event_classes();
    ebr_pkg::event_class_e classes[$] = '{ebr_pkg::EVENT_NULL_PAGE,
        ebr_pkg::EVENT_READ_ONLY_STORE, ebr_pkg::EVENT_OUT_OF_RANGE,
        ebr_pkg::EVENT_TLB_MISSES, ebr_pkg::EVENT_MISPREDICT_NESTED,
        ebr_pkg::EVENT_RAS_UNDERFLOW, ebr_pkg::EVENT_MISALIGNED_FETCH,
        ebr_pkg::EVENT_DIVIDE_BY_ZERO};
    logic [63:0] limits[$]     = '{64'h1000, 64'h40, 64'h0, 64'hFFFF_FFFF_FFFF_FFFF};
    int          thresholds[$] = '{4, 0, 1, 15};
    int unsigned             commits_before;
    ebr_directed_instruction inst;

    quiesce();
    expected_false_alarms = 0;
    core.csr.write(CSR_FALSE_ALARMS, 0);

    // every class on, then each one masked
    foreach (classes[i]) begin
      bit port_class = classes[i] != ebr_pkg::EVENT_MISPREDICT_NESTED;
      class_event(classes[i], 0, 15, port_class, $sformatf("class %0d on", classes[i]));
    end
    foreach (classes[i]) begin
      core.csr.write(CSR_CONTROL, 64'h1 | (64'(8'hFF & ~(8'h1 << classes[i])) << 8));
      class_event(classes[i], 0, 15, 1'b0, $sformatf("class %0d masked", classes[i]));
    end
    core.csr.write(CSR_CONTROL, 64'hFF01);

    // null-page limit
    foreach (limits[i]) begin
      core.csr.write(CSR_NULL_PAGE_LIMIT, limits[i]);
      if (limits[i] != 0) begin
        class_event(ebr_pkg::EVENT_NULL_PAGE, limits[i] - 1, 0, 1'b1,
                    $sformatf("address below limit %h", limits[i]));
      end
      class_event(ebr_pkg::EVENT_NULL_PAGE, limits[i], 0, 1'b0,
                  $sformatf("address at limit %h", limits[i]));
    end
    core.csr.write(CSR_NULL_PAGE_LIMIT, 64'h1000);

    // TLB threshold
    foreach (thresholds[i]) begin
      core.csr.write(CSR_THRESHOLDS, 64'h3 | (64'(thresholds[i]) << 8));
      class_event(ebr_pkg::EVENT_TLB_MISSES, 0, thresholds[i], 1'b1,
                  $sformatf("misses at threshold %0d", thresholds[i]));
      if (thresholds[i] > 0) begin
        class_event(ebr_pkg::EVENT_TLB_MISSES, 0, thresholds[i] - 1, 1'b0,
                    $sformatf("misses below threshold %0d", thresholds[i]));
      end
    end
    core.csr.write(CSR_THRESHOLDS, 64'h403);

    // A write in the event's cycle is seen only by the next event
    class_event(ebr_pkg::EVENT_DIVIDE_BY_ZERO, 0, 0, 1'b1, "write in the event cycle", 1'b1,
                64'h0001);
    class_event(ebr_pkg::EVENT_DIVIDE_BY_ZERO, 0, 0, 1'b0, "after the masking write");
    core.csr.write(CSR_CONTROL, 64'hFF01);
    class_event(ebr_pkg::EVENT_DIVIDE_BY_ZERO, 0, 0, 1'b1, "unmasked again");

    // Every event above came with nothing in flight, so a short correct path
    // runs to commit after the register writes.
    start_case(-1);
    commits_before = core.commits;
    directed.add_alu(2 * WIDTH, 1'b1);
    inst       = directed.add_branch(1'b0, PREDICT_CORRECT, CONFIDENCE_HIGH, 1);
    inst.label = BRANCH_LABEL;
    directed.add_alu(2 * WIDTH, 1'b1);
    wait_label(BRANCH_LABEL, target_branch);
    finish_case();
    require(core.commits - commits_before == 4 * WIDTH + 1,
            $sformatf("event_classes: %0d commits after the filter checks, expected %0d",
                      core.commits - commits_before, 4 * WIDTH + 1));
    read_counters();
  endtask

  // ==========================================================================
  // reset_cases: reset alone, in a walk, in an early recovery, with traffic
  // ==========================================================================
  task automatic pulse_reset();
    repeat (reset_offset()) #1;
    rst_ni = 1'b0;
    @(negedge clk_i);
    repeat (reset_random.range(1, 3)) @(posedge clk_i);
    repeat (reset_offset()) #1;
    rst_ni = 1'b1;
    repeat (4) @(posedge clk_i);
    finish_case();
  endtask

  task automatic test_reset_cases();
    int unsigned kills_before;

    // alone
    quiesce();
    pulse_reset();

    // during a normal walk
    early_setup(1'b1, 1'b0, 1'b0, 1'b1);
    core.execute.force_outcome(0, target_branch);
    repeat (4) @(posedge clk_i);
    require(core.pending == PENDING_KILL, "reset_cases: no walk in progress");
    pulse_reset();

    // during an early recovery, after retraining from reset
    train_round();
    train_round();
    early_setup(1'b1, 1'b0, 1'b0, 1'b1);
    kills_before = core.early_kills;
    raise_event(event_entry);
    wait_early(kills_before, 8);
    expect_early("reset_cases early recovery", target_branch, kills_before, 1'b1);
    @(posedge clk_i);
    pulse_reset();

    // with register traffic and random events
    knobs.csr_permille = 500;
    run_cycles(200);
    pulse_reset();
    run_cycles(200);
    pulse_reset();
    knobs.csr_permille = 0;
    quiesce();
    read_counters();
    // the reset at time zero is not counted in resets
    require(core.first_cycle_accesses == core.resets + 1,
            $sformatf("%0d first-cycle accesses after %0d resets", core.first_cycle_accesses,
                      core.resets + 1));
  endtask

  // ==========================================================================
  // Program and random goals
  // ==========================================================================
  function automatic void event_figure(int unsigned minimum);
    int unsigned worst = 0;
    int unsigned best  = '1;
    foreach (core.event_latency[i]) begin
      if (core.event_latency[i] > worst) worst = core.event_latency[i];
      if (core.event_latency[i] < best) best = core.event_latency[i];
    end
    if (core.event_latency.size() > 0) begin
      $display("FIGURE event_to_redirect %0d", worst);
      $display("MEASURE event to redirect: %0d early recoveries, %0d to %0d cycles",
               core.event_latency.size(), best, worst);
      $display("MEASURE early recoveries from the class 4 event: %0d", core.early_internal);
    end
    require(core.early_unattributed == 0,
            $sformatf("%0d early recoveries with no event behind them in the reference model",
                      core.early_unattributed));
    require(core.event_latency.size() >= minimum,
            $sformatf("only %0d early recoveries, expected at least %0d",
                      core.event_latency.size(), minimum));
    require(worst <= 3 && (core.event_latency.size() == 0 || best == 3),
            $sformatf("event to redirect took %0d to %0d cycles, target 3", best, worst));
  endfunction
