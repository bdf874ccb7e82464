// ============================================================================
// efe_tb_transfer_tests.svh : calls, retargets, fault stops, flushed training
// ============================================================================

// ----------------------------------------------------------------------------
// Common steps
// ----------------------------------------------------------------------------
localparam pc_t IDLE_LOOP      = 64'h1_F7F0;
localparam pc_t CALL_PROLOGUES = 64'h1_F800;

task automatic write_control(logic [5:0] control);
  csr.write(CSR_CONTROL, 64'(control));
  while (!csr.idle()) @(posedge clk_i);
  wait_cycles(2);
endtask

function automatic void load_constant(logic [4:0] rd, pc_t value);
  int upper;
  upper = int'((value + 64'h800) >> 12);
  assembler.lui(rd, upper);
  assembler.addi(rd, rd, int'(value - (pc_t'(upper) << 12)));
endfunction

// Quiet core whose wrong-path transfers resolve as predicted
function automatic void directed_knobs();
  knobs.quiet();
  knobs.wrong_flip_permille  = 0;
  knobs.wild_target_permille = 0;
endfunction

// ----------------------------------------------------------------------------
// Indirect calls
// ----------------------------------------------------------------------------
class efe_call_case;
  string      name;
  pc_t        loop;
  pc_t        callee;
  logic [4:0] link;
  int         immediate;
  bit         compressed;
  logic [5:0] control;
endclass

function automatic efe_call_case call_case(string name, pc_t loop, logic [4:0] link,
                                           int immediate, bit compressed, logic [5:0] control);
  efe_call_case call = new();
  call.name       = name;
  call.loop       = loop;
  call.callee     = loop + 64'h200;
  call.link       = link;
  call.immediate  = immediate;
  call.compressed = compressed;
  call.control    = control;
  return call;
endfunction

// Entry that loads the call's base register, then the loop: five additions,
// the call, three additions and the back jump. The callee is five additions
// and a return through the same link register. Returns the call's PC.
function automatic pc_t build_call_loop(pc_t entry, efe_call_case call);
  pc_t call_pc;
  assembler.at = entry;
  load_constant(REG_S6, call.callee - pc_t'(call.immediate));
  assembler.jal(5'd0, call.loop);

  assembler.at = call.loop;
  repeat (5) assembler.addi(REG_A0, REG_A0, 1);
  call_pc = assembler.at;
  if (call.compressed) assembler.c_jalr(REG_S6);
  else assembler.jalr(call.link, REG_S6, call.immediate);
  repeat (3) assembler.addi(REG_A1, REG_A1, 1);
  assembler.jal(5'd0, call.loop);

  assembler.at = call.callee;
  repeat (5) assembler.addi(REG_A2, REG_A2, 1);
  assembler.jalr(5'd0, call.link, 0);
  return call_pc;
endfunction

// The first record of a call that the prediction has never seen
function automatic void check_unknown_call(string name, pc_t call_pc, bit compressed);
  pc_t fall_through;
  fall_through = call_pc + (compressed ? 64'd2 : 64'd4);
  if (core.watch_records == 0) begin
    efe_fail($sformatf("%s: the call at 0x%016h was never delivered", name, call_pc));
    return;
  end
  if (!core.watch_first.branch || core.watch_first.record.predicted_taken ||
      core.watch_first.record.predicted_target != fall_through) begin
    efe_fail($sformatf("%s: unknown call at 0x%016h predicted taken %0b to 0x%016h, expected not taken to 0x%016h",
                       name, call_pc, core.watch_first.record.predicted_taken,
                       core.watch_first.record.predicted_target, fall_through));
  end
  if (core.watch_next != '0 && core.watch_next != fall_through) begin
    efe_fail($sformatf("%s: micro-op at 0x%016h delivered after the unknown call, expected 0x%016h",
                       name, core.watch_next, fall_through));
  end
endfunction

// Records of one trained call after the warm-up, which must nearly all
// predict the callee, with nearly no core redirect at the call
task automatic call_phase(efe_call_case call, int index, int warm, int cycles);
  pc_t             entry;
  pc_t             call_pc;
  longint unsigned records;
  longint unsigned hits;
  longint unsigned redirects;
  real             share;

  if (directed_stopped) return;
  entry   = CALL_PROLOGUES + 64'(16 * index);
  call_pc = build_call_loop(entry, call);
  write_control(call.control);
  core.watch(call_pc, call.callee);
  flush_to(entry, entry, 1'b0);

  run_cycles(warm);
  check_unknown_call(call.name, call_pc, call.compressed);
  records   = core.watch_records;
  hits      = core.watch_hits;
  redirects = core.watch_mispredicts;

  run_cycles(cycles);
  if (directed_stopped) return;
  records   = core.watch_records - records;
  hits      = core.watch_hits - hits;
  redirects = core.watch_mispredicts - redirects;
  share     = (records != 0) ? 100.0 * real'(hits) / real'(records) : 0.0;
  figure($sformatf("%s, records predicting 0x%0h", call.name, call.callee),
         $sformatf("%.1f %% of %0d", share, records), "95 %", records >= 20 && share >= 95.0);
  figure($sformatf("%s, core redirects at the call", call.name),
         $sformatf("%0d of %0d", redirects, records), "5 %",
         records >= 20 && 20 * redirects <= records);
endtask

// Straight additions from 0x20000 to 0x21000 that load the base register at
// 0x200F0 and call at 0x20100 with an odd immediate, resolving to 0x20800
localparam pc_t STRAIGHT_START  = 64'h2_00F0;
localparam pc_t STRAIGHT_CALL   = 64'h2_0100;
localparam pc_t STRAIGHT_TARGET = 64'h2_0800;
localparam int  STRAIGHT_OFFSET = -27;

task automatic unknown_call_phase(int cycles);
  if (directed_stopped) return;
  assembler.at = 64'h2_0000;
  while (assembler.at < 64'h2_1000) begin
    if (assembler.at == STRAIGHT_START) begin
      load_constant(REG_S6, STRAIGHT_TARGET - pc_t'(STRAIGHT_OFFSET));
    end else if (assembler.at == STRAIGHT_CALL) begin
      assembler.jalr(REG_RA, REG_S6, STRAIGHT_OFFSET);
    end else begin
      assembler.addi(REG_A0, REG_A0, 1);
    end
  end
  assembler.jal(5'd0, STRAIGHT_START);
  write_control(CONTROL_ALL);
  core.watch(STRAIGHT_CALL, STRAIGHT_TARGET);
  flush_to(STRAIGHT_START, STRAIGHT_START, 1'b0);
  run_cycles(cycles);
  check_unknown_call("unknown JALR call", STRAIGHT_CALL, 1'b0);
endtask

localparam logic [5:0] NO_INDIRECT = CONTROL_ALL & ~CONTROL_INDIRECT;

// Each phase flushes to its own loop, away from the idle loop that the reset
// flush starts
task automatic indirect_call();
  directed_knobs();
  efe_iss_clear_memory();
  assembler.at = IDLE_LOOP;
  assembler.jal(5'd0, IDLE_LOOP);
  start_built_code(IDLE_LOOP, IDLE_LOOP, 64'h1_0000, 64'h2_2000);

  // The first phase outlasts the clear walk
  call_phase(call_case("JALR call, immediate 0", 64'h1_0400, REG_RA, 0, 1'b0, CONTROL_ALL), 0,
             6000, 1500);
  call_phase(call_case("JALR call, immediate 16, indirect table off", 64'h1_1400, REG_RA, 16,
                       1'b0, NO_INDIRECT), 1, 1000, 1500);
  call_phase(call_case("C.JALR call", 64'h1_2400, REG_RA, 0, 1'b1, CONTROL_ALL), 2, 1000, 1500);
  call_phase(call_case("C.JALR call, indirect table off", 64'h1_3400, REG_RA, 0, 1'b1,
                       NO_INDIRECT), 3, 1000, 1500);
  unknown_call_phase(400);
  call_phase(call_case("JALR call through t0, immediate -27", 64'h1_4400, REG_T0, -27, 1'b0,
                       CONTROL_ALL), 4, 1000, 1500);
  end_phases(!directed_stopped);
endtask

// ----------------------------------------------------------------------------
// Fetch fault predicted into cached code
// ----------------------------------------------------------------------------
// The faulting start differs from the loop's in bit 25 only, which neither
// the block target buffer's tag nor the next-block predictor's tag holds, so
// the faulting block is predicted to continue at the loop body. The core
// holds the trap for the round, then flushes to the handler, which is the
// loop itself.
localparam pc_t FAULT_LOOP   = 64'h1_0000;
localparam pc_t FAULT_BODY   = 64'h1_0800;
localparam pc_t FAULT_START  = 64'h201_0000;
localparam int  FAULT_ROUNDS = 8;

task automatic fault_stop();
  longint unsigned faults;
  longint unsigned after;

  directed_knobs();
  efe_iss_clear_memory();
  void'(efe_iss_add_region(64'h0, 64'h10_0000));
  assembler.at = FAULT_LOOP;
  assembler.jal(5'd0, FAULT_BODY);
  assembler.at = FAULT_BODY;
  repeat (64) assembler.addi(REG_A0, REG_A0, 1);
  assembler.jal(5'd0, FAULT_LOOP);
  start_built_code(FAULT_LOOP, FAULT_LOOP, 64'h1_0000, 64'h2_0000);
  run_cycles(9000);

  for (int round = 0; round < FAULT_ROUNDS && !directed_stopped; round++) begin
    faults          = core.fault_uops;
    after           = core.after_fault_uops;
    core.hold_traps = 1'b1;
    flush_to(FAULT_START, FAULT_LOOP, 1'b0);
    run_cycles(40);
    $display("fault round %0d: %0d fetch-fault micro-ops, %0d micro-ops delivered after them",
             round, core.fault_uops - faults, core.after_fault_uops - after);
    if (core.fault_uops == faults) begin
      efe_fail($sformatf("round %0d: no fetch-fault micro-op at 0x%016h", round, FAULT_START));
    end
    core.hold_traps = 1'b0;
    run_cycles(500);
  end
  if (!directed_stopped && core.trap_flushes < FAULT_ROUNDS) begin
    efe_fail($sformatf("%0d fetch-fault traps flushed, expected %0d", core.trap_flushes,
                       FAULT_ROUNDS));
  end
  end_phases(!directed_stopped);
endtask

// ----------------------------------------------------------------------------
// Next-block retraining after a target change
// ----------------------------------------------------------------------------
// A two-block loop: an indirect jump through s6, then a block that counts down
// and branches back to the jump. Each entry loads s6 with one of two such
// count blocks. Once the jump's target has changed, the training rules leave
// the jump's next-block entry holding the new target after two trainings, so
// both taken branches are again held by the next-block predictor.
localparam pc_t RETARGET_JUMP      = 64'h1_7000;
localparam pc_t RETARGET_FIRST     = 64'h1_7100;
localparam pc_t RETARGET_SECOND    = 64'h1_7200;
localparam pc_t RETARGET_PROLOGUES = 64'h1_7800;

function automatic pc_t build_retarget_entry(int index, pc_t target);
  pc_t entry;
  entry        = RETARGET_PROLOGUES + 64'(16 * index);
  assembler.at = entry;
  load_constant(REG_S6, target);
  assembler.lui(REG_S1, TRIP_UPPER);
  assembler.jal(5'd0, RETARGET_JUMP);
  return entry;
endfunction

function automatic void build_retarget_count(pc_t at);
  assembler.at = at;
  assembler.addi(REG_S1, REG_S1, -1);
  assembler.bne(REG_S1, 5'd0, RETARGET_JUMP);
  assembler.jal(5'd0, assembler.at);
endfunction

// Two taken branches per trip
task automatic retarget_phase(string name, int cycles);
  real iterations;
  real uops;
  real lost;
  if (directed_stopped) return;
  throughput(name, RETARGET_JUMP, cycles, iterations, uops);
  lost = (iterations > 0.0) ? (1.0 / iterations - 2.0) / 2.0 : 99.0;
  figure($sformatf("cycles lost per taken branch, %s", name), $sformatf("%.2f", lost), "0",
         lost <= 0.02);
endtask

task automatic next_block_retarget();
  pc_t first_entry;
  pc_t second_entry;

  directed_knobs();
  efe_iss_clear_memory();
  assembler.at = RETARGET_JUMP;
  assembler.addi(REG_A0, REG_A0, 1);
  assembler.jalr(5'd0, REG_S6, 0);
  build_retarget_count(RETARGET_FIRST);
  build_retarget_count(RETARGET_SECOND);
  first_entry  = build_retarget_entry(0, RETARGET_FIRST);
  second_entry = build_retarget_entry(1, RETARGET_SECOND);

  // Trained loop, after the clear walk
  start_built_code(first_entry, first_entry, 64'h1_0000, 64'h2_0000);
  run_cycles(6000);
  retarget_phase("jump to its first target", 1000);

  // Same jump to the other count block
  if (!directed_stopped) flush_to(second_entry, second_entry, 1'b0);
  run_cycles(1500);
  retarget_phase("jump after its target changed", 1000);
  end_phases(!directed_stopped);
endtask

// ----------------------------------------------------------------------------
// Flush after a whole commit
// ----------------------------------------------------------------------------
// Each round runs windows of additions into a window that starts with an
// always-taken BEQ the prediction does not know, to a landing that jumps back
// to it. The core commits everything up to the BEQ in one cycle, so the BEQ's
// entry trains no earlier than one cycle per head window later, and flushes
// to the landing before that with no commit in the flush's cycle. A flush
// leaves a wholly committed entry as it is, so the BEQ trains taken and its
// next record must be predicted taken to the landing.
localparam pc_t WHOLE_BASE     = 64'h3_0000;
localparam pc_t WHOLE_STRIDE   = 64'h840;
localparam pc_t WHOLE_LANDING  = 64'h400;
localparam int  WHOLE_ROUNDS   = 4;
localparam int  WHOLE_HEAD[4]  = '{1, 2, 2, 3};
localparam int  WHOLE_DELAY[4] = '{1, 1, 2, 3};

function automatic void build_whole_round(pc_t head, pc_t branch, pc_t landing);
  assembler.at = head;
  while (assembler.at < branch) assembler.addi(REG_A0, REG_A0, 1);
  assembler.beq(5'd0, 5'd0, landing);
  while (assembler.at < branch + 64'(WINDOW_BYTES)) assembler.addi(REG_A1, REG_A1, 1);

  assembler.at = landing;
  while (assembler.at < landing + 64'(3 * WINDOW_BYTES) - 64'd4) begin
    assembler.addi(REG_A2, REG_A2, 1);
  end
  assembler.jal(5'd0, branch);
endfunction

task automatic whole_commit_round(int round);
  pc_t head;
  pc_t branch;
  pc_t landing;
  int  waited;

  if (directed_over()) return;
  head    = WHOLE_BASE + 64'(round) * WHOLE_STRIDE;
  branch  = head + 64'(WHOLE_HEAD[round] * WINDOW_BYTES);
  landing = head + WHOLE_LANDING;
  build_whole_round(head, branch, landing);

  core.commit_stop_pc    = branch;
  core.commit_stop_armed = 1'b1;
  flush_to(head, head, 1'b0);
  waited = 0;
  while (core.commit_stop_armed && waited < 300 && !directed_over()) begin
    @(posedge clk_i);
    waited++;
  end
  if (core.commit_stop_armed) begin
    if (waited >= 300) begin
      efe_fail($sformatf("round %0d: the BEQ at 0x%016h not committable within 300 cycles",
                         round, branch));
    end
    core.commit_stop_armed = 1'b0;
    return;
  end

  // The flush restarts at the next instruction to commit, which is the landing
  repeat (WHOLE_DELAY[round] - 1) @(posedge clk_i);
  request_flush(landing, 1'b0);
  while (core.flush_requested) @(posedge clk_i);
  core.watch(branch, landing);
  core.hold_commits = 1'b0;
  run_cycles(200);
  if (directed_over()) return;

  $display("whole commit round %0d: %0d head windows, flush %0d cycles after the commit, BEQ predicted taken %0b to 0x%016h",
           round, WHOLE_HEAD[round], WHOLE_DELAY[round], core.watch_first.record.predicted_taken,
           core.watch_first.record.predicted_target);
  if (core.watch_records == 0) begin
    efe_fail($sformatf("round %0d: the BEQ at 0x%016h was not delivered after the flush", round,
                       branch));
  end else if (!core.watch_first.branch || !core.watch_first.record.predicted_taken ||
               core.watch_first.record.predicted_target != landing) begin
    efe_fail($sformatf("round %0d: BEQ at 0x%016h committed whole before the flush, predicted taken %0b to 0x%016h, expected taken to 0x%016h",
                       round, branch, core.watch_first.record.predicted_taken,
                       core.watch_first.record.predicted_target, landing));
  end
endtask

task automatic whole_commit_flush();
  directed_knobs();
  efe_iss_clear_memory();
  assembler.at = IDLE_LOOP;
  assembler.jal(5'd0, IDLE_LOOP);
  start_built_code(IDLE_LOOP, IDLE_LOOP, 64'h1_0000, 64'h4_0000);

  // Clear walk first
  run_cycles(6000);
  for (int round = 0; round < WHOLE_ROUNDS; round++) whole_commit_round(round);
  end_phases(!directed_over());
endtask
