// ============================================================================
// ebr_tb.sv : top-level testbench of the recovery unit
// ============================================================================

module ebr_tb;
  import ebr_config_pkg::*;
  import ebr_pkg::*;
  import ebr_tb_pkg::*;

  localparam int unsigned     HALF_PERIOD     = 5;
  localparam longint unsigned WATCHDOG_CYCLES = 4000;
  localparam int unsigned     CASE_TIMEOUT    = 1000;

  // ==========================================================================
  // Unit and scoreboard
  // ==========================================================================
  logic                           clk_i;
  logic                           rst_ni;
  rename_group_t                  rename_ebr_group_i;
  rename_status_t                 ebr_rename_status_o;
  restore_t                       ebr_rename_restore_o;
  commit_t                        rob_ebr_commit_i;
  resolution_t    [PORTS-1:0]     execute_ebr_result_i;
  kill_t                          ebr_core_kill_o;
  redirect_t                      ebr_fetch_redirect_o;
  event_t         [EVENT_PORTS-1:0] core_ebr_event_i;
  csr_request_t                   csr_ebr_request_i;
  logic                           ebr_csr_ready_o;
  csr_response_t                  ebr_csr_response_o;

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

  ebr_scoreboard u_scoreboard (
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

  // ==========================================================================
  // Clock
  // ==========================================================================
  initial begin
    clk_i = 1'b0;
    forever #HALF_PERIOD clk_i = ~clk_i;
  end

  // ==========================================================================
  // Test state
  // ==========================================================================
  string             test_name;
  string             program_path;
`ifdef EBR_FETCH_ISS
  ebr_fetch_iss      program_source;
`endif
  longint unsigned   seed;
  longint unsigned   cycle_limit;
  ebr_knobs          knobs;
  ebr_random         random;
  ebr_random         reset_random;
  ebr_core           core;
  ebr_fetch_random   synthetic;
  ebr_fetch_directed directed;
  bit                running;
  bit                in_reset;
  bit                test_ended;

  `include "ebr_tb_directed.svh"
  `include "ebr_tb_early.svh"
  `include "ebr_tb_closure.svh"

  // ==========================================================================
  // Cycle step at the falling edge
  // ==========================================================================
  // Outputs are sampled and inputs driven at the falling edge, so the unit
  // samples stable inputs at the rising edge.
  always @(negedge clk_i) begin
    if (running) step();
  end

  function automatic void drive_idle();
    rename_ebr_group_i   = '0;
    rob_ebr_commit_i     = '0;
    execute_ebr_result_i = '0;
    core_ebr_event_i     = '0;
    csr_ebr_request_i    = '0;
  endfunction

  // Inputs go quiet as soon as reset is asserted
  always @(negedge rst_ni) begin
    drive_idle();
  end

  task automatic step();
    rename_group_t                  group;
    commit_t                        commit;
    resolution_t [PORTS-1:0]        results;
    event_t      [EVENT_PORTS-1:0]  event_ports;
    csr_request_t                   csr_request;

    ebr_cycle++;
    if (!rst_ni) begin
      if (!in_reset) begin
        core.reset(1'b1);
        core.last_commit_cycle = ebr_cycle;
        core.resets++;
      end
      in_reset = 1'b1;
    end else begin
      in_reset = 1'b0;
    end

    core.cycle(!rst_ni, ebr_rename_status_o, ebr_rename_restore_o, ebr_core_kill_o,
               ebr_fetch_redirect_o, ebr_csr_ready_o, ebr_csr_response_o, group, commit,
               results, event_ports, csr_request);

    // Group presented with a flush, for a test that asks
    if (flush_group_request && commit.flush) begin
      group               = flush_group(commit.flush_head);
      flush_group_head    = commit.flush_head;
      flush_group_request = 1'b0;
    end

    // Early kills are traced to their event through the reference model
    core.events.follow_model(ebr_cycle, u_scoreboard.model.lookup_stage.valid,
                             u_scoreboard.model.lookup_stage.taken.rob,
                             u_scoreboard.model.lookup_stage.taken.source,
                             u_scoreboard.model.candidate_valid,
                             u_scoreboard.model.candidate.tag,
                             u_scoreboard.model.candidate.event_rob);

    // case log
    if (rst_ni && ebr_core_kill_o.valid) begin
      kill_log.push_back('{cycle: ebr_cycle, tag: ebr_core_kill_o.tag,
                           pc: ebr_fetch_redirect_o.pc, taken: ebr_fetch_redirect_o.taken});
    end
    if (rst_ni && ebr_rename_restore_o.valid) restore_log.push_back(ebr_cycle);
    if (rst_ni && stall_monitor) monitor_step(results, group);
    step_group_slots = 0;
    foreach (group.slot[slot]) step_group_slots += int'(group.slot[slot].valid);

    if (rst_ni) begin
      rename_ebr_group_i   = group;
      rob_ebr_commit_i     = commit;
      execute_ebr_result_i = results;
      core_ebr_event_i     = event_ports;
      csr_ebr_request_i    = csr_request;
    end else begin
      drive_idle();
    end

    // watchdog
    if (rst_ni && core.rob.count > 0 && !core.commit_hold &&
        ebr_cycle > core.last_commit_cycle + WATCHDOG_CYCLES) begin
      ebr_fail($sformatf("no commit for %0d cycles", WATCHDOG_CYCLES));
      end_test();
    end
  endtask

  // ==========================================================================
  // Reset in mid-traffic
  // ==========================================================================
  // Edges of rst_ni avoid both clock edges, and every pulse spans a falling
  // edge, so the models see each reset in a known cycle.
  function automatic int unsigned reset_offset();
    int unsigned offset = reset_random.range(1, 2 * HALF_PERIOD - 2);
    return (offset >= HALF_PERIOD) ? offset + 1 : offset;
  endfunction

  task automatic reset_storm(int unsigned gap_min, int unsigned gap_max);
    forever begin
      repeat (reset_random.range(gap_min, gap_max)) @(posedge clk_i);
      repeat (reset_offset()) #1;
      rst_ni = 1'b0;
      @(negedge clk_i);
      repeat (reset_random.range(1, 4)) @(posedge clk_i);
      repeat (reset_offset()) #1;
      rst_ni = 1'b1;
    end
  endtask

  // ==========================================================================
  // End of test
  // ==========================================================================
  task automatic end_test();
    int unsigned mismatches;
    if (test_ended) return;
    test_ended = 1'b1;
    running    = 1'b0;
    mismatches = u_scoreboard.mismatches();
    core.report();
    if (mismatches != 0) begin
      $error("scoreboard reported %0d mismatches", mismatches);
    end
    if (ebr_failures == 0 && mismatches == 0) begin
      $display("TEST %s PASSED", test_name);
    end else begin
      $display("  testbench failures %0d, scoreboard mismatches %0d", ebr_failures, mismatches);
      $display("TEST %s FAILED", test_name);
      $fatal(1, "test %s failed", test_name);
    end
    $finish;
  endtask

  function automatic string pad(string text, int unsigned width);
    string result = text;
    while (result.len() < width) result = {result, " "};
    return result;
  endfunction

  function automatic void require(bit condition, string message);
    if (!condition) ebr_fail(message);
  endfunction

  task automatic run_cycles(longint unsigned count);
    for (longint unsigned i = 0; i < count; i++) @(posedge clk_i);
  endtask

  // ==========================================================================
  // Directed recovery measurements
  // ==========================================================================
  task automatic quiesce();
    int unsigned waited = 0;
    while (core.settling || core.rob.count != 0 || core.fetch.queue.size() != 0 ||
           core.pending != PENDING_NONE) begin
      @(posedge clk_i);
      if (++waited > CASE_TIMEOUT) begin
        ebr_fail("directed case: the core did not drain");
        end_test();
      end
    end
  endtask

  task automatic measure_case(string label, int unsigned alu_before, bit covered,
                              int unsigned alu_between, bit low_confidence,
                              int unsigned exact_restore, int unsigned walk_entries);
    int unsigned     kills_before;
    int unsigned     waited;
    int unsigned     redirect_latency;
    int unsigned     restore_latency;
    int unsigned     bound;
    int unsigned     latency;
    string           padded;
    string           relation;

    // flush to a known start: empty ROB, no checkpoint, replay count zero
    quiesce();
    core.interrupt_request = 1'b1;
    @(posedge clk_i);
    quiesce();

    core.commit_hold = 1'b1;
    directed.clear();
    directed.add_alu(alu_before, exact_restore == 0);
    if (covered) begin
      void'(directed.add_branch(1'b0, PREDICT_CORRECT, CONFIDENCE_LOW, 1));
      directed.add_alu(alu_between, 1'b1);
    end
    latency = 12 + (alu_before + alu_between) / WIDTH;
    void'(directed.add_branch(1'b1, PREDICT_WRONG,
                              low_confidence ? CONFIDENCE_LOW : CONFIDENCE_HIGH, latency));
    directed.add_alu(4, 1'b0);

    kills_before = core.kills;
    waited       = 0;
    while (core.kills == kills_before || core.pending != PENDING_NONE) begin
      @(posedge clk_i);
      if (++waited > CASE_TIMEOUT) begin
        ebr_fail($sformatf("directed case %s: no kill and restore", label));
        end_test();
      end
    end

    redirect_latency = int'(core.last_kill_cycle - core.last_resolve_cycle);
    restore_latency  = int'(core.last_restore_cycle - core.last_resolve_cycle);
    bound            = (exact_restore != 0) ? exact_restore :
                       3 + (walk_entries + WIDTH - 1) / WIDTH;
    padded   = pad(label, 10);
    relation = (exact_restore != 0) ? "exactly" : "at most";
    $display("MEASURE %s n %3d  redirect %0d (2)  restore %2d (%s %0d, limit %0d)", padded,
             walk_entries, redirect_latency, restore_latency, relation, bound, RESTORE_LIMIT);

    require(redirect_latency == 2,
            $sformatf("%s: resolution to redirect %0d cycles", label, redirect_latency));
    if (exact_restore != 0) begin
      require(restore_latency == exact_restore,
              $sformatf("%s: resolution to restore %0d cycles, expected %0d", label,
                        restore_latency, exact_restore));
    end else begin
      require(restore_latency <= bound && restore_latency <= RESTORE_LIMIT,
              $sformatf("%s: resolution to restore %0d cycles over %0d walking %0d entries",
                        label, restore_latency, bound, walk_entries));
      if (!covered) begin
        require(core.last_walk_entries == walk_entries,
                $sformatf("%s: branch sits %0d entries from the head, expected %0d", label,
                          core.last_walk_entries, walk_entries));
      end
    end

    core.commit_hold = 1'b0;
    quiesce();
  endtask

  task automatic run_measurements();
    int unsigned walks[$];

    knobs.flip_permille           = 0;
    knobs.low_confidence_permille = 0;
    knobs.rename_stall_permille   = 0;
    knobs.group_cut_permille      = 0;
    knobs.commit_stall_permille   = 0;
    knobs.port_idle_permille      = 0;
    knobs.stale_permille          = 0;
    knobs.random_head_permille    = 300;

    // branch with its own checkpoint
    measure_case("checkpoint", 0, 1'b0, 0, 1'b1, 3, 0);
    measure_case("checkpoint", 1, 1'b0, 0, 1'b1, 3, 0);
    measure_case("checkpoint", WIDTH - 1, 1'b0, 0, 1'b1, 3, 0);
    measure_case("checkpoint", WIDTH + 3, 1'b0, 0, 1'b1, 3, 0);

    // forced checkpoint past the replay limit
    measure_case("forced", REPLAY_MAX, 1'b0, 0, 1'b0, 3, 0);
    measure_case("forced", REPLAY_MAX + 20, 1'b0, 0, 1'b0, 3, 0);

    // walk from the committed map
    walks = '{1, 2, WIDTH - 1, WIDTH, WIDTH + 1, 2 * WIDTH + 3, 33, REPLAY_MAX - 1, REPLAY_MAX};
    foreach (walks[i]) measure_case("walk", walks[i] - 1, 1'b0, 0, 1'b0, 0, walks[i]);

    // walk from an older checkpoint
    walks = '{1, 4, WIDTH + 1, 40, REPLAY_MAX};
    foreach (walks[i]) measure_case("covered", 5, 1'b1, walks[i] - 1, 1'b0, 0, walks[i]);
  endtask

  // ==========================================================================
  // Test selection
  // ==========================================================================
  function automatic bit directed_test(string name);
    case (name)
      "measure_recovery", "older_during_walk", "multi_mispredict", "checkpoints_exhausted",
      "committed_base", "flush_stages", "flush_reuse", "commit_gap", "stale_tag_reuse",
      "conditional_target", "early_meeting", "early_undo", "early_targets", "ras_underflow",
      "records_full", "nested_mispredict", "event_classes", "null_trap",
      "reset_cases", "oldest_view", "early_leaf", "early_flush": return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic void random_events();
    knobs.event_wrong_permille   = 60;
    knobs.event_correct_permille = 8;
    knobs.event_trap_permille    = 1;
    knobs.ras_events             = 1'b1;
  endfunction

  function automatic void configure(string name);
    case (name)
      "random": begin
        knobs.branch_permille        = 300;
        random_events();
      end
      "random_reset": begin
        knobs.branch_permille        = 300;
        knobs.first_cycle_access     = 1'b1;
        knobs.csr_permille           = 100;
        random_events();
      end
      "csr_traffic": begin
        knobs.branch_permille        = 300;
        knobs.csr_permille           = 800;
        random_events();
      end
      "stale_results": begin
        knobs.flip_permille  = 120;
        knobs.latency_max    = 24;
        knobs.stale_permille = 1000;
        knobs.stale_first    = 1'b1;
      end
      "flush_storm": begin
        random_events();
        knobs.interrupt_permille   = 25;
        knobs.exception_permille   = 8;
        knobs.random_head_permille = 300;
      end
      "full_width": begin
        knobs.branch_permille       = 300;
        knobs.flip_permille         = 15;
        knobs.rename_stall_permille = 0;
        knobs.group_cut_permille    = 0;
        knobs.commit_stall_permille = 0;
        knobs.port_idle_permille    = 0;
        knobs.latency_min           = 1;
        knobs.latency_max           = 4;
        knobs.stale_permille        = 0;
      end

      "walk_latency": begin
        knobs.branch_permille         = 300;
        knobs.flip_permille           = 80;
        knobs.low_confidence_permille = 0;
        knobs.latency_max             = 30;
      end
      "measure_recovery", "program": begin
      end
      "pointer_early": begin
        knobs.flip_permille           = 0;
        knobs.low_confidence_permille = 0;
        knobs.backward_taken          = 1'b1;
        knobs.tlb_event_permille      = 40;
      end
      "early_meeting", "early_undo", "early_targets", "records_full", "nested_mispredict",
      "event_classes", "null_trap", "oldest_view", "early_leaf", "early_flush": begin
        directed_knobs();
      end
      "ras_underflow": begin
        directed_knobs();
        knobs.ras_events = 1'b1;
      end
      "reset_cases": begin
        directed_knobs();
        knobs.first_cycle_access = 1'b1;
      end
      "older_during_walk", "multi_mispredict", "checkpoints_exhausted", "committed_base",
      "flush_stages", "flush_reuse", "commit_gap", "stale_tag_reuse",
      "conditional_target", "no_stall": begin
        directed_knobs();
      end
      default: begin
        ebr_fail($sformatf("unknown test %s", name));
      end
    endcase
  endfunction

  initial begin
    longint unsigned reset_pc;
    longint unsigned trap_pc;
    string           log_path;
    ebr_fetch_source source;

    // Reset falls just after time zero, because a two-state start at zero has
    // no falling edge to trigger the asynchronous reset.
    rst_ni     = 1'b1;
    running    = 1'b0;
    in_reset   = 1'b1;
    test_ended = 1'b0;
    drive_idle();
    #1;
    rst_ni = 1'b0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 20000;
    if (!$value$plusargs("program=%s", program_path)) program_path = "";

    knobs        = new();
    random       = new(seed);
    reset_random = new(seed ^ 64'h5EED);
    configure(test_name);

    // instruction source
    if (program_path != "") begin
`ifdef EBR_FETCH_ISS
      program_source = new(program_path);
      source   = program_source;
      reset_pc = 0;
      trap_pc  = 0;
`else
      ebr_fail("+program needs the program source, built with EBR_FETCH_ISS");
      end_test();
`endif
    end else if (directed_test(test_name) || test_name == "no_stall") begin
      if (test_name == "no_stall") synthetic = new(knobs, seed * 64'h9E37_79B9 + 1);
      directed = new();
      source   = directed;
      reset_pc = ebr_fetch_directed::CODE_BASE;
      trap_pc  = ebr_fetch_directed::CODE_BASE;
    end else begin
      synthetic = new(knobs, seed * 64'h9E37_79B9 + 1);
      source    = synthetic;
      reset_pc  = ebr_fetch_random::CODE_BASE;
      trap_pc   = ebr_fetch_random::TRAP_VECTOR;
    end

    core = new(source, knobs, random, reset_pc, trap_pc);
    core.measure_allocation = (test_name == "full_width");
    core.verbose            = $test$plusargs("verbose");
    if ($value$plusargs("commit_log=%s", log_path)) core.commit_log = $fopen(log_path, "w");

    $display("TEST %s seed %0d cycles %0d: width %0d, ROB %0d, tags %0d, ports %0d", test_name,
             seed, cycle_limit, WIDTH, ROB_ENTRIES, TAGS, PORTS);

    // reset at time zero, then traffic
    running = 1'b1;
    repeat (3) @(posedge clk_i);
    #2;
    rst_ni = 1'b1;

    // Each test runs in a fork of its own, which Verilator emits as a function
    // of its own. Called inline, all tests would share one function that the
    // C++ compiler cannot optimize in reasonable time.
    case (test_name)
      "measure_recovery":      fork run_measurements(); join
      "older_during_walk":     fork test_older_during_walk(); join
      "multi_mispredict":      fork test_multi_mispredict(); join
      "checkpoints_exhausted": fork test_checkpoints_exhausted(); join
      "committed_base":        fork test_committed_base(); join
      "flush_stages":          fork test_flush_stages(); join
      "flush_reuse":           fork test_flush_reuse(); join
      "commit_gap":            fork test_commit_gap(); join
      "stale_tag_reuse":       fork test_stale_tag_reuse(); join
      "conditional_target":    fork test_conditional_target(); join
      "no_stall":              fork test_no_stall(); join
      "walk_latency":          fork test_walk_latency(); join
      "early_meeting":         fork test_early_meeting(); join
      "early_undo":            fork test_early_undo(); join
      "early_targets":         fork test_early_targets(); join
      "ras_underflow":         fork test_ras_underflow(); join
      "records_full":          fork test_records_full(); join
      "nested_mispredict":     fork test_nested_mispredict(); join
      "event_classes":         fork test_event_classes(); join
      "null_trap":             fork test_null_trap(); join
      "reset_cases":           fork test_reset_cases(); join
      "oldest_view":           fork test_oldest_view(); join
      "early_leaf":            fork test_early_leaf(); join
      "early_flush":           fork test_early_flush(); join
      "random_reset": begin
        fork
          reset_storm(300, 900);
        join_none
        run_cycles(cycle_limit);
        disable fork;
        if (!rst_ni) begin
          repeat (reset_offset()) #1;
          rst_ni = 1'b1;
        end
        run_cycles(50);
        require(core.resets >= 4, $sformatf("only %0d resets in mid-traffic", core.resets));
        require(core.first_groups_full + 1 >= core.resets,
                $sformatf("%0d full groups after %0d resets", core.first_groups_full,
                          core.resets));
        require(core.first_cycle_accesses == core.resets + 1,
                $sformatf("%0d first-cycle accesses after %0d resets",
                          core.first_cycle_accesses, core.resets + 1));
      end
      "program", "pointer_early": begin
        longint unsigned start;
        start = ebr_cycle;
        while (!core.program_done && ebr_cycle < start + cycle_limit) @(posedge clk_i);
        require(core.program_done, "program did not reach its exit");
`ifdef EBR_FETCH_ISS
        require(program_source.report(), "committed branches differ from the reference trace");
`endif
      end
      default: begin
        run_cycles(cycle_limit);
      end
    endcase

    // coverage goals of each test
    case (test_name)
      "random": begin
        require(core.tag_wraps >= 4, $sformatf("only %0d tag wraps", core.tag_wraps));
        require(core.rob.wraps >= 4, $sformatf("only %0d ROB wraps", core.rob.wraps));
        require(core.kills_during_walk > 0, "no kill arrived during a walk");
        require(core.events.presented_wrong >= 100,
                $sformatf("only %0d wrong-path events", core.events.presented_wrong));
        require(core.events.presented_squashed > 0, "no event in a kill window");
      end
      "pointer_early": begin
        event_figure(3);
        require(core.events.per_class[EVENT_TLB_MISSES] >= 8,
                $sformatf("only %0d correct-path TLB events",
                          core.events.per_class[EVENT_TLB_MISSES]));
      end
      "csr_traffic": begin
        read_counters();
        require(core.csr.reads >= 1000 && core.csr.writes >= 500,
                $sformatf("only %0d register reads and %0d writes", core.csr.reads,
                          core.csr.writes));
        require(core.events.presented >= 100,
                $sformatf("only %0d events", core.events.presented));
      end
      "stale_results": begin
        require(core.execute.stale_presented >= 50,
                $sformatf("only %0d stale results", core.execute.stale_presented));
      end
      "flush_storm": begin
        require(core.flushes >= 50, $sformatf("only %0d flushes", core.flushes));
        require(core.traps >= 3, $sformatf("only %0d traps", core.traps));
      end
      "full_width": begin
        $display("MEASURE allocation: full width in %0d of %0d cycles that allowed it",
                 core.allocation_full, core.allocation_possible);
        require(64'(core.allocation_possible) >= cycle_limit / 4,
                $sformatf("only %0d cycles allowed full-width allocation",
                          core.allocation_possible));
        require(core.allocation_short == 0,
                $sformatf("allocation fell short in %0d cycles", core.allocation_short));
        require(core.kills_during_walk > 0 || core.kills > 10, "too few recoveries");
      end
      default: begin
      end
    endcase
    require(core.commits > 0, "nothing committed");

    end_test();
  end

endmodule : ebr_tb
