// ============================================================================
// efe_memory.svh : instruction memory side with hits, misses and cancel
// ============================================================================

class efe_request;
  pc_t             address;
  logic            noncanonical;
  privilege_e      privilege;
  epoch_t          epoch;
  longint unsigned due;
endclass

class efe_memory;
  efe_knobs        knobs;
  efe_random       random;
  efe_request      pending[$];
  longint unsigned due_floor;

  // Bytes of each window answered since the last invalidate, and whether
  // it was answered with other bytes since
  window_t         answered[pc_t];
  bit              rewritten[pc_t];

  // Counts
  longint unsigned requests;
  longint unsigned answers;
  longint unsigned faults;
  longint unsigned cancelled;
  longint unsigned cancels;
  longint unsigned prefetches;
  longint unsigned outstanding_peak;

  // Directed tests: cycles in which requests are refused, and the addresses
  // of the requests taken while the log is on
  int unsigned     refuse_cycles;
  bit              log_requests;
  pc_t             request_log[$];

  function new(efe_knobs knobs, efe_random random);
    this.knobs  = knobs;
    this.random = random;
  endfunction

  function void forget_windows();
    answered.delete();
    rewritten.delete();
  endfunction

  function void reset();
    pending.delete();
    forget_windows();
    due_floor     = 0;
    refuse_cycles = 0;
    log_requests  = 1'b0;
  endfunction

  function window_t window_bytes(longint physical);
    window_t data;
    for (int i = 0; i < WINDOW_BYTES; i++) begin
      data[8*i+:8] = 8'(efe_iss_read_byte(physical + longint'(i)));
    end
    return data;
  endfunction

  // A window written since it was answered may still be delivered with its
  // old bytes until the next invalidate
  function bit stale(pc_t pc, privilege_e privilege);
    longint physical;
    pc_t    window;
    window = efe_window(pc);
    if (!answered.exists(window)) return 1'b0;
    if (rewritten.exists(window)) return 1'b1;
    if (efe_window_fault(window, privilege, physical) != FAULT_NONE) return 1'b0;
    return window_bytes(physical) != answered[window];
  endfunction

  // Ready for this cycle's request
  function logic ready();
    if (refuse_cycles != 0) begin
      refuse_cycles--;
      return 1'b0;
    end
    return !random.chance(knobs.memory_stall_permille);
  endfunction

  function logic prefetch_ready();
    return !random.chance(knobs.prefetch_stall_permille);
  endfunction

  function void apply_cancel(fetch_cancel_t cancel);
    efe_request kept[$];
    if (!cancel.valid) return;
    cancels++;
    foreach (pending[i]) begin
      if (pending[i].epoch == cancel.epoch) kept.push_back(pending[i]);
      else cancelled++;
    end
    pending = kept;
  endfunction

  // One cycle at the falling edge: take the request, then answer in order
  function fetch_answer_t cycle(fetch_request_t request, logic request_ready,
                                fetch_cancel_t cancel, prefetch_t prefetch,
                                logic prefetch_ready);
    fetch_answer_t answer;
    efe_request    taken;
    longint        physical;
    bit            cancel_first;

    answer = '0;

    // Request
    if (request.valid && request_ready) begin
      requests++;
      if (request.address[WINDOW_SHIFT-1:0] != '0) begin
        efe_fail($sformatf("fetch request 0x%016h is not window aligned", request.address));
      end
      if (request.noncanonical != !efe_canonical(request.address)) begin
        efe_fail($sformatf("fetch request 0x%016h has the noncanonical flag %0b",
                           request.address, request.noncanonical));
      end
      if (request.privilege == privilege_e'(2'd2)) begin
        efe_fail("fetch request with the reserved privilege encoding");
      end
      if (log_requests) request_log.push_back(request.address);
      taken              = new();
      taken.address      = request.address;
      taken.noncanonical = request.noncanonical;
      taken.privilege    = request.privilege;
      taken.epoch        = request.epoch;
      taken.due          = efe_cycle;
      if (random.chance(knobs.miss_permille)) begin
        taken.due = efe_cycle + random.range(knobs.miss_min, knobs.miss_max);
      end
      // Answers keep request order
      if (taken.due < due_floor) taken.due = due_floor;
      due_floor = taken.due;
      pending.push_back(taken);
      if (pending.size() > outstanding_peak) outstanding_peak = pending.size();
    end

    // Prefetch hints
    if (prefetch.valid && prefetch_ready) begin
      prefetches++;
      if (prefetch.address[LINE_SHIFT-1:0] != '0) begin
        efe_fail($sformatf("prefetch 0x%016h is not line aligned", prefetch.address));
      end
    end

    // An answer of an old epoch may still leave in the cycle of its cancel
    cancel_first = !random.chance(knobs.cancel_late_permille);
    if (cancel_first) apply_cancel(cancel);

    if (pending.size() != 0 && pending[0].due <= efe_cycle) begin
      taken        = pending.pop_front();
      answer.valid = 1'b1;
      answer.epoch = taken.epoch;
      answer.data  = window_t'({random.next64(), random.next64(), random.next64(),
                                random.next64()});
      if (taken.noncanonical) begin
        answer.fault = FAULT_PAGE;
      end else begin
        answer.fault = efe_window_fault(taken.address, taken.privilege, physical);
      end
      if (answer.fault == FAULT_NONE) begin
        answer.data = window_bytes(physical);
        if (!answered.exists(taken.address)) answered[taken.address] = answer.data;
        else if (answered[taken.address] != answer.data) rewritten[taken.address] = 1'b1;
      end else begin
        faults++;
      end
      answers++;
    end

    if (!cancel_first) apply_cancel(cancel);
    return answer;
  endfunction
endclass
