// ============================================================================
// els_tb_directed.svh : directed cases and measurements on hart 0
// ============================================================================

localparam int unsigned CASE_TIMEOUT = 2000;

function automatic bit directed_test(string name);
  case (name)
    "park_miss", "park_tlb", "park_retry", "park_partial", "park_data", "park_wait",
    "park_sequencer", "wake_same_cycle", "store_halves", "store_tlb_miss", "kill_stages",
    "queue_wrap", "violation_pipes", "forward_sizes", "measure_latency", "throughput",
    "fence_io", "atomics", "control_fields", "flush_atomic", "model_fill_l2",
    "model_kill_after_replay", "model_search_bypass", "model_l3_search", "model_forward_drain",
    "loss_timing", "fence_between_loads",
    "younger_load_amo", "sc_reservation", "io_order", "measure_loss",
    "hold_agent", "counter_carry", "park_neighbours", "barrier_kinds", "limit_in_flight",
    "program_shared":
    return 1'b1;
    default: return reset_case(name) || coverage_case(name) || corner_case(name) || proof_case(name);
  endcase
endfunction

// Quiet memory side and core: every access hits unless a case says otherwise
function automatic void directed_knobs(string name);
  active_harts                  = 1;
  knobs.shared_permille         = 0;
  knobs.tlb_miss_permille       = 0;
  knobs.miss_permille           = 0;
  knobs.retry_permille          = 0;
  knobs.evict_permille          = 0;
  knobs.dispatch_stall_permille = 0;
  knobs.group_cut_permille      = 0;
  knobs.commit_stall_permille   = 0;
  knobs.gap_permille            = 0;
  knobs.mispredict_permille     = 0;
  knobs.inclusive_kill_permille = 0;
  knobs.interrupt_permille      = 0;
  knobs.replay_delay_max        = 0;
  knobs.drain_ready_permille    = 1000;
  knobs.nonspec_ready_permille  = 1000;
  knobs.sc_fail_permille        = 0;
  case (name)
    "queue_wrap": begin
      knobs.commit_stall_permille = 700;
      knobs.drain_ready_permille  = 300;
      knobs.fence_permille        = 0;
      knobs.amo_permille          = 0;
      knobs.lr_sc_permille        = 0;
      knobs.io_permille           = 0;
      knobs.misaligned_permille   = 0;
      knobs.fault_permille        = 0;
    end
    "flush_atomic": begin
      knobs.nonspec_ready_permille = 500;
      knobs.nonspec_latency_max    = 6;
    end
    // the case sets the kill cycle of each replay itself
    "model_kill_after_replay": knobs.replay_delay_max = 1000;
    // a reference program on the default traffic, beside a writing hart
    "program_shared": begin
      knobs                  = new();
      active_harts           = 2;
      knobs.sc_fail_permille = 0;
    end
    "throughput": begin
      knobs.store_permille      = 400;
      knobs.fence_permille      = 0;
      knobs.amo_permille        = 0;
      knobs.lr_sc_permille      = 0;
      knobs.io_permille         = 0;
      knobs.misaligned_permille = 0;
      knobs.fault_permille      = 0;
      knobs.lines               = 64;
      knobs.split_lines         = 1'b1;
    end
    default: ;
  endcase
endfunction

function automatic void configure_cores(string name);
  // A flush or an eviction between an LR and its SC fails the SC, and the
  // trace of the reference simulator cannot follow the retry
  if (name == "program" && $test$plusargs("keep_reservations")) begin
    knobs.interrupt_permille = 0;
    knobs.evict_permille     = 0;
  end
  if (name == "program_shared") begin
    core[0].source.scripted = 1'b1;
    core[1].source.scripted = 1'b1;
    return;
  end
  if (!directed_test(name) || name == "queue_wrap") return;
  core[0].random_issue = (name == "throughput");
  core[0].random_kills = 1'b0;
  core[0].source.scripted = (name != "throughput");
endfunction

// ============================================================================
// Case helpers
// ============================================================================
els_op case_ops[$];

function automatic longint unsigned private_address(int unsigned line, int unsigned offset);
  return PRIVATE_BASE + line * LINE_BYTES + offset;
endfunction

function automatic els_op new_load(longint unsigned address, int unsigned size, bit is_signed = 1'b0,
                                   bit fp_word = 1'b0);
  els_op op;
  op = core[0].source.make_load(address, size);
  op.is_signed = is_signed && size < 8;
  op.fp_word   = fp_word;
  if (fp_word) op.is_signed = 1'b0;
  return op;
endfunction

function automatic els_op new_store(longint unsigned address, int unsigned size);
  return core[0].source.make_store(address, size);
endfunction

// Adds an operation to hart 0's source and returns its position
function automatic longint unsigned add(els_op op);
  core[0].source.add(op);
  case_ops.push_back(op);
  return core[0].source.generated + core[0].source.script.size() - 1;
endfunction

// The latest dispatch of a position, committed or in flight, never squashed
function automatic els_op instance_of(longint unsigned position);
  if (!core[0].last_instance.exists(position)) return null;
  if (core[0].last_instance[position].squashed) return null;
  return core[0].last_instance[position];
endfunction

task automatic tick(int unsigned cycles = 1);
  repeat (cycles) @(posedge clk_i);
endtask

// Register reads of hart 0, to see that a case reached its park condition
localparam logic [11:0] MISS_PARKS       = 12'h128;
localparam logic [11:0] TLB_PARKS        = 12'h130;
localparam logic [11:0] PARTIAL_PARKS    = 12'h138;
localparam logic [11:0] WAIT_PARKS       = 12'h140;
localparam logic [11:0] VIOLATIONS       = 12'h118;
localparam logic [11:0] ORDERING_REPLAYS = 12'h120;
localparam logic [11:0] AMOS             = 12'h148;

task automatic read_register(logic [11:0] address, output logic [63:0] data);
  int unsigned waited = 0;
  csr_read_queue.push_back(address);
  csr_read_done = 1'b0;
  while (csr_read_queue.size() != 0 || !csr_read_done) begin
    tick();
    if (++waited > CASE_TIMEOUT) begin
      els_fail($sformatf("register %0h never answered", address));
      end_test();
    end
  end
  data = csr_read_data;
endtask

task automatic require_counter(logic [11:0] address, string name, longint unsigned least);
  logic [63:0] value;
  tick(2);
  read_register(address, value);
  $display("MEASURE %s counter %0d (at least %0d)", name, value, least);
  require(value >= least, $sformatf("%s counter %0d, expected at least %0d", name, value, least));
endtask

task automatic wait_dispatched(longint unsigned position);
  int unsigned waited = 0;
  while (instance_of(position) == null) begin
    tick();
    if (++waited > CASE_TIMEOUT) begin
      els_fail($sformatf("directed case: position %0d never dispatched", position));
      end_test();
    end
  end
  tick();
endtask

// Lets the core issue whatever is left, then waits for the core to drain
task automatic finish_case();
  core[0].random_issue = 1'b1;
  quiesce(CASE_TIMEOUT);
  core[0].random_issue = 1'b0;
  case_ops.delete();
endtask

task automatic issue_load(longint unsigned position, int unsigned pipe);
  core[0].forced_load[pipe] = instance_of(position);
endtask

task automatic issue_store(longint unsigned position, int unsigned pipe);
  core[0].forced_store[pipe] = instance_of(position);
endtask

task automatic issue_data(longint unsigned position, int unsigned port);
  core[0].forced_data[port] = instance_of(position);
endtask

task automatic wait_written_back(longint unsigned position);
  int unsigned waited = 0;
  els_op       op = instance_of(position);
  while (op != null && !op.written_back) begin
    tick();
    if (++waited > CASE_TIMEOUT) begin
      els_fail($sformatf("directed case: %s never wrote back", op.describe()));
      end_test();
    end
  end
endtask

// ============================================================================
// Parking conditions
// ============================================================================
// Each case parks one load and checks that it wakes, writes back its value
// and commits; the value check is the reference model's.
task automatic park_case(string condition, int unsigned line);
  longint unsigned store_position;
  longint unsigned load_position;
  longint unsigned address = private_address(line, 8);
  els_hart_side    side = memory.side[0];

  case (condition)
    "miss", "tlb", "retry": begin
      load_position = add(new_load(address, 8));
      wait_dispatched(load_position);
      side.force_answer = (condition == "miss") ? ANSWER_MISS :
                          (condition == "tlb") ? ANSWER_TLB_MISS : ANSWER_RETRY;
      issue_load(load_position, LOAD_PIPES - 1);
      tick();
    end
    "partial", "alias": begin
      // the store covers part of the load, or the same word of another page
      els_op store = new_store(condition == "partial" ? address + 2 : address + PAGE_BYTES, 2);
      store_position = add(store);
      load_position  = add(new_load(address, 8));
      wait_dispatched(load_position);
      issue_store(store_position, 0);
      issue_data(store_position, 0);
      tick(4);
      issue_load(load_position, 0);
      tick();
    end
    "data": begin
      store_position = add(new_store(address, 8));
      load_position  = add(new_load(address, 4));
      wait_dispatched(load_position);
      issue_store(store_position, 0);
      tick(4);
      issue_load(load_position, 0);
      tick(6);
      issue_data(store_position, 0);
      tick();
    end
    default: ;
  endcase
  wait_written_back(load_position);
  finish_case();
endtask

task automatic test_park_conditions(string name);
  case (name)
    "park_miss": begin
      for (int i = 0; i < 8; i++) park_case("miss", i);
      require(memory.side[0].misses >= 8, "too few forced misses");
      require_counter(MISS_PARKS, "miss park", 8);
    end
    "park_tlb": begin
      for (int i = 0; i < 8; i++) park_case("tlb", i);
      require_counter(TLB_PARKS, "TLB park", 8);
    end
    "park_retry": begin
      for (int i = 0; i < 8; i++) park_case("retry", i);
    end
    "park_partial": begin
      for (int i = 0; i < 4; i++) park_case("partial", i);
      for (int i = 0; i < 4; i++) park_case("alias", i);
      require_counter(PARTIAL_PARKS, "partial park", 8);
    end
    "park_data": begin
      for (int i = 0; i < 8; i++) park_case("data", i);
    end
    default: ;
  endcase
endtask

// Wait table: a violation trains the load's PC hash, and the same hash then
// parks behind an older store whose address is unknown.
task automatic train_wait(longint unsigned address, int unsigned pc_hash);
  els_op           load;
  longint unsigned store_position;
  longint unsigned load_position;
  int unsigned     replays_before = core[0].replays;
  store_position = add(new_store(address, 8));
  load           = new_load(address, 8);
  load.pc_hash   = pc_hash;
  load_position  = add(load);
  wait_dispatched(load_position);
  issue_data(store_position, 0);
  issue_load(load_position, 0);
  tick(4);
  issue_store(store_position, 0);
  tick(8);
  require(core[0].replays > replays_before,
          $sformatf("hash %0d: no store-load replay to train the table", pc_hash));
  finish_case();
endtask

task automatic test_park_wait();
  for (int round = 0; round < 4; round++) begin
    longint unsigned address = private_address(round, 0);
    els_op           load;
    longint unsigned store_position;
    longint unsigned load_position;
    int unsigned     replays_before;

    train_wait(address, 100 + round);

    // trained: the load must wait for the older store's address
    store_position = add(new_store(address, 8));
    load           = new_load(address, 8);
    load.pc_hash   = 100 + round;
    load_position  = add(load);
    wait_dispatched(load_position);
    replays_before = core[0].replays;
    issue_data(store_position, 0);
    issue_load(load_position, 0);
    tick(10);
    require(!instance_of(load_position).written_back,
            $sformatf("round %0d: trained load wrote back before the older store address", round));
    issue_store(store_position, 0);
    wait_written_back(load_position);
    require(core[0].replays == replays_before,
            $sformatf("round %0d: trained load was replayed", round));
    finish_case();
  end
  require_counter(WAIT_PARKS, "wait-table park", 4);
endtask

// LR and I/O loads go to the sequencer at the head
task automatic test_park_sequencer();
  for (int round = 0; round < 6; round++) begin
    longint unsigned io_address = IO_BASE + 8 * round;
    longint unsigned address    = private_address(round, 0);
    els_op           lr = core[0].source.make_atomic(OP_LR, address, 8);
    els_op           sc = core[0].source.make_atomic(OP_SC, address, 8);
    longint unsigned first;
    first = add(new_store(io_address, 8));
    void'(add(new_load(io_address, 4, round[0])));
    void'(add(lr));
    void'(add(sc));
    void'(add(new_load(address, 8)));
    wait_dispatched(first + 4);
    finish_case();
  end
  require(nonspec_accepted_count >= 18, $sformatf("only %0d non-speculative requests",
                                                  nonspec_accepted_count));
endtask

// ============================================================================
// Wake in the cycle of the response that names it (fill and refill)
// ============================================================================
task automatic test_wake_same_cycle();
  for (int round = 0; round < 8; round++) begin
    longint unsigned position;
    els_hart_side    side = memory.side[0];
    position = add(new_load(private_address(round, 0), 8));
    wait_dispatched(position);
    side.force_answer     = round[0] ? ANSWER_TLB_MISS : ANSWER_MISS;
    side.force_fill_now   = !round[1];
    side.force_refill_now = !round[1];
    if (round[1]) knobs.fill_latency_min = 1;
    if (round[1]) knobs.fill_latency_max = 1;
    issue_load(position, round % LOAD_PIPES);
    tick();
    wait_written_back(position);
    side.force_fill_now   = 1'b0;
    side.force_refill_now = 1'b0;
    knobs.fill_latency_min = 4;
    knobs.fill_latency_max = 30;
    finish_case();
  end
endtask

// ============================================================================
// Store halves: data before, in and after the S4 cycle, all pipes at once
// ============================================================================
task automatic test_store_halves();
  for (int offset = -2; offset <= 4; offset++) begin
    longint unsigned positions[STORE_PIPES];
    for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
      positions[pipe] = add(new_store(private_address(pipe, 8 * (offset + 2)), 8));
    end
    wait_dispatched(positions[STORE_PIPES-1]);
    if (offset < 0) begin
      for (int port = 0; port < STORE_DATA_PORTS; port++) issue_data(positions[port % STORE_PIPES], port);
      tick(-offset);
    end
    for (int pipe = 0; pipe < STORE_PIPES; pipe++) issue_store(positions[pipe], pipe);
    if (offset >= 0) begin
      tick(offset);
      for (int port = 0; port < STORE_DATA_PORTS; port++) issue_data(positions[port % STORE_PIPES], port);
    end
    tick();
    finish_case();
  end
endtask

// ============================================================================
// Store TLB miss with younger loads waiting on unknown addresses
// ============================================================================
task automatic test_store_tlb_miss();
  for (int round = 0; round < 4; round++) begin
    longint unsigned store_position;
    longint unsigned load_positions[$];
    longint unsigned address = private_address(round + 4, 0);
    els_op           load;
    train_wait(address + 8, 200 + round);
    store_position = add(new_store(address, 8));
    for (int i = 0; i < 4; i++) begin
      load         = new_load(address + 8 * (i % 2), 8);
      load.pc_hash = 200 + round;
      load_positions.push_back(add(load));
    end
    wait_dispatched(load_positions[3]);
    // the page of the store is dropped, so its translation misses
    memory.side[0].pages.delete(address & ~(PAGE_BYTES - 1));
    knobs.tlb_miss_permille = 1000;
    issue_store(store_position, 0);
    issue_data(store_position, 0);
    tick(2);
    knobs.tlb_miss_permille = 0;
    for (int i = 0; i < LOAD_PIPES && i < 4; i++) issue_load(load_positions[i], i);
    tick();
    finish_case();
  end
  require(memory.side[0].tlb_misses >= 4, "no store translation missed");
endtask

// ============================================================================
// Kill and flush at every pipe stage
// ============================================================================
task automatic test_kill_stages();
  for (int stage = 0; stage <= 4; stage++) begin
    for (int mode = 0; mode < 3; mode++) begin
      longint unsigned anchor;
      longint unsigned load_position;
      longint unsigned store_position;
      els_op           anchor_op;
      anchor         = add(new_load(private_address(2, 0), 8));
      load_position  = add(new_load(private_address(3, 8), 8));
      store_position = add(new_store(private_address(3, 16), 8));
      wait_dispatched(store_position);
      core[0].commit_hold = 1'b1;
      issue_load(anchor, 0);
      tick(4);
      issue_load(load_position, LOAD_PIPES - 1);
      issue_store(store_position, STORE_PIPES - 1);
      issue_data(store_position, 0);
      tick(stage);
      anchor_op = instance_of(anchor);
      // mode 0 kills after the anchor, mode 1 kills the load itself, mode 2 flushes
      core[0].forced_kill      = 1'b1;
      core[0].forced_inclusive = (mode == 1);
      core[0].forced_flush     = (mode == 2);
      core[0].forced_kill_rob  = (mode == 1) ? instance_of(load_position).rob : anchor_op.rob;
      tick();
      core[0].commit_hold = 1'b0;
      finish_case();
    end
  end
  require(core[0].kills >= 15, $sformatf("only %0d kills", core[0].kills));
endtask

// ============================================================================
// Store-load violation from each store pipe
// ============================================================================
task automatic test_violation_pipes();
  for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
    for (int size_index = 0; size_index < 4; size_index++) begin
      int unsigned     size = 1 << size_index;
      longint unsigned store_position;
      longint unsigned load_position;
      int unsigned     replays_before = core[0].replays;
      store_position = add(new_store(private_address(pipe, 8 + (8 - size)), size));
      load_position  = add(new_load(private_address(pipe, 8), 8));
      wait_dispatched(load_position);
      issue_data(store_position, pipe % STORE_DATA_PORTS);
      issue_load(load_position, size_index % LOAD_PIPES);
      tick(5);
      issue_store(store_position, pipe);
      tick(6);
      require(core[0].replays == replays_before + 1 &&
              core[0].last_replay_cause == CAUSE_STORE_LOAD,
              $sformatf("store pipe %0d size %0d: %0d replays, expected one store-load replay",
                        pipe, size, core[0].replays - replays_before));
      finish_case();
    end
  end
  require_counter(VIOLATIONS, "store-load replay", 4 * STORE_PIPES);
endtask

// ============================================================================
// Forwarding at every size and offset
// ============================================================================
task automatic test_forward_sizes();
  for (int store_size_index = 0; store_size_index < 4; store_size_index++) begin
    for (int load_size_index = 0; load_size_index < 4; load_size_index++) begin
      int unsigned store_size = 1 << store_size_index;
      int unsigned load_size  = 1 << load_size_index;
      for (int store_offset = 0; store_offset < 8; store_offset += store_size) begin
        for (int load_offset = 0; load_offset < 8; load_offset += load_size) begin
          longint unsigned store_position;
          longint unsigned load_position;
          bit              fp = (load_size == 4) && load_offset[2];
          store_position = add(new_store(private_address(5, store_offset), store_size));
          load_position  = add(new_load(private_address(5, load_offset), load_size,
                                        load_offset[1], fp));
          wait_dispatched(load_position);
          issue_store(store_position, 0);
          issue_data(store_position, 0);
          tick(4);
          issue_load(load_position, (store_offset + load_offset) % LOAD_PIPES);
          tick();
          wait_written_back(load_position);
          finish_case();
        end
      end
    end
  end
endtask

// ============================================================================
// Queue wraparound with full queues
// ============================================================================
task automatic test_queue_wrap();
  run_cycles(cycle_limit);
  require(core[0].load_wraps >= 4 && core[0].store_wraps >= 4,
          $sformatf("only %0d load and %0d store wraps", core[0].load_wraps,
                    core[0].store_wraps));
  require(core[0].full_load_queue_cycles > 0 || core[0].full_store_queue_cycles > 0,
          "the queues never filled");
endtask

// ============================================================================
// Measurements
// ============================================================================
task automatic test_measure_latency();
  int unsigned replay_latency;
  int unsigned loss_latency;

  // load hit, from the cache and forwarded
  for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
    for (int size_index = 0; size_index < 4; size_index++) begin
      int unsigned     size = 1 << size_index;
      longint unsigned store_position;
      longint unsigned position;
      els_op           op;
      position = add(new_load(private_address(pipe, 8), size, 1'b1));
      wait_dispatched(position);
      issue_load(position, pipe);
      tick();
      wait_written_back(position);
      op = instance_of(position);
      $display("MEASURE load hit pipe %0d size %0d: %0d cycles (3)", pipe, size,
               op.writeback_cycle - op.issue_cycle);
      require(op.writeback_cycle - op.issue_cycle == 3,
              $sformatf("load hit pipe %0d: %0d cycles", pipe, op.writeback_cycle - op.issue_cycle));
      finish_case();

      store_position = add(new_store(private_address(pipe, 16), 8));
      position       = add(new_load(private_address(pipe, 16), size));
      wait_dispatched(position);
      issue_store(store_position, 0);
      issue_data(store_position, 0);
      tick(4);
      issue_load(position, pipe);
      tick();
      wait_written_back(position);
      op = instance_of(position);
      $display("MEASURE forwarded load pipe %0d size %0d: %0d cycles (3)", pipe, size,
               op.writeback_cycle - op.issue_cycle);
      require(op.writeback_cycle - op.issue_cycle == 3,
              $sformatf("forwarded load pipe %0d: %0d cycles", pipe,
                        op.writeback_cycle - op.issue_cycle));
      finish_case();
    end
  end

  // store address to store-load replay, each store pipe
  for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
    longint unsigned store_position;
    longint unsigned load_position;
    longint unsigned issued;
    store_position = add(new_store(private_address(6, 0), 8));
    load_position  = add(new_load(private_address(6, 0), 8));
    wait_dispatched(load_position);
    issue_data(store_position, 0);
    issue_load(load_position, 0);
    tick(5);
    measure_replay    = 1'b1;
    replay_seen_cycle = 0;
    issue_store(store_position, pipe);
    tick();
    issued = els_cycle;
    tick(8);
    measure_replay = 1'b0;
    replay_latency = int'(replay_seen_cycle - issued);
    $display("MEASURE store address pipe %0d to replay: %0d cycles (4)", pipe, replay_latency);
    require(replay_seen_cycle != 0 && replay_latency == 4,
            $sformatf("store pipe %0d to replay: %0d cycles", pipe, replay_latency));
    finish_case();
  end

  // line loss to ordering replay: an older load with unknown address keeps
  // the younger performed load unbound
  begin
    longint unsigned older_position;
    longint unsigned younger_position;
    older_position   = add(new_load(private_address(7, 0), 8));
    younger_position = add(new_load(private_address(8, 0), 8));
    wait_dispatched(younger_position);
    issue_load(younger_position, 0);
    tick(5);
    measure_replay    = 1'b1;
    replay_seen_cycle = 0;
    memory.side[0].loss_queue.push_back(els_line(private_address(8, 0)));
    tick(8);
    measure_replay = 1'b0;
    loss_latency   = int'(replay_seen_cycle - memory.side[0].loss_cycle);
    $display("MEASURE line loss to ordering replay: %0d cycles (3)", loss_latency);
    require(replay_seen_cycle != 0 && loss_latency == 3 &&
            core[0].last_replay_cause == CAUSE_ORDERING,
            $sformatf("line loss to ordering replay: %0d cycles, cause %s", loss_latency,
                      core[0].last_replay_cause.name()));
    finish_case();
  end
  require_counter(ORDERING_REPLAYS, "ordering replay", 1);
endtask

// Every pipe and port busy each cycle while loads hit, full groups while
// entries are free, and one store drained per cycle. The queues are first
// filled with issue held, so every pipe has work for a whole burst.
task automatic test_throughput();
  int unsigned window = 2000;
  int unsigned burst = 30;
  int unsigned not_allowed = 0;
  int unsigned cycles_with_room = 0;
  int unsigned short_groups = 0;
  int unsigned drain_bubbles = 0;
  int unsigned latency_other = 0;
  int unsigned issues[LOAD_PIPES + STORE_PIPES + STORE_DATA_PORTS];
  int unsigned least = burst;
  string       counts = "";

  // dispatch until the queues are full
  core[0].random_issue = 1'b0;
  core[0].full_rate    = 1'b1;
  for (int cycle = 0; cycle < 200; cycle++) begin
    tick();
    if (dispatch_status[0].free_loads >= WIDTH && dispatch_status[0].free_stores >= WIDTH &&
        !dispatch_status[0].block) begin
      cycles_with_room++;
      if (dispatch[0].slot[WIDTH-1].valid !== 1'b1) short_groups++;
    end
  end

  // a burst with work for every pipe and port
  foreach (issues[i]) issues[i] = 0;
  core[0].random_issue = 1'b1;
  for (int cycle = 0; cycle < burst; cycle++) begin
    tick();
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) issues[pipe] += load_issue[0][pipe].valid;
    for (int pipe = 0; pipe < STORE_PIPES; pipe++) issues[LOAD_PIPES + pipe] += store_issue[0][pipe].valid;
    for (int port = 0; port < STORE_DATA_PORTS; port++) begin
      issues[LOAD_PIPES + STORE_PIPES + port] += store_data[0][port].valid;
    end
  end

  // steady state
  for (int cycle = 0; cycle < window; cycle++) begin
    tick();
    if (load_allowed[0] !== '1 || store_allowed[0] !== '1) not_allowed++;

    // a committed store waits a few cycles for the drain port, then drains back to back
    if (core[0].drain_pending.size() != 0 && drain[0].valid !== 1'b1 &&
        core[0].drain_pending[0].commit_cycle + 3 < els_cycle) begin
      drain_bubbles++;
    end
  end
  foreach (core[0].latency_count[latency]) begin
    if (latency != 3) latency_other += core[0].latency_count[latency];
  end
  foreach (issues[i]) begin
    counts = {counts, $sformatf(" %0d", issues[i])};
    if (issues[i] < least) least = issues[i];
  end
  $display("MEASURE dispatch: %0d short groups in %0d cycles with room for a group", short_groups,
           cycles_with_room);
  $display("MEASURE issues per load pipe, store pipe and data port in %0d cycles:%s", burst,
           counts);
  $display("MEASURE steady state over %0d cycles: issue not allowed in %0d, drain bubbles %0d, writebacks not at 3 cycles %0d",
           window, not_allowed, drain_bubbles, latency_other);
  require(cycles_with_room > 0, "the queues never had room for a group");
  require(short_groups == 0, $sformatf("%0d short groups with entries free", short_groups));
  require(least == burst, $sformatf("a pipe or port took only %0d of %0d issues", least, burst));
  require(not_allowed == 0, $sformatf("issue not allowed in %0d cycles", not_allowed));
  require(drain_bubbles == 0, $sformatf("%0d cycles without a drain", drain_bubbles));
  require(latency_other == 0, $sformatf("%0d loads not written back in 3 cycles", latency_other));
  core[0].full_rate = 1'b0;
endtask

// ============================================================================
// I/O store, FENCE o,i, I/O load: the store reaches memory before the read
// ============================================================================
task automatic test_fence_io();
  for (int round = 0; round < 4; round++) begin
    longint unsigned load_position;
    int unsigned     drained_before = core[0].reference.stores_drained;
    longint unsigned read_count = nonspec_accepted_count;
    void'(add(new_store(IO_BASE + 8 * round, 8)));
    void'(add(core[0].source.make_fence(FENCE_O, FENCE_I)));
    load_position = add(new_load(IO_BASE + 8 * round, 8));
    wait_dispatched(load_position);
    finish_case();
    require(core[0].reference.stores_drained == drained_before + 1 &&
            nonspec_accepted_count == read_count + 1,
            $sformatf("round %0d: %0d drains and %0d reads", round,
                      core[0].reference.stores_drained - drained_before,
                      nonspec_accepted_count - read_count));
  end
endtask

// Every AMO function at both sizes, and LR/SC pairs
task automatic test_atomics();
  for (int amo = 0; amo < 9; amo++) begin
    for (int size = 4; size <= 8; size += 4) begin
      els_op op = core[0].source.make_atomic(OP_AMO, private_address(amo % 4, 8), size);
      op.amo = amo_function_e'(amo);
      void'(add(new_store(private_address(amo % 4, 8), 8)));
      void'(add(op));
      wait_dispatched(add(new_load(private_address(amo % 4, 8), 8)));
      finish_case();
    end
  end
  require_counter(AMOS, "AMO", 18);
endtask

// ============================================================================
// CONTROL fields: no speculation past unknown store addresses, no forwarding
// ============================================================================
task automatic write_control(logic [63:0] value);
  csr_write_address[0].push_back('0);
  csr_write_data[0].push_back(value);
  tick(3);
endtask

task automatic test_control_fields();
  // speculation off: the loads wait for the older store address
  write_control(64'h1002);
  for (int round = 0; round < 4; round++) begin
    longint unsigned store_position;
    longint unsigned load_position;
    int unsigned     replays_before = core[0].replays;
    store_position = add(new_store(private_address(round, 0), 8));
    load_position  = add(new_load(private_address(round, 8 * round[0]), 8));
    wait_dispatched(load_position);
    issue_data(store_position, 0);
    issue_load(load_position, 0);
    tick(12);
    require(!instance_of(load_position).written_back,
            $sformatf("round %0d: load wrote back past an unknown store address", round));
    issue_store(store_position, 0);
    wait_written_back(load_position);
    require(core[0].replays == replays_before,
            $sformatf("round %0d: replay with speculation off", round));
    finish_case();
  end

  // forwarding off: the load waits until the store drains
  write_control(64'h1001);
  for (int round = 0; round < 4; round++) begin
    longint unsigned store_position;
    longint unsigned load_position;
    int unsigned     drained_before;
    store_position = add(new_store(private_address(round, 16), 8));
    load_position  = add(new_load(private_address(round, 16), 1 << round));
    wait_dispatched(load_position);
    core[0].commit_hold = 1'b1;
    issue_store(store_position, 0);
    issue_data(store_position, 0);
    tick(4);
    drained_before = core[0].reference.stores_drained;
    issue_load(load_position, 0);
    tick(12);
    require(!instance_of(load_position).written_back,
            $sformatf("round %0d: load forwarded with forwarding off", round));
    core[0].commit_hold = 1'b0;
    wait_written_back(load_position);
    require(core[0].reference.stores_drained > drained_before,
            $sformatf("round %0d: load wrote back before its store drained", round));
    finish_case();
  end
  write_control(64'h1003);
endtask

// ============================================================================
// Flush in each cycle of an AMO, LR, SC and I/O load at the head
// ============================================================================
// A flush before the first acceptance cancels the operation, which runs
// again; one in the cycle of the acceptance leaves it to finish. The flush
// never comes while head performing is high.
task automatic test_flush_atomic();
  for (int kind = 0; kind < 4; kind++) begin
    for (int delay = 0; delay < 14; delay++) begin
      longint unsigned address = private_address(kind, 8);
      longint unsigned position;
      els_op           op;
      int unsigned     waited = 0;
      case (kind)
        0: op = core[0].source.make_atomic(OP_AMO, address, 8);
        1: op = core[0].source.make_atomic(OP_LR, address, 8);
        2: begin
          void'(add(core[0].source.make_atomic(OP_LR, address, 8)));
          op = core[0].source.make_atomic(OP_SC, address, 8);
        end
        default: op = new_load(IO_BASE + 8 * delay, 8);
      endcase
      if (kind == 0) op.amo = AMO_ADD;
      position = add(op);
      void'(add(new_load(address, 8)));
      wait_dispatched(position + 1);
      core[0].random_issue = 1'b1;

      // wait until the operation is the head, then flush after the delay
      while (core[0].head_op() != instance_of(position) && waited < CASE_TIMEOUT) begin
        tick();
        waited++;
      end
      tick(delay);
      if (!core[0].head_performing && instance_of(position) != null &&
          instance_of(position).nonspec_requests == 0) begin
        core[0].forced_kill  = 1'b1;
        core[0].forced_flush = 1'b1;
        tick();
        core[0].forced_flush = 1'b0;
      end
      finish_case();
    end
  end
  require(core[0].flushes >= 10, $sformatf("only %0d flushes", core[0].flushes));
endtask

// ============================================================================
// Commit limit while a line-loss check is in flight
// ============================================================================
// Load B of line X performs past an open fence whose older load A of line Y
// performs late. A loss of X comes 0 to 5 cycles after A enters L1, so the
// fence performs before, in or after the loss cycle and each stage of the
// check holds the only clamp on B in one of the offsets. The core commits
// at the first cycle the limit allows, so a limit that passes B in any cycle
// between the loss and the kill that answers B's replay lets B commit, and
// the replay then names a load that has left the ROB.
localparam int unsigned LIMIT_OFFSETS = 6;

task automatic test_limit_in_flight();
  int unsigned ordering_before = core[0].replays_ordering;
  for (int round = 0; round < 2 * LIMIT_OFFSETS; round++) begin
    int unsigned     offset = round % LIMIT_OFFSETS;
    bit [3:0]        sets = (round < LIMIT_OFFSETS) ? FENCE_R : (FENCE_R | FENCE_W);
    longint unsigned older_position;
    longint unsigned younger_position;
    older_position = add(new_load(private_address(10, 8), 8));
    void'(add(core[0].source.make_fence(sets, sets)));
    younger_position = add(new_load(private_address(11, 16), 8));
    wait_dispatched(younger_position);
    issue_load(younger_position, 0);
    tick();
    wait_written_back(younger_position);
    tick(2);
    issue_load(older_position, LOAD_PIPES - 1);
    tick(offset);
    memory.side[0].loss_queue.push_back(els_line(private_address(11, 16)));
    tick(12);
    finish_case();
  end
  $display("MEASURE limit in flight: %0d ordering replays in %0d rounds",
           core[0].replays_ordering - ordering_before, 2 * LIMIT_OFFSETS);
  require(core[0].replays_ordering - ordering_before >= 2,
          $sformatf("only %0d ordering replays, the losses never met an open fence",
                    core[0].replays_ordering - ordering_before));
endtask

// ============================================================================
// Reference program beside a hart that writes its lines
// ============================================================================
// Hart 0 runs a program trace whose nodes fill one line each of a pool, and
// hart 1 stores into the first two doublewords of random pool lines until
// hart 0 is done. Those words are read by the program but never hold its
// pointers, so every other load keeps the reference simulator's value while
// the stores take the lines from hart 0 in the middle of its chains.
localparam longint unsigned SHARED_POOL       = 64'h0002_8000;
localparam int unsigned     SHARED_POOL_LINES = 64;
localparam int unsigned     WRITER_BATCH      = 32;

task automatic test_program_shared();
  els_trace_program trace;
  string            path;
  int unsigned      writes = 0;
  int unsigned      ordering_before = core[0].replays_ordering;

  if (!$value$plusargs("program=%s", path)) path = "";
  trace = new(path);
  if (!trace.read()) return;
  trace.preload(memory.memory);
  trace.feed(core[0].source);

  while (!core[0].idle() && els_cycle < cycle_limit) begin
    if (core[1].source.script.size() < WRITER_BATCH) begin
      for (int i = 0; i < WRITER_BATCH; i++) begin
        longint unsigned address = SHARED_POOL + LINE_BYTES * random.below(SHARED_POOL_LINES) +
                                   8 * random.below(2);
        int unsigned     size = random.chance(500) ? 8 : 4;
        if (size == 4) address += 4 * random.below(2);
        core[1].source.add(core[1].source.make_store(address, size));
        writes++;
      end
    end
    tick();
  end
  quiesce(CASE_TIMEOUT);
  trace.check(core[0], memory.memory);
  $display("MEASURE program beside a writer: %0d stores queued on hart 1, %0d ordering replays on hart 0",
           writes, core[0].replays_ordering - ordering_before);
  require(trace.loads_foreign != 0, "no load of the program read a word the writer changed");
endtask

`include "els_tb_model_cases.svh"
`include "els_tb_atomic_cases.svh"
`include "els_tb_mutant_cases.svh"
`include "els_tb_reset_cases.svh"
`include "els_tb_coverage_cases.svh"
`include "els_tb_corner_cases.svh"
`include "els_tb_proof_cases.svh"

// ============================================================================
// Dispatch of the directed tests
// ============================================================================
task automatic run_directed(string name);
  case (name)
    "park_miss", "park_tlb", "park_retry", "park_partial", "park_data":
      fork test_park_conditions(name); join
    "park_wait":       fork test_park_wait(); join
    "park_sequencer":  fork test_park_sequencer(); join
    "wake_same_cycle": fork test_wake_same_cycle(); join
    "store_halves":    fork test_store_halves(); join
    "store_tlb_miss":  fork test_store_tlb_miss(); join
    "kill_stages":     fork test_kill_stages(); join
    "violation_pipes": fork test_violation_pipes(); join
    "forward_sizes":   fork test_forward_sizes(); join
    "queue_wrap":      fork test_queue_wrap(); join
    "measure_latency": fork test_measure_latency(); join
    "throughput":      fork test_throughput(); join
    "fence_io":        fork test_fence_io(); join
    "atomics":         fork test_atomics(); join
    "control_fields":  fork test_control_fields(); join
    "flush_atomic":    fork test_flush_atomic(); join
    "model_fill_l2":           fork test_model_fill_l2(); join
    "model_kill_after_replay": fork test_model_kill_after_replay(); join
    "model_search_bypass":     fork test_model_search_bypass(); join
    "model_l3_search":         fork test_model_l3_search(); join
    "model_forward_drain":     fork test_model_forward_drain(); join
    "loss_timing":             fork test_loss_timing(); join
    "fence_between_loads":     fork test_fence_between_loads(); join
    "younger_load_amo":        fork test_younger_load_amo(); join
    "sc_reservation":          fork test_sc_reservation(); join
    "io_order":                fork test_io_order(); join
    "measure_loss":            fork test_measure_loss(); join
    "hold_agent":              fork test_hold_agent(); join
    "counter_carry":           fork test_counter_carry(); join
    "park_neighbours":         fork test_park_neighbours(); join
    "barrier_kinds":           fork test_barrier_kinds(); join
    "limit_in_flight":         fork test_limit_in_flight(); join
    "program_shared":          fork test_program_shared(); join
    default: begin
      if (reset_case(name)) run_reset_case(name);
      else if (coverage_case(name)) run_coverage_case(name);
      else if (corner_case(name)) run_corner_case(name);
      else if (proof_case(name)) run_proof_case(name);
    end
  endcase
endtask
