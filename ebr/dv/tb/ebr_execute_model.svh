// ============================================================================
// ebr_execute_model.svh : execute ports and branch results
// ============================================================================

class ebr_execute_model;
  localparam int unsigned PORTS = ebr_config_pkg::PORTS;

  ebr_knobs             knobs;
  ebr_random            random;
  ebr_rob_entry         pending[$];
  ebr_rob_entry         stale[$];
  int unsigned          stale_presented;
  int unsigned          results_presented;
  int unsigned          busy_ports;

  // results placed by a test for the next cycle
  bit                   release_held;
  bit                   forced_valid[PORTS];
  ebr_rob_entry         forced_entry[PORTS];
  ebr_pkg::resolution_t forced_result[PORTS];

  function new(ebr_knobs knobs, ebr_random random);
    this.knobs   = knobs;
    this.random  = random;
    release_held = 1'b0;
    clear_forced();
  endfunction

  function void reset();
    pending.delete();
    stale.delete();
    clear_forced();
  endfunction

  function void clear_forced();
    foreach (forced_valid[p]) begin
      forced_valid[p]  = 1'b0;
      forced_entry[p]  = null;
      forced_result[p] = '0;
    end
  endfunction

  function void issue(ebr_rob_entry entry, longint unsigned cycle);
    int unsigned latency = entry.inst.latency;
    if (latency == 0) latency = random.range(knobs.latency_min, knobs.latency_max);
    entry.ready_cycle = cycle + 64'(latency);
    if (entry.inst.branch) pending.push_back(entry);
  endfunction

  // Squashed branches stay presentable through the next cycle
  function void squash(longint unsigned cycle);
    ebr_rob_entry keep[$];
    foreach (pending[i]) begin
      if (pending[i].squashed) begin
        pending[i].stale_until = cycle + 1;
        stale.push_back(pending[i]);
      end else begin
        keep.push_back(pending[i]);
      end
    end
    pending = keep;
  endfunction

  // --------------------------------------------------------------------------
  // Test-placed results
  // --------------------------------------------------------------------------
  // The entry may be live or squashed. A null entry sends the raw result.
  function void force_result(int unsigned port, ebr_rob_entry entry, bit taken,
                             longint unsigned target, ebr_pkg::tag_t tag = '0);
    if (port >= PORTS || forced_valid[port]) begin
      ebr_fail($sformatf("execute: port %0d forced twice or out of range", port));
      return;
    end
    forced_valid[port]         = 1'b1;
    forced_entry[port]         = entry;
    forced_result[port].valid  = 1'b1;
    forced_result[port].tag    = (entry != null) ? entry.tag : tag;
    forced_result[port].taken  = taken;
    forced_result[port].target = target;
  endfunction

  function void force_outcome(int unsigned port, ebr_rob_entry entry);
    force_result(port, entry, entry.inst.taken,
                 entry.inst.taken ? entry.inst.next_pc : 64'h0BAD_0000_0000_0000);
  endfunction

  function void take_entry(ebr_rob_entry entry);
    ebr_rob_entry keep[$];
    foreach (pending[i]) if (pending[i] != entry) keep.push_back(pending[i]);
    pending = keep;
    keep.delete();
    foreach (stale[i]) if (stale[i] != entry) keep.push_back(stale[i]);
    stale = keep;
  endfunction

  function void present_forced(longint unsigned cycle,
                               ref ebr_pkg::resolution_t results[PORTS],
                               ref ebr_rob_entry resolved[$]);
    foreach (forced_valid[p]) begin
      ebr_rob_entry entry = forced_entry[p];
      if (!forced_valid[p]) continue;
      results[p] = forced_result[p];
      if (entry == null) continue;
      take_entry(entry);
      if (entry.squashed || entry.result_presented) begin
        entry.stale_presented = 1'b1;
        stale_presented++;
        continue;
      end
      entry.result_presented  = 1'b1;
      entry.resolve_cycle     = cycle;
      entry.result_mispredict = mispredict(entry, forced_result[p].taken,
                                           forced_result[p].target);
      resolved.push_back(entry);
      results_presented++;
    end
    clear_forced();
  endfunction

  function bit mispredict(ebr_rob_entry entry, bit taken, longint unsigned target);
    return (taken != entry.current_taken) ||
           (taken && entry.current_taken && target != entry.current_target);
  endfunction

  // --------------------------------------------------------------------------
  // One cycle of results
  // --------------------------------------------------------------------------
  function void present(longint unsigned cycle,
                        output ebr_pkg::resolution_t results[PORTS],
                        ref ebr_rob_entry resolved[$]);
    ebr_rob_entry keep[$];
    int unsigned  port_order[$];
    int unsigned  used;

    foreach (results[p]) results[p] = '0;
    present_forced(cycle, results, resolved);

    // free ports in random order
    for (int p = 0; p < PORTS; p++) begin
      if (!results[p].valid) port_order.push_back(p);
    end
    for (int p = int'(port_order.size()) - 1; p > 0; p--) begin
      int unsigned other = random.below(p + 1);
      int unsigned value = port_order[p];
      port_order[p]     = port_order[other];
      port_order[other] = value;
    end
    used = 0;

    // stale results in the kill window
    if (knobs.stale_first) present_stale(cycle, results, port_order, used);

    // live results, random pick among the ready ones
    for (int attempt = 0; attempt < PORTS; attempt++) begin
      int unsigned ready[$];
      int unsigned pick;
      ebr_rob_entry entry;
      if (used >= port_order.size()) break;
      if (random.chance(knobs.port_idle_permille)) continue;
      foreach (pending[i]) begin
        if (pending[i].ready_cycle <= cycle && (!pending[i].inst.held || release_held)) begin
          ready.push_back(i);
        end
      end
      if (ready.size() == 0) break;
      pick  = ready[random.below(ready.size())];
      entry = pending[pick];
      pending.delete(pick);

      results[port_order[used]].valid  = 1'b1;
      results[port_order[used]].tag    = entry.tag;
      results[port_order[used]].taken  = entry.inst.taken;
      results[port_order[used]].target = entry.inst.taken ? entry.inst.next_pc :
                                                             random.next64();
      used++;
      entry.result_presented  = 1'b1;
      entry.resolve_cycle     = cycle;
      entry.result_mispredict = mispredict(entry, entry.inst.taken, entry.inst.next_pc);
      resolved.push_back(entry);
      results_presented++;
    end

    if (!knobs.stale_first) present_stale(cycle, results, port_order, used);

    foreach (stale[i]) begin
      if (stale[i].stale_until > cycle && !stale[i].stale_presented) keep.push_back(stale[i]);
    end
    stale = keep;

    busy_ports = 0;
    foreach (results[p]) busy_ports += int'(results[p].valid);
  endfunction

  // The outcome is inverted so that a result the design failed to drop shows
  // up as a kill for a squashed tag.
  function void present_stale(longint unsigned cycle,
                              ref ebr_pkg::resolution_t results[PORTS],
                              ref int unsigned port_order[$],
                              ref int unsigned used);
    foreach (stale[i]) begin
      if (used >= port_order.size()) break;
      if (stale[i].stale_presented || stale[i].stale_until < cycle) continue;
      if (!random.chance(knobs.stale_permille)) continue;
      results[port_order[used]].valid  = 1'b1;
      results[port_order[used]].tag    = stale[i].tag;
      results[port_order[used]].taken  = !stale[i].current_taken;
      results[port_order[used]].target = stale[i].current_target ^ 64'h40;
      used++;
      stale[i].stale_presented = 1'b1;
      stale_presented++;
    end
  endfunction
endclass
