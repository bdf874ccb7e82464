// ============================================================================
// els_memory.svh : coherent memory, TLB and L1 models of the memory side
// ============================================================================

// ----------------------------------------------------------------------------
// Coherent memory
// ----------------------------------------------------------------------------
// Every write gets the next order number, so the per-byte history gives
// the coherence order of each byte.
class els_write_record;
  longint unsigned order;
  longint unsigned cycle;
  int              hart;
  byte unsigned    value;
endclass

class els_coherent_memory;
  localparam int unsigned HISTORY_KEPT = 48;

  byte unsigned    bytes[longint unsigned];
  els_write_record history[longint unsigned][$];
  longint unsigned order;

  function new();
    order = 0;
  endfunction

  static function byte unsigned initial_value(longint unsigned address);
    return byte'(els_mix(address ^ 64'h0A5A_5A5A));
  endfunction

  function byte unsigned read_byte(longint unsigned address);
    if (bytes.exists(address)) return bytes[address];
    return initial_value(address);
  endfunction

  function longint unsigned read_word(longint unsigned address);
    longint unsigned word    = 0;
    longint unsigned aligned = address & ~64'h7;
    for (int i = 0; i < 8; i++) word |= longint'(read_byte(aligned + i)) << (8 * i);
    return word;
  endfunction

  // History of one byte, created with its initial value on first use
  function void touch(longint unsigned address);
    els_write_record record;
    if (history.exists(address)) return;
    record          = new();
    record.order = 0;
    record.cycle    = 0;
    record.hart     = -1;
    record.value    = initial_value(address);
    history[address].push_back(record);
  endfunction

  // Writes the bytes of an aligned word selected by mask
  function longint unsigned write(int hart, longint unsigned address, longint unsigned data,
                                  bit [7:0] mask);
    longint unsigned aligned = address & ~64'h7;
    order++;
    for (int i = 0; i < 8; i++) begin
      if (mask[i]) begin
        els_write_record record = new();
        touch(aligned + i);
        record.order = order;
        record.cycle    = els_cycle;
        record.hart     = hart;
        record.value    = byte'(data >> (8 * i));
        bytes[aligned + i] = record.value;
        history[aligned + i].push_back(record);
        if (history[aligned + i].size() > HISTORY_KEPT) void'(history[aligned + i].pop_front());
      end
    end
    return order;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Load and translation answers
// ----------------------------------------------------------------------------
typedef enum int {
  ANSWER_HIT,
  ANSWER_MISS,
  ANSWER_TLB_MISS,
  ANSWER_RETRY,
  ANSWER_FAULT,
  ANSWER_ACCESS_FAULT
} els_answer_e;

class els_answer;
  els_answer_e     result;
  int unsigned     handle;
  longint unsigned physical;
  bit              io;
  longint unsigned data;
endclass

// ----------------------------------------------------------------------------
// Non-speculative request and response
// ----------------------------------------------------------------------------
class els_nonspec;
  nonspec_kind_e   kind;
  longint unsigned address;
  int unsigned     size;
  longint unsigned data;
  longint unsigned accept_cycle;
  longint unsigned due_cycle;
  longint unsigned read_data;
  longint unsigned write_sequence;
  bit              success;
  bit              fault;
endclass

// ----------------------------------------------------------------------------
// One hart's TLB and L1
// ----------------------------------------------------------------------------
class els_hart_side;
  els_knobs        knobs;
  els_random       random;
  int unsigned     hart;
  int unsigned     handles;

  // TLB: pages present, refills in flight
  bit              pages[longint unsigned];
  longint unsigned refill_due[longint unsigned];

  // L1: lines present, misses by handle
  bit              lines[longint unsigned];
  longint unsigned fill_line[int unsigned];
  longint unsigned fill_due[int unsigned];

  // losses waiting for a free cycle, and this cycle's
  longint unsigned loss_queue[$];
  bit              loss_valid;
  longint unsigned loss_line;
  longint unsigned loss_cycle;

  // wake outputs of this cycle
  bit [31:0]       fill_mask;
  bit              refill_valid;

  // non-speculative port
  els_nonspec      outstanding;
  els_nonspec      finished[$];
  bit              reservation_valid;
  longint unsigned reservation_line;
  bit              locked;
  longint unsigned locked_line;
  bit              hold_valid;
  longint unsigned hold_line;
  longint unsigned hold_start;

  // Defers other writers to an LR's line from the cycle the LR read is
  // accepted, one cycle before the hold output can rise.
  bit              defer_at_lr;

  // statistics
  int unsigned     hits;
  int unsigned     misses;
  int unsigned     tlb_misses;
  int unsigned     retries;
  int unsigned     faults;
  int unsigned     losses;
  int unsigned     fills_with_response;
  int unsigned     refills_with_response;
  bit              miss_handles_full;

  // directed control
  int              force_answer;
  bit              force_fill_now;
  bit              force_refill_now;
  bit              force_nonspec_fault;
  int unsigned     nonspec_ready_delay;
  int              nonspec_latency;
  int unsigned     nonspec_waited;

  function new(els_knobs knobs, longint unsigned seed, int unsigned hart, int unsigned handles);
    this.knobs   = knobs;
    this.hart    = hart;
    this.handles = handles;
    random          = new(seed);
    force_answer    = -1;
    nonspec_latency = -1;
    reset();
  endfunction

  function void reset();
    pages.delete();
    refill_due.delete();
    lines.delete();
    fill_line.delete();
    fill_due.delete();
    loss_queue.delete();
    finished.delete();
    outstanding       = null;
    reservation_valid = 1'b0;
    locked            = 1'b0;
    hold_valid        = 1'b0;
    loss_valid        = 1'b0;
    fill_mask         = '0;
    refill_valid      = 1'b0;
    force_fill_now    = 1'b0;
    force_refill_now  = 1'b0;
    nonspec_waited    = 0;
  endfunction

  function longint unsigned page(longint unsigned address);
    return address & ~(PAGE_BYTES - 1);
  endfunction

  // Takes this cycle's loss slot for a line, if it is free
  function bit take_loss(longint unsigned line);
    if (loss_valid) return 1'b0;
    loss_valid = 1'b1;
    loss_line  = line;
    losses++;
    if (lines.exists(line)) lines.delete(line);
    if (reservation_valid && reservation_line == line) reservation_valid = 1'b0;
    return 1'b1;
  endfunction

  // A line is protected while this hart holds its lock or its reservation
  function bit protects(longint unsigned line);
    if (locked && locked_line == line) return 1'b1;
    if (hold_valid && hold_line == line && els_cycle < hold_start + 64) return 1'b1;
    return 1'b0;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Memory side of every hart
// ----------------------------------------------------------------------------
class els_memory_side;
  els_knobs           knobs;
  els_random          random;
  els_coherent_memory memory;
  els_hart_side       side[];
  int unsigned        harts;
  int unsigned        other_writes;
  int unsigned        deferred_writes;
  int unsigned        nonspec_fault_permille;
  int unsigned        nonspec_faults;

  function new(els_knobs knobs, longint unsigned seed, int unsigned harts, int unsigned handles);
    this.knobs = knobs;
    this.harts = harts;
    random     = new(seed ^ 64'h3E3E_0001);
    memory     = new();
    side       = new[harts];
    foreach (side[hart]) side[hart] = new(knobs, seed * 31 + hart, hart, handles);
  endfunction

  function void reset_hart(int unsigned hart);
    side[hart].reset();
  endfunction

  function void begin_cycle();
    foreach (side[hart]) begin
      side[hart].loss_valid   = 1'b0;
      side[hart].fill_mask    = '0;
      side[hart].refill_valid = 1'b0;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Writes
  // --------------------------------------------------------------------------
  // A write of one agent takes the line from every other hart in the cycle
  // the memory applies it, so no hart can answer a hit from older data.
  function bit can_write(int writer, longint unsigned line);
    foreach (side[hart]) begin
      if (hart == writer) continue;
      if (side[hart].protects(line)) return 1'b0;
      if (side[hart].lines.exists(line) && side[hart].loss_valid) return 1'b0;
    end
    return 1'b1;
  endfunction

  // A hart's write leaves its line in its cache with write permission, so a
  // later write of another agent takes it away with a line loss.
  function longint unsigned apply_write(int writer, longint unsigned address,
                                        longint unsigned data, bit [7:0] mask);
    longint unsigned line = els_line(address);
    foreach (side[hart]) begin
      if (hart == writer) begin
        side[hart].lines[line] = 1'b1;
        continue;
      end
      if (side[hart].lines.exists(line)) void'(side[hart].take_loss(line));
      if (side[hart].reservation_valid && side[hart].reservation_line == line) begin
        side[hart].reservation_valid = 1'b0;
      end
    end
    return memory.write(writer, address, data, mask);
  endfunction

  // Writes of agents outside the harts, on shared lines only
  function void other_agents();
    longint unsigned address;
    bit [7:0]        mask;
    if (!random.chance(knobs.other_write_permille)) return;
    address = SHARED_BASE + random.below(knobs.lines) * LINE_BYTES + random.below(2) * 8;
    mask    = 8'(random.range(1, 255));
    if (!can_write(int'(harts), els_line(address))) begin
      deferred_writes++;
      return;
    end
    void'(apply_write(int'(harts), address, random.next64(), mask));
    other_writes++;
  endfunction

  // Evictions, each a line loss; a directed loss goes first
  function void evictions();
    foreach (side[hart]) begin
      longint unsigned present[$];
      longint unsigned line;
      if (side[hart].loss_queue.size() != 0 && !side[hart].loss_valid) begin
        void'(side[hart].take_loss(side[hart].loss_queue.pop_front()));
        side[hart].loss_cycle = els_cycle;
        continue;
      end
      if (!random.chance(knobs.evict_permille) || side[hart].loss_valid) continue;
      foreach (side[hart].lines[line_address]) present.push_back(line_address);
      if (present.size() == 0) continue;
      line = present[random.below(present.size())];
      if (side[hart].protects(line)) continue;
      void'(side[hart].take_loss(line));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Wakes
  // --------------------------------------------------------------------------
  function void wakes();
    foreach (side[hart]) begin
      els_hart_side s = side[hart];
      int unsigned done[$];
      foreach (s.fill_due[handle]) begin
        if (s.fill_due[handle] <= els_cycle &&
            !(s.loss_valid && s.loss_line == s.fill_line[handle])) begin
          done.push_back(handle);
        end
      end
      foreach (done[i]) begin
        s.fill_mask[done[i]]            = 1'b1;
        s.lines[s.fill_line[done[i]]] = 1'b1;
        s.fill_due.delete(done[i]);
        s.fill_line.delete(done[i]);
      end
      begin
        longint unsigned done[$];
        foreach (s.refill_due[page]) if (s.refill_due[page] <= els_cycle) done.push_back(page);
        foreach (done[i]) begin
          s.refill_valid   = 1'b1;
          s.pages[done[i]] = 1'b1;
          s.refill_due.delete(done[i]);
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Translation
  // --------------------------------------------------------------------------
  function els_answer_e translate(int unsigned hart, longint unsigned address);
    els_hart_side    s    = side[hart];
    longint unsigned page = s.page(address);
    if (els_is_access_fault(address)) return ANSWER_ACCESS_FAULT;
    if (els_is_fault(address)) return ANSWER_FAULT;
    if (s.pages.exists(page)) return ANSWER_HIT;
    if (s.refill_due.exists(page) || s.random.chance(knobs.tlb_miss_permille)) begin
      if (!s.refill_due.exists(page)) begin
        s.refill_due[page] = els_cycle + s.random.range(knobs.refill_latency_min,
                                                        knobs.refill_latency_max);
      end
      s.tlb_misses++;
      return ANSWER_TLB_MISS;
    end
    s.pages[page] = 1'b1;
    return ANSWER_HIT;
  endfunction

  function void drop_pages();
    foreach (side[hart]) begin
      longint unsigned present[$];
      if (!side[hart].random.chance(knobs.tlb_miss_permille / 4)) continue;
      foreach (side[hart].pages[page]) present.push_back(page);
      if (present.size() != 0) side[hart].pages.delete(present[side[hart].random.below(present.size())]);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Load answer in L2
  // --------------------------------------------------------------------------
  function els_answer load(int unsigned hart, longint unsigned address);
    els_hart_side    s      = side[hart];
    els_answer       answer = new();
    longint unsigned line   = els_line(address);
    els_answer_e     translation;

    answer.physical = address;
    answer.io       = els_is_io(address);
    answer.data     = memory.read_word(address);
    answer.handle   = 0;

    if (s.force_answer >= 0) begin
      answer.result  = els_answer_e'(s.force_answer);
      s.force_answer = -1;
      if (answer.result == ANSWER_MISS) begin
        answer.handle = allocate_handle(s, line);
        if (s.force_fill_now) s.fill_due[answer.handle] = els_cycle;
      end
      if (answer.result == ANSWER_TLB_MISS) begin
        s.pages.delete(s.page(address));
        s.refill_due[s.page(address)] = s.force_refill_now ? els_cycle : els_cycle + 1;
      end
      count(s, answer.result);
      return answer;
    end

    translation = translate(hart, address);
    if (translation != ANSWER_HIT) begin
      answer.result = translation;
      if (translation inside {ANSWER_FAULT, ANSWER_ACCESS_FAULT}) s.faults++;
      return answer;
    end

    // I/O data comes only from the non-speculative port
    if (answer.io) begin
      answer.result = ANSWER_HIT;
      answer.data   = 0;
      return answer;
    end

    if (s.lines.exists(line)) begin
      answer.result = s.random.chance(knobs.retry_permille) ? ANSWER_RETRY : ANSWER_HIT;
    end else if (s.random.chance(knobs.miss_permille) || has_handle(s, line)) begin
      if (!has_handle(s, line) && s.fill_due.size() >= handles_of(s)) begin
        answer.result = ANSWER_RETRY;
      end else begin
        answer.result = ANSWER_MISS;
        answer.handle = allocate_handle(s, line);
      end
    end else begin
      s.lines[line] = 1'b1;
      answer.result = ANSWER_HIT;
    end
    count(s, answer.result);
    return answer;
  endfunction

  function void count(els_hart_side s, els_answer_e result);
    case (result)
      ANSWER_HIT:   s.hits++;
      ANSWER_MISS:  s.misses++;
      ANSWER_RETRY: s.retries++;
      default: ;
    endcase
  endfunction

  function int unsigned handles_of(els_hart_side s);
    return s.handles;
  endfunction

  function bit has_handle(els_hart_side s, longint unsigned line);
    foreach (s.fill_line[handle]) if (s.fill_line[handle] == line) return 1'b1;
    return 1'b0;
  endfunction

  function int unsigned allocate_handle(els_hart_side s, longint unsigned line);
    foreach (s.fill_line[handle]) if (s.fill_line[handle] == line) return handle;
    for (int unsigned handle = 0; handle < s.handles; handle++) begin
      if (!s.fill_line.exists(handle)) begin
        s.fill_line[handle] = line;
        s.fill_due[handle]  = els_cycle + s.random.range(knobs.fill_latency_min,
                                                         knobs.fill_latency_max);
        return handle;
      end
    end
    return 0;
  endfunction

  // --------------------------------------------------------------------------
  // Drain port
  // --------------------------------------------------------------------------
  // Returns whether the drain is accepted in this cycle and applies it
  function bit drain(int unsigned hart, bit valid, longint unsigned address,
                     longint unsigned data, bit [7:0] mask, ref longint unsigned order);
    if (!valid) return 1'b0;
    if (!random.chance(knobs.drain_ready_permille)) return 1'b0;
    if (!can_write(int'(hart), els_line(address))) return 1'b0;
    order = apply_write(int'(hart), address, data, mask);
    return 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Non-speculative port
  // --------------------------------------------------------------------------
  function bit nonspec_accept(int unsigned hart, els_nonspec request);
    els_hart_side    s    = side[hart];
    longint unsigned line = els_line(request.address);
    bit [7:0]        mask;

    if (s.outstanding != null) return 1'b0;
    if (s.nonspec_ready_delay != 0 && s.nonspec_waited++ < s.nonspec_ready_delay) return 1'b0;
    if (!random.chance(knobs.nonspec_ready_permille)) return 1'b0;
    if (request.kind inside {NONSPEC_LOCKED_READ, NONSPEC_UNLOCKING_WRITE,
                             NONSPEC_CONDITIONAL_WRITE} && !can_write(int'(hart), line)) begin
      return 1'b0;
    end
    s.nonspec_waited = 0;
    mask = 8'(((1 << request.size) - 1) << (request.address & 7));

    // A fault answer leaves memory and the reservation alone and ends a lock
    request.fault = s.force_nonspec_fault ||
                    (nonspec_fault_permille != 0 && random.chance(nonspec_fault_permille));
    s.force_nonspec_fault = 1'b0;
    if (request.fault) begin
      nonspec_faults++;
      if (request.kind == NONSPEC_UNLOCKING_WRITE) s.locked = 1'b0;
      if (request.kind == NONSPEC_CONDITIONAL_WRITE) s.reservation_valid = 1'b0;
    end else begin
      case (request.kind)
        NONSPEC_LOCKED_READ: begin
          request.read_data = memory.read_word(request.address);
          s.locked          = 1'b1;
          s.locked_line     = line;
        end
        NONSPEC_UNLOCKING_WRITE: begin
          request.write_sequence = apply_write(int'(hart), request.address, request.data, mask);
          s.locked = 1'b0;
        end
        NONSPEC_LR_READ: begin
          request.read_data   = memory.read_word(request.address);
          s.reservation_valid = 1'b1;
          s.reservation_line  = line;
          if (s.defer_at_lr) begin
            s.hold_valid = 1'b1;
            s.hold_line  = line;
            s.hold_start = els_cycle + 1;
          end
        end
        NONSPEC_CONDITIONAL_WRITE: begin
          request.success = s.reservation_valid && s.reservation_line == line &&
                            !random.chance(knobs.sc_fail_permille);
          if (request.success) begin
            request.write_sequence = apply_write(int'(hart), request.address, request.data, mask);
          end
          s.reservation_valid = 1'b0;
        end
        NONSPEC_IO_READ: begin
          request.read_data = memory.read_word(request.address);
        end
        default: ;
      endcase
    end
    request.accept_cycle = els_cycle;
    if (s.nonspec_latency > 0) request.due_cycle = els_cycle + s.nonspec_latency;
    else request.due_cycle = els_cycle + 1 + random.below(knobs.nonspec_latency_max);
    s.outstanding = request;
    return 1'b1;
  endfunction

  // The response of the outstanding request, once due
  function els_nonspec nonspec_response(int unsigned hart);
    els_hart_side s = side[hart];
    els_nonspec   done;
    if (s.outstanding == null || s.outstanding.due_cycle > els_cycle) return null;
    done          = s.outstanding;
    s.outstanding = null;
    return done;
  endfunction
endclass
