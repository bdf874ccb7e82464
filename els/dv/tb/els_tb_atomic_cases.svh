// ============================================================================
// els_tb_atomic_cases.svh : atomics, reservations and line-loss measurements
// ============================================================================

localparam longint unsigned ATOMIC_BASE       = 64'h0000_0020_0000;
localparam int unsigned     ATOMIC_HASH_BASE  = 768;
localparam int unsigned     HOLD_CYCLES       = 64;
localparam int unsigned     HOLD_FALL_LIMIT   = 2;
localparam int unsigned     INCREMENTS        = 16;
localparam int unsigned     INCREMENT_CYCLES  = 100;
localparam int unsigned     LOSS_WINDOW_LARGE = 32;
localparam int unsigned     LOSS_WINDOW_SMALL = 400;
localparam int unsigned     LOSS_LINES        = 16;

int unsigned atomic_page;
int unsigned atomic_hash;

function automatic longint unsigned atomic_address(int unsigned offset = 0);
  return ATOMIC_BASE + longint'(atomic_page++) * PAGE_BYTES + offset;
endfunction

function automatic els_op atomic_load(longint unsigned address, int unsigned size = 8);
  els_op op = new_load(address, size);
  op.pc_hash = ATOMIC_HASH_BASE + atomic_hash;
  atomic_hash = (atomic_hash + 1) % 256;
  return op;
endfunction

function automatic els_op atomic_op(els_kind_e kind, longint unsigned address, int unsigned size);
  return core[0].source.make_atomic(kind, address, size);
endfunction

task automatic wait_committed(longint unsigned position, string what);
  int unsigned waited = 0;
  els_op       op = instance_of(position);
  while (op != null && op.commit_cycle == 0) begin
    tick();
    if (++waited > CASE_TIMEOUT) begin
      els_fail($sformatf("%s: %s never committed", what, op.describe()));
      end_test();
    end
  end
endtask

// Expected word after an AMO on a private word, in the lanes of the word
function automatic longint unsigned amo_word_after(els_op amo, longint unsigned word);
  longint unsigned old    = els_raw(word, amo.address, amo.size);
  longint unsigned result = els_amo_result(amo.amo, old, amo.data, amo.size);
  longint unsigned lanes  = (amo.size == 8) ? '1 : 64'hFFFF_FFFF;
  int unsigned     shift  = 8 * (amo.address & 7);
  return (word & ~(lanes << shift)) | ((result & lanes) << shift);
endfunction

// ============================================================================
// Younger load to an AMO's word
// ============================================================================
// The load issues before the AMO's address is known (it hits the old value
// and must be replayed by the AMO's violation search) or after it (it parks
// until the AMO entry drains). Either way the committed value is the one
// the AMO wrote. An SC round does the same behind an LR.
task automatic test_younger_load_amo();
  for (int kind = 0; kind < 2; kind++) begin
    for (int order = 0; order < 2; order++) begin
      for (int load_pipe = 0; load_pipe < LOAD_PIPES; load_pipe++) begin
        longint unsigned address = atomic_address(8 * (load_pipe + 1));
        longint unsigned word_before = memory.memory.read_word(address);
        longint unsigned atomic_position;
        longint unsigned load_position;
        els_op           atomic;
        els_op           load_op;
        els_op           first_load;
        longint unsigned expected;
        string           what = $sformatf("%s, load issued %s its address, load pipe %0d",
                                          kind ? "SC" : "AMO", order ? "after" : "before",
                                          load_pipe);

        if (kind) void'(add(atomic_op(OP_LR, address, 8)));
        atomic = atomic_op(kind ? OP_SC : OP_AMO, address, (kind || load_pipe % 2 == 0) ? 8 : 4);
        if (!kind) atomic.amo = amo_function_e'((load_pipe + 3 * order) % 9);
        atomic_position = add(atomic);
        load_position   = add(atomic_load(address));
        wait_dispatched(load_position);
        first_load = instance_of(load_position);
        if (kind) begin
          issue_load(atomic_position - 1, 0);
          tick();
        end
        issue_data(atomic_position, 0);
        if (order) begin
          issue_store(atomic_position, 0);
          tick(4);
          issue_load(load_position, load_pipe);
        end else begin
          issue_load(load_position, load_pipe);
          tick(4);
          issue_store(atomic_position, 0);
        end
        tick();
        finish_case();

        atomic  = instance_of(atomic_position);
        load_op = instance_of(load_position);
        if (atomic == null || load_op == null || load_op.commit_cycle == 0) begin
          els_fail($sformatf("%s: the operations did not commit", what));
          continue;
        end
        if (kind) begin
          expected = (atomic.value == 0) ? atomic.data : word_before;
        end else begin
          expected = amo_word_after(atomic, word_before);
        end
        require(load_op.value == expected,
                $sformatf("%s: load returned %016h, the %s left %016h", what, load_op.value,
                          kind ? "SC" : "AMO", expected));
        if (kind == 0 || atomic.value == 0) begin
          els_coherent_memory memory_model = memory.memory;
          longint unsigned    written;
          written = memory_model.history[address][memory_model.history[address].size() - 1].cycle;
          require(load_op.writeback_cycle > written,
                  $sformatf("%s: load wrote back in cycle %0d, the atomic wrote in %0d", what,
                            load_op.writeback_cycle, written));
        end
        require(memory.memory.read_word(address) == expected,
                $sformatf("%s: memory holds %016h, expected %016h", what,
                          memory.memory.read_word(address), expected));
        if (first_load.replay_raised) begin
          reached($sformatf("load %s the atomic address replayed", order ? "after" : "before"));
        end else begin
          reached($sformatf("load %s the atomic address not replayed", order ? "after" : "before"));
        end
      end
    end
  end
  report_reached();
endtask

// ============================================================================
// Reservation hold monitor
// ============================================================================
// Samples the hold output after each falling-edge step. The hold must rise
// in the cycle after an LR read is accepted, name the LR's line and stay no
// longer than 64 cycles.
bit              hold_monitor_on;
longint unsigned hold_lr_accept;
longint unsigned hold_lr_line;
longint unsigned hold_first_cycle;
longint unsigned hold_last_cycle;
int unsigned     hold_rises;
int unsigned     hold_late;

task automatic monitor_hold();
  bit was_valid = 1'b0;
  forever begin
    @(negedge clk_i);
    #1;
    if (!hold_monitor_on) begin
      was_valid = 1'b0;
      continue;
    end
    if (reservation_hold[0].valid === 1'b1) begin
      longint unsigned line = longint'(reservation_hold[0].line) << 6;
      if (!was_valid) begin
        hold_first_cycle = els_cycle;
        hold_rises++;
        if (els_cycle != hold_lr_accept + 1) begin
          hold_late++;
          els_fail($sformatf("hold rose in cycle %0d, LR read accepted in %0d", els_cycle,
                             hold_lr_accept));
        end
      end
      if (line != hold_lr_line) begin
        els_fail($sformatf("hold names line %0h, the LR read line %0h", line, hold_lr_line));
      end
      if (els_cycle > hold_lr_accept + HOLD_CYCLES) begin
        els_fail($sformatf("hold valid %0d cycles after the LR read was accepted",
                           els_cycle - hold_lr_accept));
      end
      hold_last_cycle = els_cycle;
    end
    was_valid = reservation_hold[0].valid === 1'b1;
  end
endtask

// Records the acceptance of each LR read of hart 0 for the monitor
task automatic follow_lr(longint unsigned position);
  int unsigned waited = 0;
  els_op       op = instance_of(position);
  while (op != null && op.nonspec_requests == 0) begin
    tick();
    if (++waited > CASE_TIMEOUT) begin
      els_fail($sformatf("%s: LR read never accepted", op.describe()));
      end_test();
    end
  end
  if (op != null) begin
    hold_lr_accept = op.accept_cycle;
    hold_lr_line   = els_line(op.address);
  end
endtask

task automatic require_hold_low(longint unsigned from, string what);
  require(reservation_hold[0].valid !== 1'b1 || els_cycle <= from + HOLD_FALL_LIMIT,
          $sformatf("%s: hold still valid %0d cycles later", what, els_cycle - from));
endtask

// One LR, then an SC of the address given, with an optional loss of the
// LR's line between them; returns the SC's instance.
task automatic lr_then_sc(longint unsigned lr_address, longint unsigned sc_address, bit lose,
                          int unsigned gap, output els_op sc);
  longint unsigned lr_position;
  longint unsigned sc_position;
  els_op           lr;
  lr_position = add(atomic_op(OP_LR, lr_address, 8));
  sc_position = add(atomic_op(OP_SC, sc_address, 8));
  wait_dispatched(sc_position);
  issue_load(lr_position, 0);
  issue_store(sc_position, 0);
  tick();
  follow_lr(lr_position);
  lr = instance_of(lr_position);
  wait_written_back(lr_position);
  if (lose) begin
    tick(2);
    memory.side[0].loss_queue.push_back(els_line(lr_address));
    tick(HOLD_FALL_LIMIT + 2);
    require(reservation_hold[0].valid !== 1'b1 &&
            hold_last_cycle <= memory.side[0].loss_cycle + HOLD_FALL_LIMIT,
            $sformatf("hold valid until cycle %0d after a loss of the reserved line in %0d",
                      hold_last_cycle, memory.side[0].loss_cycle));
    $display("MEASURE hold after the loss in cycle %0d: last valid in %0d", memory.side[0].loss_cycle,
             hold_last_cycle);
  end
  tick(gap);
  issue_data(sc_position, 0);
  tick();
  sc = instance_of(sc_position);
  wait_written_back(sc_position);
  wait_committed(sc_position, "SC");
  if (sc.nonspec_requests != 0) begin
    tick(HOLD_FALL_LIMIT + 1);
    require(reservation_hold[0].valid !== 1'b1, "hold still valid after the SC's write");
  end
endtask

// A failing SC sends no write, answers 1 and leaves memory alone
function automatic void require_sc_failed(els_op sc, longint unsigned word_before, string what);
  if (sc == null) begin
    els_fail($sformatf("%s: SC lost", what));
    return;
  end
  require(sc.nonspec_requests == 0,
          $sformatf("%s: %s sent %0d conditional writes", what, sc.describe(),
                    sc.nonspec_requests));
  require(sc.value == 1, $sformatf("%s: SC result %0h, expected 1", what, sc.value));
  require(memory.memory.read_word(sc.address) == word_before,
          $sformatf("%s: memory at %0h changed to %016h", what, sc.address,
                    memory.memory.read_word(sc.address)));
endfunction

// ============================================================================
// Reservation: lost line, other line, cleared by an SC, hold timing, progress
// ============================================================================
task automatic test_sc_reservation();
  els_op sc;

  hold_monitor_on = 1'b1;
  fork
    monitor_hold();
  join_none

  for (int round = 0; round < 4; round++) begin
    longint unsigned address = atomic_address(8 * round);
    longint unsigned other   = atomic_address(8 * round);
    longint unsigned word_before;

    // the reserved line is lost between LR and SC
    word_before = memory.memory.read_word(address);
    lr_then_sc(address, address, 1'b1, round, sc);
    require_sc_failed(sc, word_before, $sformatf("round %0d, loss before the SC", round));
    finish_case();

    // the SC names another line
    word_before = memory.memory.read_word(other);
    lr_then_sc(address, other, 1'b0, round, sc);
    require_sc_failed(sc, word_before, $sformatf("round %0d, SC to another line", round));
    finish_case();

    // the failed SC cleared the reservation, so the next SC fails too
    begin
      longint unsigned position;
      word_before = memory.memory.read_word(address);
      position = add(atomic_op(OP_SC, address, 8));
      wait_dispatched(position);
      finish_case();
      require_sc_failed(instance_of(position), word_before,
                        $sformatf("round %0d, SC after a failed SC", round));
    end

    // no loss and a long gap: the hold ends within 64 cycles, the SC succeeds
    word_before = memory.memory.read_word(address);
    lr_then_sc(address, address, 1'b0, round ? 90 : 4, sc);
    $display("MEASURE hold: LR read accepted in %0d, hold valid from %0d to %0d (%0d cycles)",
             hold_lr_accept, hold_first_cycle, hold_last_cycle,
             hold_last_cycle - hold_first_cycle + 1);
    require(sc != null && sc.value == 0 && sc.nonspec_requests == 1,
            $sformatf("round %0d: SC after an undisturbed LR failed", round));
    require(hold_first_cycle == hold_lr_accept + 1, $sformatf("round %0d: hold not seen", round));
    finish_case();
  end

  test_lr_sc_progress();
  hold_monitor_on = 1'b0;
  require(hold_rises >= 8, $sformatf("hold rose only %0d times", hold_rises));
endtask

// ----------------------------------------------------------------------------
// LR/SC increment loop against a competing hart
// ----------------------------------------------------------------------------
// Hart 1 stores to the other words of the counter's line whenever it can.
// The memory side defers those writes while hart 0's hold is valid, and
// also in the cycle of the LR read's acceptance, which the hold output
// cannot cover because it rises one cycle later.
bit competitor_on;
int unsigned competitor_stores;

task automatic run_competitor(longint unsigned line);
  els_core rival = core[1];
  rival.source.idle = 1'b0;
  rival.full_rate   = 1'b1;
  while (competitor_on) begin
    while (rival.source.script.size() < 32) begin
      els_op store = rival.source.make_store(line + 8 * (1 + competitor_stores % 7), 8);
      rival.source.add(store);
      competitor_stores++;
    end
    tick();
  end
endtask

task automatic test_lr_sc_progress();
  longint unsigned counter = SHARED_BASE + 5 * LINE_BYTES;
  longint unsigned start_value = memory.memory.read_word(counter);
  longint unsigned start_cycle;
  longint unsigned rival_drains;
  int unsigned     successes = 0;
  int unsigned     failures = 0;
  int unsigned     waited = 0;

  memory.side[0].defer_at_lr = 1'b1;
  competitor_on = 1'b1;
  fork
    run_competitor(counter);
  join_none
  tick(50);
  rival_drains = core[1].reference.stores_drained;
  require(rival_drains > 10, $sformatf("the competing hart drained only %0d stores", rival_drains));

  start_cycle = els_cycle;
  while (successes < INCREMENTS && els_cycle < start_cycle + INCREMENTS * INCREMENT_CYCLES) begin
    longint unsigned lr_position;
    longint unsigned sc_position;
    els_op           lr;
    els_op           sc;
    lr_position = add(atomic_op(OP_LR, counter, 8));
    sc_position = add(atomic_op(OP_SC, counter, 8));
    wait_dispatched(sc_position);
    issue_load(lr_position, 0);
    issue_store(sc_position, 0);
    tick();
    follow_lr(lr_position);
    wait_written_back(lr_position);
    lr = instance_of(lr_position);
    sc = instance_of(sc_position);
    sc.data = lr.value + 1;
    issue_data(sc_position, 0);
    tick();
    wait_committed(sc_position, "increment loop");
    if (sc.value == 0) successes++;
    else failures++;
  end
  rival_drains = core[1].reference.stores_drained - rival_drains;
  competitor_on = 1'b0;

  $display("MEASURE LR/SC loop: %0d increments, %0d SC failures in %0d cycles (bound %0d), competing hart drained %0d stores",
           successes, failures, els_cycle - start_cycle, INCREMENTS * INCREMENT_CYCLES,
           rival_drains);
  require(successes == INCREMENTS,
          $sformatf("only %0d of %0d increments within %0d cycles", successes, INCREMENTS,
                    INCREMENTS * INCREMENT_CYCLES));
  require(rival_drains > successes,
          $sformatf("the competing hart drained only %0d stores during the loop", rival_drains));
  finish_case();
  while (!core[1].idle() && waited++ < CASE_TIMEOUT) tick();
  require(core[1].idle(), "the competing hart did not drain");
  memory.side[0].defer_at_lr = 1'b0;
  require(memory.memory.read_word(counter) == start_value + successes,
          $sformatf("counter %016h after %0d increments from %016h",
                    memory.memory.read_word(counter), successes, start_value));
endtask

// ============================================================================
// I/O store, FENCE o,i, I/O load with the drain port held back
// ============================================================================
// fence_io runs the sequence with the drain port always ready. Here the
// port refuses the store until well after the fence and the load reach the
// head, and the load is issued before or after the store commits. The I/O
// read must be accepted only after the store was.
task automatic test_io_order();
  for (int round = 0; round < 2 * LOAD_PIPES; round++) begin
    longint unsigned store_position;
    longint unsigned load_position;
    longint unsigned io_address = IO_BASE + 64 + 8 * round;
    int unsigned     drained_before = core[0].reference.stores_drained;
    longint unsigned drain_cycle = 0;
    int unsigned     waited = 0;
    els_op           load_op;

    knobs.drain_ready_permille = 0;
    store_position = add(new_store(io_address, 8));
    void'(add(core[0].source.make_fence(FENCE_O, FENCE_I)));
    load_position = add(new_load(io_address, 1 << (round % 4)));
    wait_dispatched(load_position);
    load_op = instance_of(load_position);
    if (round < LOAD_PIPES) begin
      issue_load(load_position, round);
      tick();
    end
    core[0].random_issue = 1'b1;
    tick(30);
    require(load_op.nonspec_requests == 0,
            $sformatf("round %0d: I/O read accepted while the I/O store waits to drain", round));
    knobs.drain_ready_permille = 1000;
    while (load_op.nonspec_requests == 0 && waited++ < CASE_TIMEOUT) begin
      tick();
      if (drain_cycle == 0 && core[0].reference.stores_drained != drained_before) begin
        drain_cycle = els_cycle;
      end
    end
    finish_case();
    $display("MEASURE round %0d: I/O store drained in %0d, I/O read accepted in %0d", round,
             drain_cycle, load_op.accept_cycle);
    require(drain_cycle != 0 && load_op.nonspec_requests == 1 &&
            load_op.accept_cycle > drain_cycle,
            $sformatf("round %0d: I/O store drained in %0d, I/O read accepted in %0d", round,
                      drain_cycle, load_op.accept_cycle));
  end
endtask

// ============================================================================
// Line loss to replay latency, and commit rate under losses and stores
// ============================================================================
// Predecessors of the lost load: an older load of another line with its
// address unknown, an older load of the same line parked on a retry, and a
// fence behind an older load that misses.
task automatic measure_loss_latency();
  for (int predecessor = 0; predecessor < 3; predecessor++) begin
    for (int load_pipe = 0; load_pipe < LOAD_PIPES; load_pipe++) begin
      longint unsigned address = atomic_address(16);
      longint unsigned other = atomic_address(8);
      longint unsigned older_position;
      longint unsigned load_position;
      els_op           load_op;
      int unsigned     latency;
      string           what = $sformatf("%s, load pipe %0d",
                                        predecessor == 0 ? "older load of unknown address" :
                                        (predecessor == 1 ? "older load of the line parked" :
                                                            "fence behind a miss"), load_pipe);

      older_position = add(atomic_load(predecessor == 1 ? address + 8 : other));
      if (predecessor == 2) begin
        void'(add(core[0].source.make_fence(FENCE_R | FENCE_W, FENCE_R | FENCE_W)));
      end
      load_position = add(atomic_load(address));
      wait_dispatched(load_position);
      load_op = instance_of(load_position);
      if (predecessor != 0) begin
        knobs.fill_latency_min = 60;
        knobs.fill_latency_max = 60;
        memory.side[0].force_answer = (predecessor == 1) ? ANSWER_RETRY : ANSWER_MISS;
        issue_load(older_position, (load_pipe + 1) % LOAD_PIPES);
        tick(2);
        knobs.fill_latency_min = 4;
        knobs.fill_latency_max = 30;
      end
      issue_load(load_position, load_pipe);
      tick(4);
      measure_replay    = 1'b1;
      replay_seen_cycle = 0;
      memory.side[0].loss_queue.push_back(els_line(address));
      tick(8);
      measure_replay = 1'b0;
      latency = int'(replay_seen_cycle - memory.side[0].loss_cycle);
      $display("MEASURE line loss to ordering replay, %s: %0d cycles (3)", what, latency);
      require(replay_seen_cycle != 0 && latency == 3 && load_op.replay_raised &&
              core[0].last_replay_cause == CAUSE_ORDERING,
              $sformatf("%s: replay %0d cycles after the loss, cause %s", what, latency,
                        core[0].last_replay_cause.name()));
      finish_case();
    end
  end
endtask

// Each cycle the test offers LOAD_PIPES loads and STORE_PIPES stores, and
// presents a loss of the line that the loads in L3 read. The loads of one
// cycle share a line of their own, and a line comes back only after its
// older loads have committed, so every loss meets performed loads without
// an ordering predecessor. The check clamps the limit at those loads for a
// few cycles and replays nothing, so older loads go on committing. Every
// stage has a fixed latency, so in steady state exactly LOAD_PIPES loads
// commit per cycle. The window is short on the large build, because two
// stores a cycle against one drain a cycle fill the store queue.
task automatic measure_loss_throughput();
  int unsigned     window = (STORE_PIPES > 1) ? LOSS_WINDOW_LARGE : LOSS_WINDOW_SMALL;
  int unsigned     warmup = 12;
  int unsigned     replays_before = core[0].replays;
  int unsigned     loads_before;
  int unsigned     offered = 0;
  int unsigned     store_busy = 0;
  int unsigned     losses = 0;
  int unsigned     short_cycles = 0;
  int unsigned     losses_met = 0;
  int unsigned     limit_cycles = 0;
  int unsigned     previous_loads;
  longint unsigned serial = 0;

  core[0].random_issue = 1'b1;
  core[0].full_rate    = 1'b1;
  for (int cycle = 0; cycle < int'(warmup + window); cycle++) begin
    for (int i = 0; i < int'(LOAD_PIPES); i++) begin
      els_op load = atomic_load(private_address(1 + cycle % LOSS_LINES, 8 * i), 8);
      load.pc_hash = ATOMIC_HASH_BASE + 256 + i;
      void'(add(load));
      serial++;
    end
    for (int i = 0; i < int'(STORE_PIPES); i++) begin
      void'(add(new_store(private_address(2 * LOSS_LINES + (serial + i) % 6, 8 * i), 8)));
    end
    if (cycle >= 3) begin
      memory.side[0].loss_queue.push_back(els_line(private_address(1 + (cycle - 3) % LOSS_LINES,
                                                                   0)));
    end
    previous_loads = core[0].committed_loads;
    if (cycle == int'(warmup)) loads_before = previous_loads;
    tick();
    if (cycle >= int'(warmup)) begin
      offered += LOAD_PIPES;
      losses += memory.side[0].loss_valid;
      if (store_issue[0][STORE_PIPES-1].valid && store_issue[0][0].valid) store_busy++;
      if (core[0].committed_loads - previous_loads != LOAD_PIPES) short_cycles++;
      if (commit_limit[0].valid === 1'b1) limit_cycles++;
      if (memory.side[0].loss_valid) begin
        foreach (core[0].rob[index]) begin
          els_op op = core[0].rob[index];
          if (!op.other && op.kind == OP_LOAD && op.issue_cycle + 2 <= els_cycle &&
              els_line(op.address) == memory.side[0].loss_line) begin
            losses_met++;
            break;
          end
        end
      end
    end
  end
  loads_before = core[0].committed_loads - loads_before;
  $display("MEASURE loss every cycle: %0d loads committed in %0d cycles (%0d offered, %0d per cycle required), %0d cycles not at %0d, store pipes all busy %0d cycles, %0d losses, %0d of them on a performed load, commit limit valid %0d cycles",
           loads_before, window, offered, LOAD_PIPES, short_cycles, LOAD_PIPES, store_busy,
           losses, losses_met, limit_cycles);
  require(loads_before == LOAD_PIPES * window,
          $sformatf("%0d loads committed in %0d cycles, expected %0d", loads_before, window,
                    LOAD_PIPES * window));
  require(store_busy == window, $sformatf("store pipes all busy in %0d of %0d cycles", store_busy,
                                          window));
  require(losses == window && losses_met == window,
          $sformatf("a loss in %0d of %0d cycles, %0d on a performed load", losses, window,
                    losses_met));
  require(core[0].replays == replays_before,
          $sformatf("%0d replays without an ordering predecessor", core[0].replays - replays_before));
  core[0].full_rate = 1'b0;
  finish_case();
endtask

task automatic test_measure_loss();
  measure_loss_latency();
  measure_loss_throughput();
endtask
