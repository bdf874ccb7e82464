// ============================================================================
// efe_tb_tests.svh : test sequences and target measurements
// ============================================================================

// ----------------------------------------------------------------------------
// Common steps
// ----------------------------------------------------------------------------
task automatic release_reset();
  running = 1'b1;
  repeat (random.range(2, 6)) @(posedge clk_i);
  #(reset_delay());
  rst_ni = 1'b1;
  while (!accepting()) @(posedge clk_i);
  @(posedge clk_i);
endtask

task automatic wait_cycles(int unsigned cycles);
  repeat (cycles) @(posedge clk_i);
endtask

// Machine-mode flush that the core sends in its next cycle
function automatic void request_flush(pc_t pc, bit invalidate);
  core.flush_requested          = 1'b1;
  core.flush_request            = '0;
  core.flush_request.valid      = 1'b1;
  core.flush_request.pc         = pc;
  core.flush_request.privilege  = PRIVILEGE_MACHINE;
  core.flush_request.invalidate = invalidate;
endfunction

localparam logic [11:0] CSR_MTVEC = 12'h305;

function automatic void start_model(pc_t pc, pc_t handler);
  void'(efe_iss_reset(longint'(pc), 3));
  efe_iss_set_csr(int'(CSR_MTVEC), longint'(handler));
  core.restart_program();
endfunction

// Built code between text_low and text_high, started from reset at entry
task automatic start_built_code(pc_t entry, pc_t handler, pc_t text_low, pc_t text_high);
  core.text_low     = text_low;
  core.text_high    = text_high;
  core.trace_loaded = 1'b0;
  start_model(entry, handler);
  program_loaded = 1'b1;
  release_reset();
  check_control_reset();
endtask

// Model restarted at pc, then a flush there, waited for until the core sends it
task automatic flush_to(pc_t pc, pc_t handler, bit invalidate);
  start_model(pc, handler);
  request_flush(pc, invalidate);
  while (core.flush_requested) @(posedge clk_i);
endtask

function automatic bit load_program();
  string path;
  path = {program_dir, "/", program_name, ".hex"};
  if (program_name == "") begin
    efe_fail("no +program given");
    return 1'b0;
  end
  if (!efe_load_image(path)) return 1'b0;
  core.trace_loaded = efe_load_trace({program_dir, "/", program_name, ".trace"}, core);
  if (!core.trace_loaded) return 1'b0;
  core.text_low  = pc_t'(efe_iss_entry()) & ~64'hFFFF;
  core.text_high = core.text_low + 64'h1_0000;
  core.restart_program();
  program_loaded = 1'b1;
  return 1'b1;
endfunction

task automatic check_control_reset();
  csr.read(CSR_CONTROL);
  while (!csr.idle()) @(posedge clk_i);
  @(posedge clk_i);
  if (!csr.data.exists(CSR_CONTROL)) efe_fail("CONTROL not read");
  else if (csr.data[CSR_CONTROL] != 64'(CONTROL_ALL)) begin
    efe_fail($sformatf("CONTROL reads 0x%0h after reset, expected 0x%0h", csr.data[CSR_CONTROL],
                       CONTROL_ALL));
  end
endtask

// ----------------------------------------------------------------------------
// Programs to their end
// ----------------------------------------------------------------------------
task automatic run_program();
  longint unsigned failed_at;
  if (!load_program()) return;
  release_reset();
  check_control_reset();
  failed_at = 0;
  forever begin
    @(posedge clk_i);
    if (core.program_done) break;
    if (efe_failures >= FAILURES_SHOWN && !keep_going) begin
      if (failed_at == 0) failed_at = efe_cycle;
      if (efe_cycle > failed_at + 20) break;
    end
    if (efe_cycle >= cycle_limit) begin
      efe_fail($sformatf("program %s did not end within %0d cycles (%0d committed)",
                         program_name, cycle_limit, core.committed));
      break;
    end
    if (efe_cycle > core.last_commit_cycle + WATCHDOG_CYCLES) begin
      efe_fail($sformatf("watchdog: no commit for %0d cycles", WATCHDOG_CYCLES));
      break;
    end
    if (knobs.reset_permille != 0 && random.chance(knobs.reset_permille)) begin
      assert_reset(random.range(1, 5));
      while (!accepting()) @(posedge clk_i);
      core.last_commit_cycle = efe_cycle;
    end
  end
  if (core.program_done) begin
    if (core.exit_code != 0) begin
      efe_fail($sformatf("program %s wrote exit status 0x%0h", program_name, core.exit_code));
    end
    if (core.trace_position != core.trace.size()) begin
      efe_fail($sformatf("%0d instructions committed, the reference trace has %0d",
                         core.trace_position, core.trace.size()));
    end
  end
endtask

// ----------------------------------------------------------------------------
// Target measurements on built loops
// ----------------------------------------------------------------------------
localparam pc_t PROLOGUE_BASE = 64'h1_F000;
localparam pc_t SHORT_LOOP    = 64'h1_0040;
localparam pc_t STRADDLE_LOOP = 64'h1_0100 + 64'(WINDOW_BYTES) - 64'd2;
localparam pc_t CHAIN_LOOP    = 64'h1_0400;
localparam pc_t STRAIGHT_LOOP = 64'h1_1000;
localparam int  CHAIN_BLOCKS  = 4;
localparam int  STRAIGHT_WINDOWS = 64;

task automatic start_phase(pc_t loop, int index, logic [5:0] control);
  pc_t entry;
  entry = efe_build_prologue(assembler, PROLOGUE_BASE + 64'(16 * index), loop, TRIP_UPPER);
  csr.write(CSR_CONTROL, 64'(control));
  while (!csr.idle()) @(posedge clk_i);
  wait_cycles(2);
  void'(efe_iss_reset(longint'(entry), 3));
  core.restart_program();
  request_flush(entry, 1'b0);
endtask

// Statistics counters, read around a measured window for the log
localparam int unsigned COUNTERS = 15;

task automatic read_counters(output logic [CSR_DATA_W-1:0] values[COUNTERS]);
  for (int i = 0; i < COUNTERS; i++) csr.read(CSR_ADDRESS_W'(12'h100 + 8 * i));
  while (!csr.idle()) @(posedge clk_i);
  for (int i = 0; i < COUNTERS; i++) begin
    values[i] = csr.data.exists(CSR_ADDRESS_W'(12'h100 + 8 * i))
                ? csr.data[CSR_ADDRESS_W'(12'h100 + 8 * i)] : '0;
  end
endtask

task automatic throughput(string name, pc_t loop, int cycles, output real iterations_per_cycle,
                          output real uops_per_cycle);
  longint unsigned       hits;
  longint unsigned       uops;
  logic [CSR_DATA_W-1:0] earlier[COUNTERS];
  logic [CSR_DATA_W-1:0] later[COUNTERS];
  string                 text;
  read_counters(earlier);
  core.count_pc = loop;
  hits          = core.count_hits;
  uops          = core.delivered;
  wait_cycles(cycles);
  iterations_per_cycle = real'(core.count_hits - hits) / real'(cycles);
  uops_per_cycle       = real'(core.delivered - uops) / real'(cycles);
  read_counters(later);
  text = "";
  for (int i = 0; i < COUNTERS; i++) text = {text, $sformatf(" %0d", later[i] - earlier[i])};
  $display("counters over %0d cycles of %s (0x100 to 0x170):%s", cycles, name, text);
endtask

task automatic restart_latency(pc_t pc, int samples, output int low, output int high);
  int waited;
  low  = 1000;
  high = 0;
  for (int sample = 0; sample < samples; sample++) begin
    wait_cycles(40);
    core.latency_seen      = 1'b0;
    core.refetch_pc        = pc;
    core.refetch_requested = 1'b1;
    waited                 = 0;
    while (!(core.latency_seen && !core.refetch_requested) && waited < 300) begin
      @(posedge clk_i);
      waited++;
    end
    if (waited >= 300) begin
      efe_fail($sformatf("refetch at 0x%016h gave no micro-op within 300 cycles", pc));
      return;
    end
    if (core.last_latency < low) low = core.last_latency;
    if (core.last_latency > high) high = core.last_latency;
  end
endtask

function automatic void figure(string name, string value, string target, bit met);
  $display("figure: %s: %s (target %s)%s", name, value, target, met ? "" : " MISSED");
  if (!met) efe_fail($sformatf("target missed: %s is %s, target %s", name, value, target));
endfunction

task automatic measure();
  real iterations;
  real uops;
  real lost;
  int  low;
  int  high;

  knobs.quiet();
  efe_iss_clear_memory();
  efe_build_short_loop(assembler, SHORT_LOOP, REG_A0);
  efe_build_short_loop(assembler, STRADDLE_LOOP, REG_A1);
  efe_build_chain(assembler, CHAIN_LOOP, CHAIN_BLOCKS);
  efe_build_straight(assembler, STRAIGHT_LOOP, STRAIGHT_WINDOWS);
  core.text_low  = 64'h1_0000;
  core.text_high = 64'h2_0000;
  core.trace_loaded = 1'b0;
  void'(efe_build_prologue(assembler, PROLOGUE_BASE, SHORT_LOOP, TRIP_UPPER));
  void'(efe_iss_reset(longint'(PROLOGUE_BASE), 3));
  core.restart_program();
  program_loaded = 1'b1;
  release_reset();
  check_control_reset();

  // Trained one-block loop, next-block predictor on; the clear walk ends first
  wait_cycles(6000);
  throughput("the one-block loop", SHORT_LOOP, 1000, iterations, uops);
  lost = (iterations > 0.0) ? 1.0 / iterations - 1.0 : 99.0;
  figure("cycles lost per taken branch held by the next-block predictor",
         $sformatf("%.2f", lost), "0", lost <= 0.02);
  restart_latency(SHORT_LOOP, 8, low, high);
  figure("core redirect to first micro-op, micro-op cache hit",
         $sformatf("%0d to %0d cycles", low, high), "4 cycles", high <= 4);

  // Same loop with the next-block predictor off: every block is an override
  start_phase(SHORT_LOOP, 1, CONTROL_ALL & ~CONTROL_NEXT_BLOCK);
  wait_cycles(600);
  throughput("the override loop", SHORT_LOOP, 900, iterations, uops);
  lost = (iterations > 0.0) ? 1.0 / iterations - 1.0 : 99.0;
  figure("cycles lost per override by the main predictors", $sformatf("%.2f", lost), "2",
         lost <= 2.02);

  // Micro-op cache off: every restart takes the build path
  start_phase(SHORT_LOOP, 2, CONTROL_ALL & ~CONTROL_UOP_CACHE);
  wait_cycles(400);
  restart_latency(SHORT_LOOP, 8, low, high);
  figure("core redirect to first micro-op, micro-op cache miss",
         $sformatf("%0d to %0d cycles", low, high), "7 cycles", high <= 7);
  start_phase(STRADDLE_LOOP, 3, CONTROL_ALL & ~CONTROL_UOP_CACHE);
  wait_cycles(400);
  restart_latency(STRADDLE_LOOP, 8, low, high);
  figure("core redirect to first micro-op, miss, first instruction straddling",
         $sformatf("%0d to %0d cycles", low, high), "8 cycles", high <= 8);

  // Chain of full lines joined by taken jumps, on the stream path
  start_phase(CHAIN_LOOP, 4, CONTROL_ALL);
  wait_cycles(1500);
  throughput("the chain", CHAIN_LOOP, 1000, iterations, uops);
  figure("stream path lines per cycle across taken branches",
         $sformatf("%.2f", iterations * CHAIN_BLOCKS), "1", iterations * CHAIN_BLOCKS >= 0.98);
  figure("output micro-ops per cycle", $sformatf("%.2f", uops), $sformatf("%0d", WIDTH),
         uops >= 0.98 * WIDTH);

  // Straight-line windows on the build path
  start_phase(STRAIGHT_LOOP, 5, CONTROL_ALL & ~CONTROL_UOP_CACHE);
  wait_cycles(800);
  throughput("the straight line", STRAIGHT_LOOP, 1000, iterations, uops);
  figure("build path windows per cycle", $sformatf("%.2f", uops / WIDTH), "1",
         uops / WIDTH >= 0.95);
  figure("build path micro-ops decoded per cycle", $sformatf("%.2f", uops),
         $sformatf("%0d", WIDTH), uops >= 0.95 * WIDTH);
endtask

// ----------------------------------------------------------------------------
// Interrupts, and fetch faults at non-canonical PCs, on built loops
// ----------------------------------------------------------------------------
task automatic built_loop(string kind);
  pc_t             entry;
  longint unsigned failed_at;
  bit              noncanonical;
  noncanonical = kind == "noncanonical";
  efe_iss_clear_memory();
  if (noncanonical) entry = efe_build_noncanonical_loop(assembler, 64'h1_3000);
  else if (kind == "remap") entry = efe_build_remap_program(assembler, 64'h1_4000);
  else entry = efe_build_interrupt_loop(assembler, 64'h1_2000);
  core.remap_on_sfence = kind == "remap";
  core.text_low           = 64'h1_0000;
  core.text_high          = 64'h2_0000;
  core.trace_loaded       = 1'b0;
  core.interrupts_allowed = kind == "interrupt";
  knobs.interrupt_permille = (kind == "interrupt") ? 8 : 0;
  void'(efe_iss_reset(longint'(entry), 3));
  core.restart_program();
  program_loaded = 1'b1;
  release_reset();
  failed_at = 0;
  while (efe_cycle < cycle_limit) begin
    @(posedge clk_i);
    if (efe_failures >= FAILURES_SHOWN && !keep_going) begin
      if (failed_at == 0) failed_at = efe_cycle;
      if (efe_cycle > failed_at + 20) break;
    end
    if (efe_cycle > core.last_commit_cycle + WATCHDOG_CYCLES) begin
      efe_fail($sformatf("watchdog: no commit for %0d cycles", WATCHDOG_CYCLES));
      break;
    end
  end
  if (kind == "interrupt" && core.interrupts == 0) efe_fail("no interrupt was taken");
  if (kind == "remap" && core.remaps < 4) efe_fail("fewer than four remaps");
  if (noncanonical && core.trap_flushes < 4) efe_fail("fewer than four fetch-fault traps");
endtask

// ----------------------------------------------------------------------------
// Directed prediction accuracy
// ----------------------------------------------------------------------------
// Mispredicts of one branch per execution of it, after training
task automatic accuracy_phase(string name, pc_t entry, int index, pc_t watched, int per_run,
                              int warm, int cycles);
  longint unsigned mispredicts;
  longint unsigned runs;
  real             rate;
  start_phase(entry, index, CONTROL_ALL);
  wait_cycles(warm);
  core.watch_pc = watched;
  core.count_pc = watched;
  mispredicts   = core.watch_mispredicts;
  runs          = core.count_hits;
  wait_cycles(cycles);
  runs = (core.count_hits - runs) / per_run;
  rate = (runs != 0) ? real'(core.watch_mispredicts - mispredicts) / real'(runs) : 1.0;
  figure(name, $sformatf("%.3f mispredicts per run over %0d runs", rate, runs), "0",
         runs != 0 && rate <= 0.02);
endtask

task automatic accuracy();
  pc_t entry_loop;
  pc_t entry_recursion;
  pc_t exit_branch;
  pc_t short_exit;
  pc_t entry_short;
  pc_t return_pc;
  knobs.quiet();
  efe_iss_clear_memory();
  exit_branch = efe_build_trip_loop(assembler, 64'h1_5000, 16, entry_loop);
  short_exit  = efe_build_trip_loop(assembler, 64'h1_5400, 4, entry_short);
  return_pc   = efe_build_recursion(assembler, 64'h1_6000, 32, entry_recursion);
  core.text_low     = 64'h1_0000;
  core.text_high    = 64'h2_0000;
  core.trace_loaded = 1'b0;
  void'(efe_iss_reset(longint'(entry_loop), 3));
  core.restart_program();
  program_loaded = 1'b1;
  release_reset();
  accuracy_phase("loop exit of trip count 4", entry_short, 6, short_exit, 4, 6000, 3000);
  accuracy_phase("loop exit of trip count 16", entry_loop, 7, exit_branch, 16, 6000, 3000);
  accuracy_phase("returns at call depth 32", entry_recursion, 8, return_pc, 33, 3000, 3000);
endtask

// ----------------------------------------------------------------------------
// Phases of the directed tests
// ----------------------------------------------------------------------------
// The failure limit, the cycle limit and the watchdog each stop every later
// phase.
bit              directed_stopped;
longint unsigned directed_failed_at;

function automatic bit directed_over();
  if (directed_stopped) return 1'b1;
  if (efe_failures >= FAILURES_SHOWN && !keep_going) begin
    if (directed_failed_at == 0) directed_failed_at = efe_cycle;
    if (efe_cycle > directed_failed_at + 20) directed_stopped = 1'b1;
  end
  if (efe_cycle >= cycle_limit) directed_stopped = 1'b1;
  if (efe_cycle > core.last_commit_cycle + WATCHDOG_CYCLES) begin
    efe_fail($sformatf("watchdog: no commit for %0d cycles", WATCHDOG_CYCLES));
    directed_stopped = 1'b1;
  end
  return directed_stopped;
endfunction

task automatic run_cycles(int unsigned cycles);
  repeat (cycles) begin
    if (directed_over()) return;
    @(posedge clk_i);
  end
endtask

function automatic void end_phases(bit finished);
  if (!finished && efe_failures == 0) begin
    efe_fail($sformatf("test %s did not finish its phases within %0d cycles", test_name,
                       cycle_limit));
  end
endfunction

// ----------------------------------------------------------------------------
// Selection and report
// ----------------------------------------------------------------------------
task automatic run_test();
  case (test_name)
    "random", "program": run_program();
    "storm": begin
      knobs.storm();
      run_program();
    end
    "reset": begin
      knobs.reset_permille = 2;
      run_program();
    end
    "measure": measure();
    "interrupt", "noncanonical", "remap": built_loop(test_name);
    "accuracy": accuracy();
    "indirect_call": indirect_call();
    "next_block_retarget": next_block_retarget();
    "fault_stop": fault_stop();
    "straddle_latency": straddle_latency();
    "straddle_handout": straddle_handout();
    "cache_disable": cache_disable();
    "stream_straddle": stream_straddle();
    "whole_commit_flush": whole_commit_flush();
    "late_end": late_end();
    default: efe_fail($sformatf("unknown test %s", test_name));
  endcase
endtask

task automatic finish_test();
  running = 1'b0;
  $display("cover: delivered %0d, wrong path %0d, committed %0d, trace lines %0d of %0d",
           core.delivered, core.wrong_path, core.committed, core.trace_position,
           core.trace.size());
  $display("cover: mispredicts %0d, early recoveries %0d, second redirects %0d, refetches %0d",
           core.mispredicts, core.early_recoveries, core.second_redirects, core.refetches);
  $display("cover: trap flushes %0d, flushes after commit %0d, quiet flushes %0d, interrupts %0d, invalidates %0d",
           core.trap_flushes, core.after_flushes, core.quiet_flushes, core.interrupts,
           core.invalidates);
  $display("cover: redirects beside a flush %0d, resets %0d, remaps %0d", core.ignored_redirects,
           resets, core.remaps);
  $display("cover: fetch faults %0d, illegal %0d, compressed %0d, straddling %0d, underflows %0d",
           core.fault_uops, core.illegal_uops, core.compressed_uops, core.straddles,
           core.underflows);
  $display("cover: micro-ops of rewritten windows before an invalidate %0d", core.stale_uops);
  $display("cover: conditional %0d, jump %0d, indirect %0d, call %0d, return %0d",
           core.kind_count[KIND_CONDITIONAL], core.kind_count[KIND_JUMP],
           core.kind_count[KIND_INDIRECT], core.kind_count[KIND_CALL],
           core.kind_count[KIND_RETURN]);
  $display("cover: requests %0d, answers %0d, faults %0d, cancels %0d, cancelled %0d, prefetches %0d",
           memory.requests, memory.answers, memory.faults, memory.cancels, memory.cancelled,
           memory.prefetches);
  if (efe_failures == 0) begin
    $display("TEST %s PASSED", test_name);
  end else begin
    $display("TEST %s FAILED with %0d failures", test_name, efe_failures);
  end
  $finish;
endtask
