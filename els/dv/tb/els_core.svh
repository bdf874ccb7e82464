// ============================================================================
// els_core.svh : per-hart core model around the load-store unit
// ============================================================================

class els_replay_answer;
  longint unsigned rob;
  longint unsigned due;
endclass

class els_core;
  localparam int unsigned WIDTH       = els_config_pkg::WIDTH;
  localparam int unsigned ROB_N       = els_config_pkg::ROB_ENTRIES;
  localparam int unsigned LOAD_N      = els_config_pkg::LOAD_QUEUE_ENTRIES;
  localparam int unsigned STORE_N     = els_config_pkg::STORE_QUEUE_ENTRIES;
  localparam int unsigned LOAD_PIPES  = els_config_pkg::LOAD_PIPES;
  localparam int unsigned STORE_PIPES = els_config_pkg::STORE_PIPES;
  localparam int unsigned DATA_PORTS  = els_config_pkg::STORE_DATA_PORTS;

  int unsigned       hart;
  els_knobs          knobs;
  els_random         random;
  els_program        source;
  els_hart_reference reference;
  els_perform_window window;

  // ==========================================================================
  // Model state
  // ==========================================================================
  // Queue positions are serial numbers that only grow; the port value is the
  // serial modulo twice the size, with the wrap bit on top.
  els_op             rob[$];
  els_op             by_rob[longint unsigned];
  longint unsigned   rob_head;
  longint unsigned   rob_tail;
  longint unsigned   load_head;
  longint unsigned   load_tail;
  longint unsigned   store_head;
  longint unsigned   store_tail;
  longint unsigned   fetch_position;

  // wrong path after a mispredicted branch
  bit                wrong_path;
  els_op             branch;
  longint unsigned   branch_resolve;
  longint unsigned   resume_position;

  els_replay_answer  replay_answers[$];
  els_op             last_instance[longint unsigned];
  els_op             drain_pending[$];

  // operations whose non-speculative access was answered with a fault
  bit                nonspec_faulted[longint unsigned];
  longint unsigned   fault_trap_cycle;

  // ==========================================================================
  // Inputs seen this cycle
  // ==========================================================================
  int unsigned       free_loads;
  int unsigned       free_stores;
  bit                dispatch_block;
  bit                load_allowed[LOAD_PIPES];
  bit                store_allowed[STORE_PIPES];
  bit                limit_valid;
  longint unsigned   limit;
  bit                nonspec_busy;
  longint unsigned   replay_outstanding;
  bit                released_maybe;
  longint unsigned   released_entry;
  bit                head_performing;

  // ==========================================================================
  // Outputs for this cycle
  // ==========================================================================
  els_op             slot[WIDTH];
  els_op             load_issue[LOAD_PIPES];
  els_op             store_issue[STORE_PIPES];
  els_op             data_issue[DATA_PORTS];
  int unsigned       commit_loads;
  int unsigned       commit_stores;
  longint unsigned   commit_head;
  bit                kill_valid;
  bit                kill_inclusive;
  bit                kill_flush;
  longint unsigned   kill_rob;
  bit                dropped_group;

  // ==========================================================================
  // Test controls
  // ==========================================================================
  bit                random_issue;
  bit                random_kills;
  bit                commit_hold;
  bit                first_cycle_due;
  bit                full_rate;
  els_op             forced_load[LOAD_PIPES];
  els_op             forced_store[STORE_PIPES];
  els_op             forced_data[DATA_PORTS];
  bit                forced_kill;
  bit                forced_inclusive;
  bit                forced_flush;
  longint unsigned   forced_kill_rob;
  bit                interrupt_request;

  // ==========================================================================
  // Statistics
  // ==========================================================================
  longint unsigned   last_commit_cycle;
  longint unsigned   last_kill_cycle;
  int unsigned       commits;
  int unsigned       committed_loads;
  int unsigned       committed_stores;
  int unsigned       groups;
  int unsigned       full_groups;
  int unsigned       dispatched;
  int unsigned       kills;
  int unsigned       inclusive_kills;
  int unsigned       mispredicts;
  int unsigned       flushes;
  int unsigned       traps;
  int unsigned       replays;
  int unsigned       replays_store_load;
  int unsigned       replays_ordering;
  int unsigned       writebacks;
  int unsigned       address_completions;
  int unsigned       data_completions;
  int unsigned       load_wraps;
  int unsigned       store_wraps;
  int unsigned       rob_wraps;
  int unsigned       resets;
  int unsigned       full_load_queue_cycles;
  int unsigned       full_store_queue_cycles;
  int unsigned       latency_count[int unsigned];
  int unsigned       address_latency[int unsigned];
  replay_cause_e     last_replay_cause;
  int unsigned       first_cycle_groups;
  int unsigned       dependent_issues;
  bit                trace;

  function new(int unsigned hart, els_knobs knobs, longint unsigned seed,
               els_coherent_memory memory);
    this.hart    = hart;
    this.knobs   = knobs;
    random       = new(seed * 7 + hart);
    source      = new(knobs, seed * 13 + hart + 1, hart);
    reference    = new(hart, memory);
    window       = new(hart, memory, reference);
    random_issue = 1'b1;
    random_kills = 1'b1;
    fetch_position = 0;
    reset();
  endfunction

  // A reset of the unit loses every uncommitted operation and every store
  // that has not drained; the source goes on from its oldest uncommitted
  // operation.
  function void reset();
    longint unsigned restart = fetch_position;
    foreach (rob[i]) begin
      if (!rob[i].other && !rob[i].wrong_path && rob[i].position < restart) begin
        restart = rob[i].position;
      end
    end
    if (wrong_path && resume_position < restart) restart = resume_position;
    fetch_position = restart;
    rob.delete();
    by_rob.delete();
    replay_answers.delete();
    drain_pending.delete();
    nonspec_faulted.delete();
    fault_trap_cycle   = 0;
    replay_outstanding = 0;
    reference.reset();
    window.reset();
    rob_head          = 0;
    rob_tail          = 0;
    load_head         = 0;
    load_tail         = 0;
    store_head        = 0;
    store_tail        = 0;
    wrong_path        = 1'b0;
    branch            = null;
    forced_kill       = 1'b0;
    interrupt_request = 1'b0;
    last_kill_cycle   = 0;
    foreach (forced_load[i]) forced_load[i] = null;
    foreach (forced_store[i]) forced_store[i] = null;
    foreach (forced_data[i]) forced_data[i] = null;
    clear_outputs();
  endfunction

  function void clear_outputs();
    foreach (slot[i]) slot[i] = null;
    foreach (load_issue[i]) load_issue[i] = null;
    foreach (store_issue[i]) store_issue[i] = null;
    foreach (data_issue[i]) data_issue[i] = null;
    commit_loads   = 0;
    commit_stores  = 0;
    kill_valid     = 1'b0;
    kill_inclusive = 1'b0;
    kill_flush     = 1'b0;
    dropped_group  = 1'b0;
  endfunction

  // ==========================================================================
  // Port encodings
  // ==========================================================================
  static function longint unsigned code(longint unsigned serial, int unsigned entries);
    return ((serial / entries) % 2) * (64'd1 << $clog2(entries)) + serial % entries;
  endfunction

  // Serial of a port value, taken within one lap of a reference serial
  static function longint unsigned decode(longint unsigned value, int unsigned entries,
                                          longint unsigned anchor);
    longint unsigned index = value & ((64'd1 << $clog2(entries)) - 1);
    longint unsigned wrap  = value >> $clog2(entries);
    longint unsigned lap   = 2 * entries;
    longint unsigned base  = anchor - anchor % lap;
    longint unsigned serial = base + wrap * entries + index;
    if (serial + entries <= anchor) serial += lap;
    else if (serial >= anchor + entries && serial >= lap) serial -= lap;
    return serial;
  endfunction

  function longint unsigned rob_code(longint unsigned serial);
    return code(serial, ROB_N);
  endfunction

  function longint unsigned load_code(longint unsigned serial);
    return code(serial, LOAD_N);
  endfunction

  function longint unsigned store_code(longint unsigned serial);
    return code(serial, STORE_N);
  endfunction

  function els_op find(longint unsigned rob_value);
    longint unsigned serial = decode(rob_value, ROB_N, rob_head);
    if (!by_rob.exists(serial)) return null;
    return by_rob[serial];
  endfunction

  function bit sc_at_head();
    els_op head = head_op();
    return head != null && head.kind inside {OP_SC, OP_AMO} && !head.write_seen;
  endfunction

  // Takes the unit's store tail when a squashed head AMO or SC had already
  // left the store queue
  function bit adopt_store_tail(longint unsigned seen);
    if (!released_maybe || store_tail != released_entry || seen != store_code(store_tail + 1)) begin
      return 1'b0;
    end
    store_tail++;
    store_head++;
    released_maybe = 1'b0;
    return 1'b1;
  endfunction

  function els_op head_op();
    foreach (rob[i]) if (!rob[i].other) return rob[i];
    return null;
  endfunction

  // ==========================================================================
  // Outputs of the unit
  // ==========================================================================
  function void writeback(longint unsigned rob_value, longint unsigned destination,
                          longint unsigned data, exception_e exception,
                          longint unsigned address, int unsigned pipe);
    els_op op = find(rob_value);
    writebacks++;
    if (op == null || !op.writes_back()) begin
      els_fail($sformatf("hart %0d: writeback on pipe %0d for ROB %0h, no load in flight there",
                         hart, pipe, rob_value));
      return;
    end
    if (op.written_back) begin
      els_fail($sformatf("hart %0d: second writeback for %s", hart, op.describe()));
      return;
    end
    if (destination != op.destination) begin
      els_fail($sformatf("hart %0d: writeback destination %0d for %s, expected %0d", hart,
                         destination, op.describe(), op.destination));
    end
    if (op.kind inside {OP_AMO, OP_SC} && !(op.address_done && op.data_done)) begin
      els_fail($sformatf("hart %0d: writeback of %s before both of its halves", hart,
                         op.describe()));
    end
    if (op.kind inside {OP_AMO, OP_SC} && !op.write_seen) store_head++;
    op.written_back    = 1'b1;
    op.writeback_cycle = els_cycle;
    op.value           = data;
    check_exception(op, exception, address, "writeback");
    if (op.issue_cycle != 0) begin
      int unsigned latency = int'(els_cycle - op.issue_cycle);
      if (latency_count.exists(latency)) latency_count[latency]++;
      else latency_count[latency] = 1;
    end
    if (trace) $display("%0d hart %0d writeback %s data %016h", els_cycle, hart, op.describe(), data);
  endfunction

  // Misaligned first, then the fault page. An AMO, LR or SC to an I/O address
  // writes back with an access fault, while its address half has none.
  function exception_e expected_exception(els_op op, bit at_writeback);
    if (reference.expect_misaligned(op)) return EXCEPTION_MISALIGNED;
    if (reference.expect_fault(op)) begin
      return els_is_access_fault(op.address) ? EXCEPTION_ACCESS_FAULT : EXCEPTION_PAGE_FAULT;
    end
    if (at_writeback && op.kind inside {OP_AMO, OP_LR, OP_SC} && els_is_io(op.address)) begin
      return EXCEPTION_ACCESS_FAULT;
    end
    if (at_writeback && nonspec_faulted.exists(op.rob)) return EXCEPTION_ACCESS_FAULT;
    return EXCEPTION_NONE;
  endfunction

  function void check_exception(els_op op, exception_e exception, longint unsigned address,
                                string where);
    exception_e expected = expected_exception(op, where == "writeback");
    if (exception != expected) begin
      els_fail($sformatf("hart %0d: %s exception %s for %s, expected %s", hart, where,
                         exception.name(), op.describe(), expected.name()));
    end
    if (exception != EXCEPTION_NONE) begin
      op.exception = 1'b1;
      if (address != op.address) begin
        els_fail($sformatf("hart %0d: %s faulting address %0h for %s", hart, where, address,
                           op.describe()));
      end
    end
  endfunction

  function void address_completion(longint unsigned rob_value, exception_e exception,
                                    longint unsigned address, int unsigned pipe);
    els_op op = find(rob_value);
    address_completions++;
    if (op == null || !op.uses_store_pipe()) begin
      els_fail($sformatf("hart %0d: address completion on pipe %0d for ROB %0h, no store there",
                         hart, pipe, rob_value));
      return;
    end
    if (op.address_done) begin
      els_fail($sformatf("hart %0d: second address completion for %s", hart, op.describe()));
      return;
    end
    if (!op.address_issued) begin
      els_fail($sformatf("hart %0d: address completion before issue for %s", hart,
                         op.describe()));
    end
    op.address_done = 1'b1;
    begin
      int unsigned latency = int'(els_cycle - op.address_cycle);
      if (address_latency.exists(latency)) address_latency[latency]++;
      else address_latency[latency] = 1;
    end
    if (trace) $display("%0d hart %0d address completion %s", els_cycle, hart, op.describe());
    check_exception(op, exception, address, "address completion");
  endfunction

  function void data_completion(longint unsigned rob_value, int unsigned port);
    els_op op = find(rob_value);
    data_completions++;
    if (op == null || !op.uses_store_pipe()) begin
      els_fail($sformatf("hart %0d: data completion on port %0d for ROB %0h, no store there",
                         hart, port, rob_value));
      return;
    end
    if (op.data_done || !op.data_issued) begin
      els_fail($sformatf("hart %0d: data completion %s for %s", hart,
                         op.data_done ? "repeated" : "before its data", op.describe()));
      return;
    end
    if (els_cycle != op.data_cycle + 1) begin
      els_fail($sformatf("hart %0d: data completion %0d cycles after the data write of %s", hart,
                         els_cycle - op.data_cycle, op.describe()));
    end
    op.data_done = 1'b1;
  endfunction

  function void replay(longint unsigned rob_value, replay_cause_e cause);
    els_op            op = find(rob_value);
    els_replay_answer answer;
    if (op == null || op.kind != OP_LOAD) begin
      els_fail($sformatf("hart %0d: replay %s for ROB %0h, which holds %s", hart, cause.name(),
                         rob_value, op == null ? "no operation in flight" : op.describe()));
      return;
    end
    if (replay_outstanding != 0 && by_rob.exists(replay_outstanding) &&
        op.rob >= replay_outstanding) begin
      els_fail($sformatf("hart %0d: replay of %s while an older replay is outstanding", hart,
                         op.describe()));
    end
    if (replay_outstanding == 0 || !by_rob.exists(replay_outstanding) ||
        op.rob < replay_outstanding) begin
      replay_outstanding = op.rob;
    end
    replays++;
    last_replay_cause = cause;
    if (cause == CAUSE_STORE_LOAD) replays_store_load++;
    else replays_ordering++;
    op.replay_raised = 1'b1;
    answer     = new();
    answer.rob = decode(rob_value, ROB_N, rob_head);
    answer.due = els_cycle + random.below(knobs.replay_delay_max + 1);
    replay_answers.push_back(answer);
    if (trace) $display("%0d hart %0d replay %s", els_cycle, hart, op.describe());
  endfunction

  // ==========================================================================
  // Kill and flush
  // ==========================================================================
  function void apply_kill(longint unsigned point, bit inclusive, bit flush, bit trap);
    longint unsigned first = inclusive ? point : point + 1;
    longint unsigned restart = 0;
    bit              restart_known = 1'b0;
    bit              branch_squashed = 1'b0;
    els_op           kept[$];
    longint unsigned new_load_tail  = load_tail;
    longint unsigned new_store_tail = store_tail;
    els_op           head;
    bit              keep_head;

    if (flush) first = rob_head;
    head = head_op();
    keep_head = head != null && head.nonspec_requests != 0 &&
                !(trap && nonspec_faulted.exists(head.rob));
    if (trap) begin
      restart       = head_op().position + 1;
      restart_known = 1'b1;
    end
    foreach (rob[i]) begin
      els_op op = rob[i];

      // An operation whose first access was accepted stays, and the program
      // goes on after it
      if (op.rob < first || (op == head && keep_head)) begin
        kept.push_back(op);
        if (op.rob >= first && !restart_known) begin
          restart       = op.position + 1;
          restart_known = 1'b1;
        end
        continue;
      end
      op.squashed = 1'b1;
      by_rob.delete(op.rob);
      nonspec_faulted.delete(op.rob);
      if (op == branch) branch_squashed = 1'b1;
      if (op.other) continue;
      if (!op.wrong_path && !trap && (!restart_known || op.position < restart)) begin
        restart       = op.position;
        restart_known = 1'b1;
      end
      if (op.takes_load_entry() && op.load_index < new_load_tail) new_load_tail = op.load_index;

      // A failing or faulting AMO or SC at the head may have freed its entry
      if (op.kind inside {OP_AMO, OP_SC} && !op.write_seen && op == head) begin
        released_maybe = 1'b1;
        released_entry = op.store_index;
      end
      // An AMO or SC whose write was accepted has left the store queue
      if (op.takes_store_entry() && !(op.kind inside {OP_AMO, OP_SC} && op.write_seen) &&
          op.store_index < new_store_tail) begin
        new_store_tail = op.store_index;
      end
    end
    rob        = kept;
    if (keep_head && first <= head.rob) first = head.rob + 1;
    if (first < rob_tail) rob_tail = first;
    load_tail  = new_load_tail;
    store_tail = new_store_tail;

    // The wrong path ends with its branch's kill or any older one
    if (wrong_path && (branch_squashed || point == branch.rob)) begin
      branch.mispredict = 1'b0;
      if (!trap && (!restart_known || resume_position < restart)) begin
        restart       = resume_position;
        restart_known = 1'b1;
      end
      wrong_path = 1'b0;
      branch     = null;
    end
    if (restart_known) fetch_position = restart;

    foreach (replay_answers[i]) begin
      if (replay_answers[i].rob >= first) replay_answers[i].rob = 0;
    end
    if (replay_outstanding >= first) replay_outstanding = 0;
    kill_valid      = !flush;
    kill_flush      = flush;
    kill_inclusive  = inclusive;
    kill_rob        = point;
    last_kill_cycle = els_cycle;
    kills++;
    if (trace) $display("%0d hart %0d kill %0h inclusive %0d flush %0d trap %0d fetch %0d",
                        els_cycle, hart, point, inclusive, flush, trap, fetch_position);
  endfunction

  function longint unsigned rob_serial(els_op op);
    return op.rob;
  endfunction

  // The head is irrevocable once the memory side took its first request; the
  // output says so one cycle late, so the model's own record counts too.
  function bit head_irrevocable();
    els_op head = head_op();
    if (head_performing || nonspec_busy) return 1'b1;
    return head != null && head.nonspec_requests != 0;
  endfunction

  // Head performing rises the cycle after the first acceptance
  function void check_head_performing();
    els_op head = head_op();
    bit    expected = head != null && head.nonspec_requests != 0 && els_cycle > head.accept_cycle;
    if (expected && !head_performing) begin
      els_fail($sformatf("hart %0d: head performing low with %s irrevocable since cycle %0d",
                         hart, head.describe(), head.accept_cycle));
    end
    if (head_performing && (head == null || head.nonspec_requests == 0) &&
        els_cycle > last_commit_cycle + 1 && els_cycle > fault_trap_cycle + 1) begin
      els_fail($sformatf("hart %0d: head performing high with no accepted access at the head",
                         hart));
    end
  endfunction

  function bit pick_kill();
    els_op head = head_op();

    // trap at the head
    if (head != null && rob.size() != 0 && rob[0] == head && head.exception && head.complete() &&
        (!head_irrevocable() || nonspec_faulted.exists(head.rob)) && !commit_hold) begin
      traps++;
      flushes++;
      if (nonspec_faulted.exists(head.rob)) fault_trap_cycle = els_cycle;
      apply_kill(rob_head, 1'b1, 1'b1, 1'b1);
      return 1'b1;
    end

    if (forced_kill) begin
      forced_kill = 1'b0;
      if (forced_flush) flushes++;
      apply_kill(forced_kill_rob, forced_inclusive, forced_flush, 1'b0);
      return 1'b1;
    end

    // replay answers, oldest first
    while (replay_answers.size() != 0 && replay_answers[0].rob == 0) void'(replay_answers.pop_front());
    foreach (replay_answers[i]) begin
      if (replay_answers[i].rob != 0 && replay_answers[i].due <= els_cycle &&
          by_rob.exists(replay_answers[i].rob)) begin
        longint unsigned point = replay_answers[i].rob;
        replay_answers.delete(i);
        inclusive_kills++;
        apply_kill(point, 1'b1, 1'b0, 1'b0);
        return 1'b1;
      end
    end

    // mispredicted branch resolves
    if (wrong_path && els_cycle >= branch_resolve) begin
      mispredicts++;
      apply_kill(branch.rob, 1'b0, 1'b0, 1'b0);
      return 1'b1;
    end

    if (!random_kills) return 1'b0;

    // random inclusive kill, never at an irrevocable head
    if (rob.size() > 1 && random.chance(knobs.inclusive_kill_permille)) begin
      int unsigned index = random.range(head_irrevocable() ? 1 : 0, rob.size() - 1);
      if (index < rob.size()) begin
        inclusive_kills++;
        apply_kill(rob[index].rob, 1'b1, 1'b0, 1'b0);
        return 1'b1;
      end
    end

    // interrupt
    if ((interrupt_request || random.chance(knobs.interrupt_permille)) && !head_irrevocable() &&
        rob.size() != 0) begin
      interrupt_request = 1'b0;
      flushes++;
      apply_kill(rob_head, 1'b1, 1'b1, 1'b0);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Commit
  // ==========================================================================
  function bit older_than_limit(els_op op);
    if (!limit_valid) return 1'b1;
    return op.rob < limit;
  endfunction

  function void commit_step();
    int unsigned memory_commits = 0;
    if (commit_hold || random.chance(knobs.commit_stall_permille)) return;
    while (rob.size() != 0 && memory_commits < WIDTH) begin
      els_op op = rob[0];
      if (op.other && !op.complete()) break;
      if (!op.other) begin
        if (!op.complete() || op.exception) break;
        if (!older_than_limit(op)) break;
        if (op.replay_raised) begin
          els_fail($sformatf("hart %0d: commit limit %s lets replayed %s commit", hart,
                             limit_valid ? $sformatf("%0h", rob_code(limit)) : "invalid",
                             op.describe()));
          break;
        end
        if (op.writes_back() && !op.written_back) break;
        memory_commits++;
        commit_one(op);
      end
      void'(rob.pop_front());
      by_rob.delete(op.rob);
      rob_head = op.rob + 1;
    end
    if (memory_commits != 0) last_commit_cycle = els_cycle;
  endfunction

  function void commit_one(els_op op);
    if (trace) $display("%0d hart %0d commit %s value %016h", els_cycle, hart, op.describe(),
                        op.value);
    commits++;
    op.commit_cycle = els_cycle;
    if (op.takes_load_entry()) begin
      commit_loads++;
      load_head++;
      committed_loads++;
    end
    if (op.kind == OP_STORE) begin
      commit_stores++;
      committed_stores++;
      drain_pending.push_back(op);
    end
    if (op.kind == OP_SC) check_sc(op);
    if (op.kind == OP_AMO) check_amo(op);
    window.commit(op);
    reference.commit(op);
    source.release_before(op.position);
  endfunction

  function void check_sc(els_op op);
    bit expected_success = op.write_seen && op.write_success;
    if ((op.value == 0) != expected_success) begin
      els_fail($sformatf("hart %0d: SC result %0h for %s, the memory side %s", hart, op.value,
                         op.describe(), !op.write_seen ? "saw no conditional write" :
                         (op.write_success ? "accepted it" : "refused it")));
    end
  endfunction

  function void check_amo(els_op op);
    longint unsigned old;
    if (!op.read_seen || !op.write_seen) begin
      els_fail($sformatf("hart %0d: %s committed without its locked read and write", hart,
                         op.describe()));
      return;
    end
    old = els_extend(els_raw(op.read_data, op.address, op.size), op.size, op.size == 4, 1'b0);
    if (op.value != old) begin
      els_fail($sformatf("hart %0d: AMO result %016h for %s, locked read gave %016h", hart,
                         op.value, op.describe(), old));
    end
  endfunction

  // ==========================================================================
  // Drain and non-speculative port
  // ==========================================================================
  function void drained(longint unsigned address, longint unsigned data, bit [7:0] mask, bit io,
                        longint unsigned order);
    reference.drained(address, data, mask, io, order);
    window.drained(order);
    if (drain_pending.size() != 0) void'(drain_pending.pop_front());
    store_head++;
  endfunction

  // Every request comes from the operation at the head once older stores drained
  function void nonspec_accepted(els_nonspec request);
    els_op         op = head_op();
    nonspec_kind_e expected;
    if (op == null || rob[0] != op) begin
      els_fail($sformatf("hart %0d: non-speculative %s at %0h with no operation at the head",
                         hart, request.kind.name(), request.address));
      return;
    end
    case (op.kind)
      OP_AMO:  expected = op.read_seen ? NONSPEC_UNLOCKING_WRITE : NONSPEC_LOCKED_READ;
      OP_LR:   expected = NONSPEC_LR_READ;
      OP_SC:   expected = NONSPEC_CONDITIONAL_WRITE;
      default: expected = NONSPEC_IO_READ;
    endcase
    if (nonspec_faulted.exists(op.rob)) begin
      els_fail($sformatf("hart %0d: non-speculative %s for %s after a fault answer", hart,
                         request.kind.name(), op.describe()));
    end
    if (request.fault) nonspec_faulted[op.rob] = 1'b1;
    if (op.nonspec_requests == 0) op.accept_cycle = els_cycle;
    op.nonspec_requests++;
    if (request.kind != expected || request.address != op.address ||
        request.size != op.size || (op.kind == OP_LOAD && !els_is_io(op.address))) begin
      els_fail($sformatf("hart %0d: non-speculative %s at %0h size %0d for head %s", hart,
                         request.kind.name(), request.address, request.size, op.describe()));
    end
    if (reference.drain_queue.size() != 0) begin
      els_fail($sformatf("hart %0d: non-speculative %s while %0d older stores wait to drain",
                         hart, request.kind.name(), reference.drain_queue.size()));
    end
    case (request.kind)
      NONSPEC_LOCKED_READ, NONSPEC_LR_READ, NONSPEC_IO_READ: begin
        op.read_data = request.read_data;
        op.read_seen = 1'b1;
      end
      NONSPEC_UNLOCKING_WRITE: begin
        longint unsigned old      = els_raw(op.read_data, op.address, op.size);
        longint unsigned expected_data = els_amo_result(op.amo, old, op.data, op.size);
        longint unsigned seen     = els_raw(request.data, op.address, op.size);
        if (seen != expected_data) begin
          els_fail($sformatf("hart %0d: unlocking write %016h for %s old %016h operand %016h, expected %016h",
                             hart, request.data, op.describe(), old, op.data, expected_data));
        end
        op.write_seen     = 1'b1;
        op.write_success  = 1'b1;
        op.write_sequence = request.write_sequence;
        store_head++;
      end
      NONSPEC_CONDITIONAL_WRITE: begin
        longint unsigned expected_data = (op.size == 4) ? (op.data & 64'hFFFF_FFFF) : op.data;
        longint unsigned seen = els_raw(request.data, op.address, op.size);
        if (seen != expected_data) begin
          els_fail($sformatf("hart %0d: conditional write %016h for %s", hart, request.data,
                             op.describe()));
        end
        op.write_seen     = 1'b1;
        op.write_success  = request.success;
        op.write_sequence = request.write_sequence;
        store_head++;
      end
      default: ;
    endcase
  endfunction

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  function els_op next_op();
    els_op op;
    if (wrong_path) begin
      op = source.random_op();
      op.wrong_path = 1'b1;
      op.position   = 0;
      return op;
    end
    if (!source.available(fetch_position)) return null;
    op = source.at(fetch_position).copy();
    return op;
  endfunction

  function void add_rob(els_op op);
    if (source.scripted && !op.other && !op.wrong_path) last_instance[op.position] = op;
    op.rob             = rob_tail++;
    op.dispatch_cycle  = els_cycle;
    rob.push_back(op);
    by_rob[op.rob] = op;
    if (op.rob % ROB_N == ROB_N - 1) rob_wraps++;
  endfunction

  function void dispatch_step(bit in_kill_cycle);
    int unsigned loads_taken  = 0;
    int unsigned stores_taken = 0;
    int unsigned count        = 0;

    if (dispatch_block || source.idle) return;
    if (first_cycle_due) begin
      first_cycle_due = 1'b0;
      if (!fill_group()) els_fail($sformatf("hart %0d: no full group in the first cycle", hart));
      else first_cycle_groups++;
      return;
    end
    if (!full_rate && random.chance(knobs.dispatch_stall_permille)) return;

    // A group in the cycle of a kill is dropped, so it leaves the model alone
    if (in_kill_cycle) begin
      if (random.chance(300)) present_dropped_group();
      return;
    end

    while (count < WIDTH) begin
      els_op op;
      if (rob_tail - rob_head >= ROB_N - 4) break;
      if (!full_rate && count != 0 && random.chance(knobs.group_cut_permille)) break;

      // other instructions between memory operations
      if (!full_rate && random.chance(knobs.gap_permille)) begin
        els_op gap = new();
        gap.other = 1'b1;
        if (!wrong_path && random_kills && random.chance(knobs.mispredict_permille * 8)) begin
          gap.mispredict  = 1'b1;
          wrong_path      = 1'b1;
          branch          = gap;
          branch_resolve  = els_cycle + random.range(2, 40);
          resume_position = fetch_position;
        end
        add_rob(gap);
        continue;
      end

      op = next_op();
      if (op == null) break;
      if (op.takes_load_entry() && loads_taken + 1 > free_loads) break;
      if (op.takes_store_entry() && stores_taken + 1 > free_stores) break;
      if (op.takes_load_entry()) begin
        op.load_index = load_tail++;
        loads_taken++;
        if (op.load_index % LOAD_N == LOAD_N - 1) load_wraps++;
      end
      if (op.takes_store_entry()) begin
        op.store_index = store_tail++;
        stores_taken++;
        if (op.store_index % STORE_N == STORE_N - 1) store_wraps++;
      end
      if (!op.wrong_path) fetch_position++;
      add_rob(op);
      if (trace) $display("%0d hart %0d dispatch slot %0d entries %0d/%0d %s", els_cycle, hart,
                          count, op.load_index, op.store_index, op.describe());
      slot[count++] = op;
      dispatched++;
    end
    if (count != 0) groups++;
    if (count == WIDTH) full_groups++;
    if (free_loads == 0) full_load_queue_cycles++;
    if (free_stores == 0) full_store_queue_cycles++;
  endfunction

  // A full group of plain loads and stores within the credits
  function bit fill_group();
    int unsigned loads_taken  = 0;
    int unsigned stores_taken = 0;
    for (int unsigned count = 0; count < WIDTH; count++) begin
      els_op op = next_op();
      if (op == null) return 1'b0;
      if (op.takes_load_entry() && loads_taken + 1 > free_loads) return 1'b0;
      if (op.takes_store_entry() && stores_taken + 1 > free_stores) return 1'b0;
      if (op.takes_load_entry()) begin
        op.load_index = load_tail++;
        loads_taken++;
      end
      if (op.takes_store_entry()) begin
        op.store_index = store_tail++;
        stores_taken++;
      end
      if (!op.wrong_path) fetch_position++;
      add_rob(op);
      slot[count] = op;
      dispatched++;
    end
    groups++;
    full_groups++;
    return 1'b1;
  endfunction

  function void present_dropped_group();
    for (int unsigned count = 0; count < WIDTH; count++) begin
      els_op op = new();
      op.kind        = OP_LOAD;
      op.size        = 8;
      op.address     = PRIVATE_BASE;
      op.rob         = rob_tail + count;
      op.load_index  = load_tail + count;
      op.destination = 1;
      slot[count]    = op;
    end
    dropped_group = 1'b1;
  endfunction

  // ==========================================================================
  // Issue
  // ==========================================================================
  function bit forced(els_op op);
    foreach (forced_load[i]) if (forced_load[i] == op) return 1'b1;
    foreach (forced_store[i]) if (forced_store[i] == op) return 1'b1;
    foreach (forced_data[i]) if (forced_data[i] == op) return 1'b1;
    return 1'b0;
  endfunction

  // An address or store data is ready once every older load whose value
  // reaches it has written back. Random operations name no producers.
  function bit operands_ready(els_op op, bit data);
    longint unsigned found[$];
    if (op.wrong_path || !source.scripted) return 1'b1;
    source.producers_of(op.position, data, found);
    foreach (found[i]) begin
      els_op producer;
      if (!last_instance.exists(found[i])) return 1'b0;
      producer = last_instance[found[i]];
      if (!producer.written_back && producer.commit_cycle == 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Random issue stops in a kill cycle; a directed issue goes out even then,
  // so a case can kill an operation in its first stage. Operands come from
  // the register values of the program's producers, so an operation waits
  // for their writebacks.
  function void issue_step(bit killed);
    els_op loads[$];
    els_op stores[$];
    els_op data[$];

    foreach (rob[i]) begin
      els_op op = rob[i];
      if (op.other || op.dispatch_cycle >= els_cycle || forced(op)) continue;
      if (op.uses_load_pipe() && !op.address_issued && operands_ready(op, 1'b0)) begin
        loads.push_back(op);
      end
      if (op.uses_store_pipe() && !op.address_issued && operands_ready(op, 1'b0)) begin
        stores.push_back(op);
      end
      if (op.uses_store_pipe() && !op.data_issued && operands_ready(op, 1'b1)) data.push_back(op);
    end

    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      els_op op = forced_load[pipe];
      forced_load[pipe] = null;
      if (op == null && random_issue && !killed && loads.size() != 0 &&
          (full_rate || random.chance(knobs.issue_permille))) begin
        int unsigned index = full_rate ? 0 : random.below(loads.size());
        op = loads[index];
        loads.delete(index);
      end
      if (op == null) continue;
      if (!load_allowed[pipe]) begin
        if (!random_issue) els_fail($sformatf("hart %0d: directed issue on load pipe %0d refused", hart, pipe));
        continue;
      end
      op.address_issued = 1'b1;
      op.issue_cycle    = els_cycle;
      load_issue[pipe]  = op;
      if (!op.wrong_path && source.producers.exists(op.position) &&
          source.producers[op.position].address.size() != 0) begin
        dependent_issues++;
      end
      if (trace) $display("%0d hart %0d issue pipe %0d entry %0d %s", els_cycle, hart, pipe,
                          op.load_index, op.describe());
    end

    for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
      els_op op = forced_store[pipe];
      forced_store[pipe] = null;
      if (op == null && random_issue && !killed && stores.size() != 0 &&
          (full_rate || random.chance(knobs.issue_permille))) begin
        int unsigned index = full_rate ? 0 : random.below(stores.size());
        op = stores[index];
        stores.delete(index);
      end
      if (op == null) continue;
      if (!store_allowed[pipe]) begin
        if (!random_issue) els_fail($sformatf("hart %0d: directed issue on store pipe %0d refused", hart, pipe));
        continue;
      end
      op.address_issued = 1'b1;
      op.address_cycle  = els_cycle;
      store_issue[pipe] = op;
      if (trace) $display("%0d hart %0d store issue pipe %0d entry %0d %s", els_cycle, hart, pipe,
                          op.store_index, op.describe());
    end

    for (int port = 0; port < DATA_PORTS; port++) begin
      els_op op = forced_data[port];
      forced_data[port] = null;
      if (op == null && random_issue && !killed && data.size() != 0 &&
          (full_rate || random.chance(knobs.data_permille))) begin
        int unsigned index = full_rate ? 0 : random.below(data.size());
        op = data[index];
        data.delete(index);
      end
      if (op == null) continue;
      op.data_issued   = 1'b1;
      op.data_cycle    = els_cycle;
      data_issue[port] = op;
    end
  endfunction

  // ==========================================================================
  // One cycle, after the unit's outputs were taken in
  // ==========================================================================
  function void cycle();
    bit killed;
    clear_outputs();
    commit_step();
    commit_head = rob_head;
    killed = pick_kill();
    issue_step(killed);
    dispatch_step(killed);
  endfunction

  // Nothing in flight and nothing left to fetch
  function bit idle();
    if (rob.size() != 0 || drain_pending.size() != 0) return 1'b0;
    return source.idle || (source.scripted && !source.available(fetch_position));
  endfunction

  function void report();
    string latencies = "";
    foreach (latency_count[latency]) begin
      latencies = {latencies, $sformatf(" %0d:%0d", latency, latency_count[latency])};
    end
    $display("hart %0d: %0d commits (%0d loads, %0d stores), %0d groups (%0d full), %0d kills (%0d inclusive, %0d mispredicts, %0d flushes, %0d traps), %0d replays (%0d store-load, %0d ordering)",
             hart, commits, committed_loads, committed_stores, groups, full_groups, kills,
             inclusive_kills, mispredicts, flushes, traps, replays, replays_store_load,
             replays_ordering);
    $display("hart %0d: wraps ROB %0d load queue %0d store queue %0d, full queue cycles %0d load %0d store, %0d loads checked (%0d newer shared values), %0d drains",
             hart, rob_wraps, load_wraps, store_wraps, full_load_queue_cycles,
             full_store_queue_cycles, reference.loads_checked, reference.shared_values_newer,
             reference.stores_drained);
    $display("hart %0d: issue to writeback latency%s, %0d loads issued after their address producers",
             hart, latencies, dependent_issues);
    latencies = "";
    foreach (address_latency[latency]) begin
      latencies = {latencies, $sformatf(" %0d:%0d", latency, address_latency[latency])};
    end
    $display("hart %0d: store address to completion latency%s", hart, latencies);
    window.report();
  endfunction
endclass
