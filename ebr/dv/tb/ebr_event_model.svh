// ============================================================================
// ebr_event_model.svh : wrong-path event ports of the core model
// ============================================================================

localparam int unsigned EVENT_PORT_LOAD_STORE = 0;
localparam int unsigned EVENT_PORT_TLB        = 2;
localparam int unsigned EVENT_PORT_EXECUTE    = 3;
localparam int unsigned EVENT_PORT_FETCH      = 4;

typedef struct {
  longint unsigned cycle;
  int unsigned     port;
  ebr_pkg::event_t offered;
  bit              wrong_path;
  bit              squashed;
} ebr_event_note_t;

// A table lookup made in E1 by the reference model
typedef struct {
  longint unsigned cycle;
  int              rob;
  int              source;
} ebr_lookup_note_t;

class ebr_event_model;
  localparam int unsigned PORTS   = ebr_pkg::EVENT_PORTS;
  localparam int unsigned KEEP    = 64;

  ebr_knobs        knobs;
  ebr_random       random;
  ebr_rob_entry    pending[$];

  // events placed by a test for the next cycle
  bit              forced_valid[PORTS];
  ebr_pkg::event_t forced_event[PORTS];

  // statistics and the recent events, for latency figures
  ebr_event_note_t recent[$];
  int unsigned     presented;
  int unsigned     presented_wrong;
  int unsigned     presented_squashed;
  int unsigned     dropped_late;
  int unsigned     per_class[8];
  int unsigned     per_port[PORTS];

  // lookups and early candidate of the reference model
  ebr_lookup_note_t lookups[$];
  bit               candidate_valid;
  int               candidate_tag;
  int               candidate_event_rob;

  function new(ebr_knobs knobs, ebr_random random);
    this.knobs  = knobs;
    this.random = random;
    clear_forced();
  endfunction

  function void reset();
    pending.delete();
    recent.delete();
    lookups.delete();
    candidate_valid = 1'b0;
    clear_forced();
  endfunction

  function void clear_forced();
    foreach (forced_valid[p]) begin
      forced_valid[p] = 1'b0;
      forced_event[p] = '0;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Ports by class
  // --------------------------------------------------------------------------
  function int unsigned port_of(ebr_pkg::event_class_e event_class, longint unsigned lane);
    case (event_class)
      ebr_pkg::EVENT_TLB_MISSES:       return EVENT_PORT_TLB;
      ebr_pkg::EVENT_DIVIDE_BY_ZERO:   return EVENT_PORT_EXECUTE;
      ebr_pkg::EVENT_RAS_UNDERFLOW,
      ebr_pkg::EVENT_MISALIGNED_FETCH: return EVENT_PORT_FETCH;
      default:                         return EVENT_PORT_LOAD_STORE + int'(lane % 2);
    endcase
  endfunction

  function bit from_fetch(ebr_pkg::event_class_e event_class);
    return event_class == ebr_pkg::EVENT_RAS_UNDERFLOW ||
           event_class == ebr_pkg::EVENT_MISALIGNED_FETCH;
  endfunction

  function ebr_pkg::event_t form(ebr_rob_entry entry);
    ebr_pkg::event_t offered = '0;
    offered.valid          = 1'b1;
    offered.event_class    = entry.inst.event_class;
    offered.rob            = entry.rob;
    offered.pc             = entry.inst.pc;
    offered.folded_history = entry.folded_history;
    offered.address        = entry.inst.address;
    offered.tlb_misses     = ebr_pkg::TLB_MISS_W'(entry.inst.tlb_misses);
    return offered;
  endfunction

  // --------------------------------------------------------------------------
  // Scheduling
  // --------------------------------------------------------------------------
  // Fetch reports once the instruction has a ROB index. The others report
  // when the instruction executes, which is made to precede its completion
  // by two cycles so the event never follows the commit.
  function void issue(ebr_rob_entry entry, longint unsigned cycle);
    if (!entry.inst.event_valid) return;
    if (from_fetch(entry.inst.event_class)) begin
      entry.event_cycle = cycle + 1;
    end else begin
      entry.event_cycle = (entry.ready_cycle > cycle + 1) ? entry.ready_cycle - 1 : cycle + 1;
    end
    if (entry.ready_cycle < entry.event_cycle + 2) entry.ready_cycle = entry.event_cycle + 2;
    pending.push_back(entry);
  endfunction

  function void force_event(int unsigned port, ebr_pkg::event_t offered);
    if (port >= PORTS || forced_valid[port]) begin
      ebr_fail($sformatf("events: port %0d forced twice or out of range", port));
      return;
    end
    forced_valid[port]       = 1'b1;
    forced_event[port]       = offered;
    forced_event[port].valid = 1'b1;
  endfunction

  function void force_entry(ebr_rob_entry entry, ebr_pkg::event_class_e event_class,
                            longint unsigned address = 0, int unsigned tlb_misses = 15,
                            int port = -1);
    ebr_pkg::event_t offered = form(entry);
    offered.event_class = event_class;
    offered.address     = address;
    offered.tlb_misses  = ebr_pkg::TLB_MISS_W'(tlb_misses);
    force_event((port >= 0) ? port : port_of(event_class, entry.rob.index), offered);
    entry.event_presented = 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // One cycle of events
  // --------------------------------------------------------------------------
  // An instruction squashed in cycle k may still report in k and k+1.
  function void present(longint unsigned cycle,
                        output ebr_pkg::event_t [PORTS-1:0] events);
    ebr_rob_entry keep[$];

    events = '0;
    foreach (forced_valid[p]) begin
      if (forced_valid[p]) begin
        events[p] = forced_event[p];
        note(cycle, p, forced_event[p], 1'b0, 1'b0);
      end
    end
    clear_forced();

    foreach (pending[i]) begin
      ebr_rob_entry entry = pending[i];
      int unsigned  port;
      if (entry.event_presented || entry.commit_cycle != 0) continue;
      if (entry.squashed && cycle > entry.squash_cycle + 1) begin
        dropped_late++;
        continue;
      end
      if (entry.event_cycle > cycle) begin
        keep.push_back(entry);
        continue;
      end
      // Squashed work reports late only some of the time
      if (entry.squashed && entry.squash_cycle + 1 == cycle &&
          !random.chance(knobs.event_late_permille)) begin
        dropped_late++;
        continue;
      end
      port = port_of(entry.inst.event_class, entry.serial);
      if (events[port].valid && port < EVENT_PORT_TLB) port ^= 1;
      if (events[port].valid) begin
        keep.push_back(entry);
        continue;
      end
      events[port]          = form(entry);
      entry.event_presented = 1'b1;
      note(cycle, port, events[port], entry.fetched_wrong || entry.inst.wrong_path,
           entry.squashed);
    end
    pending = keep;
  endfunction

  function void note(longint unsigned cycle, int unsigned port, ebr_pkg::event_t offered,
                     bit wrong_path, bit squashed);
    presented++;
    if (wrong_path) presented_wrong++;
    if (squashed) presented_squashed++;
    per_class[offered.event_class]++;
    per_port[port]++;
    recent.push_back('{cycle: cycle, port: port, offered: offered, wrong_path: wrong_path,
                       squashed: squashed});
    if (recent.size() > KEEP) void'(recent.pop_front());
  endfunction

  // --------------------------------------------------------------------------
  // Event behind an early recovery
  // --------------------------------------------------------------------------
  // Sampled after each step. The lookup then belongs to E1 of the cycle
  // before, and the candidate is the one judged in R2 of the next cycle.
  function void follow_model(longint unsigned cycle, bit lookup_valid, int lookup_rob,
                             int lookup_source, bit next_candidate_valid,
                             int next_candidate_tag, int next_candidate_event_rob);
    if (lookup_valid) begin
      lookups.push_back('{cycle: cycle - 1, rob: lookup_rob, source: lookup_source});
      if (lookups.size() > KEEP) void'(lookups.pop_front());
    end
    candidate_valid     = next_candidate_valid;
    candidate_tag       = next_candidate_tag;
    candidate_event_rob = next_candidate_event_rob;
  endfunction

  // The cause of an early kill is the reference model's candidate of the
  // previous cycle, and its event is the one that candidate's lookup took.
  // Earlier events for the same branch, and events whose candidate was
  // dropped, are not causes. The internal event of class 4 has no port.
  function bit cause_of(ebr_pkg::tag_t tag, output longint unsigned cycle, output bit internal);
    cycle    = 0;
    internal = 1'b0;
    if (!candidate_valid || candidate_tag != int'(tag.wrap) * ebr_config_pkg::TAGS +
                                             int'(tag.index)) begin
      return 1'b0;
    end
    for (int i = lookups.size() - 1; i >= 0; i--) begin
      if (lookups[i].rob != candidate_event_rob) continue;
      if (lookups[i].source >= int'(PORTS)) begin
        cycle    = lookups[i].cycle;
        internal = 1'b1;
        return 1'b1;
      end
      foreach (recent[n]) begin
        if (recent[n].cycle == lookups[i].cycle && recent[n].port == lookups[i].source &&
            rob_place(recent[n].offered.rob) == lookups[i].rob) begin
          cycle = recent[n].cycle;
          return 1'b1;
        end
      end
      return 1'b0;
    end
    return 1'b0;
  endfunction

  function int rob_place(ebr_pkg::rob_t rob);
    return int'(rob.wrap) * ebr_config_pkg::ROB_ENTRIES + int'(rob.index);
  endfunction
endclass
