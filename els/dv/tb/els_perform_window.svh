// ============================================================================
// els_perform_window.svh : perform-window checker of one hart
// ============================================================================

// Points are write order numbers of the coherent memory: point t is the
// memory as it stood right after write t. Each committed load gets the
// earliest point at which memory held its value, no earlier than the points
// of its ordering predecessors and no later than its commit. Taking the
// earliest point keeps the bounds of every younger load as low as they can
// be, so the check never fails a load that some choice of points allows.
class els_perform_window;
  localparam longint unsigned NEVER   = 64'hFFFF_FFFF_FFFF_FFFF;
  localparam int unsigned     SAMPLES = 4096;

  int unsigned        hart;
  els_coherent_memory memory;
  els_hart_reference  hart_reference;

  // bounds from older operations
  longint unsigned    byte_point[longint unsigned];
  longint unsigned    loads_point;
  longint unsigned    barrier_point;
  longint unsigned    barrier_stores;

  // reservation of the last LR: its line and the cycle its read was accepted
  bit                 reserved;
  longint unsigned    reserved_line;
  longint unsigned    reserved_cycle;

  // own stores by commit serial
  longint unsigned    stores_committed;
  longint unsigned    stores_drained;
  longint unsigned    drain_order[longint unsigned];

  // memory order at the end of recent cycles
  longint unsigned    sample_cycle[$];
  longint unsigned    sample_order[$];

  // statistics
  int unsigned        loads_checked;
  int unsigned        own_bytes;
  int unsigned        barriers;
  int unsigned        raised_by_barrier;
  int unsigned        raised_by_byte;
  int unsigned        raised_by_issue;
  int unsigned        atomics_checked;
  int unsigned        conditionals_checked;
  int unsigned        violations;
  longint unsigned    widest_window;

  function new(int unsigned hart, els_coherent_memory memory, els_hart_reference hart_reference);
    this.hart      = hart;
    this.memory    = memory;
    this.hart_reference = hart_reference;
    loads_point    = 0;
    reserved       = 1'b0;
    barrier_point  = 0;
    barrier_stores = 0;
    stores_committed = 0;
    stores_drained   = 0;
  endfunction

  // A reset loses the stores that have not drained, and they never will
  function void reset();
    reserved         = 1'b0;
    stores_committed = stores_drained;
    if (barrier_stores > stores_drained) barrier_stores = stores_drained;
  endfunction

  function void drained(longint unsigned order);
    drain_order[stores_drained] = order;
    if (stores_drained >= 64) drain_order.delete(stores_drained - 64);
    stores_drained++;
  endfunction

  // --------------------------------------------------------------------------
  // Memory order by cycle
  // --------------------------------------------------------------------------
  function void sample();
    int unsigned last = sample_cycle.size();
    if (last != 0 && sample_cycle[last-1] == els_cycle) begin
      sample_order[last-1] = memory.order;
      return;
    end
    sample_cycle.push_back(els_cycle);
    sample_order.push_back(memory.order);
    if (sample_cycle.size() > SAMPLES) begin
      void'(sample_cycle.pop_front());
      void'(sample_order.pop_front());
    end
  endfunction

  // Memory order known to be reached before a cycle began
  function longint unsigned order_before(longint unsigned cycle);
    for (int i = sample_cycle.size() - 1; i >= 0; i--) begin
      if (sample_cycle[i] < cycle) return sample_order[i];
    end
    return 0;
  endfunction

  // --------------------------------------------------------------------------
  // Byte intervals
  // --------------------------------------------------------------------------
  // Earliest point from start on at which the byte held value. A drained own
  // store counts from the start, because a load may have forwarded from it
  // before it drained, and writes older than it are out of reach.
  function longint unsigned earliest(longint unsigned address, byte unsigned value,
                                     longint unsigned start, bit own_visible,
                                     longint unsigned own_order);
    int unsigned size;
    if (!memory.history.exists(address)) begin
      if (own_visible) return NEVER;
      return (memory.initial_value(address) == value) ? start : NEVER;
    end
    size = memory.history[address].size();
    for (int unsigned i = 0; i < size; i++) begin
      els_write_record record = memory.history[address][i];
      longint unsigned first  = record.order;
      longint unsigned last   = (i + 1 < size) ? memory.history[address][i+1].order - 1 : NEVER;
      if (own_visible && record.order < own_order) continue;
      if (own_visible && record.order == own_order) first = 0;
      if (record.value != value || last < start) continue;
      return (first > start) ? first : start;
    end
    return NEVER;
  endfunction

  function string byte_history(longint unsigned address);
    string text = "";
    if (!memory.history.exists(address)) return $sformatf("initial %02h", memory.initial_value(address));
    for (int i = 0; i < memory.history[address].size(); i++) begin
      els_write_record record = memory.history[address][i];
      text = {text, $sformatf(" %02h@%0d/c%0d/h%0d", record.value, record.order, record.cycle,
                              record.hart)};
    end
    return text;
  endfunction

  // --------------------------------------------------------------------------
  // One load value
  // --------------------------------------------------------------------------
  // Returns the load's point, or NEVER when its bytes were from own stores
  // still in the store queue.
  function longint unsigned check_read(els_op op, longint unsigned value,
                                       longint unsigned upper, string what);
    longint unsigned raw   = (op.size >= 8) ? value : value & ((64'd1 << (8 * op.size)) - 1);
    longint unsigned lower = barrier_point;
    longint unsigned point;
    bit              memory_byte[8];
    bit              own_visible[8];
    longint unsigned own_order[8];
    bit              any = 1'b0;
    bit              moved;
    string           why = "";

    // older stores of a barrier
    if (stores_drained < barrier_stores) begin
      report_violation(op, $sformatf("%s past a barrier commits while %0d older stores wait to drain",
                                     what, barrier_stores - stores_drained));
      return NEVER;
    end
    if (barrier_stores != 0 && drain_order.exists(barrier_stores - 1) &&
        drain_order[barrier_stores - 1] > lower) begin
      lower = drain_order[barrier_stores - 1];
    end
    if (lower > barrier_point) raised_by_barrier++;

    // the value is read no earlier than the issue
    if (op.kind == OP_LOAD && op.issue_cycle != 0) begin
      longint unsigned issued = order_before(op.issue_cycle);
      if (issued > lower) begin
        lower = issued;
        raised_by_issue++;
      end
    end

    // own bytes and coherence bounds
    for (int i = 0; i < int'(op.size); i++) begin
      longint unsigned address = op.address + i;
      byte unsigned    seen    = byte'(raw >> (8 * i));
      memory_byte[i] = 1'b1;
      own_visible[i] = 1'b0;
      own_order[i]   = 0;
      if (hart_reference.own.exists(address)) begin
        if (!hart_reference.own[address].visible) begin
          memory_byte[i] = 1'b0;
          own_bytes++;
          if (seen != hart_reference.own[address].value) begin
            report_violation(op, $sformatf("%s byte %0h is %02h, own store still queued holds %02h",
                                           what, address, seen, hart_reference.own[address].value));
            return NEVER;
          end
          continue;
        end
        own_visible[i] = 1'b1;
        own_order[i]   = hart_reference.own[address].order;
      end
      any = 1'b1;
      if (byte_point.exists(address) && byte_point[address] > lower) begin
        lower = byte_point[address];
        raised_by_byte++;
      end
    end
    if (!any) return NEVER;

    // earliest common point of every byte read from memory
    point = lower;
    do begin
      moved = 1'b0;
      for (int i = 0; i < int'(op.size); i++) begin
        longint unsigned next;
        if (!memory_byte[i]) continue;
        next = earliest(op.address + i, byte'(raw >> (8 * i)), point, own_visible[i], own_order[i]);
        if (next == NEVER) begin
          why = $sformatf("byte %0h never holds %02h at or after point %0d; history%s",
                          op.address + i, byte'(raw >> (8 * i)), point,
                          byte_history(op.address + i));
          point = NEVER;
          break;
        end
        if (next > point) begin
          point = next;
          moved = 1'b1;
        end
      end
    end while (moved && point != NEVER);

    if (point == NEVER || point > upper) begin
      if (why == "") why = $sformatf("earliest point %0d is after the commit at %0d", point, upper);
      report_violation(op, $sformatf("%s value %016h outside its window [%0d, %0d]: %s", what,
                                     raw, lower, upper, why));
      return NEVER;
    end
    if (upper - lower > widest_window) widest_window = upper - lower;

    for (int i = 0; i < int'(op.size); i++) begin
      if (memory_byte[i]) byte_point[op.address + i] = point;
    end
    if (point > loads_point) loads_point = point;
    return point;
  endfunction

  function void report_violation(els_op op, string message);
    violations++;
    els_fail($sformatf("hart %0d perform window: %s committed in cycle %0d: %s", hart,
                       op.describe(), els_cycle, message));
  endfunction

  // --------------------------------------------------------------------------
  // Barriers
  // --------------------------------------------------------------------------
  function void barrier(longint unsigned own_point, bit stores_before);
    barriers++;
    if (loads_point > barrier_point) barrier_point = loads_point;
    if (own_point != NEVER && own_point > barrier_point) barrier_point = own_point;
    if (stores_before) barrier_stores = stores_committed;
  endfunction

  // An AMO's read must be the write just before its own in every byte
  function void check_amo(els_op op);
    longint unsigned raw = (op.size >= 8) ? op.value : op.value & ((64'd1 << (8 * op.size)) - 1);
    atomics_checked++;
    for (int i = 0; i < int'(op.size); i++) begin
      longint unsigned address = op.address + i;
      bit              found   = 1'b0;
      if (memory.history.exists(address)) begin
        for (int j = 0; j < memory.history[address].size(); j++) begin
          if (memory.history[address][j].order != op.write_sequence) continue;
          found = 1'b1;
          if (j != 0 && memory.history[address][j-1].value != byte'(raw >> (8 * i))) begin
            report_violation(op, $sformatf("AMO read %02h at byte %0h, the write before its own holds %02h",
                                           byte'(raw >> (8 * i)), address,
                                           memory.history[address][j-1].value));
            return;
          end
        end
      end
      if (!found) begin
        report_violation(op, $sformatf("AMO write %0d missing from byte %0h", op.write_sequence,
                                       address));
        return;
      end
    end
  endfunction

  // A successful SC needs the reservation of the last LR, on its own line,
  // and no write of another agent to that line between the LR's read and
  // its own write. The memory applies the writes of one cycle hart by hart
  // and those of outside agents last, so a write in the cycle of the read
  // came after it when its writer comes later in that order.
  function void check_conditional(els_op op);
    longint unsigned line = els_line(op.address);
    conditionals_checked++;
    if (!reserved || reserved_line != line) begin
      report_violation(op, reserved ? $sformatf("SC succeeded on line %0h, the reservation is on %0h",
                                                line, reserved_line) :
                                      "SC succeeded with no LR since the last SC");
      return;
    end
    for (longint unsigned address = line; address < line + LINE_BYTES; address++) begin
      if (!memory.history.exists(address)) continue;
      foreach (memory.history[address][i]) begin
        els_write_record record = memory.history[address][i];
        if (record.hart < 0 || record.hart == int'(hart) || record.order >= op.write_sequence) continue;
        if (record.cycle > reserved_cycle ||
            (record.cycle == reserved_cycle && record.hart > int'(hart))) begin
          report_violation(op, $sformatf("SC succeeded after write %0d of agent %0d to byte %0h in cycle %0d, since the LR read in cycle %0d",
                                         record.order, record.hart, address, record.cycle,
                                         reserved_cycle));
          return;
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Commit of each kind
  // --------------------------------------------------------------------------
  // Called before the reference model takes the operation, so the own stores
  // seen are exactly the older ones.
  function void commit(els_op op);
    longint unsigned point;
    sample();
    if (op.kind == OP_SC) begin
      if (!op.exception && op.write_seen && op.write_success) check_conditional(op);
      reserved = 1'b0;
    end
    if (op.exception) return;
    case (op.kind)
      OP_STORE: stores_committed++;
      OP_LOAD: begin
        loads_checked++;
        void'(check_read(op, op.value, memory.order, "load"));
      end
      OP_LR: begin
        loads_checked++;
        point = check_read(op, op.value, memory.order, "LR");
        barrier(point, 1'b1);
        reserved       = 1'b1;
        reserved_line  = els_line(op.address);
        reserved_cycle = op.accept_cycle;
      end
      OP_AMO: begin
        if (!op.write_seen) return;
        check_amo(op);
        point = check_read(op, op.value, op.write_sequence - 1, "AMO read");
        barrier(point, 1'b1);
      end
      OP_SC: begin
        barrier((op.write_seen && op.write_success) ? op.write_sequence : NEVER, 1'b1);
      end
      OP_FENCE: begin
        if ((op.successor & (FENCE_R | FENCE_I)) != 0) begin
          barrier(NEVER, (op.predecessor & (FENCE_W | FENCE_O)) != 0);
        end
      end
      default: ;
    endcase
  endfunction

  function void report();
    $display("hart %0d: perform window %0d loads, %0d atomics, %0d successful SC, %0d barriers, %0d own bytes, bounds raised %0d by barriers %0d by bytes %0d by issue, widest %0d writes, %0d violations",
             hart, loads_checked, atomics_checked, conditionals_checked, barriers, own_bytes,
             raised_by_barrier, raised_by_byte, raised_by_issue, widest_window, violations);
  endfunction
endclass
