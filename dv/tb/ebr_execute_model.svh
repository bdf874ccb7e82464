// ============================================================================
// ebr_execute_model.svh : execute ports and branch results
// ============================================================================

class ebr_execute_model;
  ebr_knobs     knobs;
  ebr_random    random;
  ebr_rob_entry pending[$];
  ebr_rob_entry stale[$];
  int unsigned  stale_presented;
  int unsigned  results_presented;

  function new(ebr_knobs knobs, ebr_random random);
    this.knobs  = knobs;
    this.random = random;
  endfunction

  function void reset();
    pending.delete();
    stale.delete();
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
  // One cycle of results
  // --------------------------------------------------------------------------
  function void present(longint unsigned cycle,
                        output ebr_pkg::resolution_t results[ebr_config_pkg::PORTS],
                        ref ebr_rob_entry resolved[$]);
    ebr_rob_entry keep[$];
    int unsigned  port_order[ebr_config_pkg::PORTS];
    int unsigned  used;

    foreach (results[p]) results[p] = '0;
    foreach (port_order[p]) port_order[p] = p;
    for (int p = ebr_config_pkg::PORTS - 1; p > 0; p--) begin
      int unsigned other = random.below(p + 1);
      int unsigned value = port_order[p];
      port_order[p]     = port_order[other];
      port_order[other] = value;
    end
    used = 0;

    // stale results in the kill window
    if (knobs.stale_first) present_stale(cycle, results, port_order, used);

    // live results, random pick among the ready ones
    for (int attempt = 0; attempt < ebr_config_pkg::PORTS; attempt++) begin
      int unsigned ready[$];
      int unsigned pick;
      ebr_rob_entry entry;
      if (used >= ebr_config_pkg::PORTS) break;
      if (random.chance(knobs.port_idle_permille)) continue;
      foreach (pending[i]) begin
        if (pending[i].ready_cycle <= cycle) ready.push_back(i);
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
      entry.result_presented = 1'b1;
      entry.resolve_cycle    = cycle;
      entry.result_mispredict =
          (entry.inst.taken != entry.current_taken) ||
          (entry.inst.taken && entry.current_taken && entry.inst.next_pc != entry.current_target);
      resolved.push_back(entry);
      results_presented++;
    end

    if (!knobs.stale_first) present_stale(cycle, results, port_order, used);

    foreach (stale[i]) begin
      if (stale[i].stale_until > cycle && !stale[i].stale_presented) keep.push_back(stale[i]);
    end
    stale = keep;
  endfunction

  // The outcome is inverted so that a result the design failed to drop shows
  // up as a kill for a squashed tag.
  function void present_stale(longint unsigned cycle,
                              ref ebr_pkg::resolution_t results[ebr_config_pkg::PORTS],
                              ref int unsigned port_order[ebr_config_pkg::PORTS],
                              ref int unsigned used);
    foreach (stale[i]) begin
      if (used >= ebr_config_pkg::PORTS) break;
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
