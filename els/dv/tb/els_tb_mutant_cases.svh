// ============================================================================
// els_tb_mutant_cases.svh : hold, counter carry, park wake and barrier cases
// ============================================================================

localparam longint unsigned SPARE_BASE      = 64'h0000_0030_0000;
localparam int unsigned     SPARE_LIMIT     = 400;
localparam int unsigned     AGENT_DELAY     = 20;
localparam int unsigned     SC_DELAY        = 30;
localparam int unsigned     HOLD_TAIL       = 16;
localparam int unsigned     PARKED_FILL     = 40;
localparam int unsigned     COUNTED_LOADS   = 300;
localparam logic [11:0]     LOAD_WRITEBACKS = 12'h100;

int unsigned spare_page;

function automatic longint unsigned spare_address(int unsigned offset = 0);
  return SPARE_BASE + longint'(spare_page++) * PAGE_BYTES + offset;
endfunction

task automatic write_register(logic [11:0] address, logic [63:0] value);
  csr_write_address[0].push_back(address);
  csr_write_data[0].push_back(value);
  tick(3);
endtask

task automatic wait_for(longint unsigned position, string what);
  int unsigned waited = 0;
  els_op       op = instance_of(position);
  while (op != null && op.commit_cycle == 0) begin
    tick();
    if (++waited > SPARE_LIMIT) begin
      els_fail($sformatf("%s: %s not committed within %0d cycles", what, op.describe(),
                         SPARE_LIMIT));
      end_test();
    end
  end
endtask

// Write of an agent outside the harts, deferred while any hart protects the
// line, with the loss of the line for hart 0; returns the write's order
function automatic longint unsigned agent_write(longint unsigned address, longint unsigned data);
  longint unsigned aligned = address & ~64'h7;
  longint unsigned order;
  order = memory.memory.write(int'(memory.harts), aligned, data, 8'hFF);
  memory.side[0].loss_queue.push_back(els_line(aligned));
  return order;
endfunction

// ============================================================================
// Reservation hold: an agent's write to the reserved line waits for the SC
// ============================================================================
// LR to line A, an agent asks to write A 20 cycles after the LR read was
// accepted and the SC's data comes so that its write follows about 30 cycles
// after it. The memory side defers the agent while the hold is valid, so the
// SC must succeed and the agent's write must come after the SC's.
task automatic hold_against_agent(int unsigned round);
  longint unsigned address = spare_address(8 * round);
  longint unsigned lr_position;
  longint unsigned sc_position;
  els_op           lr;
  els_op           sc;
  longint unsigned accept;
  longint unsigned stamp = {32'h401D_0000, 32'(round)};
  longint unsigned agent_order = 0;
  longint unsigned agent_cycle = 0;
  int unsigned     waited = 0;
  string           what = $sformatf("agent write under the hold, round %0d", round);

  lr_position = add(core[0].source.make_atomic(OP_LR, address, 8));
  sc_position = add(core[0].source.make_atomic(OP_SC, address, 8));
  wait_dispatched(sc_position);
  lr = instance_of(lr_position);
  sc = instance_of(sc_position);
  issue_load(lr_position, round % LOAD_PIPES);
  issue_store(sc_position, 0);
  tick();
  while (lr.nonspec_requests == 0) begin
    tick();
    if (++waited > SPARE_LIMIT) begin
      els_fail($sformatf("%s: LR read never accepted", what));
      end_test();
    end
  end
  accept = lr.accept_cycle;

  // The SC takes about three cycles from its data write to its request
  while (agent_order == 0 || sc.commit_cycle == 0) begin
    if (els_cycle + 3 == accept + SC_DELAY) issue_data(sc_position, 0);
    if (agent_order == 0 && els_cycle >= accept + AGENT_DELAY &&
        memory.can_write(int'(memory.harts), els_line(address))) begin
      agent_order = agent_write(address, stamp);
      agent_cycle = els_cycle;
    end
    tick();
    if (els_cycle > accept + SPARE_LIMIT) begin
      els_fail($sformatf("%s: SC or agent write not done %0d cycles after the LR", what,
                         SPARE_LIMIT));
      end_test();
    end
  end
  $display("MEASURE %s: LR read accepted in %0d, SC write accepted in %0d, agent wrote in %0d",
           what, accept, sc.accept_cycle, agent_cycle);
  require(sc.write_seen && sc.write_success && sc.value == 0,
          $sformatf("%s: SC result %0h, conditional write %s", what, sc.value,
                    sc.write_seen ? "refused" : "never sent"));
  require(sc.write_seen && sc.write_sequence < agent_order,
          $sformatf("%s: agent wrote (order %0d) before the SC (order %0d)", what, agent_order,
                    sc.write_sequence));
  require(memory.memory.read_word(address) == stamp,
          $sformatf("%s: memory holds %016h, the agent wrote last %016h", what,
                    memory.memory.read_word(address), stamp));
  finish_case();
endtask

// An LR alone: the hold names its line from the cycle after the read is
// accepted for the full 64 cycles, as nothing clears the reservation.
task automatic hold_without_sc(int unsigned round);
  longint unsigned address = spare_address(16);
  longint unsigned position;
  els_op           lr;
  longint unsigned accept = 0;
  longint unsigned first = 0;
  longint unsigned last = 0;
  int unsigned     gaps = 0;
  int unsigned     wrong_line = 0;
  int unsigned     waited = 0;
  string           what = $sformatf("hold without an SC, round %0d", round);

  position = add(core[0].source.make_atomic(OP_LR, address, 8));
  wait_dispatched(position);
  lr = instance_of(position);
  issue_load(position, (round + 1) % LOAD_PIPES);

  // Outputs are taken at the falling edge, so sample just after it
  while (accept == 0) begin
    @(negedge clk_i);
    #1;
    if (lr.nonspec_requests != 0) accept = lr.accept_cycle;
    if (++waited > SPARE_LIMIT) begin
      els_fail($sformatf("%s: LR read never accepted", what));
      end_test();
    end
  end
  require(reservation_hold[0].valid !== 1'b1 || els_cycle != accept,
          $sformatf("%s: hold valid in the cycle the LR read was accepted", what));
  while (els_cycle < accept + RESERVATION_HOLD_CYCLES + HOLD_TAIL) begin
    @(negedge clk_i);
    #1;
    if (reservation_hold[0].valid === 1'b1) begin
      if (first == 0) first = els_cycle;
      else if (last + 1 != els_cycle) gaps++;
      last = els_cycle;
      if (longint'(reservation_hold[0].line) << 6 != els_line(address)) wrong_line++;
    end
  end
  $display("MEASURE %s: LR read accepted in %0d, hold valid from %0d to %0d", what, accept,
           first, last);
  require(first == accept + 1 && last == accept + RESERVATION_HOLD_CYCLES && gaps == 0,
          $sformatf("%s: hold valid from %0d to %0d with %0d gaps, expected %0d to %0d", what,
                    first, last, gaps, accept + 1, accept + RESERVATION_HOLD_CYCLES));
  require(wrong_line == 0, $sformatf("%s: hold named another line in %0d cycles", what,
                                     wrong_line));
  finish_case();
endtask

task automatic test_hold_agent();
  for (int round = 0; round < 3; round++) hold_against_agent(round);
  for (int round = 0; round < 2; round++) hold_without_sc(round);
endtask

// ============================================================================
// Statistics counter across the carry out of its low bits
// ============================================================================
// LOADS is loaded through the register port, then counts the load
// writebacks that the core model saw, one at a time and several a cycle.
task automatic count_loads(logic [63:0] start, int unsigned count, bit burst, string what);
  logic [63:0] value;
  int unsigned writebacks_before;
  write_register(LOAD_WRITEBACKS, start);
  writebacks_before = core[0].writebacks;
  for (int i = 0; i < int'(count); i++) begin
    void'(add(new_load(private_address(i % 8, 8 * (i % 8)), 8)));
  end
  core[0].full_rate = burst;
  finish_case();
  core[0].full_rate = 1'b0;
  tick(2);
  read_register(LOAD_WRITEBACKS, value);
  $display("MEASURE %s: LOADS %0h after %0d writebacks from %0h", what, value,
           core[0].writebacks - writebacks_before, start);
  require(core[0].writebacks - writebacks_before == count,
          $sformatf("%s: %0d writebacks for %0d loads", what,
                    core[0].writebacks - writebacks_before, count));
  require(value == start + (core[0].writebacks - writebacks_before),
          $sformatf("%s: LOADS reads %0h, expected %0h", what, value,
                    start + (core[0].writebacks - writebacks_before)));
endtask

task automatic test_counter_carry();
  count_loads(64'hFF, 1, 1'b0, "one load from FF");
  count_loads(64'h2FE, 2 * LOAD_PIPES, 1'b1, "a burst from 2FE");
  count_loads(64'h0, COUNTED_LOADS, 1'b1, "loads from zero");
  count_loads(64'hFFFF, 1, 1'b0, "one load from FFFF");
endtask

// ============================================================================
// Neighbouring loads parked on a miss and on a retry in one L3 cycle
// ============================================================================
// The older load misses with handle h and the younger one is told to retry,
// both in the same cycle on two pipes, so their entries are written in one
// L3 cycle. A fill of another handle comes in their L2 or L3 cycle. It wakes
// the retry, while the older load must stay parked until the fill of h:
// exactly one miss and one miss park, one retry and no replay.
task automatic park_pair(int unsigned older_pipe, int unsigned younger_pipe, int unsigned delay);
  els_hart_side    side = memory.side[0];
  longint unsigned older_address = spare_address(8);
  longint unsigned younger_address = spare_address(16);
  longint unsigned other_line = els_line(spare_address());
  longint unsigned older_position;
  longint unsigned younger_position;
  els_op           older;
  els_op           younger;
  logic [63:0]     parks_before;
  logic [63:0]     parks_after;
  int unsigned     misses_before;
  int unsigned     retries_before;
  int unsigned     replays_before = core[0].replays;
  int unsigned     other_handle = 0;
  int unsigned     handle = 0;
  longint unsigned fill_cycle;
  string           what = $sformatf("older load on pipe %0d, younger on pipe %0d, fill %0d cycles after issue",
                                    older_pipe, younger_pipe, delay);

  read_register(MISS_PARKS, parks_before);
  older_position   = add(new_load(older_address, 8));
  younger_position = add(new_load(younger_address, 8));
  wait_dispatched(younger_position);
  older   = instance_of(older_position);
  younger = instance_of(younger_position);
  require((younger.load_index - older.load_index) == 1,
          $sformatf("%s: entries %0d and %0d are not neighbours", what, older.load_index,
                    younger.load_index));

  // the younger line is present, so the memory side can answer retry
  side.lines[els_line(younger_address)] = 1'b1;
  side.pages[side.page(younger_address)] = 1'b1;
  while (side.fill_line.exists(other_handle)) other_handle++;
  side.fill_line[other_handle] = other_line;
  side.fill_due[other_handle]  = els_cycle + 1 + delay;
  misses_before  = side.misses;
  retries_before = side.retries;

  // the lower pipe is answered first and takes the forced miss
  knobs.fill_latency_min = PARKED_FILL;
  knobs.fill_latency_max = PARKED_FILL;
  knobs.retry_permille   = 1000;
  side.force_answer      = ANSWER_MISS;
  issue_load(older_position, older_pipe);
  issue_load(younger_position, younger_pipe);
  tick(2);
  knobs.retry_permille   = 0;
  knobs.fill_latency_min = 4;
  knobs.fill_latency_max = 30;
  foreach (side.fill_line[index]) begin
    if (side.fill_line[index] == els_line(older_address)) handle = index;
  end
  require(handle != other_handle && side.fill_due.exists(handle),
          $sformatf("%s: the older load has no miss handle of its own", what));
  fill_cycle = side.fill_due.exists(handle) ? side.fill_due[handle] : 0;

  wait_for(older_position, what);
  wait_for(younger_position, what);
  tick(2);
  read_register(MISS_PARKS, parks_after);
  $display("MEASURE %s: %0d misses, %0d miss parks, %0d retries, %0d replays, older written back in %0d, fill of handle %0d in %0d",
           what, side.misses - misses_before, parks_after - parks_before,
           side.retries - retries_before, core[0].replays - replays_before,
           older.writeback_cycle, handle, fill_cycle);
  require(side.misses - misses_before == 1,
          $sformatf("%s: %0d misses, expected 1", what, side.misses - misses_before));
  require(parks_after - parks_before == 1,
          $sformatf("%s: MISS_PARKS rose by %0d, expected 1", what, parks_after - parks_before));
  require(side.retries - retries_before == 1,
          $sformatf("%s: %0d retries, expected 1", what, side.retries - retries_before));
  require(core[0].replays == replays_before,
          $sformatf("%s: %0d replays, expected none", what, core[0].replays - replays_before));
  require(older.writeback_cycle > fill_cycle,
          $sformatf("%s: older load wrote back in %0d, its fill came in %0d", what,
                    older.writeback_cycle, fill_cycle));
  finish_case();
endtask

task automatic test_park_neighbours();
  for (int older_pipe = 0; older_pipe < LOAD_PIPES; older_pipe++) begin
    for (int younger_pipe = older_pipe + 1; younger_pipe < LOAD_PIPES; younger_pipe++) begin
      for (int delay = 1; delay <= 2; delay++) park_pair(older_pipe, younger_pipe, delay);
    end
  end
endtask

// ============================================================================
// Which older entries are barriers for a line loss
// ============================================================================
// An LR waits behind an older store held at the drain port, a younger load
// of line X has performed, and an agent writes X. The LR is a barrier that
// has not performed, so the younger load must be replayed (cause ordering)
// and its new instance must return the agent's value.
task automatic barrier_lr(int unsigned load_pipe);
  longint unsigned address = spare_address(24);
  longint unsigned reserved = spare_address(8);
  longint unsigned store_position;
  longint unsigned lr_position;
  longint unsigned load_position;
  els_op           store;
  els_op           lr;
  els_op           load_op;
  els_op           final_load;
  int unsigned     replays_before = core[0].replays;
  int unsigned     ordering_before = core[0].replays_ordering;
  int unsigned     waited = 0;
  longint unsigned stamp = {32'hBA88_0000, 32'(load_pipe)};
  string           what = $sformatf("LR behind an undrained store, load pipe %0d", load_pipe);

  store_position = add(new_store(spare_address(), 8));
  lr_position    = add(core[0].source.make_atomic(OP_LR, reserved, 8));
  load_position  = add(new_load(address, 8));
  wait_dispatched(load_position);
  store   = instance_of(store_position);
  lr      = instance_of(lr_position);
  load_op = instance_of(load_position);

  knobs.drain_ready_permille = 0;
  issue_store(store_position, 0);
  issue_data(store_position, 0);
  issue_load(lr_position, (load_pipe + 1) % LOAD_PIPES);
  tick();
  while (store.commit_cycle == 0) begin
    tick();
    if (++waited > SPARE_LIMIT) begin
      els_fail($sformatf("%s: the store never committed", what));
      end_test();
    end
  end
  issue_load(load_position, load_pipe);
  tick(6);
  require(load_op.written_back && lr.nonspec_requests == 0,
          $sformatf("%s: younger load not performed or LR started", what));
  void'(agent_write(address, stamp));
  tick(8);
  $display("MEASURE %s: %0d replays (%0d ordering)", what, core[0].replays - replays_before,
           core[0].replays_ordering - ordering_before);
  require(load_op.replay_raised && core[0].replays - replays_before == 1 &&
          core[0].replays_ordering - ordering_before == 1,
          $sformatf("%s: %0d replays (%0d ordering), expected one ordering replay of the load",
                    what, core[0].replays - replays_before,
                    core[0].replays_ordering - ordering_before));
  knobs.drain_ready_permille = 1000;
  finish_case();
  final_load = instance_of(load_position);
  require(final_load != null && final_load.commit_cycle != 0 && final_load.value == stamp,
          $sformatf("%s: load committed %016h, the agent wrote %016h", what,
                    final_load == null ? 0 : final_load.value, stamp));
endtask

// An older load parked on a miss of line Y has its address, so it is no
// ordering predecessor of a younger performed load of X: a loss of X
// replays nothing.
task automatic barrier_parked_load(int unsigned load_pipe);
  longint unsigned address = spare_address(32);
  longint unsigned other = spare_address(40);
  longint unsigned older_position;
  longint unsigned load_position;
  els_op           older;
  els_op           load_op;
  int unsigned     replays_before = core[0].replays;
  string           what = $sformatf("older load parked on a miss, load pipe %0d", load_pipe);

  older_position = add(new_load(other, 8));
  load_position  = add(new_load(address, 8));
  wait_dispatched(load_position);
  older   = instance_of(older_position);
  load_op = instance_of(load_position);

  knobs.fill_latency_min = 60;
  knobs.fill_latency_max = 60;
  memory.side[0].force_answer = ANSWER_MISS;
  issue_load(older_position, (load_pipe + 1) % LOAD_PIPES);
  tick(2);
  knobs.fill_latency_min = 4;
  knobs.fill_latency_max = 30;
  issue_load(load_position, load_pipe);
  tick(5);
  require(load_op.written_back && !older.written_back,
          $sformatf("%s: younger load not performed or older load not parked", what));
  memory.side[0].loss_queue.push_back(els_line(address));
  tick(8);
  $display("MEASURE %s: %0d replays", what, core[0].replays - replays_before);
  require(core[0].replays == replays_before,
          $sformatf("%s: %0d replays, expected none", what, core[0].replays - replays_before));
  finish_case();
endtask

task automatic test_barrier_kinds();
  for (int pipe = 0; pipe < LOAD_PIPES; pipe++) barrier_lr(pipe);
  for (int pipe = 0; pipe < LOAD_PIPES; pipe++) barrier_parked_load(pipe);
endtask
