// ============================================================================
// els_tb_model_cases.svh : ordering model counterexamples and loss corners
// ============================================================================

// Each case takes a page of its own above the other regions, so its lines
// and its translation start cold.
localparam longint unsigned MODEL_BASE      = 64'h0000_0010_0000;
localparam int unsigned     MODEL_HASH_BASE = 512;
localparam int unsigned     WAKE_LIMIT      = 200;

int unsigned     model_page;
int unsigned     model_hash;
int unsigned     model_reached[string];

function automatic longint unsigned model_address(int unsigned offset = 0);
  return MODEL_BASE + longint'(model_page++) * PAGE_BYTES + offset;
endfunction

// Every load gets a PC hash of its own, so a violation in one case never
// trains the load-wait table for another.
function automatic els_op model_load(longint unsigned address, int unsigned size = 8);
  els_op op = new_load(address, size);
  op.pc_hash = MODEL_HASH_BASE + model_hash;
  model_hash = (model_hash + 1) % MODEL_HASH_BASE;
  return op;
endfunction

function automatic void reached(string point);
  if (model_reached.exists(point)) model_reached[point]++;
  else model_reached[point] = 1;
endfunction

function automatic int unsigned times_reached(string point);
  return model_reached.exists(point) ? model_reached[point] : 0;
endfunction

task automatic report_reached();
  foreach (model_reached[point]) $display("MEASURE %s: %0d cases", point, model_reached[point]);
endtask

task automatic wait_woken(longint unsigned position, string what);
  int unsigned waited = 0;
  els_op       op = instance_of(position);
  while (op != null && !op.written_back) begin
    tick();
    if (++waited > WAKE_LIMIT) begin
      els_fail($sformatf("%s: %s not written back within %0d cycles", what, op.describe(),
                         WAKE_LIMIT));
      end_test();
    end
  end
endtask

// ============================================================================
// Outside agent
// ============================================================================
// A write of an agent outside the harts. The line is taken from hart 0 in
// the next cycle, and that cycle's load responses already see the write,
// as the memory side promises.
typedef struct {
  longint unsigned order;
  longint unsigned data;
} outside_write_t;

outside_write_t outside_log[longint unsigned][$];

task automatic outside_write(longint unsigned address, longint unsigned data);
  longint unsigned aligned = address & ~64'h7;
  outside_write_t  record;
  if (!outside_log.exists(aligned)) begin
    record.order = 0;
    record.data  = memory.memory.read_word(aligned);
    outside_log[aligned].push_back(record);
  end
  record.order = memory.memory.write(int'(memory.harts), aligned, data, 8'hFF);
  record.data  = data;
  outside_log[aligned].push_back(record);
  memory.side[0].loss_queue.push_back(els_line(aligned));
endtask

// Coherence interval of the word a load returned: from the write it read to
// the next write of that word. A word no outside agent wrote has one value.
function automatic bit read_interval(longint unsigned address, longint unsigned value,
                                     output longint unsigned first, output longint unsigned last);
  longint unsigned aligned = address & ~64'h7;
  first = 0;
  last  = 64'hFFFF_FFFF_FFFF_FFFF;
  if (!outside_log.exists(aligned)) return 1'b1;
  for (int i = 0; i < outside_log[aligned].size(); i++) begin
    if (outside_log[aligned][i].data != value) continue;
    first = outside_log[aligned][i].order;
    if (i + 1 < outside_log[aligned].size()) last = outside_log[aligned][i+1].order;
    return 1'b1;
  end
  return 1'b0;
endfunction

// A load after a fence must not return a value that was overwritten before
// the write that a load ahead of the fence returned.
function automatic void check_fence_order(longint unsigned older_position,
                                          longint unsigned younger_position, string what);
  els_op           older = instance_of(older_position);
  els_op           younger = instance_of(younger_position);
  longint unsigned older_first;
  longint unsigned older_last;
  longint unsigned younger_first;
  longint unsigned younger_last;
  if (older == null || younger == null || older.commit_cycle == 0 || younger.commit_cycle == 0) begin
    els_fail($sformatf("%s: the loads around the fence did not both commit", what));
    return;
  end
  if (!read_interval(older.address, older.value, older_first, older_last) ||
      !read_interval(younger.address, younger.value, younger_first, younger_last)) begin
    els_fail($sformatf("%s: %016h or %016h was never written", what, older.value, younger.value));
    return;
  end
  if (older_first >= younger_last) begin
    els_fail($sformatf("%s: %s read write %0d, but %s after the fence read %016h, overwritten at write %0d",
                       what, older.describe(), older_first, younger.describe(), younger.value,
                       younger_last));
  end
endfunction

// ============================================================================
// MC-1: fill or refill in the L2 or L3 cycle of the response naming it
// ============================================================================
// Loads A, B and C of one line issue in consecutive cycles while a miss
// handle (or a TLB refill) for that line is outstanding. The wake comes in
// A's L2 cycle plus 0 to 3 cycles, so one of the loads sees it in its L2 or
// its L3 cycle, with the miss answer naming the same handle.
task automatic test_model_fill_l2();
  for (int refill = 0; refill < 2; refill++) begin
    for (int arrangement = 0; arrangement < 2 * LOAD_PIPES; arrangement++) begin
      for (int delay = 0; delay < 4; delay++) begin
        els_hart_side    side = memory.side[0];
        longint unsigned address = model_address();
        longint unsigned positions[3];
        int unsigned     pipes[3];
        int unsigned     misses_before;
        int unsigned     expected_misses = (delay < 2) ? delay + 1 : 3;
        longint unsigned due;
        int unsigned     handle = 0;
        string           what = $sformatf("%s delay %0d arrangement %0d", refill ? "refill" : "fill",
                                          delay, arrangement);

        foreach (positions[i]) positions[i] = add(model_load(address + 8 * i));
        foreach (pipes[i]) begin
          pipes[i] = (arrangement < LOAD_PIPES) ? arrangement : (arrangement - LOAD_PIPES + i) % LOAD_PIPES;
        end
        wait_dispatched(positions[2]);

        // A is in L1 in the next cycle and in L2 in the one after
        due = els_cycle + 2 + delay;
        if (refill) begin
          misses_before = side.tlb_misses;
          side.refill_due[side.page(address)] = due;
        end else begin
          misses_before = side.misses;
          while (side.fill_line.exists(handle)) handle++;
          side.fill_line[handle] = els_line(address);
          side.fill_due[handle]  = due;
        end
        foreach (positions[i]) begin
          issue_load(positions[i], pipes[i]);
          tick();
        end

        foreach (positions[i]) wait_woken(positions[i], what);
        require((refill ? side.tlb_misses : side.misses) - misses_before == expected_misses,
                $sformatf("%s: %0d misses, expected %0d", what,
                          (refill ? side.tlb_misses : side.misses) - misses_before, expected_misses));
        finish_case();
      end
    end
  end
endtask

function automatic string offered_point(int delay);
  return $sformatf("B offered for commit with the kill %0d cycles after its replay", delay);
endfunction

// ============================================================================
// MC-2: kill one or two cycles after a replay of a load that hit stale data
// ============================================================================
// Store S, then loads A and B of one word, S's address unknown. B hits and
// is in L3 in the cycle c of a loss of the line, A is in L1 in c and S in
// S3 in c+1, so A forwards from S through the S3 bypass. The loss and S's
// violation search both replay B. S and A commit, and the core then offers
// B's commit in every cycle until its kill, which it holds back for one or
// two cycles after the replay.
task automatic test_model_kill_after_replay();
  for (int delay = 1; delay <= 2; delay++) begin
    for (int store_pipe = 0; store_pipe < STORE_PIPES; store_pipe++) begin
      for (int load_pipe = 0; load_pipe < LOAD_PIPES; load_pipe++) begin
        longint unsigned address = model_address();
        longint unsigned store_position;
        longint unsigned forward_position;
        longint unsigned stale_position;
        els_op           forward_op;
        els_op           stale_op;
        int unsigned     replays_before = core[0].replays;
        longint unsigned replay_cycle;
        int unsigned     waited = 0;
        string           what = $sformatf("kill %0d cycles after the replay, store pipe %0d, load pipe %0d",
                                          delay, store_pipe, load_pipe);

        store_position   = add(new_store(address, 8));
        forward_position = add(model_load(address));
        stale_position   = add(model_load(address));
        wait_dispatched(stale_position);
        forward_op = instance_of(forward_position);
        stale_op   = instance_of(stale_position);
        issue_data(store_position, 0);
        tick(2);

        // B in L1 at c-2, S in S1 at c-1, A in L1 and the loss at c
        issue_load(stale_position, load_pipe);
        tick();
        issue_store(store_position, store_pipe);
        tick();
        memory.side[0].loss_queue.push_back(els_line(address));
        issue_load(forward_position, (load_pipe + 1) % LOAD_PIPES);
        tick();

        while (core[0].replays == replays_before && waited++ < 20) tick();
        replay_cycle = els_cycle;
        foreach (core[0].replay_answers[i]) core[0].replay_answers[i].due = replay_cycle + delay;
        tick(delay + 1);
        require(stale_op.replay_raised, $sformatf("%s: B was not replayed", what));
        if (stale_op.replay_raised) begin
          require(core[0].last_kill_cycle == replay_cycle + delay,
                  $sformatf("%s: kill in cycle %0d, replay in %0d", what, core[0].last_kill_cycle,
                            replay_cycle));
          if (forward_op.commit_cycle != 0 && forward_op.commit_cycle <= replay_cycle + delay) begin
            reached(offered_point(delay));
          end
        end
        foreach (core[0].replay_answers[i]) core[0].replay_answers[i].due = els_cycle;
        finish_case();
      end
    end
  end
  report_reached();
  require(times_reached(offered_point(1)) != 0 && times_reached(offered_point(2)) != 0,
          "B was never offered for commit before the kill");
endtask

// ============================================================================
// MC-3: load L2 in the S3 cycle of an older store to the same word
// ============================================================================
// The line is present with the old value. The load forwards, parks on the
// store's data, or parks until a partial store drains; it never returns
// the cache value, which the reference model checks at commit.
task automatic test_model_search_bypass();
  for (int store_pipe = 0; store_pipe < STORE_PIPES; store_pipe++) begin
    for (int load_pipe = 0; load_pipe < LOAD_PIPES; load_pipe++) begin
      for (int mode = 0; mode < 3; mode++) begin
        longint unsigned address = model_address();
        longint unsigned store_position;
        longint unsigned load_position;

        // mode 0 forwards, mode 1 waits for data, mode 2 covers half the word
        store_position = add(new_store(mode == 2 ? address + 4 : address, mode == 2 ? 4 : 8));
        load_position  = add(model_load(address));
        wait_dispatched(load_position);
        if (mode != 1) begin
          issue_data(store_position, 0);
          tick(2);
        end
        issue_store(store_position, store_pipe);
        tick();
        issue_load(load_position, load_pipe);
        tick();
        if (mode == 1) begin
          tick(3);
          issue_data(store_position, 0);
          tick();
        end
        wait_woken(load_position, $sformatf("store pipe %0d load pipe %0d mode %0d", store_pipe,
                                            load_pipe, mode));
        finish_case();
      end
    end
  end
endtask

// ============================================================================
// MC-4: a load in L3 during a store's S3 or a loss of its line
// ============================================================================
// The store and the load issue in one cycle, so the load's L2 is the
// store's S2 and the search misses the store; its S3 search must find the
// load in L3. A loss in the L3 cycle of a load that hit, with an older load
// of unknown address or an unperformed fence ahead of it, must replay it.
task automatic test_model_l3_search();
  for (int store_pipe = 0; store_pipe < STORE_PIPES; store_pipe++) begin
    for (int load_pipe = 0; load_pipe < LOAD_PIPES; load_pipe++) begin
      longint unsigned address = model_address();
      longint unsigned store_position;
      longint unsigned load_position;
      els_op           load_op;
      store_position = add(new_store(address, 4 << (load_pipe % 2)));
      load_position  = add(model_load(address));
      wait_dispatched(load_position);
      load_op = instance_of(load_position);
      issue_data(store_position, 0);
      tick(2);
      issue_store(store_position, store_pipe);
      issue_load(load_position, load_pipe);
      tick(8);
      require(load_op.replay_raised && core[0].last_replay_cause == CAUSE_STORE_LOAD,
              $sformatf("store pipe %0d load pipe %0d: load in L3 at S3 not replayed", store_pipe,
                        load_pipe));
      finish_case();
    end
  end

  for (int predecessor = 0; predecessor < 2; predecessor++) begin
    for (int load_pipe = 0; load_pipe < LOAD_PIPES; load_pipe++) begin
      longint unsigned address = model_address();
      longint unsigned other = model_address();
      longint unsigned first_position;
      longint unsigned load_position;
      els_op           load_op;
      string           what = $sformatf("loss in L3 on load pipe %0d behind %s", load_pipe,
                                        predecessor ? "a fence" : "a load of unknown address");

      // predecessor 0: a load of the same word with its address unknown;
      // predecessor 1: a fence behind a load of another line that misses
      first_position = add(model_load(predecessor ? other : address));
      if (predecessor) void'(add(core[0].source.make_fence(FENCE_R | FENCE_W, FENCE_R | FENCE_W)));
      load_position = add(model_load(address));
      wait_dispatched(load_position);
      load_op = instance_of(load_position);
      if (predecessor) begin
        knobs.fill_latency_min     = 60;
        knobs.fill_latency_max     = 60;
        memory.side[0].force_answer = ANSWER_MISS;
        issue_load(first_position, 0);
        tick(2);
        knobs.fill_latency_min = 4;
        knobs.fill_latency_max = 30;
      end

      // load in L1 at c-2, the outside write and its loss at c
      issue_load(load_position, load_pipe);
      tick(2);
      outside_write(address, {32'hC0DE_0000, 16'(model_page), 16'(load_pipe)});
      tick(6);
      require(load_op.replay_raised && core[0].last_replay_cause == CAUSE_ORDERING,
              $sformatf("%s: not replayed", what));
      finish_case();
    end
  end
endtask

// ============================================================================
// MC-5: a forward source that drains around the load's L2 cycle
// ============================================================================
// Store S commits and drains one cycle before, in, or one cycle after the
// L2 cycle of load B, which would forward from it. Store U to the same word
// sits between them with its address unknown, and its S3 search must replay
// B, whose source is older than U or none. S takes the next free entry or
// the last store-queue entry, so U takes the next entry with or without a
// wrap.
// A store T younger than B is searched the same way; it need not replay B,
// and a replay is only counted.
task automatic align_store_tail(int unsigned index);
  int unsigned fillers = (index + STORE_QUEUE_ENTRIES - core[0].store_tail % STORE_QUEUE_ENTRIES) %
                         STORE_QUEUE_ENTRIES;
  for (int i = 0; i < fillers; i++) void'(add(new_store(private_address(9, 8 * (i % 8)), 8)));
  if (fillers != 0) finish_case();
endtask

task automatic test_model_forward_drain();
  for (int placement = 0; placement < 2; placement++) begin
    for (int younger = 0; younger < 2; younger++) begin
      for (int offset = -1; offset <= 1; offset++) begin
        for (int load_pipe = 0; load_pipe < LOAD_PIPES; load_pipe += (younger ? LOAD_PIPES : 1)) begin
          longint unsigned address = model_address();
          longint unsigned source_position;
          longint unsigned search_position;
          longint unsigned load_position;
          els_op           source_op;
          els_op           load_op;
          int unsigned     waited = 0;
          int unsigned     drained_before;
          longint unsigned drain_cycle = 0;
          string           what = $sformatf("drain at L2 offset %0d, %s store, %s entry, load pipe %0d",
                                            offset, younger ? "younger" : "older",
                                            placement ? "last" : "next", load_pipe);

          if (placement) align_store_tail(STORE_QUEUE_ENTRIES - 1);
          source_position = add(new_store(address, 8));
          if (!younger) search_position = add(new_store(address, 8));
          load_position = add(model_load(address));
          if (younger) search_position = add(new_store(address, 8));
          wait_dispatched(younger ? search_position : load_position);
          source_op = instance_of(source_position);
          load_op   = instance_of(load_position);

          // S commits and waits at the drain port
          knobs.drain_ready_permille = 0;
          issue_store(source_position, 0);
          issue_data(source_position, 0);
          tick();
          issue_data(search_position, STORE_DATA_PORTS - 1);
          tick();
          while (!(drain_waiting[0].valid && source_op.commit_cycle != 0) && waited++ < 40) tick();
          require(drain_waiting[0].valid === 1'b1, $sformatf("%s: S never reached the drain port",
                                                             what));

          // B must still be in the queue when T's search comes
          core[0].commit_hold = younger;

          // B in L1 at l, L2 at l+1; the drain is accepted at l+1+offset
          drained_before = core[0].reference.stores_drained;
          for (int cycle = 0; cycle < 4; cycle++) begin
            if (cycle == 0) issue_load(load_position, load_pipe);
            knobs.drain_ready_permille = (cycle == 1 + offset) ? 1000 : 0;
            tick();
            if (core[0].reference.stores_drained != drained_before && drain_cycle == 0) begin
              drain_cycle = els_cycle;
            end
          end
          require(longint'(drain_cycle) == longint'(load_op.issue_cycle) + 1 + offset,
                  $sformatf("%s: S drained in cycle %0d, B issued in %0d", what, drain_cycle,
                            load_op.issue_cycle));
          knobs.drain_ready_permille = 0;
          tick();
          issue_store(search_position, STORE_PIPES - 1);
          tick(8);
          knobs.drain_ready_permille = 1000;
          core[0].commit_hold        = 1'b0;
          // B needs the replay only if it performed by U's S3 cycle
          if (younger) begin
            if (load_op.replay_raised) reached("B replayed by a younger store's search");
          end else if (load_op.written_back &&
                       load_op.writeback_cycle <= instance_of(search_position).address_cycle + 3) begin
            require(load_op.replay_raised && core[0].last_replay_cause == CAUSE_STORE_LOAD,
                    $sformatf("%s: B not replayed by the older store's search", what));
          end else begin
            reached("B parked until after the older store's search");
          end
          finish_case();
        end
      end
    end
  end
  report_reached();
endtask

// ============================================================================
// Line loss in the response, L3 and parking cycles of a load
// ============================================================================
// An older load of the same word has its address unknown, so a load that
// performed before the loss must be replayed. A hit in the loss cycle is
// after the loss and is not replayed. A load that misses and parks in the
// loss cycle wakes on its fill and returns the new value. The older load
// issues after the loss and reads the new value, so a stale younger value
// fails the reference model's CoRR check.
task automatic test_loss_timing();
  for (int timing = 0; timing < 3; timing++) begin
    for (int load_pipe = 0; load_pipe < LOAD_PIPES; load_pipe++) begin
      longint unsigned address = model_address(8);
      longint unsigned older_position;
      longint unsigned load_position;
      els_op           load_op;
      longint unsigned stamp = {32'h1055_0000, 16'(model_page), 8'(timing), 8'(load_pipe)};
      string           what = $sformatf("loss in the %s cycle on load pipe %0d",
                                        timing == 0 ? "response" : (timing == 1 ? "L3" : "park"),
                                        load_pipe);
      older_position = add(model_load(address));
      load_position  = add(model_load(address));
      wait_dispatched(load_position);
      load_op = instance_of(load_position);
      if (timing == 2) memory.side[0].force_answer = ANSWER_MISS;
      issue_load(load_position, load_pipe);
      tick(timing == 0 ? 1 : 2);
      outside_write(address, stamp);
      tick();
      wait_woken(load_position, what);
      tick(6);
      case (timing)
        0: require(!load_op.replay_raised, $sformatf("%s: a hit after the loss was replayed", what));
        1: require(load_op.replay_raised && core[0].last_replay_cause == CAUSE_ORDERING,
                   $sformatf("%s: not replayed", what));
        default: begin
          if (!load_op.replay_raised) begin
            require(load_op.value == stamp,
                    $sformatf("%s: parked load returned %016h", what, load_op.value));
          end
        end
      endcase
      finish_case();
    end
  end
endtask

// ============================================================================
// Fence between two loads, with an outside agent writing the lines
// ============================================================================
// Program: load P, FENCE rw,rw, load Q, with Q on the next word of P's line
// or on another line. The core issues Q first, the agent then writes Q's
// word and P's word in that order, and P issues last. Q read a value that
// was overwritten before P's, so Q must be replayed behind the fence. Other
// rounds issue in program order, write in the other order, or write while Q
// sits in L3.
task automatic test_fence_between_loads();
  for (int lines = 0; lines < 2; lines++) begin
    for (int pattern = 0; pattern < 4; pattern++) begin
      for (int load_pipe = 0; load_pipe < LOAD_PIPES; load_pipe++) begin
        longint unsigned first_address = model_address();
        longint unsigned second_address = lines ? model_address(16) : first_address + 8;
        longint unsigned first_position;
        longint unsigned second_position;
        els_op           second_op;
        longint unsigned stamp = {16'hFE0C, 16'(model_page), 16'(pattern), 16'(load_pipe)};
        string           what = $sformatf("%s, pattern %0d, load pipe %0d",
                                          lines ? "two lines" : "one line", pattern, load_pipe);

        first_position = add(model_load(first_address));
        void'(add(core[0].source.make_fence(FENCE_R | FENCE_W, FENCE_R | FENCE_W)));
        second_position = add(model_load(second_address));
        wait_dispatched(second_position);
        second_op = instance_of(second_position);

        case (pattern)
          // younger load first, writes Q then P
          0: begin
            issue_load(second_position, load_pipe);
            tick(4);
            outside_write(second_address, stamp);
            tick();
            outside_write(first_address, stamp + 1);
            tick();
            issue_load(first_position, (load_pipe + 1) % LOAD_PIPES);
            tick();
          end
          // younger load first, writes P then Q
          1: begin
            issue_load(second_position, load_pipe);
            tick(4);
            outside_write(first_address, stamp);
            tick();
            outside_write(second_address, stamp + 1);
            tick();
            issue_load(first_position, (load_pipe + 1) % LOAD_PIPES);
            tick();
          end
          // program order, writes Q then P between the two loads
          2: begin
            issue_load(first_position, (load_pipe + 1) % LOAD_PIPES);
            tick();
            outside_write(second_address, stamp);
            tick();
            outside_write(first_address, stamp + 1);
            issue_load(second_position, load_pipe);
            tick();
          end
          // writes Q while Q sits in L3, then P
          default: begin
            issue_load(second_position, load_pipe);
            tick(2);
            outside_write(second_address, stamp);
            tick();
            outside_write(first_address, stamp + 1);
            tick();
            issue_load(first_position, (load_pipe + 1) % LOAD_PIPES);
            tick();
          end
        endcase
        finish_case();
        check_fence_order(first_position, second_position, what);
        if (second_op.replay_raised) reached("load after the fence replayed");
      end
    end
  end
  report_reached();
endtask
