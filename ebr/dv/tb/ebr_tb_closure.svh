// ============================================================================
// ebr_tb_closure.svh : oldest view, early select and event flush tests
// ============================================================================

  // ==========================================================================
  // Scenario labels and settings
  // ==========================================================================
  localparam int YOUNGER_LABEL = 40;
  localparam int WALKER_LABEL  = 50;
  localparam int SIDE_LABEL    = 51;
  localparam int SECOND_LABEL  = 52;
  localparam int FRONT_LABEL   = 53;
  localparam int LEAF_FILLER   = 2;
  localparam int RECORD_COUNT  = 8;

  localparam longint unsigned VIEW_OFFSET    = 64'h300;
  localparam longint unsigned FLUSH_GROUP_PC = 64'h0000_0000_4000_7000;

  ebr_rob_entry leaf_younger[$];
  ebr_rob_entry leaf_walker;
  logic [63:0]  counter_mark[int];

  // Group that the step presents with the next flush
  bit           flush_group_request;
  rob_t         flush_group_head;

  // ==========================================================================
  // Counters through the register port
  // ==========================================================================
  task automatic read_counter_block();
    wait_registers();
    for (int number = 0; number < CSR_COUNTERS; number++) begin
      core.csr.read(core.csr.counter_address(number));
    end
    wait_registers();
  endtask

  task automatic mark_counters();
    read_counter_block();
    for (int number = 0; number < CSR_COUNTERS; number++) begin
      int unsigned address = core.csr.counter_address(number);
      counter_mark[address] = core.csr.last_data[address];
    end
  endtask

  // Change since the mark, after read_counter_block
  function automatic void expect_count(string label, string name, int unsigned address,
                                       longint unsigned expected);
    logic [63:0] seen = core.csr.last_data[address] - counter_mark[address];
    require(seen == expected, $sformatf("%s: %s rose by %0d, expected %0d", label, name, seen,
                                        expected));
  endfunction

  // ==========================================================================
  // Reference model views
  // ==========================================================================
  // The model steps at the rising edge, so it is read one time unit later.
  task automatic expect_model_candidate(string label, ebr_rob_entry branch);
    #1;
    require(u_scoreboard.model.candidate_valid &&
            u_scoreboard.model.candidate.tag == tag_place(branch.tag),
            $sformatf("%s: the reference model holds no candidate for tag %s", label,
                      tag_text(branch.tag)));
  endtask

  function automatic int model_confidence(ebr_rob_entry entry);
    longint unsigned             pc    = entry.inst.pc;
    logic [FOLDED_HISTORY_W-1:0] index = pc[10:1] ^ entry.folded_history;
    if (!u_scoreboard.model.distance_table[int'(index)].valid) return -1;
    return u_scoreboard.model.distance_table[int'(index)].confidence;
  endfunction

  task automatic wait_head(ebr_rob_entry entry);
    int unsigned waited = 0;
    while (core.rob.head != entry.rob) begin
      @(posedge clk_i);
      if (++waited > CASE_TIMEOUT) begin
        ebr_fail("directed case: the ROB head never reached the held branch");
        end_test();
      end
    end
  endtask

  // ==========================================================================
  // oldest_view: the collector's late copy of the oldest open branch
  // ==========================================================================
  // B is the only branch and resolves correctly `lead` cycles before the
  // event of a younger instruction. The copy of cycle e still holds B for a
  // result in e-1, and no longer for one in e-2.
  task automatic view_result_case(int lead);
    ebr_rob_entry branch;
    ebr_rob_entry event_inst;
    string        label = $sformatf("oldest_view result %0d cycles before the event", lead);

    start_case(-1);
    core.commit_hold = 1'b1;
    directed.add_alu(2, 1'b1);
    void'(directed.add_held(BRANCH_LABEL, 1'b0, PREDICT_CORRECT, CONFIDENCE_HIGH));
    directed.add_alu(3, 1'b1);
    void'(add_labelled_alu(EVENT_LABEL));
    directed.add_alu(WIDTH, 1'b1);
    wait_label(BRANCH_LABEL, branch);
    wait_label(EVENT_LABEL, event_inst);
    repeat (4) @(posedge clk_i);
    mark_counters();

    core.execute.force_outcome(0, branch);
    repeat (lead) @(posedge clk_i);
    raise_event(event_inst);
    repeat (6) @(posedge clk_i);
    require(event_cycle == branch.resolve_cycle + 64'(lead),
            $sformatf("%s: result in cycle %0d, event in %0d", label, branch.resolve_cycle,
                      event_cycle));
    read_counter_block();
    expect_count(label, "FALSE_ALARMS", CSR_FALSE_ALARMS, (lead >= 2) ? 1 : 0);
    expect_count(label, "NO_RECORD", CSR_NO_RECORD, 0);
    finish_case();
  endtask

  // One event a cycle on each of the eight holders. Each takes a free
  // record, so the last finds none when an earlier event holds one.
  task automatic fill_records();
    ebr_rob_entry holder;
    for (int i = 0; i < RECORD_COUNT; i++) begin
      wait_label(RECORD_LABEL + i, holder);
      core.events.force_entry(holder, ebr_pkg::EVENT_TLB_MISSES, 0, 15);
      @(posedge clk_i);
    end
  endtask

  function automatic bit same_group(ebr_rob_entry first, ebr_rob_entry entry, int slot);
    return entry.rename_cycle == first.rename_cycle &&
           rob_place(entry.rob) == (rob_place(first.rob) + slot) % ROB_CIRCLE;
  endfunction

  // B and the event's instruction E share one group, and nothing else is
  // open. The copy holds B from the next cycle, so the event takes a record
  // and the eighth holder event after it finds none.
  task automatic view_allocation_case(int delay);
    ebr_rob_entry branch;
    ebr_rob_entry event_inst;
    string        label = $sformatf("oldest_view event %0d cycles after the allocation", delay);

    start_case(-1);
    core.commit_hold = 1'b1;
    mark_counters();
    void'(directed.add_held(BRANCH_LABEL, 1'b0, PREDICT_CORRECT, CONFIDENCE_HIGH));
    void'(add_labelled_alu(EVENT_LABEL));
    for (int i = 0; i < RECORD_COUNT; i++) void'(add_labelled_alu(RECORD_LABEL + i));
    directed.add_alu(WIDTH, 1'b1);
    wait_label(EVENT_LABEL, event_inst);
    wait_label(BRANCH_LABEL, branch);
    require(branch.rename_cycle == ebr_cycle && same_group(branch, event_inst, 1),
            $sformatf("%s: branch renamed in cycle %0d, event instruction in %0d, now %0d",
                      label, branch.rename_cycle, event_inst.rename_cycle, ebr_cycle));

    repeat (delay - 1) @(posedge clk_i);
    raise_event(event_inst);
    require(event_cycle == branch.rename_cycle + 64'(delay),
            $sformatf("%s: allocation in cycle %0d, event in %0d", label, branch.rename_cycle,
                      event_cycle));
    @(posedge clk_i);
    fill_records();
    repeat (6) @(posedge clk_i);
    read_counter_block();
    expect_count(label, "FALSE_ALARMS", CSR_FALSE_ALARMS, 0);
    expect_count(label, "NO_RECORD", CSR_NO_RECORD, 1);
    expect_count(label, "EVENTS_DROPPED", CSR_EVENTS_DROPPED, 0);
    finish_case();
  endtask

  // The group holds A, B1, E and B2 from slot 0, and nothing else is open.
  // The copy holds B1, the first branch of the group, so an event of E in
  // the next cycle sees B1 and one of A is a false alarm.
  task automatic view_slot_case(bit front);
    ebr_rob_entry first;
    ebr_rob_entry branch;
    ebr_rob_entry event_inst;
    ebr_rob_entry second;
    string        label = $sformatf("oldest_view first branch in slot 1, event of slot %0d",
                                    front ? 0 : 2);

    start_case(-1);
    core.commit_hold = 1'b1;
    mark_counters();
    void'(add_labelled_alu(FRONT_LABEL));
    void'(directed.add_held(BRANCH_LABEL, 1'b0, PREDICT_CORRECT, CONFIDENCE_HIGH));
    void'(add_labelled_alu(EVENT_LABEL));
    void'(directed.add_held(SECOND_LABEL, 1'b0, PREDICT_CORRECT, CONFIDENCE_HIGH));
    directed.add_alu(WIDTH, 1'b1);
    wait_label(FRONT_LABEL, first);
    wait_label(BRANCH_LABEL, branch);
    wait_label(EVENT_LABEL, event_inst);
    wait_label(SECOND_LABEL, second);
    require(first.rename_cycle == ebr_cycle && same_group(first, branch, 1) &&
            same_group(first, event_inst, 2) && same_group(first, second, 3),
            $sformatf("%s: slots 0 to 3 renamed in cycles %0d %0d %0d %0d, now %0d", label,
                      first.rename_cycle, branch.rename_cycle, event_inst.rename_cycle,
                      second.rename_cycle, ebr_cycle));

    raise_event(front ? first : event_inst);
    repeat (6) @(posedge clk_i);
    read_counter_block();
    expect_count(label, "FALSE_ALARMS", CSR_FALSE_ALARMS, front ? 1 : 0);
    expect_count(label, "EVENTS_DROPPED", CSR_EVENTS_DROPPED, 0);
    finish_case();
  endtask

  // A flush in cycle f refetches B and E, and rename takes them in one
  // group in f+1, when nothing is open. An event of E in f+2 sees B.
  task automatic view_refetch_case();
    ebr_rob_entry branch;
    ebr_rob_entry event_inst;
    string        label = "oldest_view group in the cycle after a flush";

    start_case(-1);
    core.commit_hold = 1'b1;
    mark_counters();
    void'(directed.add_held(BRANCH_LABEL, 1'b0, PREDICT_CORRECT, CONFIDENCE_HIGH));
    void'(add_labelled_alu(EVENT_LABEL));
    directed.add_alu(WIDTH, 1'b1);
    wait_label(EVENT_LABEL, event_inst);
    repeat (2) @(posedge clk_i);

    core.interrupt_request = 1'b1;
    repeat (2) @(posedge clk_i);
    wait_label(BRANCH_LABEL, branch);
    wait_label(EVENT_LABEL, event_inst);
    require(branch.rename_cycle == core.flush_cycle + 1 && same_group(branch, event_inst, 1),
            $sformatf("%s: flush in cycle %0d, refetched B and E renamed in %0d and %0d",
                      label, core.flush_cycle, branch.rename_cycle, event_inst.rename_cycle));
    raise_event(event_inst);
    require(event_cycle == core.flush_cycle + 2,
            $sformatf("%s: flush in cycle %0d, event in %0d", label, core.flush_cycle,
                      event_cycle));
    repeat (6) @(posedge clk_i);
    read_counter_block();
    expect_count(label, "FALSE_ALARMS", CSR_FALSE_ALARMS, 0);
    expect_count(label, "EVENTS_DROPPED", CSR_EVENTS_DROPPED, 0);
    expect_count(label, "NO_RECORD", CSR_NO_RECORD, 0);
    finish_case();
  endtask

  // Full group with a branch in slot 0, for the step to present with a
  // flush. The core model never renames in a flush cycle.
  function automatic rename_group_t flush_group(rob_t head);
    rename_group_t group = '0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      group.slot[slot].valid = 1'b1;
      group.slot[slot].rob   = rob_add(head, (ROB_INDEX_W + 1)'(slot));
    end
    group.slot[0].branch                = 1'b1;
    group.slot[0].info.pc               = FLUSH_GROUP_PC;
    group.slot[0].info.kind             = KIND_CONDITIONAL;
    group.slot[0].info.predicted_target = FLUSH_GROUP_PC + 64'd64;
    group.freelist_head                 = freelist_head_t'(core.rename.head);
    return group;
  endfunction

  // A group with a branch in slot 0 comes with a flush in cycle f, and
  // nothing else is open. The group hands out no tag and the copy of f+1
  // holds no branch, so an event of slot 1 in f+1 is a false alarm.
  task automatic view_flush_group_case();
    event_t offered = '0;
    string  label = "oldest_view group presented with a flush";

    start_case(-1);
    mark_counters();
    core.flush_head_request = rob_place(core.rob.head);
    flush_group_request     = 1'b1;
    core.interrupt_request  = 1'b1;
    @(posedge clk_i);
    require(!flush_group_request && core.flush_cycle == ebr_cycle,
            $sformatf("%s: no group went with the flush", label));

    offered.event_class = EVENT_NULL_PAGE;
    offered.rob         = rob_add(flush_group_head, 1);
    offered.pc          = FLUSH_GROUP_PC + 64'd4;
    offered.address     = 64'h10;
    core.events.force_event(EVENT_PORT_LOAD_STORE, offered);
    event_cycle = ebr_cycle + 1;
    repeat (6) @(posedge clk_i);
    read_counter_block();
    expect_count(label, "FALSE_ALARMS", CSR_FALSE_ALARMS, 1);
    expect_count(label, "EVENTS_DROPPED", CSR_EVENTS_DROPPED, 0);
    expect_count(label, "NO_RECORD", CSR_NO_RECORD, 0);
    finish_case();
  endtask

  // B is open at the flush. An event of a squashed instruction in the flush
  // cycle is dropped, and one in the next cycle sees no branch.
  task automatic view_flush_case(int delay);
    ebr_rob_entry branch;
    ebr_rob_entry event_inst;
    string        label = $sformatf("oldest_view event %0d cycles after a flush", delay);

    start_case(-1);
    core.commit_hold = 1'b1;
    directed.add_alu(2, 1'b1);
    void'(directed.add_held(BRANCH_LABEL, 1'b0, PREDICT_CORRECT, CONFIDENCE_HIGH));
    directed.add_alu(3, 1'b1);
    void'(add_labelled_alu(EVENT_LABEL));
    directed.add_alu(WIDTH, 1'b1);
    wait_label(BRANCH_LABEL, branch);
    wait_label(EVENT_LABEL, event_inst);
    repeat (4) @(posedge clk_i);
    mark_counters();

    core.interrupt_request = 1'b1;
    repeat (delay) @(posedge clk_i);
    raise_event(event_inst);
    repeat (6) @(posedge clk_i);
    require(core.flush_cycle + 64'(delay) == event_cycle,
            $sformatf("%s: flush in cycle %0d, event in %0d", label, core.flush_cycle,
                      event_cycle));
    read_counter_block();
    expect_count(label, "FALSE_ALARMS", CSR_FALSE_ALARMS, (delay == 1) ? 1 : 0);
    expect_count(label, "EVENTS_DROPPED", CSR_EVENTS_DROPPED, 0);
    finish_case();
  endtask

  // B is older than N1, N2 and N3, which mispredict youngest first. N3 and
  // N2 count under B. N1's result comes in cycle t and B's correct result
  // `lead` cycles later. N1 counts, reaching the threshold of 3, when the
  // view of t+1 still holds B. An event of X (between B and N1) in t+2 then
  // meets the class 4 event, which it drops, and is a false alarm unless
  // the view of t+2 still holds B.
  task automatic view_nested_case(int lead);
    ebr_rob_entry    branch;
    ebr_rob_entry    side;
    ebr_rob_entry    nested[3];
    ebr_rob_entry    entries[$];
    longint unsigned kills[$];
    longint unsigned result_cycle;
    string           label = $sformatf("oldest_view nested count, B resolves at %0d from N1",
                                       lead);

    start_case(-1);
    core.commit_hold = 1'b1;
    directed.add_alu(2, 1'b1);
    void'(directed.add_held(BRANCH_LABEL, 1'b0, PREDICT_CORRECT, CONFIDENCE_HIGH));
    directed.add_alu(2, 1'b1);
    void'(add_labelled_alu(SIDE_LABEL));
    for (int i = 0; i < 3; i++) begin
      directed.add_alu(3, 1'b1);
      void'(directed.add_held(NESTED_LABEL + i, 1'b0, PREDICT_WRONG, CONFIDENCE_HIGH));
      directed.build_wrong = 1'b1;
    end
    directed.add_alu(2 * WIDTH, 1'b1);
    wait_label(BRANCH_LABEL, branch);
    wait_label(SIDE_LABEL, side);
    for (int i = 0; i < 3; i++) wait_label(NESTED_LABEL + i, nested[i]);
    repeat (4) @(posedge clk_i);
    mark_counters();

    resolve_and_wait(nested[2]);
    resolve_and_wait(nested[1]);
    @(posedge clk_i);
    if (lead < 0) begin
      core.execute.force_outcome(1, branch);
      @(posedge clk_i);
    end
    core.execute.force_outcome(0, nested[0]);
    result_cycle = ebr_cycle + 1;
    if (lead == 0) core.execute.force_outcome(1, branch);
    if (lead > 0) begin
      @(posedge clk_i);
      core.execute.force_outcome(1, branch);
    end
    wait_until_next_step(result_cycle + 2);
    raise_event(side);
    repeat (RESTORE_LIMIT + 4) @(posedge clk_i);
    wait_recovery_done();

    require(nested[0].resolve_cycle == result_cycle &&
            branch.resolve_cycle == result_cycle + 64'(lead),
            $sformatf("%s: N1 resolved in cycle %0d, B in %0d", label, nested[0].resolve_cycle,
                      branch.resolve_cycle));
    for (int i = 2; i >= 0; i--) begin
      entries.push_back(nested[i]);
      kills.push_back(nested[i].resolve_cycle + 2);
    end
    expect_kills(label, entries, kills);
    read_counter_block();
    expect_count(label, "MISPREDICTS", CSR_MISPREDICTS, 3);
    expect_count(label, "EVENTS_DROPPED", CSR_EVENTS_DROPPED, (lead >= 0) ? 1 : 0);
    expect_count(label, "FALSE_ALARMS", CSR_FALSE_ALARMS, (lead <= 0) ? 1 : 0);
    finish_case();
  endtask

  // The prefix commits before B and E are fetched, so B's group, with B in
  // slot 0 and E in slot 1, comes when nothing is open.
  task automatic view_group_setup(bit branch_wrong, bit hold_commit);
    ebr_directed_instruction inst;

    start_case(-1);
    directed.rebase(VIEW_OFFSET);
    add_history_prefix();
    quiesce();
    mark_counters();
    core.commit_hold = hold_commit;
    inst = directed.add_held(BRANCH_LABEL, branch_wrong, PREDICT_CORRECT, CONFIDENCE_HIGH);
    if (branch_wrong) begin
      inst.predict_mode    = PREDICT_WRONG;
      directed.build_wrong = 1'b1;
    end
    void'(add_labelled_alu(EVENT_LABEL));
    directed.add_alu(2 * WIDTH, 1'b1);
    wait_label(BRANCH_LABEL, target_branch);
    wait_label(EVENT_LABEL, event_entry);
  endtask

  // B's kill squashes E and writes the distance 1
  task automatic view_group_train();
    view_group_setup(1'b1, 1'b0);
    repeat (3) @(posedge clk_i);
    raise_event(event_entry);
    repeat (4) @(posedge clk_i);
    core.execute.force_outcome(0, target_branch);
    repeat (4) @(posedge clk_i);
    finish_case();
  endtask

  // Two rounds train E's entry to distance 1 and confidence 2. An event of E
  // in the cycle after the group then flips B, with its kill in e+3.
  task automatic view_trained_case();
    int unsigned kills_before;
    string       label = "oldest_view trained event in the cycle after the allocation";

    for (int round = 0; round < 2; round++) view_group_train();
    view_group_setup(1'b1, 1'b1);
    require(target_branch.rename_cycle == ebr_cycle && same_group(target_branch, event_entry, 1),
            $sformatf("%s: B renamed in cycle %0d, E in %0d, now %0d", label,
                      target_branch.rename_cycle, event_entry.rename_cycle, ebr_cycle));
    require(model_confidence(event_entry) == 2,
            $sformatf("%s: the reference model's entry holds confidence %0d, expected 2",
                      label, model_confidence(event_entry)));
    kills_before = core.early_kills;
    kill_log.delete();

    raise_event(event_entry);
    wait_early(kills_before, 8);
    expect_early(label, target_branch, kills_before, 1'b1);
    if (kill_log.size() == 1) begin
      require(kill_log[0].pc == target_branch.inst.decoded_target && kill_log[0].taken,
              $sformatf("%s: redirect to %h taken %0d, expected %h taken 1", label,
                        kill_log[0].pc, kill_log[0].taken, target_branch.inst.decoded_target));
    end
    wait_recovery_done();
    core.execute.force_outcome(0, target_branch);
    repeat (6) @(posedge clk_i);
    read_counter_block();
    expect_count(label, "FALSE_ALARMS", CSR_FALSE_ALARMS, 0);
    expect_count(label, "NO_RECORD", CSR_NO_RECORD, 0);
    expect_count(label, "EARLY", CSR_EARLY, 1);
    expect_count(label, "EARLY_CONFIRMED", CSR_EARLY_CONFIRMED, 1);
    expect_count(label, "MISPREDICTS", CSR_MISPREDICTS, 0);
    finish_case();
  endtask

  // E's entry is trained to confidence 2, then B resolves correctly in e-1.
  // The event still sees B, takes a record and predicts B, which E2 finds
  // resolved, so nothing recovers. E's commit trains the record down to 1,
  // so the next round makes no prediction and its kill of B trains 2 again,
  // and the round after that flips B early.
  task automatic view_late_result_case();
    int unsigned kills_before;
    string       label = "oldest_view trained event in the cycle after B resolves";

    train_round();
    train_round();
    early_setup(1'b0, 1'b0, 1'b0, 1'b1);
    require(model_confidence(event_entry) == 2,
            $sformatf("%s: the reference model's entry holds confidence %0d, expected 2",
                      label, model_confidence(event_entry)));
    mark_counters();
    kills_before = core.early_kills;
    core.execute.force_outcome(0, target_branch);
    @(posedge clk_i);
    raise_event(event_entry);
    repeat (6) @(posedge clk_i);
    require(event_cycle == target_branch.resolve_cycle + 1,
            $sformatf("%s: result in cycle %0d, event in %0d", label,
                      target_branch.resolve_cycle, event_cycle));
    expect_early(label, target_branch, kills_before, 1'b0);
    read_counter_block();
    expect_count(label, "FALSE_ALARMS", CSR_FALSE_ALARMS, 0);
    expect_count(label, "NO_RECORD", CSR_NO_RECORD, 0);
    expect_count(label, "EARLY", CSR_EARLY, 0);
    finish_case();
    require(model_confidence(event_entry) == 1,
            $sformatf("%s: the reference model's entry holds confidence %0d after E's commit, %s",
                      label, model_confidence(event_entry), "expected 1"));

    early_setup(1'b1, 1'b0, 1'b0, 1'b0);
    kills_before = core.early_kills;
    raise_event(event_entry);
    repeat (4) @(posedge clk_i);
    expect_early({label, ", next round"}, target_branch, kills_before, 1'b0);
    core.execute.force_outcome(0, target_branch);
    repeat (4) @(posedge clk_i);
    finish_case();

    early_setup(1'b1, 1'b0, 1'b0, 1'b0);
    kills_before = core.early_kills;
    raise_event(event_entry);
    wait_early(kills_before, 8);
    expect_early({label, ", round after"}, target_branch, kills_before, 1'b1);
    finish_case();
  endtask

  task automatic test_oldest_view();
    for (int lead = 0; lead <= 2; lead++) view_result_case(lead);
    view_allocation_case(1);
    view_allocation_case(2);
    view_slot_case(1'b1);
    view_slot_case(1'b0);
    view_refetch_case();
    view_flush_group_case();
    view_flush_case(0);
    view_flush_case(1);
    for (int lead = -1; lead <= 1; lead++) view_nested_case(lead);
    view_trained_case();
    view_late_result_case();
    read_counters();
  endtask

  // ==========================================================================
  // Shape of the early select cases
  // ==========================================================================
  // prefix, [guard G, eight holders], B, [older W], filler, E, filler,
  // [M for each port given], [walker Y], filler
  // Up to E the shape equals early_setup's. G, B and W keep their predicted
  // direction whether or not they mispredict, so training and test rounds of
  // one shape and offset share the table entry and the distance from E to B.
  task automatic leaf_setup(bit branch_wrong, bit with_older, bit with_guard, bit guard_wrong,
                            int younger_count, bit with_walker, bit hold_commit,
                            longint unsigned offset);
    ebr_directed_instruction inst;

    start_case(-1);
    directed.rebase(offset);
    core.commit_hold = hold_commit;
    add_history_prefix();
    if (with_guard) begin
      inst = directed.add_held(GUARD_LABEL, guard_wrong, PREDICT_CORRECT, CONFIDENCE_HIGH);
      if (guard_wrong) begin
        inst.predict_mode    = PREDICT_WRONG;
        directed.build_wrong = 1'b1;
      end
      for (int i = 0; i < RECORD_COUNT; i++) void'(add_labelled_alu(RECORD_LABEL + i));
    end
    inst = directed.add_held(BRANCH_LABEL, branch_wrong, PREDICT_CORRECT, CONFIDENCE_HIGH);
    if (branch_wrong) begin
      inst.predict_mode    = PREDICT_WRONG;
      directed.build_wrong = 1'b1;
    end
    if (with_older) begin
      directed.add_alu(2, 1'b1);
      void'(directed.add_held(OLDER_LABEL, 1'b0, PREDICT_WRONG, CONFIDENCE_HIGH));
      directed.build_wrong = 1'b1;
    end
    directed.add_alu(EVENT_FILLER, 1'b1);
    event_template = add_labelled_alu(EVENT_LABEL);
    directed.add_alu(LEAF_FILLER, 1'b1);
    for (int i = 0; i < younger_count; i++) begin
      void'(directed.add_held(YOUNGER_LABEL + i, 1'b0, PREDICT_WRONG, CONFIDENCE_HIGH));
      directed.build_wrong = 1'b1;
      directed.add_alu(1, 1'b1);
    end
    if (with_walker) begin
      directed.add_alu(LEAF_FILLER, 1'b1);
      void'(directed.add_held(WALKER_LABEL, 1'b0, PREDICT_WRONG, CONFIDENCE_HIGH));
    end
    directed.add_alu(2 * WIDTH, 1'b1);

    wait_label(BRANCH_LABEL, target_branch);
    wait_label(EVENT_LABEL, event_entry);
    if (with_older) wait_label(OLDER_LABEL, older_branch);
    if (with_guard) wait_label(GUARD_LABEL, guard_branch);
    leaf_younger.delete();
    for (int i = 0; i < younger_count; i++) begin
      ebr_rob_entry entry;
      wait_label(YOUNGER_LABEL + i, entry);
      leaf_younger.push_back(entry);
    end
    leaf_walker = null;
    if (with_walker) wait_label(WALKER_LABEL, leaf_walker);
    settle_prefix();
  endtask

  // One training round: B's kill squashes E and writes the distance
  task automatic leaf_train(bit with_older, bit with_guard, longint unsigned offset);
    leaf_setup(1'b1, with_older, with_guard, 1'b0, 0, 1'b0, 1'b0, offset);
    raise_event(event_entry);
    repeat (4) @(posedge clk_i);
    core.execute.force_outcome(0, target_branch);
    repeat (4) @(posedge clk_i);
    finish_case();
  endtask

  // Results on every port in E2 of the event, so all of them sit in R2 with
  // the candidate
  task automatic leaf_select(string label, ebr_rob_entry mispredicts[$]);
    wait_until_next_step(event_cycle + 1);
    foreach (mispredicts[port]) core.execute.force_outcome(port, mispredicts[port]);
    @(posedge clk_i);
    expect_model_candidate(label, target_branch);
    foreach (mispredicts[port]) begin
      require(mispredicts[port].resolve_cycle == event_cycle + 1 &&
              mispredicts[port].result_mispredict,
              $sformatf("%s: port %0d held no mispredict in cycle %0d", label, port,
                        event_cycle + 1));
    end
  endtask

  // The early kill of B leaves in e+3 on the flipped path, and B then
  // resolves on that path.
  task automatic expect_leaf_win(string label, int unsigned kills_before, int position);
    require(core.early_kills == kills_before + 1,
            $sformatf("%s: %0d early recoveries, expected one", label,
                      core.early_kills - kills_before));
    expect_early(label, target_branch, kills_before, 1'b1);
    if (kill_log.size() > position) begin
      require(kill_log[position].pc == target_branch.inst.decoded_target &&
              kill_log[position].taken == !target_branch.predicted_taken,
              $sformatf("%s: redirect to %h taken %0d, expected %h taken %0d", label,
                        kill_log[position].pc, kill_log[position].taken,
                        target_branch.inst.decoded_target, !target_branch.predicted_taken));
    end
    if (core.early_kills == kills_before + 1) begin
      core.execute.force_outcome(0, target_branch);
      repeat (6) @(posedge clk_i);
    end
  endtask

  // ==========================================================================
  // early_leaf: the early candidate as one more leaf of the oldest select
  // ==========================================================================
  // A kept port mispredict older than E drops the candidate. W sits between
  // B and E, so B alone would win the select. G is older than B.
  task automatic leaf_older_case(bit guard);
    ebr_rob_entry    older;
    ebr_rob_entry    mispredicts[$];
    ebr_rob_entry    entries[$];
    longint unsigned kills[$];
    int unsigned     kills_before;
    longint unsigned offset = guard ? 64'h600 : 64'h400;
    string           label = $sformatf("early_leaf older port mispredict %s",
                                       guard ? "before B" : "between B and E");

    for (int round = 0; round < 2; round++) leaf_train(!guard, guard, offset);
    leaf_setup(1'b1, !guard, guard, guard, PORTS - 1, 1'b0, 1'b1, offset);
    older = guard ? guard_branch : older_branch;
    mispredicts.push_back(older);
    foreach (leaf_younger[i]) mispredicts.push_back(leaf_younger[i]);
    mark_counters();
    kills_before = core.early_kills;
    kill_log.delete();

    raise_event(event_entry);
    leaf_select(label, mispredicts);
    repeat (RESTORE_LIMIT + 4) @(posedge clk_i);
    wait_recovery_done();

    entries.push_back(older);
    kills.push_back(event_cycle + 3);
    expect_kills(label, entries, kills);
    expect_early(label, target_branch, kills_before, 1'b0);
    if (kill_log.size() == 1) begin
      require(kill_log[0].pc == older.inst.next_pc && kill_log[0].taken == older.inst.taken,
              $sformatf("%s: redirect to %h taken %0d, expected %h taken %0d", label,
                        kill_log[0].pc, kill_log[0].taken, older.inst.next_pc,
                        older.inst.taken));
    end
    read_counter_block();
    expect_count(label, "MISPREDICTS", CSR_MISPREDICTS, 1);
    expect_count(label, "EARLY", CSR_EARLY, 0);
    finish_case();
  endtask

  // Every port mispredicts younger than E. With a walker, Y resolves two
  // cycles before the event, so its walk runs through the select cycle.
  task automatic leaf_younger_case(bit with_walker);
    ebr_rob_entry    entries[$];
    longint unsigned kills[$];
    longint unsigned walker_cycle;
    int unsigned     kills_before;
    longint unsigned offset = with_walker ? 64'h200 : 64'h000;
    string           label = $sformatf("early_leaf every port younger%s",
                                       with_walker ? " during a younger walk" : "");

    for (int round = 0; round < 2; round++) leaf_train(1'b0, 1'b0, offset);
    leaf_setup(1'b1, 1'b0, 1'b0, 1'b0, PORTS, with_walker, 1'b1, offset);
    mark_counters();
    kills_before = core.early_kills;
    kill_log.delete();
    restore_log.delete();

    if (with_walker) begin
      core.execute.force_outcome(0, leaf_walker);
      walker_cycle = ebr_cycle + 1;
      wait_until_next_step(walker_cycle + 2);
      entries.push_back(leaf_walker);
      kills.push_back(walker_cycle + 2);
    end
    raise_event(event_entry);
    leaf_select(label, leaf_younger);
    if (with_walker) begin
      @(posedge clk_i);
      require(core.pending == PENDING_KILL && core.pending_entry == leaf_walker,
              $sformatf("%s: no walk of the younger recovery in the select cycle %0d", label,
                        event_cycle + 2));
    end
    repeat (RESTORE_LIMIT + 4) @(posedge clk_i);
    wait_recovery_done();

    entries.push_back(target_branch);
    kills.push_back(event_cycle + 3);
    expect_kills(label, entries, kills);
    if (with_walker) begin
      require(restore_log.size() == 1 && restore_log[0] > event_cycle + 3,
              $sformatf("%s: %0d restores, expected only the early recovery's", label,
                        restore_log.size()));
    end
    expect_leaf_win(label, kills_before, entries.size() - 1);
    read_counter_block();
    expect_count(label, "MISPREDICTS", CSR_MISPREDICTS, with_walker ? 1 : 0);
    expect_count(label, "EARLY", CSR_EARLY, 1);
    expect_count(label, "EARLY_CONFIRMED", CSR_EARLY_CONFIRMED, 1);
    expect_count(label, "EARLY_UNDONE", CSR_EARLY_UNDONE, 0);
    finish_case();
  endtask

  task automatic test_early_leaf();
    leaf_older_case(1'b0);
    leaf_older_case(1'b1);
    leaf_younger_case(1'b0);
    leaf_younger_case(1'b1);
    read_counters();
  endtask

  // ==========================================================================
  // early_flush: a flush against every stage of an event
  // ==========================================================================
  // Every case runs on the guard shape with commit open, so the flush
  // refetches G, the holders, B and E with their old PCs and history.
  task automatic flush_train();
    for (int round = 0; round < 2; round++) leaf_train(1'b0, 1'b1, 64'h0);
  endtask

  // After the flush: eight holder events must all find a free record, and
  // the refetched E, the ninth, must find none and still predict.
  task automatic flush_probe(string label);
    ebr_rob_entry holder;
    ebr_rob_entry branch;
    ebr_rob_entry event_inst;
    int unsigned  kills_before;
    string        probe = {label, ", refetched"};

    wait_label(BRANCH_LABEL, branch);
    wait_label(EVENT_LABEL, event_inst);
    require(event_inst.inst.pc == event_entry.inst.pc &&
            event_inst.folded_history == event_entry.folded_history,
            $sformatf("%s: E refetched at %h history %h, first at %h history %h", probe,
                      event_inst.inst.pc, event_inst.folded_history, event_entry.inst.pc,
                      event_entry.folded_history));
    repeat (4) @(posedge clk_i);
    mark_counters();
    for (int i = 0; i < RECORD_COUNT; i++) begin
      wait_label(RECORD_LABEL + i, holder);
      core.events.force_entry(holder, ebr_pkg::EVENT_TLB_MISSES, 0, 15);
      @(posedge clk_i);
    end
    kills_before = core.early_kills;
    kill_log.delete();
    raise_event(event_inst);
    wait_early(kills_before, 8);
    expect_early(probe, branch, kills_before, 1'b1);
    repeat (4) @(posedge clk_i);
    read_counter_block();
    expect_count(probe, "NO_RECORD", CSR_NO_RECORD, 1);
    expect_count(probe, "FALSE_ALARMS", CSR_FALSE_ALARMS, 0);
    expect_count(probe, "EARLY", CSR_EARLY, 1);
  endtask

  // A wrong guess at confidence 2 leaves 1, which no longer predicts, and
  // the second event's commit leaves 0. Two rounds then train it back to 2.
  task automatic flush_confidence(string label);
    int unsigned kills_before;

    leaf_setup(1'b0, 1'b0, 1'b1, 1'b0, 0, 1'b0, 1'b0, 64'h0);
    require(model_confidence(event_entry) == 2,
            $sformatf("%s: the reference model's entry holds confidence %0d, expected 2",
                      label, model_confidence(event_entry)));
    kills_before = core.early_kills;
    raise_event(event_entry);
    wait_early(kills_before, 8);
    expect_early({label, ", first guess"}, target_branch, kills_before, 1'b1);
    wait_recovery_done();
    core.execute.force_outcome(0, target_branch);
    repeat (RESTORE_LIMIT + 4) @(posedge clk_i);
    wait_recovery_done();
    finish_case();

    leaf_setup(1'b0, 1'b0, 1'b1, 1'b0, 0, 1'b0, 1'b0, 64'h0);
    kills_before = core.early_kills;
    raise_event(event_entry);
    repeat (8) @(posedge clk_i);
    expect_early({label, ", second guess"}, target_branch, kills_before, 1'b0);
    finish_case();
    flush_train();
  endtask

  // Flush in E1 (stage 0), E2 (1) or R2 of the candidate (2)
  task automatic flush_stage_case(int stage);
    int unsigned kills_before;
    string       label = $sformatf("early_flush flush in %s",
                                   (stage == 0) ? "E1" : (stage == 1) ? "E2" : "R2");

    leaf_setup(1'b1, 1'b0, 1'b1, 1'b0, 0, 1'b0, 1'b0, 64'h0);
    wait_head(guard_branch);
    require(model_confidence(event_entry) == 2,
            $sformatf("%s: the reference model's entry holds confidence %0d, expected 2",
                      label, model_confidence(event_entry)));
    mark_counters();
    kills_before = core.early_kills;
    kill_log.delete();

    raise_event(event_entry);
    if (stage > 0) begin
      wait_until_next_step(event_cycle + 1);
      #1;
      require(u_scoreboard.model.lookup_stage.valid,
              $sformatf("%s: the reference model made no lookup", label));
    end
    if (stage > 1) begin
      @(posedge clk_i);
      expect_model_candidate(label, target_branch);
    end
    core.interrupt_request = 1'b1;
    @(posedge clk_i);
    require(core.flush_cycle == event_cycle + 64'(stage),
            $sformatf("%s: event in cycle %0d, flush in %0d", label, event_cycle,
                      core.flush_cycle));
    repeat (8) @(posedge clk_i);
    require(kill_log.size() == 0 && core.early_kills == kills_before,
            $sformatf("%s: %0d kills after the flush", label, kill_log.size()));
    read_counter_block();
    expect_count(label, "EARLY", CSR_EARLY, 0);
    expect_count(label, "MISPREDICTS", CSR_MISPREDICTS, 0);
    expect_count(label, "FALSE_ALARMS", CSR_FALSE_ALARMS, 0);
    expect_count(label, "NO_RECORD", CSR_NO_RECORD, 0);

    flush_probe(label);
    finish_case();
    flush_confidence(label);
  endtask

  // B is correct and the trained entry flips it. Its result, off the new
  // path, arrives with a flush and must neither undo nor train.
  task automatic flush_marked_case();
    int unsigned     kills_before;
    int unsigned     stale_before;
    longint unsigned result_cycle;
    string           label = "early_flush flush with the marked branch's result";

    leaf_setup(1'b0, 1'b0, 1'b1, 1'b0, 0, 1'b0, 1'b0, 64'h0);
    wait_head(guard_branch);
    require(model_confidence(event_entry) == 2,
            $sformatf("%s: the reference model's entry holds confidence %0d, expected 2",
                      label, model_confidence(event_entry)));
    mark_counters();
    kills_before = core.early_kills;
    raise_event(event_entry);
    wait_early(kills_before, 8);
    expect_early(label, target_branch, kills_before, 1'b1);
    wait_recovery_done();
    repeat (2) @(posedge clk_i);

    kill_log.delete();
    stale_before = core.execute.stale_presented;
    core.execute.force_outcome(0, target_branch);
    core.interrupt_request = 1'b1;
    result_cycle = ebr_cycle + 1;
    @(posedge clk_i);
    require(core.flush_cycle == result_cycle &&
            core.execute.stale_presented == stale_before + 1,
            $sformatf("%s: result in cycle %0d, flush in %0d", label, result_cycle,
                      core.flush_cycle));
    repeat (8) @(posedge clk_i);
    require(kill_log.size() == 0, $sformatf("%s: %0d kills after the flush", label,
                                            kill_log.size()));
    read_counter_block();
    expect_count(label, "EARLY", CSR_EARLY, 1);
    expect_count(label, "EARLY_CONFIRMED", CSR_EARLY_CONFIRMED, 0);
    expect_count(label, "EARLY_UNDONE", CSR_EARLY_UNDONE, 0);
    expect_count(label, "MISPREDICTS", CSR_MISPREDICTS, 0);

    flush_probe(label);
    finish_case();
    flush_confidence(label);
  endtask

  task automatic test_early_flush();
    flush_train();
    for (int stage = 0; stage <= 2; stage++) flush_stage_case(stage);
    flush_marked_case();
    read_counters();
  endtask
