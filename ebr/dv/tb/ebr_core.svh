// ============================================================================
// ebr_core.svh : core model around the unit, with its checks
// ============================================================================

`include "ebr_event_model.svh"
`include "ebr_csr_driver.svh"

typedef enum int {
  PENDING_NONE,
  PENDING_KILL,
  PENDING_FLUSH
} ebr_pending_e;

class ebr_core;
  localparam int unsigned WIDTH = ebr_config_pkg::WIDTH;
  localparam int unsigned PORTS = ebr_config_pkg::PORTS;

  ebr_knobs         knobs;
  ebr_random        random;
  ebr_fetch_source  source;
  ebr_fetch_model   fetch;
  ebr_rename_model  rename;
  ebr_rob_model     rob;
  ebr_execute_model execute;
  ebr_event_model   events;
  ebr_csr_driver    csr;

  // ==========================================================================
  // Recovery tracking
  // ==========================================================================
  ebr_pending_e    pending;
  ebr_rob_entry    pending_entry;
  longint unsigned pending_resolve_cycle;
  longint unsigned pending_kill_cycle;
  longint unsigned flush_cycle;
  ebr_rob_entry    last_committed;
  ebr_rob_entry    watch[$];
  ebr_rob_entry    recent[$];

  // ==========================================================================
  // Test controls
  // ==========================================================================
  bit settling;
  bit first_group_due;
  bit commit_hold;
  bit interrupt_request;
  bit measure_allocation;
  bit program_done;
  bit verbose;
  int commit_log;
  int flush_head_request;

  // ==========================================================================
  // Measurements and statistics
  // ==========================================================================
  longint unsigned last_resolve_cycle;
  longint unsigned last_kill_cycle;
  longint unsigned last_restore_cycle;
  int unsigned     last_walk_entries;
  longint unsigned last_commit_cycle;
  int unsigned     kills;
  int unsigned     restores;
  int unsigned     flushes;
  int unsigned     traps;
  int unsigned     commits;
  int unsigned     committed_branches;
  int unsigned     groups;
  int unsigned     full_groups;
  int unsigned     resets;
  int unsigned     first_groups_full;
  int unsigned     tag_wraps;
  int unsigned     max_restore_latency;
  int unsigned     allocation_possible;
  int unsigned     allocation_full;
  int unsigned     allocation_short;
  int unsigned     all_tags_live_cycles;
  int unsigned     kills_during_walk;

  // early recovery
  int unsigned     early_kills;
  int unsigned     early_right;
  int unsigned     early_wrong;
  int unsigned     early_undone;
  int unsigned     first_cycle_accesses;
  int unsigned     early_internal;
  int unsigned     early_unattributed;
  int unsigned     event_latency[$];
  ebr_rob_entry    last_early_entry;
  longint unsigned last_early_cycle;

  // result outcomes and restore latency
  int unsigned     results_resolved;
  int unsigned     results_acted;
  int unsigned     results_lost_to_older;
  int unsigned     results_squashed_same_edge;
  int unsigned     results_unexplained;
  int unsigned     commit_gap_holds;
  int unsigned     restore_histogram[int];
  int unsigned     restore_over_bound;
  int unsigned     last_restore_bound;
  ebr_pkg::rob_t   head_this_cycle;

  function new(ebr_fetch_source source, ebr_knobs knobs, ebr_random random,
               longint unsigned reset_pc, longint unsigned trap_pc);
    this.source = source;
    this.knobs  = knobs;
    this.random = random;
    fetch       = new(source, knobs, random, reset_pc, trap_pc);
    rename      = new();
    rob         = new();
    execute     = new(knobs, random);
    events      = new(knobs, random);
    csr         = new(knobs, random);
    commit_log  = 0;
    flush_head_request = -1;
    reset(1'b0);
  endfunction

  function void reset(bit restart_source);
    rob.reset();
    rename.reset();
    execute.reset();
    events.reset();
    csr.reset();
    fetch.reset(restart_source);
    pending           = PENDING_NONE;
    pending_entry     = null;
    last_committed    = null;
    watch.delete();
    recent.delete();
    settling          = 1'b1;
    first_group_due   = 1'b0;
    interrupt_request = 1'b0;
  endfunction

  // ==========================================================================
  // One clock cycle
  // ==========================================================================
  function void cycle(input bit                                     in_reset,
                      input ebr_pkg::rename_status_t                status,
                      input ebr_pkg::restore_t                      restore,
                      input ebr_pkg::kill_t                         kill,
                      input ebr_pkg::redirect_t                     redirect,
                      input bit                                     csr_ready,
                      input ebr_pkg::csr_response_t                 csr_response,
                      output ebr_pkg::rename_group_t                group,
                      output ebr_pkg::commit_t                      commit,
                      output ebr_pkg::resolution_t [PORTS-1:0]      results,
                      output ebr_pkg::event_t [ebr_pkg::EVENT_PORTS-1:0] event_ports,
                      output ebr_pkg::csr_request_t                 csr_request);
    bit                   flushing;
    bit                   allocation_expected;
    int unsigned          slots;
    ebr_pkg::resolution_t port_results[PORTS];
    ebr_rob_entry         resolved[$];

    group       = '0;
    commit      = '0;
    results     = '0;
    event_ports = '0;
    csr_request = '0;
    flushing    = 1'b0;
    slots       = 0;

    if (in_reset) begin
      fetch.fetch_cycle();
      return;
    end

    if (settling) begin
      if (status.block) begin
        fetch.fetch_cycle();
        return;
      end
      settling        = 1'b0;
      first_group_due = 1'b1;
      if (knobs.first_cycle_access) first_cycle_traffic();
    end

    // kill and redirect
    if (kill.valid) begin
      handle_kill(kill, redirect);
    end else if (redirect.valid) begin
      ebr_fail("redirect without a kill");
    end
    check_watch(kill);
    classify_results(kill);

    // restore
    if (restore.valid) begin
      handle_restore(restore);
    end else if (pending == PENDING_FLUSH && ebr_cycle > flush_cycle + 1) begin
      ebr_fail($sformatf("no restore in the cycle after the flush of cycle %0d", flush_cycle));
      pending = PENDING_NONE;
    end else if (pending == PENDING_KILL &&
                 ebr_cycle > pending_resolve_cycle + 64'(ebr_config_pkg::RESTORE_LIMIT)) begin
      ebr_fail($sformatf("no restore within %0d cycles of the resolution in cycle %0d",
                         ebr_config_pkg::RESTORE_LIMIT, pending_resolve_cycle));
      pending = PENDING_NONE;
    end

    check_status(status);
    head_this_cycle = rob.head;

    // Credit for this cycle is the state before its commits, because the
    // unit shows freed tags one cycle after the commit.
    allocation_expected = measure_allocation && pending != PENDING_KILL && allocation_room();

    // commit, trap and interrupt
    do_commit(commit, flushing);
    if (flushing) allocation_expected = 1'b0;

    // results
    execute.present(ebr_cycle, port_results, resolved);
    foreach (port_results[p]) results[p] = port_results[p];

    // events and register port
    events.present(ebr_cycle, event_ports);
    csr.cycle(csr_ready, csr_response, csr_request);
    foreach (resolved[i]) begin
      if (verbose) begin
        $display("%0d: result tag %0d:%0d taken %0d mispredict %0d", ebr_cycle,
                 resolved[i].tag.wrap, resolved[i].tag.index, resolved[i].inst.taken,
                 resolved[i].result_mispredict);
      end
      if (resolved[i].result_mispredict) watch.push_back(resolved[i]);
      recent.push_back(resolved[i]);
    end

    // rename
    if (!flushing && !status.block &&
        (first_group_due || !random.chance(knobs.rename_stall_permille))) begin
      if (first_group_due && fetch.queue.size() >= WIDTH) begin
        form_group(status, group, slots);
        if (slots == WIDTH) begin
          first_groups_full++;
        end else begin
          ebr_fail($sformatf("first group after reset took %0d of %0d slots", slots, WIDTH));
        end
      end else begin
        form_group(status, group, slots);
      end
      first_group_due = 1'b0;
    end
    if (allocation_expected) begin
      allocation_possible++;
      if (slots == WIDTH) allocation_full++;
      else allocation_short++;
    end
    if (rename.free_tags() == 0) all_tags_live_cycles++;

    fetch.fetch_cycle();
  endfunction

  // ==========================================================================
  // Kill and redirect
  // ==========================================================================
  function void handle_kill(ebr_pkg::kill_t kill, ebr_pkg::redirect_t redirect);
    ebr_rob_entry entry = rob.find(kill.rob);
    ebr_rob_entry removed[$];
    bit           mask_reported = 1'b0;
    int unsigned  bound_entries;

    kills++;
    if (verbose) begin
      $display("%0d: kill tag %0d:%0d rob %0d:%0d early %0d, redirect %h taken %0d", ebr_cycle,
               kill.tag.wrap, kill.tag.index, kill.rob.wrap, kill.rob.index, kill.early,
               redirect.pc, redirect.taken);
    end
    if (pending == PENDING_KILL) kills_during_walk++;
    if (!redirect.valid) ebr_fail("kill without a redirect");
    if (entry == null || !entry.inst.branch || entry.tag != kill.tag) begin
      ebr_fail($sformatf("kill of tag %0d:%0d at ROB %0d:%0d names no live branch",
                         kill.tag.wrap, kill.tag.index, kill.rob.wrap, kill.rob.index));
      return;
    end

    if (kill.early) begin
      check_early(kill, redirect, entry);
    end else begin
      if (entry.marked) early_undone++;
      entry.marked = 1'b0;
      if (!entry.result_presented) begin
        ebr_fail($sformatf("kill of tag %0d before its result", kill.tag.index));
      end else if (ebr_cycle != entry.resolve_cycle + 2) begin
        ebr_fail($sformatf("resolution to redirect took %0d cycles for tag %0d, expected 2",
                           ebr_cycle - entry.resolve_cycle, kill.tag.index));
      end
      if (!entry.result_mispredict) begin
        ebr_fail($sformatf("kill of tag %0d whose result matched its prediction", kill.tag.index));
      end
      if (redirect.pc != entry.inst.next_pc || redirect.taken != entry.inst.taken) begin
        ebr_fail($sformatf("redirect to %h taken %0d, expected %h taken %0d", redirect.pc,
                           redirect.taken, entry.inst.next_pc, entry.inst.taken));
      end
    end
    if (redirect.kind != entry.inst.kind) begin
      ebr_fail($sformatf("redirect kind %0d, expected %0d", redirect.kind, entry.inst.kind));
    end
    if (redirect.frontend != entry.frontend) begin
      ebr_fail($sformatf("redirect front-end state %h, expected %h", redirect.frontend,
                         entry.frontend));
    end

    // squash mask over the live branches
    for (int i = 0; i < rob.count; i++) begin
      ebr_pkg::rob_t index  = ebr_pkg::rob_add(rob.head, (ebr_pkg::ROB_INDEX_W + 1)'(i));
      ebr_rob_entry  branch = rob.slot[index.index];
      bit            younger;
      if (branch == null || !branch.inst.branch || mask_reported) continue;
      younger = ebr_pkg::tag_older(kill.tag, branch.tag);
      if (kill.squash_mask[branch.tag.index] != younger) begin
        ebr_fail($sformatf("squash mask bit %0d is %0d for a live tag %s the kill tag %0d",
                           branch.tag.index, kill.squash_mask[branch.tag.index],
                           younger ? "younger than" : "not younger than", kill.tag.index));
        mask_reported = 1'b1;
      end
    end

    // squash and resume
    rob.squash_younger(kill.rob, removed);
    foreach (removed[i]) squash_entry(removed[i]);
    execute.squash(ebr_cycle);
    rename.next_tag = ebr_pkg::tag_add(kill.tag, 1);
    fetch.redirect(entry, redirect);
    entry.wrong_successor = (redirect.pc != entry.inst.next_pc);
    entry.current_taken   = redirect.taken;
    entry.current_target  = redirect.pc;

    pending               = PENDING_KILL;
    pending_entry         = entry;
    pending_kill_cycle    = ebr_cycle;
    pending_resolve_cycle = kill.early ? ebr_cycle - 2 : entry.resolve_cycle;
    last_resolve_cycle    = pending_resolve_cycle;
    last_kill_cycle       = ebr_cycle;
    last_walk_entries     = int'(ebr_pkg::rob_distance(rob.head, entry.rob)) + 1;
    // The owner of a checkpoint may commit in R2 and still be the base, so
    // the bound counts from the ROB head at the start of R2.
    bound_entries         = int'(ebr_pkg::rob_distance(head_this_cycle, entry.rob)) + 1;
    if (bound_entries > ebr_config_pkg::REPLAY_MAX) bound_entries = ebr_config_pkg::REPLAY_MAX;
    last_restore_bound    = 3 + (bound_entries + WIDTH - 1) / WIDTH;
  endfunction

  // An early recovery flips an unresolved conditional branch or gives an
  // indirect branch or return a new target.
  function void check_early(ebr_pkg::kill_t kill, ebr_pkg::redirect_t redirect,
                            ebr_rob_entry entry);
    longint unsigned event_cycle;
    bit              internal;

    early_kills++;
    last_early_entry = entry;
    last_early_cycle = ebr_cycle;
    if (entry.result_presented && entry.resolve_cycle + 2 <= ebr_cycle) begin
      ebr_fail($sformatf("early recovery of tag %0d, resolved in cycle %0d", kill.tag.index,
                         entry.resolve_cycle));
    end
    if (entry.marked) ebr_fail($sformatf("early recovery of the marked tag %0d", kill.tag.index));
    case (entry.inst.kind)
      ebr_pkg::KIND_CONDITIONAL: begin
        if (redirect.taken == entry.current_taken) begin
          ebr_fail($sformatf("early recovery of tag %0d keeps its direction", kill.tag.index));
        end
        if (redirect.taken && redirect.pc != entry.inst.decoded_target) begin
          ebr_fail($sformatf("early recovery of tag %0d to %h, decoded target %h",
                             kill.tag.index, redirect.pc, entry.inst.decoded_target));
        end
      end
      ebr_pkg::KIND_INDIRECT, ebr_pkg::KIND_RETURN: begin
        if (!redirect.taken) begin
          ebr_fail($sformatf("early recovery of indirect tag %0d not taken", kill.tag.index));
        end
      end
      default: begin
        ebr_fail($sformatf("early recovery of tag %0d, a jump or call", kill.tag.index));
      end
    endcase
    if (redirect.pc == entry.inst.next_pc) early_right++;
    else early_wrong++;
    entry.marked = 1'b1;

    if (events.cause_of(kill.tag, event_cycle, internal)) begin
      event_latency.push_back(int'(ebr_cycle - event_cycle));
      if (internal) early_internal++;
    end else begin
      early_unattributed++;
    end
  endfunction

  // A full group, a result, an event and a register access all meet the
  // first cycle after reset. Nothing is live yet, so the result and the
  // event must be dropped.
  function void first_cycle_traffic();
    ebr_pkg::event_t offered = '0;
    ebr_pkg::tag_t   tag     = '0;

    first_cycle_accesses++;
    tag.index = ebr_pkg::TAG_INDEX_W'(random.below(ebr_config_pkg::TAGS));
    execute.force_result(0, null, random.chance(500), random.next64(), tag);
    offered.event_class    = random.chance(500) ? ebr_pkg::EVENT_DIVIDE_BY_ZERO :
                                                  ebr_pkg::EVENT_TLB_MISSES;
    offered.rob.index      = ebr_pkg::ROB_INDEX_W'(random.below(ebr_config_pkg::ROB_ENTRIES));
    offered.pc             = random.next64();
    offered.folded_history = ebr_pkg::FOLDED_HISTORY_W'(random.next64());
    offered.tlb_misses     = 4'hF;
    events.force_event(events.port_of(offered.event_class, 0), offered);
    csr.queue.delete();
    if (first_cycle_accesses % 2 == 0) begin
      csr.read(csr.counter_address(random.below(CSR_COUNTERS)));
    end else begin
      csr.write(CSR_THRESHOLDS, 64'h0000_0000_0000_0403);
    end
  endfunction

  // Every live result is resolved, acted on, lost to an older mispredict or
  // squashed at the edge of its own intake.
  function void classify_results(ebr_pkg::kill_t kill);
    ebr_rob_entry keep[$];
    foreach (recent[i]) begin
      ebr_rob_entry entry = recent[i];
      if (entry.resolve_cycle + 2 > ebr_cycle) begin
        keep.push_back(entry);
      end else if (entry.squashed && entry.squash_cycle <= entry.resolve_cycle + 1) begin
        results_squashed_same_edge++;
      end else if (!entry.result_mispredict) begin
        results_resolved++;
      end else if (kill.valid && kill.tag == entry.tag && !entry.squashed) begin
        results_acted++;
      end else if (entry.squashed && entry.squash_cycle == entry.resolve_cycle + 2) begin
        results_lost_to_older++;
      end else begin
        results_unexplained++;
      end
    end
    recent = keep;
  endfunction

  // A mispredict that survived two cycles must be the one killed now
  function void check_watch(ebr_pkg::kill_t kill);
    ebr_rob_entry keep[$];
    foreach (watch[i]) begin
      if (watch[i].resolve_cycle + 2 == ebr_cycle) begin
        if (!watch[i].squashed && !(kill.valid && kill.tag == watch[i].tag)) begin
          ebr_fail($sformatf("mispredict of tag %0d:%0d in cycle %0d was not acted on",
                             watch[i].tag.wrap, watch[i].tag.index, watch[i].resolve_cycle));
        end
      end else if (watch[i].resolve_cycle + 2 > ebr_cycle) begin
        keep.push_back(watch[i]);
      end
    end
    watch = keep;
  endfunction

  // ==========================================================================
  // Restore
  // ==========================================================================
  function void handle_restore(ebr_pkg::restore_t restore);
    int unsigned latency;

    restores++;
    if (verbose) begin
      $display("%0d: restore, free-list head %0d", ebr_cycle, restore.freelist_head);
    end
    case (pending)
      PENDING_NONE: ebr_fail("restore with no recovery pending");
      PENDING_FLUSH: begin
        if (ebr_cycle != flush_cycle + 1) begin
          ebr_fail($sformatf("restore %0d cycles after the flush, expected 1",
                             ebr_cycle - flush_cycle));
        end
        compare_restore(restore, rename.committed_map,
                        ebr_pkg::FREELIST_W'(rename.committed_head), "flush");
      end
      default: begin
        latency = int'(ebr_cycle - pending_resolve_cycle);
        if (latency < 3 || latency > ebr_config_pkg::RESTORE_LIMIT) begin
          ebr_fail($sformatf("resolution to restore took %0d cycles, limit 3 to %0d", latency,
                             ebr_config_pkg::RESTORE_LIMIT));
        end
        if (latency > max_restore_latency) max_restore_latency = latency;
        if (!restore_histogram.exists(latency)) restore_histogram[latency] = 0;
        restore_histogram[latency]++;
        if (latency > last_restore_bound) restore_over_bound++;
        compare_restore(restore, pending_entry.map_after, pending_entry.freelist_after, "kill");
        last_restore_cycle = ebr_cycle;
      end
    endcase

    rename.map  = restore.map;
    rename.head = int'(restore.freelist_head);
    pending     = PENDING_NONE;
  endfunction

  function void compare_restore(ebr_pkg::restore_t restore, ebr_pkg::rename_map_t map,
                                ebr_pkg::freelist_head_t head, string reason);
    if (restore.freelist_head != head) begin
      ebr_fail($sformatf("%s restore: free-list head %0d, expected %0d", reason,
                         restore.freelist_head, head));
    end
    if (restore.map != map) begin
      for (int r = 0; r < ebr_config_pkg::LOG_REGS; r++) begin
        if (restore.map[r] != map[r]) begin
          ebr_fail($sformatf("%s restore: x%0d maps to p%0d, expected p%0d", reason, r,
                             restore.map[r], map[r]));
          break;
        end
      end
    end
  endfunction

  // ==========================================================================
  // Rename status
  // ==========================================================================
  function void check_status(ebr_pkg::rename_status_t status);
    if (status.next_tag != rename.next_tag) begin
      ebr_fail($sformatf("next tag %0d:%0d, expected %0d:%0d", status.next_tag.wrap,
                         status.next_tag.index, rename.next_tag.wrap, rename.next_tag.index));
      rename.next_tag = status.next_tag;
    end
    if (int'(status.free_tags) != rename.free_tags()) begin
      ebr_fail($sformatf("free tags %0d, expected %0d", status.free_tags, rename.free_tags()));
    end
    if (status.block != (pending == PENDING_KILL)) begin
      ebr_fail($sformatf("rename block %0d, expected %0d", status.block,
                         pending == PENDING_KILL));
    end
  endfunction

  // ==========================================================================
  // Commit and flush
  // ==========================================================================
  function void do_commit(output ebr_pkg::commit_t commit, output bit flushing);
    int unsigned count = 0;
    bit          trap  = 1'b0;
    bit          interrupt_now;

    commit   = '0;
    flushing = 1'b0;
    if (!commit_hold && !random.chance(knobs.commit_stall_permille)) begin
      while (count < WIDTH) begin
        ebr_rob_entry entry = rob.oldest();
        if (entry == null) break;
        if (!entry.complete(ebr_cycle)) begin
          if (entry.inst.branch && entry.result_presented) commit_gap_holds++;
          break;
        end
        if (entry.inst.exception) begin
          if (entry.inst.wrong_path) ebr_fail($sformatf("wrong-path instruction at %h trapped",
                                                        entry.inst.pc));
          trap = 1'b1;
          break;
        end
        commit_entry(entry);
        count++;
      end
    end
    commit.count = ebr_pkg::SLOT_COUNT_W'(count);

    interrupt_now = !trap && (interrupt_request ||
                          (rob.count > 0 && random.chance(knobs.interrupt_permille)));
    if (trap || interrupt_now) begin
      do_flush(trap, commit);
      flushing = 1'b1;
    end
    interrupt_request = 1'b0;
  endfunction

  function void commit_entry(ebr_rob_entry entry);
    if (entry.inst.wrong_path) begin
      ebr_fail($sformatf("wrong-path instruction at %h committed", entry.inst.pc));
    end
    entry.commit_cycle = ebr_cycle;
    if (entry.wrong_successor) begin
      ebr_fail($sformatf("branch at %h committed with fetch still on its wrong path",
                         entry.inst.pc));
    end
    rename.commit(entry);
    fetch.commit(entry);
    rob.pop();
    source.retire(entry.inst.snapshot);
    last_committed    = entry;
    last_commit_cycle = ebr_cycle;
    commits++;
    if (entry.inst.branch) begin
      committed_branches++;
      if (commit_log != 0) begin
        $fdisplay(commit_log, "%h %0d %h", entry.inst.pc, entry.inst.taken, entry.inst.next_pc);
      end
    end
    if (entry.inst.done) program_done = 1'b1;
  endfunction

  function void do_flush(bit trap, ref ebr_pkg::commit_t commit);
    ebr_pkg::rob_t   new_head = rob.head;
    ebr_rob_entry    trapping = rob.oldest();
    ebr_rob_entry    removed[$];
    int              snapshot;
    longint unsigned resume_pc;

    if (flush_head_request >= 0) begin
      new_head.index = ebr_pkg::ROB_INDEX_W'(flush_head_request % ebr_config_pkg::ROB_ENTRIES);
      new_head.wrap  = flush_head_request >= ebr_config_pkg::ROB_ENTRIES;
      flush_head_request = -1;
    end else if (random.chance(knobs.random_head_permille)) begin
      new_head.index = ebr_pkg::ROB_INDEX_W'(random.below(ebr_config_pkg::ROB_ENTRIES));
      new_head.wrap  = random.chance(500);
    end
    commit.flush      = 1'b1;
    commit.flush_head = new_head;

    rob.flush(new_head, removed);
    foreach (removed[i]) squash_entry(removed[i]);
    execute.squash(ebr_cycle);
    watch.delete();
    if (verbose) $display("%0d: flush, new head %0d:%0d", ebr_cycle, new_head.wrap, new_head.index);
    pending     = PENDING_FLUSH;
    flush_cycle = ebr_cycle;
    flushes++;
    if (trap) traps++;

    // A trap resumes after the trapping instruction's own snapshot. Resuming
    // from the last committed one would replay the same path into the same
    // trap forever.
    if (trap) begin
      snapshot  = trapping.inst.snapshot;
      resume_pc = fetch.trap_pc;
      source.trap_next();
    end else begin
      snapshot  = (last_committed == null) ? -1 : last_committed.inst.snapshot;
      resume_pc = (last_committed == null) ? fetch.reset_pc : last_committed.inst.next_pc;
    end
    fetch.flush(snapshot, resume_pc);
  endfunction

  function void squash_entry(ebr_rob_entry entry);
    entry.squashed     = 1'b1;
    entry.squash_cycle = ebr_cycle;
    rename.squash(entry);
  endfunction

  // ==========================================================================
  // Rename
  // ==========================================================================
  function bit allocation_room();
    int unsigned branches     = 0;
    int unsigned destinations = 0;
    if (fetch.queue.size() < WIDTH) return 1'b0;
    if (ebr_config_pkg::ROB_ENTRIES - rob.count < WIDTH) return 1'b0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      if (fetch.queue[slot].inst.branch) branches++;
      if (fetch.queue[slot].has_destination()) destinations++;
    end
    return branches <= rename.free_tags() && destinations <= rename.free_registers();
  endfunction

  function void form_group(ebr_pkg::rename_status_t status, output ebr_pkg::rename_group_t group,
                           output int unsigned slots);
    int unsigned   limit    = WIDTH;
    int unsigned   branches = 0;
    ebr_pkg::tag_t tag_before = rename.next_tag;

    group = '0;
    slots = 0;
    if (!first_group_due && random.chance(knobs.group_cut_permille)) begin
      limit = random.range(1, WIDTH);
    end
    group.freelist_head = ebr_pkg::FREELIST_W'(rename.head);

    while (slots < limit && fetch.queue.size() > 0) begin
      ebr_rob_entry entry = fetch.queue[0];
      if (rob.full()) break;
      if (entry.has_destination() && rename.free_registers() == 0) break;
      if (entry.inst.branch && branches >= int'(status.free_tags)) break;
      void'(fetch.queue.pop_front());

      rob.push(entry);
      group.slot[slots].valid = 1'b1;
      group.slot[slots].rob   = entry.rob;
      if (entry.has_destination()) begin
        rename.allocate(entry);
        group.slot[slots].destination_valid    = 1'b1;
        group.slot[slots].destination_logical  = ebr_pkg::LREG_W'(entry.inst.destination);
        group.slot[slots].destination_physical = entry.physical;
      end
      if (entry.inst.branch) begin
        entry.tag = ebr_pkg::tag_add(status.next_tag, ebr_pkg::TAG_COUNT_W'(branches));
        branches++;
        rename.live_tags++;
        entry.map_after      = rename.map;
        entry.freelist_after = ebr_pkg::FREELIST_W'(rename.head);
        group.slot[slots].branch                = 1'b1;
        group.slot[slots].info.pc               = entry.inst.pc;
        group.slot[slots].info.kind             = entry.inst.kind;
        group.slot[slots].info.compressed       = entry.inst.compressed;
        group.slot[slots].info.predicted_taken  = entry.predicted_taken;
        group.slot[slots].info.predicted_target =
            (entry.inst.kind == ebr_pkg::KIND_CONDITIONAL) ? entry.inst.decoded_target :
                                                              entry.predicted_target;
        group.slot[slots].info.low_confidence   = entry.low_confidence;
        group.slot[slots].info.folded_history   = entry.folded_history;
        group.slot[slots].info.frontend         = entry.frontend;
      end
      entry.rename_cycle = ebr_cycle;
      execute.issue(entry, ebr_cycle);
      events.issue(entry, ebr_cycle);
      slots++;
      if (entry.inst.end_group) break;
    end

    if (slots > 0) begin
      if (verbose) begin
        $display("%0d: group of %0d from ROB %0d, %0d branches from tag %0d", ebr_cycle, slots,
                 group.slot[0].rob.index, branches, status.next_tag.index);
      end
      groups++;
      if (slots == WIDTH) full_groups++;
      rename.next_tag = ebr_pkg::tag_add(status.next_tag, ebr_pkg::TAG_COUNT_W'(branches));
      if (rename.next_tag.wrap != tag_before.wrap) tag_wraps++;
    end
  endfunction

  // ==========================================================================
  // Directed lookups
  // ==========================================================================
  function ebr_rob_entry find_label(int label);
    for (int i = 0; i < rob.count; i++) begin
      ebr_rob_entry entry = rob.slot[(int'(rob.head.index) + i) % ebr_config_pkg::ROB_ENTRIES];
      if (entry != null && !entry.squashed && entry.inst.label == label) return entry;
    end
    return null;
  endfunction

  // ==========================================================================
  // Summary
  // ==========================================================================
  function void report();
    $display("  cycles %0d, commits %0d, committed branches %0d, groups %0d (%0d full)",
             ebr_cycle, commits, committed_branches, groups, full_groups);
    $display("  kills %0d (%0d during a walk), restores %0d, flushes %0d (%0d traps), resets %0d",
             kills, kills_during_walk, restores, flushes, traps, resets);
    $display("  tag wraps %0d, ROB wraps %0d, stale results %0d, results %0d",
             tag_wraps, rob.wraps, execute.stale_presented, execute.results_presented);
    $display("  worst resolution to restore %0d cycles, cycles with every tag live %0d",
             max_restore_latency, all_tags_live_cycles);
    $display("  events %0d (%0d wrong path, %0d squashed), early recoveries %0d (%0d right, %0d undone)",
             events.presented, events.presented_wrong, events.presented_squashed, early_kills,
             early_right, early_undone);
    $display("  register reads %0d, writes %0d, responses %0d", csr.reads, csr.writes,
             csr.responses);
  endfunction
endclass
