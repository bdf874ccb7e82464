// ============================================================================
// efe_core.svh : behavioral core, redirect engine and scoreboard
// ============================================================================

// ----------------------------------------------------------------------------
// One step of the instruction-set model along the correct path
// ----------------------------------------------------------------------------
class efe_record;
  longint unsigned index;
  pc_t             pc;
  logic [31:0]     bits;
  int              length;
  pc_t             next_pc;
  int              kind;
  bit              taken;
  bit              trap;
  longint          cause;
  pc_t             trap_value;
  bit              exited;
  bit              interrupt;
  privilege_e      privilege;
  privilege_e      privilege_after;
  efe_flush_kind_e flush;
endclass

// ----------------------------------------------------------------------------
// One delivered micro-op in the core's window
// ----------------------------------------------------------------------------
class efe_entry;
  longint unsigned seq;
  longint unsigned cycle;
  delivered_uop_t  slot;
  efe_control      control;
  bit              correct;
  longint unsigned index;
  efe_record       record;
  pc_t             path_next;
  pc_t             actual_next;
  bit              actual_taken;
  longint unsigned resolve_cycle;
  bit              resolved;
  longint unsigned early_cycle;
  bit              early_done;
endclass

class efe_trace_line;
  pc_t         pc;
  logic [31:0] bits;
endclass

class efe_core;
  efe_knobs        knobs;
  efe_random       random;
  efe_memory       memory;

  // Correct path
  efe_record       records[$];
  longint unsigned record_base;
  longint unsigned expected_index;
  longint unsigned commit_index;
  bit              on_correct_path;
  bit              interrupts_allowed;
  bit              remap_on_sfence;
  bit              remapped;
  longint unsigned remaps;

  // Delivery state
  efe_entry        window[$];
  bit              have_expected;
  pc_t             expected_next;
  bit              fault_stop;
  bit              have_last;
  ftq_pointer_t    last_ftq;
  string           last_text;
  bit              have_committed;
  ftq_pointer_t    last_committed_ftq;
  privilege_e      fetch_privilege;
  longint unsigned seq;

  // Output hold check
  uop_group_t      previous_group;
  bit              previous_shown;
  bit              previous_taken;
  bit              killed_last_cycle;

  // Requests from the test
  bit              flush_requested;
  flush_t          flush_request;
  bit              refetch_requested;
  pc_t             refetch_pc;
  bit              hold_traps;
  bit              hold_commits;
  bit              commit_stop_armed;
  pc_t             commit_stop_pc;

  // Redirect chosen this cycle, applied after the group is taken
  int              chosen_position;
  pc_t             chosen_pc;
  bit              chosen_inclusive;

  // Program and reference trace
  pc_t             text_low;
  pc_t             text_high;
  efe_trace_line   trace[$];
  int unsigned     trace_position;
  bit              trace_loaded;
  bit              program_done;
  int              exit_code;
  longint unsigned last_commit_cycle;

  // Measurement
  longint unsigned restart_cycle;
  pc_t             restart_pc;
  bit              restart_waiting;
  int              last_latency;
  bit              latency_seen;
  pc_t             count_pc;
  longint unsigned count_hits;
  pc_t             watch_pc;
  longint unsigned watch_mispredicts;

  // Correct-path records of the watched transfer
  pc_t             watch_target;
  longint unsigned watch_records;
  longint unsigned watch_hits;
  delivered_uop_t  watch_first;
  bit              watch_next_pending;
  pc_t             watch_next;

  // Counts
  longint unsigned delivered;
  longint unsigned wrong_path;
  longint unsigned committed;
  longint unsigned mispredicts;
  longint unsigned early_recoveries;
  longint unsigned second_redirects;
  longint unsigned refetches;
  longint unsigned ignored_redirects;
  longint unsigned trap_flushes;
  longint unsigned after_flushes;
  longint unsigned quiet_flushes;
  longint unsigned interrupts;
  longint unsigned invalidates;
  longint unsigned fault_uops;
  longint unsigned after_fault_uops;
  longint unsigned illegal_uops;
  longint unsigned compressed_uops;
  longint unsigned straddles;
  longint unsigned stale_uops;
  longint unsigned underflows;
  longint unsigned stalled_kills;
  longint unsigned kind_count[8];

  function new(efe_knobs knobs, efe_random random, efe_memory memory);
    this.knobs      = knobs;
    this.random     = random;
    this.memory     = memory;
    fetch_privilege = PRIVILEGE_MACHINE;
    text_low        = 64'h1_0000;
    text_high       = 64'h2_0000;
  endfunction

  // ==========================================================================
  // Instruction-set model
  // ==========================================================================
  function void restart_program();
    records.delete();
    record_base       = 0;
    expected_index    = 0;
    commit_index      = 0;
    window.delete();
    have_expected     = 1'b0;
    on_correct_path   = 1'b0;
    fault_stop        = 1'b0;
    have_last         = 1'b0;
    have_committed    = 1'b0;
    program_done      = 1'b0;
    trace_position    = 0;
    last_commit_cycle = efe_cycle;
  endfunction

  function efe_record step_model();
    efe_record record = new();
    longint    pc;
    int        bits;
    int        length;
    longint    next_pc;
    int        kind;
    int        taken;
    longint    target;
    int        trap;
    longint    cause;
    longint    trap_value;
    efe_record previous;

    record.index     = record_base + records.size();
    record.privilege = privilege_e'(efe_iss_privilege());
    previous         = (records.size() != 0) ? records[records.size()-1] : null;

    if (interrupts_allowed && previous != null && !previous.trap && !previous.exited &&
        random.chance(knobs.interrupt_permille)) begin
      record.interrupt       = 1'b1;
      record.trap            = 1'b1;
      record.pc              = pc_t'(efe_iss_pc());
      record.next_pc         = pc_t'(efe_iss_interrupt(7));
      record.privilege_after = privilege_e'(efe_iss_privilege());
      record.flush           = FLUSH_NONE;
      records.push_back(record);
      return record;
    end

    record.exited = efe_iss_step(pc, bits, length, next_pc, kind, taken, target, trap, cause,
                                 trap_value) != 0;
    record.pc              = pc_t'(pc);
    record.bits            = bits;
    record.length          = length;
    record.next_pc         = pc_t'(next_pc);
    record.kind            = kind;
    record.taken           = taken != 0;
    record.trap            = trap != 0;
    record.cause           = cause;
    record.trap_value      = pc_t'(trap_value);
    record.privilege_after = privilege_e'(efe_iss_privilege());
    record.flush           = record.trap ? FLUSH_NONE : efe_flush_kind(record.bits, length);
    records.push_back(record);

    // The remapped page takes effect with the SFENCE.VMA that the model ran
    if (remap_on_sfence && record.flush == FLUSH_SFENCE) begin
      remapped = !remapped;
      remaps++;
      efe_iss_map_page(longint'(REMAP_VIRTUAL),
                       longint'(remapped ? REMAP_OTHER : REMAP_PHYSICAL), REMAP_PERMISSIONS);
    end
    return record;
  endfunction

  function void watch(pc_t pc, pc_t target);
    watch_pc           = pc;
    watch_target       = target;
    watch_records      = 0;
    watch_hits         = 0;
    watch_mispredicts  = 0;
    watch_next_pending = 1'b0;
    watch_next         = '0;
  endfunction

  function efe_record get_record(longint unsigned index);
    int position;
    while (record_base + records.size() <= index) void'(step_model());
    position = int'(index - record_base);
    return records[position];
  endfunction

  // Records older than the commit point are not read again
  function void trim_records();
    while (records.size() > 64 && record_base + 64 < commit_index) begin
      void'(records.pop_front());
      record_base++;
    end
  endfunction

  // ==========================================================================
  // Reset
  // ==========================================================================
  function void reset();
    window.delete();
    have_expected     = 1'b0;
    on_correct_path   = 1'b0;
    fault_stop        = 1'b0;
    have_last         = 1'b0;
    have_committed    = 1'b0;
    previous_shown    = 1'b0;
    killed_last_cycle = 1'b0;
    restart_waiting   = 1'b0;
    fetch_privilege   = PRIVILEGE_MACHINE;
    expected_index    = commit_index;
  endfunction

  // First flush after a reset: the next instruction to commit, in its mode
  function void request_restart();
    efe_record record;
    record                   = get_record(commit_index);
    flush_requested          = 1'b1;
    flush_request            = '0;
    flush_request.valid      = 1'b1;
    flush_request.pc         = record.pc;
    flush_request.privilege  = record.privilege;
    flush_request.invalidate = 1'b0;
  endfunction

  // ==========================================================================
  // Wrong-path outcomes
  // ==========================================================================
  function pc_t wild_target();
    case (random.below(4))
      0: return 64'h1234_0000_0000_1000 + 64'(random.below(64) * 2);
      1: return 64'h0000_0000_0000_0400;
      2: return 64'h0000_7FFF_FFFF_FFF0 + 64'(random.below(8) * 2);
      default: return 64'hFFFF_7FFF_0000_0000;
    endcase
  endfunction

  function pc_t code_target();
    if (random.chance(knobs.wild_target_permille)) return wild_target();
    return text_low + 64'(random.below(int'((text_high - text_low) / 2)) * 2);
  endfunction

  function void choose_outcome(efe_entry entry);
    pc_t fall_through;
    bit  flip;
    fall_through = entry.slot.pc + (entry.slot.uop.compressed ? 64'd2 : 64'd4);
    if (entry.correct) begin
      entry.actual_next  = entry.record.next_pc;
      entry.actual_taken = entry.record.next_pc != fall_through;
      return;
    end
    flip = random.chance(knobs.wrong_flip_permille);
    case (entry.control.kind)
      KIND_CONDITIONAL: begin
        entry.actual_taken = entry.slot.record.predicted_taken ^ flip;
        entry.actual_next  = entry.actual_taken ? entry.slot.pc + entry.control.offset
                                                : fall_through;
      end
      KIND_JUMP, KIND_CALL: begin
        entry.actual_taken = 1'b1;
        if (entry.control.direct) entry.actual_next = entry.slot.pc + entry.control.offset;
        else entry.actual_next = (flip || !entry.slot.record.predicted_taken)
                                 ? code_target() : entry.slot.record.predicted_target;
      end
      default: begin
        entry.actual_taken = 1'b1;
        entry.actual_next  = (flip || !entry.slot.record.predicted_taken)
                             ? code_target() : entry.slot.record.predicted_target;
      end
    endcase
  endfunction

  // ==========================================================================
  // Delivery checks
  // ==========================================================================
  function void check_fields(efe_entry entry, efe_fetched fetched);
    efe_expected    expected;
    delivered_uop_t slot;
    uop_t           seen;
    uop_t           want;
    logic [HISTORY_POINTER_W-1:0] pointer;

    slot     = entry.slot;
    expected = efe_expect(fetched);
    seen     = slot.uop;
    want     = expected.uop;

    // Code written since its window was fetched is compared at the next fetch
    if ((slot.exception != expected.exception || seen != want) &&
        (memory.stale(slot.pc, fetch_privilege) ||
         memory.stale(slot.pc + 64'd2, fetch_privilege))) begin
      stale_uops++;
      return;
    end

    if (slot.exception != expected.exception) begin
      efe_fail($sformatf("PC 0x%016h: exception %s, expected %s (bits 0x%08h)", slot.pc,
                         slot.exception.name(), expected.exception.name(), fetched.bits));
      return;
    end
    if (expected.exception != EXCEPTION_NONE &&
        slot.exception_value != expected.exception_value) begin
      efe_fail($sformatf("PC 0x%016h: exception value 0x%016h, expected 0x%016h", slot.pc,
                         slot.exception_value, expected.exception_value));
    end
    if (seen.offset != want.offset) begin
      efe_fail($sformatf("PC 0x%016h: offset %0d, expected %0d", slot.pc, seen.offset,
                         want.offset));
    end

    // Fetch faults carry zero fields
    if (expected.exception == EXCEPTION_PAGE || expected.exception == EXCEPTION_ACCESS) begin
      seen.compressed = 1'b0;
      if (seen != want || slot.branch || slot.ras_underflow) begin
        efe_fail($sformatf("PC 0x%016h: fetch-fault micro-op with branch %0b, underflow %0b,%s",
                           slot.pc, slot.branch, slot.ras_underflow,
                           efe_uop_difference(seen, want)));
      end
      return;
    end

    if (seen != want) begin
      efe_fail($sformatf("PC 0x%016h bits 0x%08h: micro-op fields (seen/expected)%s", slot.pc,
                         fetched.bits, efe_uop_difference(seen, want)));
    end
    if (expected.exception == EXCEPTION_ILLEGAL) begin
      if (slot.branch) efe_fail($sformatf("PC 0x%016h: illegal micro-op with a branch record",
                                          slot.pc));
      return;
    end

    // Branch record
    if (slot.branch != (want.branch_kind != KIND_NONE)) begin
      efe_fail($sformatf("PC 0x%016h: branch %0b for kind %s", slot.pc, slot.branch,
                         want.branch_kind.name()));
      return;
    end
    if (slot.ras_underflow && !(slot.branch && want.branch_kind == KIND_RETURN)) begin
      efe_fail($sformatf("PC 0x%016h: return-stack underflow on a %s", slot.pc,
                         want.branch_kind.name()));
    end
    if (!slot.branch) return;
    pointer = HISTORY_POINTER_W'({slot.ftq_pointer.index, seen.offset});
    if (slot.record.pc != slot.pc || slot.record.kind != want.branch_kind ||
        slot.record.compressed != want.compressed ||
        slot.record.frontend.history_pointer != pointer) begin
      efe_fail($sformatf("PC 0x%016h: branch record pc 0x%016h kind %s compressed %0b pointer 0x%0h, expected kind %s pointer 0x%0h",
                         slot.pc, slot.record.pc, slot.record.kind.name(),
                         slot.record.compressed, slot.record.frontend.history_pointer,
                         want.branch_kind.name(), pointer));
    end
    // A JALR call is indirect, so the prediction may not know it
    if (((entry.control.direct && want.branch_kind inside {KIND_JUMP, KIND_CALL}) ||
         want.branch_kind == KIND_RETURN) && !slot.record.predicted_taken) begin
      efe_fail($sformatf("PC 0x%016h: %s sent predicted not taken", slot.pc,
                         want.branch_kind.name()));
    end
    if (slot.record.predicted_target[0]) begin
      efe_fail($sformatf("PC 0x%016h: %s with the odd predicted target 0x%016h", slot.pc,
                         want.branch_kind.name(), slot.record.predicted_target));
    end
    if (!slot.record.predicted_taken &&
        slot.record.predicted_target != slot.pc + (want.compressed ? 64'd2 : 64'd4)) begin
      efe_fail($sformatf("PC 0x%016h: not-taken prediction with target 0x%016h", slot.pc,
                         slot.record.predicted_target));
    end
    if (slot.record.predicted_taken && entry.control.direct &&
        slot.record.predicted_target != slot.pc + entry.control.offset) begin
      efe_fail($sformatf("PC 0x%016h: taken %s predicted to 0x%016h, its target is 0x%016h",
                         slot.pc, want.branch_kind.name(), slot.record.predicted_target,
                         slot.pc + entry.control.offset));
    end
  endfunction

  // The model runs a store when its micro-op is delivered. A redirect or
  // flush back past a store into code can then replay steps whose bytes
  // memory no longer holds, so a correct-path step in a window rewritten
  // since the last invalidate is matched by PC alone.
  function void deliver(delivered_uop_t slot);
    efe_entry   entry = new();
    efe_fetched fetched;
    efe_record  record;
    int unsigned delay;
    bit         fault;

    entry.seq   = seq++;
    entry.cycle = efe_cycle;
    entry.slot  = slot;
    delivered++;

    // Predicted path, without loss or repeat
    if (!have_expected) begin
      efe_fail($sformatf("micro-op at 0x%016h delivered before the first flush", slot.pc));
    end else if (fault_stop) begin
      after_fault_uops++;
      efe_fail($sformatf("micro-op at 0x%016h delivered after a fetch fault", slot.pc));
    end else if (slot.pc != expected_next) begin
      efe_fail($sformatf("micro-op at 0x%016h off the predicted path, expected 0x%016h after %s",
                         slot.pc, expected_next, last_text));
    end
    if (have_last && slot.ftq_pointer != last_ftq && !ftq_older(last_ftq, slot.ftq_pointer)) begin
      efe_fail($sformatf("micro-op at 0x%016h has FTQ pointer %0d.%0d older than %0d.%0d",
                         slot.pc, slot.ftq_pointer.wrap, slot.ftq_pointer.index, last_ftq.wrap,
                         last_ftq.index));
    end
    have_last = 1'b1;
    last_ftq  = slot.ftq_pointer;
    last_text = $sformatf("0x%016h kind %s branch %0b taken %0b underflow %0b", slot.pc,
                          slot.uop.branch_kind.name(), slot.branch, slot.record.predicted_taken,
                          slot.ras_underflow);

    // Reference fields
    fetched       = efe_fetch_instruction(slot.pc, fetch_privilege);
    entry.control = efe_control_of(fetched.bits, fetched.length);
    if (fetched.exception != EXCEPTION_NONE) entry.control.kind = KIND_NONE;
    check_fields(entry, fetched);
    fault = slot.exception == EXCEPTION_PAGE || slot.exception == EXCEPTION_ACCESS;

    // Correct path against the instruction-set model
    if (on_correct_path) begin
      record = get_record(expected_index);
      if (record.pc != slot.pc) begin
        efe_fail($sformatf("correct path: micro-op at 0x%016h, the model is at 0x%016h",
                           slot.pc, record.pc));
      end else if (!record.interrupt && !record.trap && fetched.exception == EXCEPTION_NONE &&
                   (fetched.length != record.length ||
                    (fetched.length == 2 ? fetched.bits[15:0] != record.bits[15:0]
                                         : fetched.bits != record.bits)) &&
                   !memory.stale(slot.pc, fetch_privilege) &&
                   !memory.stale(slot.pc + 64'd2, fetch_privilege)) begin
        efe_fail($sformatf("correct path: bits 0x%08h at 0x%016h, the model ran 0x%08h",
                           fetched.bits, slot.pc, record.bits));
      end
      entry.correct   = 1'b1;
      entry.index     = expected_index;
      entry.record    = record;
      expected_index++;
      on_correct_path = !(record.trap || record.interrupt || record.flush != FLUSH_NONE ||
                          fault || efe_predicted_next(slot) != record.next_pc);
    end else begin
      wrong_path++;
    end

    if (watch_next_pending) begin
      watch_next_pending = 1'b0;
      watch_next         = slot.pc;
    end
    if (entry.correct && slot.pc == watch_pc) begin
      if (watch_records == 0) begin
        watch_first        = slot;
        watch_next_pending = 1'b1;
      end
      watch_records++;
      if (slot.branch && slot.record.predicted_taken &&
          slot.record.predicted_target == watch_target) begin
        watch_hits++;
      end
    end

    expected_next   = efe_predicted_next(slot);
    entry.path_next = expected_next;
    if (fault) begin
      fault_stop = 1'b1;
      fault_uops++;
    end
    if (slot.exception == EXCEPTION_ILLEGAL) illegal_uops++;
    if (slot.uop.compressed) compressed_uops++;
    if (!slot.uop.compressed && efe_offset(slot.pc) == offset_t'(WINDOW_HALVES - 1)) straddles++;
    if (slot.ras_underflow) underflows++;
    if (slot.pc == count_pc) count_hits++;

    // Resolution after a random delay, maybe an early recovery first
    if (slot.branch && entry.control.kind != KIND_NONE) begin
      kind_count[entry.control.kind]++;
      delay = random.range(knobs.resolve_min, knobs.resolve_max);
      if (random.chance(knobs.resolve_long_permille)) delay += random.below(knobs.resolve_long_max);
      entry.resolve_cycle = efe_cycle + delay;
      choose_outcome(entry);
      if ((entry.control.kind == KIND_CONDITIONAL || entry.control.kind == KIND_INDIRECT) &&
          delay >= 3 && random.chance(knobs.early_permille)) begin
        entry.early_cycle = efe_cycle + random.range(1, delay - 1);
      end
    end
    window.push_back(entry);
  endfunction

  // ==========================================================================
  // Redirects
  // ==========================================================================
  function redirect_t redirect_of(efe_entry entry, pc_t pc, bit inclusive, bit taken);
    redirect_t redirect = '0;
    redirect.valid       = 1'b1;
    redirect.pc          = pc;
    redirect.ftq_pointer = entry.slot.ftq_pointer;
    redirect.inclusive   = inclusive;
    redirect.compressed  = entry.slot.uop.compressed;
    if (entry.slot.branch) begin
      redirect.kind           = entry.slot.record.kind;
      redirect.taken          = taken;
      redirect.folded_history = entry.slot.record.folded_history;
      redirect.frontend       = entry.slot.record.frontend;
    end else begin
      redirect.kind                     = KIND_NONE;
      redirect.taken                    = 1'b0;
      redirect.frontend.history_pointer =
          HISTORY_POINTER_W'({entry.slot.ftq_pointer.index, entry.slot.uop.offset});
    end
    return redirect;
  endfunction

  function void note_restart(pc_t pc);
    last_text       = $sformatf("a restart at cycle %0d", efe_cycle);
    restart_cycle   = efe_cycle;
    restart_pc      = pc;
    restart_waiting = 1'b1;
  endfunction

  function void apply_redirect(int position, pc_t pc, bit inclusive);
    efe_entry entry = window[position];
    while (window.size() > position + (inclusive ? 0 : 1)) void'(window.pop_back());
    have_expected      = 1'b1;
    expected_next      = pc;
    fault_stop         = 1'b0;
    watch_next_pending = 1'b0;
    if (inclusive) begin
      on_correct_path = entry.correct;
      if (entry.correct) expected_index = entry.index;
    end else begin
      entry.path_next = pc;
      on_correct_path = entry.correct && !entry.record.trap && !entry.record.interrupt &&
                        entry.record.flush == FLUSH_NONE && pc == entry.record.next_pc;
      if (entry.correct) expected_index = entry.index + 1;
    end
    killed_last_cycle = 1'b1;
    have_last         = 1'b1;
    last_ftq          = entry.slot.ftq_pointer;
    note_restart(pc);
  endfunction

  function void choose(int position, pc_t pc, bit inclusive);
    chosen_position  = position;
    chosen_pc        = pc;
    chosen_inclusive = inclusive;
  endfunction

  // Oldest mispredict first, early recoveries and refetches among them
  function redirect_t choose_redirect();
    redirect_t redirect = '0;
    efe_entry  entry;
    pc_t       flipped;
    bit        flipped_taken;
    pc_t       fall_through;
    int        position;

    for (int i = 0; i < window.size(); i++) begin
      entry        = window[i];
      fall_through = entry.slot.pc + (entry.slot.uop.compressed ? 64'd2 : 64'd4);

      if (entry.resolve_cycle == efe_cycle && !entry.resolved && entry.resolve_cycle != 0) begin
        entry.resolved = 1'b1;
        if (entry.actual_next != entry.path_next) begin
          if (entry.early_done) second_redirects++;
          else mispredicts++;
          if (entry.slot.pc == watch_pc) watch_mispredicts++;
          redirect = redirect_of(entry, entry.actual_next, 1'b0, entry.actual_taken);
          choose(i, entry.actual_next, 1'b0);
          return redirect;
        end
      end

      if (entry.early_cycle == efe_cycle && !entry.early_done && !entry.resolved &&
          entry.early_cycle != 0) begin
        entry.early_done = 1'b1;
        if (entry.control.kind == KIND_CONDITIONAL) begin
          flipped_taken = entry.path_next == fall_through;
          flipped       = flipped_taken ? entry.slot.pc + entry.control.offset : fall_through;
        end else begin
          flipped_taken = 1'b1;
          flipped       = (entry.correct && random.chance(500)) ? entry.actual_next
                                                                : code_target();
        end
        if (flipped != entry.path_next) begin
          early_recoveries++;
          redirect = redirect_of(entry, flipped, 1'b0, flipped_taken);
          choose(i, flipped, 1'b0);
          return redirect;
        end
      end
    end

    // Refetch of a micro-op that is no control transfer
    position = -1;
    if (refetch_requested) begin
      for (int i = window.size() - 1; i >= 0; i--) begin
        if (window[i].slot.pc == refetch_pc && !window[i].slot.branch &&
            window[i].cycle < efe_cycle) begin
          position = i;
          break;
        end
      end
      if (position >= 0) refetch_requested = 1'b0;
    end else if (window.size() != 0 && random.chance(knobs.refetch_permille)) begin
      position = int'(random.below(window.size()));
      if (window[position].slot.branch || window[position].cycle >= efe_cycle) position = -1;
    end
    if (position >= 0) begin
      refetches++;
      entry    = window[position];
      redirect = redirect_of(entry, entry.slot.pc, 1'b1, 1'b0);
      choose(position, entry.slot.pc, 1'b1);
    end
    return redirect;
  endfunction

  // ==========================================================================
  // Commit
  // ==========================================================================
  function void commit_record(efe_entry entry);
    efe_trace_line line;
    efe_record     record = entry.record;
    if (entry.index != commit_index) begin
      efe_fail($sformatf("commit of model step %0d, expected step %0d", entry.index,
                         commit_index));
    end
    commit_index++;
    committed++;
    have_committed     = 1'b1;
    last_committed_ftq = entry.slot.ftq_pointer;
    last_commit_cycle = efe_cycle;
    if (trace_loaded && !record.trap && !record.interrupt) begin
      if (trace_position >= trace.size()) begin
        efe_fail($sformatf("commit at 0x%016h past the end of the reference trace", record.pc));
      end else begin
        line = trace[trace_position];
        if (line.pc != record.pc ||
            line.bits != (record.length == 2 ? {16'h0, record.bits[15:0]} : record.bits)) begin
          efe_fail($sformatf("commit %0d: 0x%016h (0x%08h), the reference trace has 0x%016h (0x%08h)",
                             trace_position, record.pc, record.bits, line.pc, line.bits));
        end
      end
      trace_position++;
    end
    if (record.exited) begin
      program_done = 1'b1;
      exit_code    = efe_iss_exit_code();
    end
  endfunction

  // Every micro-op up to the stop micro-op can commit in this cycle
  function bit stop_committable();
    foreach (window[i]) begin
      if (!window[i].correct || window[i].cycle >= efe_cycle || window[i].record.trap) return 1'b0;
      if (window[i].resolve_cycle != 0 && !window[i].resolved) return 1'b0;
      if (window[i].slot.pc == commit_stop_pc) return 1'b1;
    end
    return 1'b0;
  endfunction

  function commit_t choose_commit(output efe_entry last, output bit flush_after);
    commit_t     commit = '0;
    int unsigned budget;
    efe_entry    entry;
    last        = null;
    flush_after = 1'b0;
    budget      = random.chance(knobs.commit_stall_permille) ? 0
                                                             : random.range(1, knobs.commit_width);
    // A refetch that the test asks for needs its micro-op uncommitted
    if (refetch_requested || hold_commits) budget = 0;

    // A stop commits up to its micro-op in one cycle and then holds commits
    if (commit_stop_armed) budget = stop_committable() ? window.size() : 0;
    while (budget != 0 && window.size() != 0 && !program_done) begin
      entry = window[0];
      if (!entry.correct || entry.cycle >= efe_cycle || entry.record.trap) break;
      if (entry.resolve_cycle != 0 && !entry.resolved) break;
      void'(window.pop_front());
      commit_record(entry);
      last = entry;
      budget--;
      if (entry.record.flush != FLUSH_NONE) begin
        flush_after = 1'b1;
        break;
      end
      if (commit_stop_armed && entry.slot.pc == commit_stop_pc) begin
        commit_stop_armed = 1'b0;
        hold_commits      = 1'b1;
        break;
      end
    end
    if (last != null) begin
      commit.valid       = 1'b1;
      commit.ftq_pointer = last.slot.ftq_pointer;
      commit.offset      = last.slot.uop.offset;
    end
    trim_records();
    return commit;
  endfunction

  // ==========================================================================
  // Flush
  // ==========================================================================
  function flush_t choose_flush(efe_entry last, bit flush_after);
    flush_t    flush = '0;
    efe_entry  head;
    efe_record record;

    if (flush_requested) begin
      flush_requested = 1'b0;
      return flush_request;
    end
    if (!have_expected || program_done) return flush;

    // Instruction that flushes once committed
    if (flush_after) begin
      after_flushes++;
      flush.valid      = 1'b1;
      flush.pc         = last.record.next_pc;
      flush.privilege  = last.record.privilege_after;
      flush.invalidate = last.record.flush != FLUSH_RETURN;
      return flush;
    end

    // Trap or interrupt at the head
    if (window.size() != 0) begin
      head = window[0];
      if (head.correct && head.record.trap && head.cycle < efe_cycle && !hold_traps) begin
        if (head.record.interrupt) interrupts++;
        else trap_flushes++;
        commit_index    = head.index + 1;
        flush.valid     = 1'b1;
        flush.pc        = head.record.next_pc;
        flush.privilege = head.record.privilege_after;
        return flush;
      end
    end

    // Flush to the next instruction, which changes no state
    if (random.chance(knobs.flush_permille)) begin
      record           = get_record(commit_index);
      quiet_flushes++;
      flush.valid      = 1'b1;
      flush.pc         = record.pc;
      flush.privilege  = record.privilege;
      flush.invalidate = random.chance(knobs.flush_invalidate_permille);
    end
    return flush;
  endfunction

  function void apply_flush(flush_t flush);
    window.delete();
    have_expected      = 1'b1;
    expected_next      = flush.pc;
    expected_index     = commit_index;
    on_correct_path    = 1'b1;
    fault_stop         = 1'b0;
    watch_next_pending = 1'b0;
    fetch_privilege    = flush.privilege;
    killed_last_cycle  = 1'b1;
    have_last          = have_committed;
    last_ftq           = last_committed_ftq;
    if (flush.invalidate) begin
      invalidates++;
      memory.forget_windows();
    end
    note_restart(flush.pc);
  endfunction

  // ==========================================================================
  // One cycle at the falling edge
  // ==========================================================================
  function void cycle(uop_group_t group, output logic ready, output redirect_t redirect,
                      output flush_t flush, output commit_t commit);
    efe_entry last;
    bit       flush_after;
    bit       killed;
    int       position;
    bit       gap;
    bit       requested;

    redirect  = '0;
    flush     = '0;
    requested = flush_requested;
    killed    = killed_last_cycle;
    killed_last_cycle = 1'b0;

    // Output group rules
    gap = 1'b0;
    for (int i = 0; i < WIDTH; i++) begin
      if (!group[i].valid) gap = 1'b1;
      else if (gap) efe_fail($sformatf("slot %0d valid after an empty slot", i));
    end
    if (previous_shown && !previous_taken && !killed && group != previous_group) begin
      efe_fail("group changed while rename was not ready");
    end
    if (killed && group[0].valid && group[0].pc != expected_next) begin
      stalled_kills++;
      efe_fail($sformatf("killed micro-op at 0x%016h still presented after the kill, expected 0x%016h",
                         group[0].pc, expected_next));
    end
    if (restart_waiting && group[0].valid) begin
      restart_waiting = 1'b0;
      last_latency    = int'(efe_cycle - restart_cycle);
      latency_seen    = 1'b1;
    end

    // Commit, then a flush, else a redirect
    commit = choose_commit(last, flush_after);
    flush  = choose_flush(last, flush_after);
    if (!flush.valid) begin
      redirect = choose_redirect();
    end else if (window.size() != 0 && random.chance(knobs.flush_with_redirect_permille)) begin
      // A redirect beside a flush is ignored
      position = int'(random.below(window.size()));
      if (window[position].cycle < efe_cycle) begin
        ignored_redirects++;
        redirect = redirect_of(window[position], window[position].slot.pc + 64'd2, 1'b0, 1'b1);
      end
    end

    // Group taken whole, then the kill applies to it too
    // A flush that the test asks for may follow a program that the core dropped
    ready = window.size() < knobs.window_entries && !random.chance(knobs.rename_stall_permille) &&
            !requested;
    if (ready) begin
      for (int i = 0; i < WIDTH; i++) begin
        if (group[i].valid) deliver(group[i]);
      end
    end
    if (redirect.valid && !flush.valid) apply_redirect(chosen_position, chosen_pc, chosen_inclusive);
    if (flush.valid) apply_flush(flush);

    previous_group = group;
    previous_shown = group[0].valid;
    previous_taken = ready;
  endfunction
endclass
