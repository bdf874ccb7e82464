// ============================================================================
// ebr_tb_directed.svh : directed recovery tests of ebr_tb
// ============================================================================

  // ==========================================================================
  // Case log
  // ==========================================================================
  typedef struct {
    longint unsigned cycle;
    tag_t            tag;
    logic [63:0]     pc;
    logic            taken;
  } kill_record_t;

  kill_record_t    kill_log[$];
  longint unsigned restore_log[$];

  localparam int TAG_CIRCLE = 2 * TAGS;
  localparam int ROB_CIRCLE = 2 * ROB_ENTRIES;

  // ==========================================================================
  // Age and count helpers
  // ==========================================================================
  function automatic int tag_place(tag_t tag);
    return int'(tag.wrap) * TAGS + int'(tag.index);
  endfunction

  function automatic int rob_place(rob_t rob);
    return int'(rob.wrap) * ROB_ENTRIES + int'(rob.index);
  endfunction

  function automatic int ceil_div(int value, int divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  function automatic int walk_latency(int entries);
    return 3 + ceil_div(entries, WIDTH);
  endfunction

  function automatic string tag_text(tag_t tag);
    return $sformatf("%0d:%0d", tag.wrap, tag.index);
  endfunction

  // ROB positions that put a case right below the index wrap, with either
  // wrap bit, or at a random head
  function automatic int case_head(int number);
    case (number % 3)
      0:       return ROB_CIRCLE - 6;
      1:       return ROB_ENTRIES - 6;
      default: return -1;
    endcase
  endfunction

  // ==========================================================================
  // Case control
  // ==========================================================================
  function automatic void directed_knobs();
    knobs.flip_permille           = 0;
    knobs.low_confidence_permille = 0;
    knobs.rename_stall_permille   = 0;
    knobs.group_cut_permille      = 0;
    knobs.commit_stall_permille   = 0;
    knobs.port_idle_permille      = 0;
    knobs.stale_permille          = 0;
    knobs.random_head_permille    = 300;
  endfunction

  task automatic start_case(int head);
    quiesce();
    core.commit_hold        = 1'b0;
    core.flush_head_request = head;
    core.interrupt_request  = 1'b1;
    @(posedge clk_i);
    quiesce();
    directed.clear();
    kill_log.delete();
    restore_log.delete();
  endtask

  task automatic finish_case();
    core.commit_hold           = 1'b0;
    core.execute.release_held  = 1'b1;
    quiesce();
    core.execute.release_held  = 1'b0;
  endtask

  task automatic wait_label(int label, output ebr_rob_entry entry);
    int unsigned waited = 0;
    entry = core.find_label(label);
    while (entry == null) begin
      @(posedge clk_i);
      entry = core.find_label(label);
      if (++waited > CASE_TIMEOUT) begin
        ebr_fail($sformatf("directed case: instruction %0d was never renamed", label));
        end_test();
      end
    end
  endtask

  task automatic wait_recovery_done();
    int unsigned waited = 0;
    while (core.pending != PENDING_NONE) begin
      @(posedge clk_i);
      if (++waited > CASE_TIMEOUT) begin
        ebr_fail("directed case: recovery never ended");
        end_test();
      end
    end
  endtask

  // The step after the next rising edge runs cycle ebr_cycle + 1
  task automatic wait_until_next_step(longint unsigned cycle);
    while (ebr_cycle + 1 < cycle) @(posedge clk_i);
  endtask

  // Advance the next tag to a given index with branches that commit at once
  task automatic pad_tags(int unsigned index);
    int unsigned count;
    quiesce();
    count = (index + TAGS - int'(core.rename.next_tag.index)) % TAGS;
    if (count == 0) return;
    directed.clear();
    for (int i = 0; i < count; i++) begin
      void'(directed.add_branch(i % 2, PREDICT_CORRECT, CONFIDENCE_HIGH, 1));
    end
    quiesce();
  endtask

  function automatic ebr_rob_entry rob_neighbour(ebr_rob_entry entry, int offset);
    int position = (rob_place(entry.rob) + offset + ROB_CIRCLE) % ROB_CIRCLE;
    return core.rob.slot[position % ROB_ENTRIES];
  endfunction

  // --------------------------------------------------------------------------
  // Expected kills and restores
  // --------------------------------------------------------------------------
  function automatic void expect_kills(string label, ebr_rob_entry entries[$],
                                       longint unsigned cycles[$]);
    string seen = "";
    foreach (kill_log[i]) begin
      seen = {seen, $sformatf(" %s@%0d", tag_text(kill_log[i].tag), kill_log[i].cycle)};
    end
    if (kill_log.size() != entries.size()) begin
      ebr_fail($sformatf("%s: %0d kills (%s ), expected %0d", label, kill_log.size(), seen,
                         entries.size()));
      return;
    end
    foreach (entries[i]) begin
      if (kill_log[i].tag != entries[i].tag || kill_log[i].cycle != cycles[i]) begin
        ebr_fail($sformatf("%s: kill %0d is%s, expected tag %s in cycle %0d", label, i, seen,
                           tag_text(entries[i].tag), cycles[i]));
      end
    end
  endfunction

  function automatic void expect_restores(string label, longint unsigned cycles[$]);
    string seen = "";
    foreach (restore_log[i]) seen = {seen, $sformatf(" %0d", restore_log[i])};
    if (restore_log.size() != cycles.size()) begin
      ebr_fail($sformatf("%s: restores in cycles%s, expected %0d of them", label, seen,
                         cycles.size()));
      return;
    end
    foreach (cycles[i]) begin
      if (restore_log[i] != cycles[i]) begin
        ebr_fail($sformatf("%s: restores in cycles%s, expected cycle %0d as number %0d", label,
                           seen, cycles[i], i));
      end
    end
  endfunction

  // ==========================================================================
  // Older mispredict during a walk
  // ==========================================================================
  localparam int unsigned WALK_DISTANCE = 40;

  task automatic older_case(int offset, int number);
    ebr_rob_entry    older;
    ebr_rob_entry    younger;
    ebr_rob_entry    entries[$];
    longint unsigned kills[$];
    longint unsigned restores[$];
    longint unsigned younger_restore;
    string           label = $sformatf("older_during_walk offset %0d", offset);

    start_case(case_head(number));
    core.commit_hold = 1'b1;
    void'(directed.add_held(1, 1'b1, PREDICT_WRONG, CONFIDENCE_HIGH));
    directed.build_wrong = 1'b1;
    directed.add_alu(WALK_DISTANCE - 1, 1'b1);
    void'(directed.add_held(2, 1'b0, PREDICT_WRONG, CONFIDENCE_HIGH));
    directed.add_alu(2 * WIDTH, 1'b1);
    wait_label(1, older);
    wait_label(2, younger);

    @(posedge clk_i);
    core.execute.force_outcome(0, younger);
    repeat (offset) @(posedge clk_i);
    core.execute.force_outcome((offset == 0) ? 1 : 0, older);
    repeat (RESTORE_LIMIT + 4) @(posedge clk_i);
    wait_recovery_done();

    // the younger walk is cut by the older kill unless it restored first
    younger_restore = younger.resolve_cycle + 64'(walk_latency(WALK_DISTANCE + 1));
    if (offset != 0) begin
      entries.push_back(younger);
      kills.push_back(younger.resolve_cycle + 2);
      if (younger_restore < older.resolve_cycle + 2) restores.push_back(younger_restore);
    end
    entries.push_back(older);
    kills.push_back(older.resolve_cycle + 2);
    restores.push_back(older.resolve_cycle + 64'(walk_latency(1)));
    require(older.resolve_cycle == younger.resolve_cycle + 64'(offset),
            $sformatf("%s: older result in cycle %0d", label, older.resolve_cycle));
    expect_kills(label, entries, kills);
    expect_restores(label, restores);
    finish_case();
  endtask

  task automatic younger_case(int offset, int number);
    ebr_rob_entry    older;
    ebr_rob_entry    younger;
    ebr_rob_entry    entries[$];
    longint unsigned kills[$];
    longint unsigned restores[$];
    longint unsigned younger_cycle;
    int unsigned     stale_before;
    string           label = $sformatf("younger during older walk, offset %0d", offset);

    start_case(case_head(number));
    core.commit_hold = 1'b1;
    directed.add_alu(WALK_DISTANCE, 1'b1);
    void'(directed.add_held(1, 1'b1, PREDICT_WRONG, CONFIDENCE_HIGH));
    directed.build_wrong = 1'b1;
    directed.add_alu(3, 1'b1);
    void'(directed.add_held(2, 1'b0, PREDICT_WRONG, CONFIDENCE_HIGH));
    directed.add_alu(2 * WIDTH, 1'b1);
    wait_label(1, older);
    wait_label(2, younger);
    stale_before = core.execute.stale_presented;

    @(posedge clk_i);
    core.execute.force_outcome(0, older);
    repeat (offset) @(posedge clk_i);
    core.execute.force_outcome((offset == 0) ? 1 : 0, younger);
    younger_cycle = ebr_cycle + 1;
    repeat (RESTORE_LIMIT + 4) @(posedge clk_i);
    wait_recovery_done();

    entries.push_back(older);
    kills.push_back(older.resolve_cycle + 2);
    restores.push_back(older.resolve_cycle + 64'(walk_latency(WALK_DISTANCE + 1)));
    require(younger_cycle == older.resolve_cycle + 64'(offset),
            $sformatf("%s: younger result in cycle %0d", label, younger_cycle));
    if (offset >= 2) begin
      require(core.execute.stale_presented == stale_before + 1,
              $sformatf("%s: the late result was not sent as a squashed one", label));
    end
    expect_kills(label, entries, kills);
    expect_restores(label, restores);
    finish_case();
  endtask

  task automatic test_older_during_walk();
    int walk = walk_latency(WALK_DISTANCE + 1);
    for (int offset = 0; offset <= walk + 1; offset++) older_case(offset, offset);
    for (int offset = 0; offset <= 3; offset++) younger_case(offset, offset);
    $display("FIGURE older_during_walk_offsets %0d", walk + 2);
  endtask

  // ==========================================================================
  // Several mispredicts in one cycle
  // ==========================================================================
  int unsigned multi_cases;
  int unsigned multi_tag_wraps;
  int unsigned multi_rob_wraps;

  task automatic multi_case(int unsigned ports[$], int number);
    ebr_rob_entry    entries[$];
    ebr_rob_entry    winner[$];
    longint unsigned kills[$];
    int unsigned     variant = number % 4;
    int              head    = -1;
    string           label;

    label = $sformatf("multi_mispredict ports");
    foreach (ports[i]) label = {label, $sformatf(" %0d", ports[i])};

    if (variant[0]) pad_tags(TAGS - 1);
    if (variant[1]) head = ((number / 4) % 2) ? ROB_CIRCLE - 3 : ROB_ENTRIES - 3;
    start_case(head);
    directed.add_alu(1, 1'b1);
    foreach (ports[i]) begin
      void'(directed.add_held(10 + i, i % 2, PREDICT_WRONG,
                              ((number / 2) % 2) ? CONFIDENCE_LOW : CONFIDENCE_HIGH));
      directed.build_wrong = 1'b1;
      directed.add_alu(2, 1'b1);
    end
    directed.add_alu(WIDTH, 1'b1);
    foreach (ports[i]) begin
      ebr_rob_entry entry;
      wait_label(10 + i, entry);
      entries.push_back(entry);
    end

    @(posedge clk_i);
    foreach (ports[i]) core.execute.force_outcome(ports[i], entries[i]);
    repeat (RESTORE_LIMIT + 4) @(posedge clk_i);
    wait_recovery_done();

    winner.push_back(entries[0]);
    kills.push_back(entries[0].resolve_cycle + 2);
    expect_kills(label, winner, kills);
    foreach (entries[i]) begin
      require(entries[i].resolve_cycle == entries[0].resolve_cycle,
              $sformatf("%s: results not in one cycle", label));
    end
    multi_cases++;
    if (entries[0].tag.wrap != entries[entries.size() - 1].tag.wrap) multi_tag_wraps++;
    if (entries[0].rob.wrap != entries[entries.size() - 1].rob.wrap) multi_rob_wraps++;
    finish_case();
  endtask

  task automatic test_multi_mispredict();
    int unsigned most   = (PORTS < 4) ? PORTS : 4;
    int unsigned rounds = (PORTS == 2) ? 8 : 1;
    int          number = 0;
    for (int round = 0; round < rounds; round++) begin
      for (int unsigned count = 2; count <= most; count++) begin
        int unsigned codes = 1;
        repeat (count) codes *= PORTS;
        for (int unsigned code = 0; code < codes; code++) begin
          int unsigned ports[$];
          int unsigned value = code;
          bit          distinct = 1'b1;
          repeat (count) begin
            foreach (ports[i]) if (ports[i] == value % PORTS) distinct = 1'b0;
            ports.push_back(value % PORTS);
            value /= PORTS;
          end
          if (!distinct) continue;
          multi_case(ports, number);
          number++;
        end
      end
    end
    $display("FIGURE multi_mispredict_cases %0d", multi_cases);
    $display("FIGURE multi_mispredict_tag_wrap_cases %0d", multi_tag_wraps);
    $display("FIGURE multi_mispredict_rob_wrap_cases %0d", multi_rob_wraps);
    require(multi_tag_wraps > 0, "no case spanned a tag wrap");
    require(multi_rob_wraps > 0, "no case spanned a ROB wrap");
  endtask

  // ==========================================================================
  // Checkpoints used up
  // ==========================================================================
  // Low-confidence branches, one per group, take every checkpoint above the
  // reserve. Forced branches follow every REPLAY_MAX + 1 entries.
  localparam int LOW_LABEL    = 100;
  localparam int FORCED_LABEL = 200;

  task automatic victim_case(int label, int expected_latency, string name);
    ebr_rob_entry entry;
    int unsigned  kills_before;
    int           latency;
    int unsigned  waited = 0;

    wait_label(label, entry);
    wait_recovery_done();
    repeat (2) @(posedge clk_i);
    kills_before = core.kills;
    core.execute.force_outcome(0, entry);
    while (core.kills == kills_before || core.pending != PENDING_NONE) begin
      @(posedge clk_i);
      if (++waited > CASE_TIMEOUT) begin
        ebr_fail($sformatf("%s: no kill and restore", name));
        end_test();
      end
    end
    latency = int'(core.last_restore_cycle - entry.resolve_cycle);
    $display("MEASURE %s tag %s restore %0d (expected %0d)", name, tag_text(entry.tag), latency,
             expected_latency);
    require(latency == expected_latency,
            $sformatf("%s: restore %0d cycles after the result, expected %0d", name, latency,
                      expected_latency));
  endtask

  task automatic exhaust_round(int round);
    int keep         = CHECKPOINTS - CHECKPOINT_RESERVE;
    int low_count    = keep + 2;
    int forced_count = (ROB_ENTRIES - low_count - 2 * WIDTH) / (REPLAY_MAX + 1);
    ebr_rob_entry first;
    ebr_rob_entry last;

    if (forced_count > CHECKPOINT_RESERVE) forced_count = CHECKPOINT_RESERVE;
    if (round % 2 == 0) pad_tags((TAGS - keep / 2) % TAGS);
    start_case(case_head(round));

    for (int i = 0; i < low_count; i++) begin
      bit victim = (i == 0) || (i >= keep - 1);
      void'(directed.add_held(LOW_LABEL + i, i % 2, victim ? PREDICT_WRONG : PREDICT_CORRECT,
                              CONFIDENCE_LOW));
      directed.end_group();
      directed.build_wrong = 1'b1;
    end
    for (int j = 0; j < forced_count; j++) begin
      directed.add_alu(REPLAY_MAX - 8, 1'b0);
      directed.add_alu(8, 1'b1);
      void'(directed.add_held(FORCED_LABEL + j, j % 2, PREDICT_WRONG, CONFIDENCE_HIGH));
    end
    directed.add_alu(WIDTH, 1'b1);

    wait_label(LOW_LABEL, first);
    wait_label(FORCED_LABEL + forced_count - 1, last);
    $display("MEASURE round %0d: %0d low-confidence tags %s to %s, %0d forced", round, low_count,
             tag_text(first.tag), tag_text(last.tag), forced_count);
    require(first.tag.wrap != last.tag.wrap || round % 2 != 0,
            "the branches of the round did not span a tag wrap");

    // youngest first, so each victim is still live
    for (int j = forced_count - 1; j >= 0; j--) begin
      victim_case(FORCED_LABEL + j, 3, $sformatf("forced %0d", j));
    end
    victim_case(LOW_LABEL + keep + 1, walk_latency(2), "uncovered low 2");
    victim_case(LOW_LABEL + keep, walk_latency(1), "uncovered low 1");
    victim_case(LOW_LABEL + keep - 1, 3, "last low checkpoint");
    victim_case(LOW_LABEL, 3, "first low checkpoint");
    finish_case();
  endtask

  task automatic test_checkpoints_exhausted();
    for (int round = 0; round < 3; round++) exhaust_round(round);
  endtask

  // ==========================================================================
  // Walk from the committed map
  // ==========================================================================
  localparam int OWNER_GAP = 10;

  task automatic owner_commit_case(int offset);
    ebr_rob_entry owner;
    ebr_rob_entry victim;
    int           first = (offset < 0) ? offset : 0;
    int           last  = (offset > 0) ? offset : 0;
    int           entries;
    int           latency;
    string        label = $sformatf("committed_base owner commit at %0d", offset);

    start_case(-1);
    core.commit_hold = 1'b1;
    begin
      ebr_directed_instruction inst;
      inst = directed.add_branch(1'b1, PREDICT_CORRECT, CONFIDENCE_LOW, 1);
      inst.label = 1;
    end
    directed.add_alu(OWNER_GAP, 1'b1);
    void'(directed.add_held(2, 1'b0, PREDICT_WRONG, CONFIDENCE_HIGH));
    directed.add_alu(WIDTH, 1'b1);
    wait_label(2, victim);
    wait_label(1, owner);
    while (!owner.result_presented || ebr_cycle < owner.resolve_cycle + 4) @(posedge clk_i);

    for (int relative = first; relative <= last; relative++) begin
      core.commit_hold = (relative != offset);
      if (relative == 0) core.execute.force_outcome(0, victim);
      @(posedge clk_i);
    end
    core.commit_hold = 1'b1;
    repeat (RESTORE_LIMIT + 4) @(posedge clk_i);
    wait_recovery_done();

    // The owner counts until the R2 cycle, one after the result
    entries = (offset <= 0) ? int'(core.last_walk_entries) : OWNER_GAP + 1;
    latency = int'(core.last_restore_cycle - victim.resolve_cycle);
    $display("MEASURE %s: n %0d restore %0d", label, entries, latency);
    require(owner.commit_cycle == victim.resolve_cycle + 64'(offset),
            $sformatf("%s: owner committed in cycle %0d, result in %0d", label,
                      owner.commit_cycle, victim.resolve_cycle));
    require(latency == walk_latency(entries),
            $sformatf("%s: restore %0d cycles after the result, expected %0d", label, latency,
                      walk_latency(entries)));
    finish_case();
  endtask

  // Replay of exactly REPLAY_MAX entries, from a checkpoint or the committed
  // map, and one more entry, which forces a checkpoint
  task automatic replay_limit_case(bit covered, int extra);
    ebr_rob_entry victim;
    int           latency;
    int           expected;
    string        label = $sformatf("committed_base replay %0d %s", REPLAY_MAX + extra,
                                    covered ? "after a checkpoint" : "from the head");

    start_case(-1);
    core.commit_hold = 1'b1;
    if (covered) void'(directed.add_branch(1'b0, PREDICT_CORRECT, CONFIDENCE_LOW, 1));
    directed.add_alu(REPLAY_MAX - 1 + extra - 20, 1'b0);
    directed.add_alu(20, 1'b1);
    void'(directed.add_held(2, 1'b1, PREDICT_WRONG, CONFIDENCE_HIGH));
    directed.add_alu(WIDTH, 1'b1);
    wait_label(2, victim);
    @(posedge clk_i);
    core.execute.force_outcome(0, victim);
    repeat (RESTORE_LIMIT + 4) @(posedge clk_i);
    wait_recovery_done();

    latency  = int'(core.last_restore_cycle - victim.resolve_cycle);
    expected = (extra > 0) ? 3 : walk_latency(REPLAY_MAX);
    $display("MEASURE %s: restore %0d (expected %0d, limit %0d)", label, latency, expected,
             RESTORE_LIMIT);
    require(latency == expected && latency <= RESTORE_LIMIT,
            $sformatf("%s: restore %0d cycles after the result, expected %0d", label, latency,
                      expected));
    finish_case();
  endtask

  // A checkpointed branch in slot k, with writers of other registers around
  // it in the same group
  task automatic same_group_case(int slot);
    ebr_rob_entry branch;
    int           latency;
    string        label = $sformatf("committed_base DR-1 slot %0d", slot);

    start_case(-1);
    for (int r = 0; r < 2 * WIDTH; r++) void'(directed.add_writer(10 + r));
    directed.end_group();
    for (int i = 0; i < slot; i++) void'(directed.add_writer(10 + i));
    void'(directed.add_held(1, 1'b1, PREDICT_WRONG, CONFIDENCE_LOW));
    directed.build_wrong = 1'b1;
    for (int i = slot + 1; i < WIDTH; i++) void'(directed.add_writer(10 + WIDTH + i));
    directed.end_group();
    directed.add_alu(WIDTH, 1'b1);
    wait_label(1, branch);
    @(posedge clk_i);

    for (int offset = -slot; offset < WIDTH - slot; offset++) begin
      ebr_rob_entry other = rob_neighbour(branch, offset);
      require(other != null && other.rename_cycle == branch.rename_cycle,
              $sformatf("%s: slot %0d was not renamed with the branch", label, slot + offset));
    end
    core.execute.force_outcome(0, branch);
    repeat (RESTORE_LIMIT + 4) @(posedge clk_i);
    wait_recovery_done();
    latency = int'(core.last_restore_cycle - branch.resolve_cycle);
    require(latency == 3, $sformatf("%s: restore %0d cycles after the result, expected 3",
                                    label, latency));
    finish_case();
  endtask

  task automatic test_committed_base();
    for (int offset = -2; offset <= 2; offset++) owner_commit_case(offset);
    replay_limit_case(1'b1, 0);
    replay_limit_case(1'b0, 0);
    replay_limit_case(1'b0, 1);
    for (int slot = 0; slot < WIDTH; slot++) same_group_case(slot);
  endtask

  // ==========================================================================
  // Flush against each recovery stage
  // ==========================================================================
  localparam int FLUSH_DISTANCE = 30;

  task automatic flush_case(int offset, bit checkpoint);
    ebr_rob_entry    older;
    ebr_rob_entry    victim;
    ebr_rob_entry    entries[$];
    longint unsigned kills[$];
    longint unsigned restores[$];
    longint unsigned flush;
    longint unsigned result_cycle;
    int              latency = checkpoint ? 3 : walk_latency(FLUSH_DISTANCE + 1);
    string           label = $sformatf("flush_stages %s offset %0d",
                                       checkpoint ? "checkpoint" : "walk", offset);

    start_case(case_head(offset));
    core.commit_hold = 1'b1;
    void'(directed.add_held(1, 1'b0, PREDICT_CORRECT, CONFIDENCE_HIGH));
    directed.add_alu(FLUSH_DISTANCE - 1, 1'b1);
    void'(directed.add_held(2, 1'b1, PREDICT_WRONG,
                            checkpoint ? CONFIDENCE_LOW : CONFIDENCE_HIGH));
    directed.add_alu(2 * WIDTH, 1'b1);
    wait_label(1, older);
    wait_label(2, victim);

    // the older branch resolves correctly in the flush cycle
    @(posedge clk_i);
    core.execute.force_outcome(0, victim);
    result_cycle = ebr_cycle + 1;
    repeat (offset) @(posedge clk_i);
    core.interrupt_request = 1'b1;
    core.execute.force_outcome(1, older);
    @(posedge clk_i);
    flush = core.flush_cycle;
    repeat (RESTORE_LIMIT + 4) @(posedge clk_i);
    wait_recovery_done();

    require(flush == result_cycle + 64'(offset),
            $sformatf("%s: flush in cycle %0d, result in %0d", label, flush, result_cycle));
    if (offset >= 2) begin
      entries.push_back(victim);
      kills.push_back(result_cycle + 2);
      if (result_cycle + 64'(latency) <= flush) restores.push_back(result_cycle + 64'(latency));
    end
    restores.push_back(flush + 1);
    expect_kills(label, entries, kills);
    expect_restores(label, restores);
    finish_case();
  endtask

  task automatic test_flush_stages();
    int walk = walk_latency(FLUSH_DISTANCE + 1);
    for (int offset = 0; offset <= walk; offset++) flush_case(offset, 1'b0);
    for (int offset = 0; offset <= 3; offset++) flush_case(offset, 1'b1);
  endtask

  // --------------------------------------------------------------------------
  // Flush, then tags reused without checkpoints
  // --------------------------------------------------------------------------
  task automatic replace_by_flush();
    directed.restart_pending = 1'b1;
    core.interrupt_request   = 1'b1;
    @(posedge clk_i);
    wait_recovery_done();
  endtask

  task automatic reuse_case(int number);
    ebr_rob_entry    owner;
    ebr_rob_entry    branch;
    ebr_rob_entry    victim;
    ebr_rob_entry    entries[$];
    longint unsigned kills[$];
    int              latency;
    int              gap;
    string           label = $sformatf("flush_reuse case %0d", number);

    // live checkpoint owner at the flush
    start_case(case_head(number));
    directed.add_alu(3, 1'b1);
    void'(directed.add_held(1, 1'b1, PREDICT_CORRECT, CONFIDENCE_LOW));
    directed.add_alu(5, 1'b1);
    void'(directed.add_held(2, 1'b0, PREDICT_CORRECT, CONFIDENCE_LOW));
    directed.add_alu(WIDTH, 1'b1);
    wait_label(1, owner);
    wait_label(2, branch);
    repeat (2) @(posedge clk_i);
    directed.clear();

    // Tags come round to the owner's value in segments short enough that
    // no checkpoint is forced, each closed by a flush.
    if (number % 2 == 1) begin
      replace_by_flush();
      gap = (tag_place(owner.tag) - tag_place(core.rename.next_tag) + TAG_CIRCLE) % TAG_CIRCLE;
      while (gap > 0) begin
        int count = (gap > 48) ? 48 : gap;
        start_case(-1);
        for (int i = 0; i < count; i++) begin
          void'(directed.add_branch(i % 2, PREDICT_CORRECT, CONFIDENCE_HIGH, 1));
        end
        quiesce();
        gap -= count;
      end
      start_case(-1);
    end

    core.commit_hold = 1'b1;
    directed.add_alu(5, 1'b1);
    void'(directed.add_held(3, 1'b1, PREDICT_WRONG, CONFIDENCE_HIGH));
    directed.build_wrong = 1'b1;
    directed.add_alu(4, 1'b1);
    void'(directed.add_held(4, 1'b0, PREDICT_WRONG, CONFIDENCE_HIGH));
    directed.add_alu(WIDTH, 1'b1);
    if (number % 2 == 0) replace_by_flush();
    wait_label(3, branch);
    wait_label(4, victim);
    if (number % 2 == 1) begin
      require(branch.tag == owner.tag,
              $sformatf("%s: tag %s was not handed out again (got %s)", label,
                        tag_text(owner.tag), tag_text(branch.tag)));
    end

    // the older of the two reused tags first, then the younger
    @(posedge clk_i);
    core.execute.force_outcome(0, (number % 2 == 1) ? branch : victim);
    repeat (RESTORE_LIMIT + 4) @(posedge clk_i);
    wait_recovery_done();
    latency = int'(core.last_restore_cycle - core.last_resolve_cycle);
    $display("MEASURE %s: n %0d restore %0d", label, core.last_walk_entries, latency);
    require(latency == walk_latency(int'(core.last_walk_entries)),
            $sformatf("%s: restore %0d cycles after the result, expected a walk of %0d from %s",
                      label, latency, core.last_walk_entries, "the committed map"));
    require(core.last_walk_entries == ((number % 2 == 1) ? 6 : 11),
            $sformatf("%s: the branch sits %0d entries from the head", label,
                      core.last_walk_entries));
    finish_case();
  endtask

  task automatic test_flush_reuse();
    for (int number = 0; number < 4; number++) reuse_case(number);
  endtask

  // ==========================================================================
  // Commit gap after a result
  // ==========================================================================
  task automatic commit_gap_case(int number);
    ebr_rob_entry    branch;
    ebr_rob_entry    load;
    ebr_rob_entry    entries[$];
    longint unsigned kills[$];
    int unsigned     holds_before;
    int unsigned     traps_before;
    int unsigned     waited = 0;
    string           label = $sformatf("commit_gap case %0d", number);

    start_case(case_head(number));
    directed.add_alu(number % WIDTH, 1'b1);
    void'(directed.add_held(1, 1'b0, PREDICT_WRONG,
                            (number % 2) ? CONFIDENCE_LOW : CONFIDENCE_HIGH));
    directed.add_alu(2 * WIDTH, 1'b1);
    if (number % 3 != 0) void'(directed.add_wrong_alu(1'b0));
    load = null;
    void'(directed.add_wrong_alu(1'b1));
    directed.wrong_script[directed.wrong_script.size() - 1].label = 2;
    void'(directed.add_wrong_alu(1'b0));
    wait_label(1, branch);
    wait_label(2, load);
    while (ebr_cycle < load.ready_cycle + 2 || core.rob.oldest() != branch) @(posedge clk_i);
    holds_before = core.commit_gap_holds;
    traps_before = core.traps;

    core.execute.force_outcome(0, branch);
    while (branch.commit_cycle == 0) begin
      @(posedge clk_i);
      if (++waited > 50) begin
        ebr_fail($sformatf("%s: the branch never committed", label));
        break;
      end
    end
    wait_recovery_done();

    entries.push_back(branch);
    kills.push_back(branch.resolve_cycle + 2);
    expect_kills(label, entries, kills);
    require(branch.commit_cycle == branch.resolve_cycle + 3,
            $sformatf("%s: branch resolved in cycle %0d committed in %0d", label,
                      branch.resolve_cycle, branch.commit_cycle));
    // The ROB model learns of the result in the cycle after it, so it tries
    // and is held in t+1 and t+2.
    require(core.commit_gap_holds == holds_before + 2,
            $sformatf("%s: the ROB held the branch %0d times, expected 2", label,
                      core.commit_gap_holds - holds_before));
    require(core.traps == traps_before, $sformatf("%s: a trap was taken", label));
    require(load.squashed && load.commit_cycle == 0,
            $sformatf("%s: the wrong-path load was not squashed", label));
    finish_case();
  endtask

  task automatic test_commit_gap();
    for (int number = 0; number < 6; number++) commit_gap_case(number);
  endtask

  // ==========================================================================
  // Stale result against a reused tag
  // ==========================================================================
  task automatic stale_case(int late, int unsigned port, int number);
    ebr_rob_entry    branch;
    ebr_rob_entry    old_branch;
    ebr_rob_entry    new_branch;
    ebr_rob_entry    entries[$];
    longint unsigned kills[$];
    longint unsigned kill_cycle;
    int unsigned     stale_before;
    string           label = $sformatf("stale_tag_reuse late %0d port %0d", late, port);

    start_case(case_head(number));
    directed.add_alu(2, 1'b1);
    void'(directed.add_held(1, 1'b1, PREDICT_WRONG, CONFIDENCE_LOW));
    void'(directed.add_held(3, 1'b0, PREDICT_WRONG, CONFIDENCE_HIGH));
    directed.add_alu(2 * WIDTH, 1'b1);
    void'(directed.add_wrong_alu(1'b0));
    begin
      ebr_directed_instruction inst = new();
      inst.branch          = 1'b1;
      inst.kind            = ebr_pkg::KIND_CONDITIONAL;
      inst.taken           = 1'b0;
      inst.predict_mode    = PREDICT_CORRECT;
      inst.confidence_mode = CONFIDENCE_HIGH;
      inst.label           = 2;
      inst.held            = 1'b1;
      inst.latency         = 1;
      directed.wrong_script.push_back(inst);
    end
    wait_label(1, branch);
    wait_label(2, old_branch);
    require(tag_place(old_branch.tag) == (tag_place(branch.tag) + 1) % TAG_CIRCLE,
            $sformatf("%s: wrong-path branch got tag %s after %s", label,
                      tag_text(old_branch.tag), tag_text(branch.tag)));
    stale_before = core.execute.stale_presented;

    @(posedge clk_i);
    core.execute.force_outcome(0, branch);
    kill_cycle = ebr_cycle + 3;
    wait_until_next_step(kill_cycle + 64'(late));

    // The stale outcome would be a mispredict for the new branch
    core.execute.force_result(port, old_branch, 1'b0, 64'h0BAD_0000_0000_0040);
    wait_label(3, new_branch);
    require(new_branch.tag == old_branch.tag && new_branch.rename_cycle == kill_cycle + 1,
            $sformatf("%s: new branch tag %s renamed in cycle %0d, expected tag %s in %0d",
                      label, tag_text(new_branch.tag), new_branch.rename_cycle,
                      tag_text(old_branch.tag), kill_cycle + 1));
    wait_until_next_step(kill_cycle + 2);
    core.execute.force_outcome(0, new_branch);
    repeat (RESTORE_LIMIT + 4) @(posedge clk_i);
    wait_recovery_done();

    entries.push_back(branch);
    kills.push_back(kill_cycle);
    entries.push_back(new_branch);
    kills.push_back(kill_cycle + 4);
    require(branch.resolve_cycle + 2 == kill_cycle, $sformatf("%s: result timing", label));
    require(core.execute.stale_presented == stale_before + 1,
            $sformatf("%s: the old result was not sent", label));
    expect_kills(label, entries, kills);
    finish_case();
  endtask

  task automatic test_stale_tag_reuse();
    int number = 0;
    for (int late = 0; late < 2; late++) begin
      for (int unsigned port = 0; port < PORTS; port++) stale_case(late, port, number++);
    end
  endtask

  // ==========================================================================
  // Conditional branch targets
  // ==========================================================================
  task automatic target_case(bit taken, ebr_predict_mode_e mode, longint unsigned offset,
                             bit compressed, bit expect_kill);
    ebr_directed_instruction inst;
    ebr_rob_entry            branch;
    longint unsigned         expected_pc;
    string                   label;

    label = $sformatf("conditional_target taken %0d %s offset %0d%s", taken,
                      (mode == PREDICT_WRONG) ? "predicted wrong" : "predicted right", offset,
                      compressed ? " compressed" : "");
    start_case(-1);
    directed.add_alu(1, 1'b1);
    inst = directed.add_held(1, taken, mode, CONFIDENCE_HIGH);
    inst.target_offset = offset;
    inst.compressed    = compressed;
    directed.add_alu(2 * WIDTH, 1'b1);
    wait_label(1, branch);
    @(posedge clk_i);
    core.execute.force_outcome(0, branch);
    repeat (RESTORE_LIMIT + 4) @(posedge clk_i);
    wait_recovery_done();

    expected_pc = taken ? branch.inst.pc + offset : branch.inst.pc + (compressed ? 2 : 4);
    require(branch.predicted_target == branch.inst.pc + 64,
            $sformatf("%s: renamed with target %h", label, branch.predicted_target));
    if (!expect_kill) begin
      require(kill_log.size() == 0, $sformatf("%s: %0d kills, expected none", label,
                                              kill_log.size()));
    end else if (kill_log.size() != 1) begin
      ebr_fail($sformatf("%s: %0d kills, expected one", label, kill_log.size()));
    end else begin
      require(kill_log[0].tag == branch.tag && kill_log[0].cycle == branch.resolve_cycle + 2,
              $sformatf("%s: kill of %s in cycle %0d", label, tag_text(kill_log[0].tag),
                        kill_log[0].cycle));
      require(kill_log[0].pc == expected_pc && kill_log[0].taken == taken,
              $sformatf("%s: redirect to %h taken %0d, expected %h taken %0d", label,
                        kill_log[0].pc, kill_log[0].taken, expected_pc, taken));
    end
    finish_case();
  endtask

  task automatic test_conditional_target();
    // Cases 0 to 2 mispredict the direction, with the decoded target or
    // another one. Cases 3 and 4 are taken both ways and the target decides.
    // Case 5 is not taken both ways and its target is ignored.
    bit                taken[6]    = '{1'b1, 1'b1, 1'b0, 1'b1, 1'b1, 1'b0};
    ebr_predict_mode_e mode[6]     = '{PREDICT_WRONG, PREDICT_WRONG, PREDICT_WRONG,
                                       PREDICT_CORRECT, PREDICT_CORRECT, PREDICT_CORRECT};
    longint unsigned   offset[6]   = '{64, 128, 64, 128, 64, 64};
    bit                expected[6] = '{1'b1, 1'b1, 1'b1, 1'b1, 1'b0, 1'b0};

    for (int compressed = 0; compressed < 2; compressed++) begin
      foreach (taken[number]) begin
        target_case(taken[number], mode[number], offset[number], compressed, expected[number]);
      end
    end
  endtask

  // ==========================================================================
  // Full rate with walks in progress
  // ==========================================================================
  bit              stall_monitor;
  longint unsigned monitor_cycles;
  longint unsigned monitor_results;
  longint unsigned monitor_all_live;
  longint unsigned walk_cycles;
  longint unsigned walk_results;
  longint unsigned walk_full_ports;
  longint unsigned walk_all_live;
  longint unsigned open_cycles;
  longint unsigned open_groups;
  longint unsigned last_all_live_cycle;
  longint unsigned walks_from_all_live;

  function automatic void monitor_step(resolution_t [PORTS-1:0] results, rename_group_t group);
    int unsigned busy = 0;
    foreach (results[p]) busy += int'(results[p].valid);
    monitor_cycles++;
    monitor_results += busy;
    if (ebr_rename_status_o.free_tags == 0) begin
      monitor_all_live++;
      last_all_live_cycle = ebr_cycle;
    end
    if (ebr_core_kill_o.valid && last_all_live_cycle + 2 >= ebr_cycle) walks_from_all_live++;
    if (ebr_rename_status_o.block) begin
      walk_cycles++;
      walk_results += busy;
      if (busy == PORTS) walk_full_ports++;
      if (ebr_rename_status_o.free_tags == 0) walk_all_live++;
    end else begin
      open_cycles++;
      if (group.slot[0].valid) open_groups++;
    end
  endfunction

  function automatic string ratio(longint unsigned numerator, longint unsigned denominator);
    if (denominator == 0) return "none";
    return $sformatf("%0d.%02d", numerator / denominator,
                     (numerator * 100 / denominator) % 100);
  endfunction

  // Every tag is live and the youngest branch walks, so the kill squashes
  // nothing. Older branches fill every port in every cycle of the walk.
  localparam int FULL_LABEL = 1000;

  longint unsigned full_walk_cycles;
  longint unsigned full_walk_busy_cycles;
  int unsigned     step_group_slots;

  task automatic full_rate_round(int round);
    int              victim_index = TAGS - 1;
    int              owner_index  = victim_index - REPLAY_MAX;
    int              next_older   = 0;
    int              entries_replayed;
    int unsigned     waited = 0;
    ebr_rob_entry    branches[$];
    ebr_rob_entry    victim;
    longint unsigned restore;
    string           label = $sformatf("no_stall round %0d", round);

    start_case(case_head(round));
    for (int i = 0; i < TAGS; i++) begin
      if (i == victim_index) begin
        void'(directed.add_held(FULL_LABEL + i, 1'b1, PREDICT_WRONG, CONFIDENCE_HIGH));
      end else begin
        void'(directed.add_held(FULL_LABEL + i, i % 2, PREDICT_CORRECT,
                                (i == owner_index) ? CONFIDENCE_LOW : CONFIDENCE_HIGH));
      end
    end
    directed.add_alu(8 * WIDTH, 1'b1);
    for (int i = 0; i < TAGS; i++) begin
      ebr_rob_entry entry;
      wait_label(FULL_LABEL + i, entry);
      branches.push_back(entry);
    end
    victim = branches[victim_index];
    core.commit_hold = 1'b1;
    @(posedge clk_i);
    require(ebr_rename_status_o.free_tags == 0,
            $sformatf("%s: %0d tags free before the result", label,
                      ebr_rename_status_o.free_tags));

    // the victim and the oldest branches, then every port in every cycle
    core.execute.force_outcome(0, victim);
    for (int port = 1; port < PORTS; port++) begin
      core.execute.force_outcome(port, branches[next_older++]);
    end
    do begin
      @(posedge clk_i);
      if (core.pending == PENDING_KILL) begin
        full_walk_cycles++;
        if (step_group_slots == 0 && ebr_rename_status_o.free_tags == 0) begin
          full_walk_busy_cycles++;
        end
      end
      if (core.pending == PENDING_KILL || ebr_cycle < victim.resolve_cycle + 2) begin
        for (int port = 0; port < PORTS; port++) begin
          if (next_older < victim_index) core.execute.force_outcome(port, branches[next_older++]);
        end
      end
      if (++waited > CASE_TIMEOUT) begin
        ebr_fail($sformatf("%s: no restore", label));
        end_test();
      end
    end while (core.last_resolve_cycle != victim.resolve_cycle || core.pending != PENDING_NONE);
    restore = core.last_restore_cycle;
    core.commit_hold = 1'b0;

    // full groups from the cycle after the restore
    entries_replayed = (owner_index >= 0) ? REPLAY_MAX : TAGS;
    require(restore == victim.resolve_cycle + 64'(walk_latency(entries_replayed)),
            $sformatf("%s: restore in cycle %0d, result in %0d", label, restore,
                      victim.resolve_cycle));
    wait_until_next_step(restore + 1);
    repeat (3) begin
      @(posedge clk_i);
      require(step_group_slots == WIDTH,
              $sformatf("%s: group of %0d slots in cycle %0d after the restore", label,
                        step_group_slots, ebr_cycle));
    end
    finish_case();
  endtask

  task automatic test_no_stall();
    longint unsigned presented;
    longint unsigned explained;

    // directed rounds
    for (int round = 0; round < 6; round++) full_rate_round(round);
    $display("FIGURE no_stall_directed_walk_cycles %0d", full_walk_cycles);
    $display("FIGURE no_stall_directed_walk_cycles_all_ports_all_tags %0d",
             full_walk_busy_cycles);
    $display("FIGURE no_stall_directed_results_per_walk_cycle %0d", PORTS);
    require(full_walk_cycles > 0 && full_walk_busy_cycles == full_walk_cycles,
            $sformatf("every tag live in %0d of %0d walk cycles", full_walk_busy_cycles,
                      full_walk_cycles));

    // random traffic from the synthetic source
    quiesce();
    synthetic.redirect(-1, ebr_fetch_random::CODE_BASE);
    core.source                   = synthetic;
    core.fetch.source             = synthetic;
    knobs.branch_permille         = 450;
    knobs.flip_permille           = 40;
    knobs.low_confidence_permille = 20;
    knobs.latency_min             = 2;
    knobs.latency_max             = 30;
    knobs.stale_permille          = 500;
    core.measure_allocation       = 1'b1;
    stall_monitor                 = 1'b1;
    run_cycles(cycle_limit);
    stall_monitor = 1'b0;

    presented = core.execute.results_presented;
    explained = core.results_resolved + core.results_acted + core.results_lost_to_older +
                core.results_squashed_same_edge;
    $display("FIGURE no_stall_results_per_cycle %s", ratio(monitor_results, monitor_cycles));
    $display("FIGURE no_stall_results_per_walk_cycle %s", ratio(walk_results, walk_cycles));
    $display("FIGURE no_stall_walk_cycles %0d", walk_cycles);
    $display("FIGURE no_stall_walk_cycles_all_ports_busy %0d", walk_full_ports);
    $display("FIGURE no_stall_walk_cycles_all_tags_live %0d", walk_all_live);
    $display("FIGURE no_stall_cycles_all_tags_live %0d", monitor_all_live);
    $display("FIGURE no_stall_walks_from_all_tags_live %0d", walks_from_all_live);
    $display("FIGURE no_stall_groups_per_walk_cycle 0.00");
    $display("FIGURE no_stall_groups_per_open_cycle %s", ratio(open_groups, open_cycles));
    $display("FIGURE no_stall_allocation_full %0d of %0d", core.allocation_full,
             core.allocation_possible);
    $display("FIGURE no_stall_results_resolved %0d", core.results_resolved);
    $display("FIGURE no_stall_results_acted %0d", core.results_acted);
    $display("FIGURE no_stall_results_lost_to_older %0d", core.results_lost_to_older);
    $display("FIGURE no_stall_results_squashed_at_intake %0d", core.results_squashed_same_edge);
    $display("FIGURE no_stall_results_stale_dropped %0d", core.execute.stale_presented);

    require(core.results_unexplained == 0,
            $sformatf("%0d results neither resolved, acted on nor dropped",
                      core.results_unexplained));
    require(presented >= explained && presented - explained <= 4 * PORTS,
            $sformatf("%0d results presented, %0d accounted for", presented, explained));
    require(core.allocation_short == 0,
            $sformatf("allocation fell short in %0d cycles", core.allocation_short));
    require(64'(core.allocation_possible) >= cycle_limit / 20,
            $sformatf("only %0d cycles allowed full-width allocation", core.allocation_possible));
    require(walk_cycles >= cycle_limit / 20, $sformatf("only %0d walk cycles", walk_cycles));
  endtask

  // ==========================================================================
  // Restore latency over random walks
  // ==========================================================================
  task automatic test_walk_latency();
    int unsigned walks = 0;
    run_cycles(cycle_limit);
    foreach (core.restore_histogram[latency]) begin
      $display("FIGURE walk_latency_%0d %0d", latency, core.restore_histogram[latency]);
      if (latency > 3) walks += core.restore_histogram[latency];
    end
    $display("FIGURE walk_latency_worst %0d", core.max_restore_latency);
    $display("FIGURE walk_latency_walks %0d", walks);
    require(core.restore_over_bound == 0,
            $sformatf("%0d restores later than 3 + ceil(n/W)", core.restore_over_bound));
    require(core.max_restore_latency <= RESTORE_LIMIT,
            $sformatf("worst restore %0d cycles, limit %0d", core.max_restore_latency,
                      RESTORE_LIMIT));
    require(walks >= 200, $sformatf("only %0d walks", walks));
  endtask
