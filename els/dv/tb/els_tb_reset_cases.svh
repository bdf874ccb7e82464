// ============================================================================
// els_tb_reset_cases.svh : reset and first-cycle cases
// ============================================================================

localparam int unsigned     QUIET_CYCLES  = 100;
localparam int unsigned     OLD_LINE      = 16;
localparam int unsigned     OLD_LINES     = 16;
localparam longint unsigned OLD_IO        = IO_BASE + 64'h800;
localparam longint unsigned CONTROL_OTHER = 64'h0B03;
localparam longint unsigned LOADS_PRESET  = 64'd1000;
localparam int unsigned     PROBE_LINE    = 40;
localparam int unsigned     PROBES_MAX    = 40;

function automatic bit reset_case(string name);
  case (name)
    "reset_nonspec", "reset_first_cycle", "reset_all_harts", "reset_drain", "wait_clear",
    "nonspec_fault", "nonspec_fault_random", "reset_second_edge": return 1'b1;
    default: return 1'b0;
  endcase
endfunction

// The two random cases start again from the default mix, on every hart
function automatic void reset_case_knobs(string name);
  case (name)
    "reset_all_harts": begin
      knobs                      = new();
      active_harts               = HARTS;
      knobs.first_cycle_access   = 1'b1;
      knobs.csr_permille         = 20;
      knobs.other_write_permille = 20;
    end
    "nonspec_fault_random": begin
      knobs                      = new();
      active_harts               = HARTS;
      knobs.csr_permille         = 10;
      knobs.other_write_permille = 20;
      knobs.amo_permille         = 40;
      knobs.lr_sc_permille       = 30;
      knobs.io_permille          = 30;
    end
    // the case delivers the kill of each training replay itself
    "wait_clear": knobs.replay_delay_max = 1000000;
    default: ;
  endcase
endfunction

// ============================================================================
// Reset monitor
// ============================================================================
// Counts the rising clock edges since each hart's reset rose. Up to the
// second one the outputs must hold their in-reset values, and in the cycle
// after it every issue, a full group and a register access are allowed.
int unsigned     edges_after_rise[HARTS];
bit              first_cycle_seen[HARTS];
longint unsigned first_cycle_of[HARTS];
int unsigned     reset_samples;
int unsigned     first_cycles_checked;
int unsigned     all_in_reset_cycles;
int unsigned     same_first_cycles;

// hart 0 only: a quiet window after reset and the addresses of old work
longint unsigned quiet_until;
bit              old_guard;
bit              stale_response_due;
bit              stale_second_edge;
int unsigned     stale_responses;
int unsigned     stale_second_edge_responses;

function automatic bit old_address(longint unsigned address);
  return (address >= private_address(OLD_LINE, 0) &&
          address < private_address(OLD_LINE + OLD_LINES, 0)) ||
         (address >= OLD_IO && address < OLD_IO + 64'h800);
endfunction

// Names every valid output that is high, or returns an empty string
function automatic string valid_outputs(int unsigned hart);
  string seen = "";
  for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
    if (writeback[hart][pipe].valid !== 1'b0) seen = {seen, $sformatf(" writeback%0d", pipe)};
    if (load_request[hart][pipe].valid !== 1'b0) seen = {seen, $sformatf(" load_request%0d", pipe)};
  end
  for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
    if (address_completion[hart][pipe].valid !== 1'b0) begin
      seen = {seen, $sformatf(" address_completion%0d", pipe)};
    end
    if (translation_request[hart][pipe].valid !== 1'b0) begin
      seen = {seen, $sformatf(" translation_request%0d", pipe)};
    end
  end
  for (int port = 0; port < STORE_DATA_PORTS; port++) begin
    if (data_completion[hart][port].valid !== 1'b0) begin
      seen = {seen, $sformatf(" data_completion%0d", port)};
    end
  end
  if (commit_limit[hart].valid !== 1'b0) seen = {seen, " commit_limit"};
  if (replay[hart].valid !== 1'b0) seen = {seen, " replay"};
  if (drain[hart].valid !== 1'b0) seen = {seen, " drain"};
  if (nonspec_request[hart].valid !== 1'b0) seen = {seen, " nonspec_request"};
  if (reservation_hold[hart].valid !== 1'b0) seen = {seen, " reservation_hold"};
  if (head_performing[hart] !== 1'b0) seen = {seen, " head_performing"};
  return seen;
endfunction

// The reset level is taken at the falling edge, because the reset driver
// may move it one time unit later, in the same step as this sample.
function automatic void check_reset_sample(int unsigned hart, bit low_at_edge);
  string seen = valid_outputs(hart);
  bit    window = low_at_edge || edges_after_rise[hart] < 2;

  if (window) begin
    first_cycle_seen[hart] = 1'b0;
    reset_samples++;
    if (csr_response[hart].valid !== 1'b0) seen = {seen, " csr_response"};
    if (dispatch_status[hart].free_loads !== '0 || dispatch_status[hart].free_stores !== '0 ||
        dispatch_status[hart].block !== 1'b1 || load_allowed[hart] !== '0 ||
        store_allowed[hart] !== '0 || csr_ready[hart] !== 1'b0 || seen != "") begin
      els_fail($sformatf("hart %0d in reset (%0d edges after the rise): free %0d/%0d block %0b allowed %0b/%0b register ready %0b, valid:%s",
                         hart, edges_after_rise[hart], dispatch_status[hart].free_loads,
                         dispatch_status[hart].free_stores, dispatch_status[hart].block,
                         load_allowed[hart], store_allowed[hart], csr_ready[hart], seen));
    end

    // Inputs after the rise, which the block must ignore: a dispatch group
    // at both edges, and an answer of a memory side that was not told of
    // the reset and a register write at the first edge, or at both edges
    // when stale_second_edge is set.
    if (hart == 0 && stale_response_due && !low_at_edge) begin
      dispatch_group_t group = '0;
      if (edges_after_rise[0] == 0 || stale_second_edge) begin
        nonspec_response[0].valid   = 1'b1;
        nonspec_response[0].data    = 64'hDEAD_BEEF_0BAD_F00D;
        nonspec_response[0].success = 1'b1;
        nonspec_response[0].fault   = 1'b0;
        csr_request[0].valid        = 1'b1;
        csr_request[0].write        = 1'b1;
        csr_request[0].address      = '0;
        csr_request[0].write_data   = 64'h0503;
        stale_responses++;
        if (edges_after_rise[0] == 1) stale_second_edge_responses++;
      end
      for (int slot = 0; slot < WIDTH; slot++) begin
        group.slot[slot].valid       = 1'b1;
        group.slot[slot].kind        = KIND_LOAD;
        group.slot[slot].size        = SIZE_DOUBLE;
        group.slot[slot].rob         = rob_t'(slot);
        group.slot[slot].destination = preg_t'(slot + 1);
      end
      dispatch[0] = group;
      if (edges_after_rise[0] == 1) stale_response_due = 1'b0;
    end
    return;
  end

  if (!first_cycle_seen[hart]) begin
    first_cycle_seen[hart] = 1'b1;
    first_cycle_of[hart]   = els_cycle;
    first_cycles_checked++;
    if (dispatch_status[hart].free_loads !== LOAD_COUNT_W'(LOAD_QUEUE_ENTRIES) ||
        dispatch_status[hart].free_stores !== STORE_COUNT_W'(STORE_QUEUE_ENTRIES) ||
        dispatch_status[hart].block !== 1'b0 || dispatch_status[hart].load_tail !== '0 ||
        dispatch_status[hart].store_tail !== '0 || load_allowed[hart] !== '1 ||
        store_allowed[hart] !== '1 || csr_ready[hart] !== 1'b1 || seen != "") begin
      els_fail($sformatf("hart %0d first cycle after reset: free %0d/%0d tails %0h/%0h block %0b allowed %0b/%0b register ready %0b, valid:%s",
                         hart, dispatch_status[hart].free_loads,
                         dispatch_status[hart].free_stores, dispatch_status[hart].load_tail,
                         dispatch_status[hart].store_tail, dispatch_status[hart].block,
                         load_allowed[hart], store_allowed[hart], csr_ready[hart], seen));
    end
  end

  if (hart != 0) return;
  if (els_cycle <= quiet_until && seen != "") begin
    els_fail($sformatf("hart 0, %0d cycles after reset with nothing dispatched, valid:%s",
                       els_cycle - first_cycle_of[0], seen));
  end
  if (old_guard && drain[0].valid === 1'b1 && old_address(drain[0].address)) begin
    els_fail($sformatf("hart 0: store to %0h from before the reset drains", drain[0].address));
  end
  if (old_guard && nonspec_request[0].valid === 1'b1 && old_address(nonspec_request[0].address)) begin
    els_fail($sformatf("hart 0: non-speculative %s at %0h from before the reset",
                       nonspec_request[0].kind.name(), nonspec_request[0].address));
  end
endfunction

task automatic watch_reset();
  foreach (edges_after_rise[hart]) begin
    edges_after_rise[hart] = 0;
    first_cycle_seen[hart] = 1'b0;
  end
  fork
    forever begin
      @(posedge clk_i);
      foreach (edges_after_rise[hart]) begin
        if (rst_n[hart] !== 1'b1) edges_after_rise[hart] = 0;
        else if (edges_after_rise[hart] < 3) edges_after_rise[hart]++;
      end
    end
    forever begin
      bit all_low = 1'b1;
      bit all_first = 1'b1;
      bit low_at_edge[HARTS];
      @(negedge clk_i);
      foreach (low_at_edge[hart]) low_at_edge[hart] = rst_n[hart] !== 1'b1;
      #1;
      for (int hart = 0; hart < HARTS; hart++) begin
        bit was_first = first_cycle_seen[hart];
        check_reset_sample(hart, low_at_edge[hart]);
        if (hart < int'(active_harts)) begin
          if (!low_at_edge[hart]) all_low = 1'b0;
          if (was_first || !first_cycle_seen[hart]) all_first = 1'b0;
        end
      end
      if (all_low) all_in_reset_cycles++;
      if (all_first && active_harts > 1) same_first_cycles++;
    end
  join_none
endtask

// ============================================================================
// Reset driving on hart 0
// ============================================================================
// The reset falls in the first half of the current cycle, before the
// testbench's step at the falling edge, so the memory side sees it in the
// same cycle and accepts nothing from hart 0 in it. The caller is just past
// a rising edge. The core starts a new program after the reset, so nothing
// from before it is fetched again.
task automatic reset_hart0(int unsigned cycles);
  repeat (reset_random.range(1, HALF_PERIOD - 3)) #1;
  rst_n[0] = 1'b0;
  @(negedge clk_i);
  #1;
  core[0].fetch_position = core[0].source.generated + core[0].source.script.size();
  repeat (cycles) @(posedge clk_i);
  repeat (reset_offset()) #1;
  rst_n[0] = 1'b1;
endtask

task automatic wait_first_cycle(int unsigned hart);
  int unsigned waited = 0;
  while (!first_cycle_seen[hart] || in_reset[hart]) begin
    @(negedge clk_i);
    #1;
    if (++waited > CASE_TIMEOUT) begin
      els_fail($sformatf("hart %0d never left reset", hart));
      end_test();
    end
  end
endtask

// Every counter reads zero and CONTROL its reset value
task automatic require_reset_registers(string what);
  logic [63:0] value;
  read_register('0, value);
  require(value == CONTROL_RESET, $sformatf("%s: CONTROL %0h after reset, expected %0h", what,
                                            value, CONTROL_RESET));
  for (int counter = 0; counter < COUNTERS; counter++) begin
    read_register(12'h100 + 12'(8 * counter), value);
    require(value == 0, $sformatf("%s: counter %0h reads %0d after reset", what,
                                  12'h100 + 8 * counter, value));
  end
endtask

// Leaves CONTROL and LOADS away from their reset values before a reset
task automatic preset_registers();
  csr_write_address[0].push_back('0);
  csr_write_data[0].push_back(CONTROL_OTHER);
  csr_write_address[0].push_back(12'h100);
  csr_write_data[0].push_back(LOADS_PRESET);
  tick(4);
endtask

// After a reset of hart 0: the quiet window, then the registers
task automatic after_reset(string what);
  wait_first_cycle(0);
  quiet_until = els_cycle + QUIET_CYCLES;
  tick(QUIET_CYCLES + 1);
  require_reset_registers(what);
endtask

// ============================================================================
// Reset with a non-speculative access outstanding
// ============================================================================
// Each round sends an AMO, LR, SC or I/O load to the head among older and
// younger loads and stores, all on old lines, and lowers the reset a given
// number of cycles after the access's request first shows. The memory side
// holds each request for two cycles before it accepts it and answers three
// cycles after. It models a memory side that is reset with the core: an
// outstanding request is forgotten, its lock and the reservation are
// dropped and its answer is never sent. In odd rounds it answers once more
// while the block is still in reset, which the block must ignore.
function automatic els_op old_atomic(int unsigned kind, int unsigned round);
  longint unsigned address = private_address(OLD_LINE + round % OLD_LINES, 8 * (round % 4));
  case (kind)
    0: begin
      els_op op = core[0].source.make_atomic(OP_AMO, address, 8);
      op.amo = amo_function_e'(round % 9);
      return op;
    end
    1: return core[0].source.make_atomic(OP_LR, address, 8);
    2: return core[0].source.make_atomic(OP_SC, address, 8);
    default: return new_load(OLD_IO + 8 * (round % 64), 8);
  endcase
endfunction

function automatic nonspec_kind_e first_request(int unsigned kind);
  case (kind)
    0: return NONSPEC_LOCKED_READ;
    1: return NONSPEC_LR_READ;
    2: return NONSPEC_CONDITIONAL_WRITE;
    default: return NONSPEC_IO_READ;
  endcase
endfunction

task automatic reset_nonspec_round(int unsigned kind, int unsigned delay, int unsigned round,
                                   output bit finished_before);
  longint unsigned position;
  longint unsigned sc_position;
  els_op           op;
  int unsigned     waited = 0;
  string           what = $sformatf("%s, reset %0d cycles after its request",
                                    first_request(kind).name(), delay);

  old_guard = 1'b0;
  preset_registers();

  // older and younger traffic around the access
  for (int i = 0; i < 3; i++) begin
    void'(add(new_store(private_address(OLD_LINE + (round + i + 5) % OLD_LINES, 16), 8)));
    void'(add(new_load(private_address(OLD_LINE + (round + i + 9) % OLD_LINES, 24), 8)));
  end
  if (kind == 2) void'(add(old_atomic(1, round)));
  position = add(old_atomic(kind, round));
  for (int i = 0; i < 3; i++) begin
    void'(add(new_load(private_address(OLD_LINE + (round + i + 1) % OLD_LINES, 32), 8)));
    void'(add(new_store(private_address(OLD_LINE + (round + i + 12) % OLD_LINES, 40), 8)));
  end
  memory.side[0].nonspec_ready_delay = 2;
  memory.side[0].nonspec_latency     = 3;
  core[0].random_issue = 1'b1;

  // the access's first request
  forever begin
    @(posedge clk_i);
    #1;
    if (nonspec_request[0].valid === 1'b1 && nonspec_request[0].kind == first_request(kind) &&
        instance_of(position) != null) begin
      break;
    end
    if (++waited > CASE_TIMEOUT) begin
      els_fail($sformatf("%s: no request", what));
      end_test();
    end
  end
  repeat (delay) @(posedge clk_i);
  op = instance_of(position);
  finished_before = op != null && op.written_back;
  stale_response_due = round[0] || stale_second_edge;
  old_guard = 1'b1;
  reset_hart0(1 + round % 3);
  after_reset(what);

  // new work after the reset: the same kind of access on a new line
  memory.side[0].nonspec_ready_delay = 0;
  memory.side[0].nonspec_latency     = -1;
  if (kind == 1) begin
    // the reservation is gone, so an SC to the LR's address fails without a request
    sc_position = add(core[0].source.make_atomic(OP_SC, old_atomic(1, round).address, 8));
  end
  void'(add(new_store(private_address(round % OLD_LINE, 0), 8)));
  case (kind)
    0: begin
      els_op amo = core[0].source.make_atomic(OP_AMO, private_address((round + 1) % OLD_LINE, 8), 8);
      position = add(amo);
    end
    1: position = add(core[0].source.make_atomic(OP_LR, private_address((round + 2) % OLD_LINE, 8), 8));
    2: begin
      void'(add(core[0].source.make_atomic(OP_LR, private_address((round + 3) % OLD_LINE, 8), 8)));
      position = add(core[0].source.make_atomic(OP_SC, private_address((round + 3) % OLD_LINE, 8), 8));
    end
    default: position = add(new_load(IO_BASE + 8 * (round % 64), 8));
  endcase
  void'(add(new_load(private_address(round % OLD_LINE, 0), 8)));
  wait_dispatched(position);
  finish_case();
  op = instance_of(position);
  require(op != null && op.commit_cycle != 0, $sformatf("%s: the access after reset did not commit", what));
  if (kind == 1) begin
    op = instance_of(sc_position);
    require(op != null && op.commit_cycle != 0 && op.value == 1 && op.nonspec_requests == 0,
            $sformatf("%s: SC after reset without an LR sent %0d requests and returned %0d", what,
                      op == null ? 0 : op.nonspec_requests, op == null ? 0 : op.value));
  end
  old_guard = 1'b0;
endtask

task automatic test_reset_nonspec();
  int unsigned round = 0;
  int unsigned after = 0;
  for (int kind = 0; kind < 4; kind++) begin
    for (int delay = 0; delay < 40; delay++) begin
      bit finished_before;
      reset_nonspec_round(kind, delay, round++, finished_before);
      if (finished_before && ++after == 2) break;
    end
    after = 0;
  end
  $display("MEASURE reset with a non-speculative access: %0d rounds, %0d in-reset samples, %0d stale answers",
           round, reset_samples, stale_responses);
  require(stale_responses > 0, "no stale answer was presented in reset");
endtask

// A stale answer and a register write at both edges after the rise, the
// second of which the synchronized reset still covers. Each kind of access
// is reset at three distances from its request.
task automatic test_reset_second_edge();
  int unsigned round = 0;
  stale_second_edge = 1'b1;
  for (int kind = 0; kind < 4; kind++) begin
    for (int delay = 0; delay < 9; delay += 4) begin
      bit finished_before;
      reset_nonspec_round(kind, delay, round++, finished_before);
    end
  end
  stale_second_edge = 1'b0;
  $display("MEASURE reset at the second edge: %0d rounds, %0d stale answers, %0d at the second edge",
           round, stale_responses, stale_second_edge_responses);
  require(stale_second_edge_responses >= round,
          $sformatf("only %0d stale answers at the second edge in %0d rounds",
                    stale_second_edge_responses, round));
endtask

// ============================================================================
// Full group, every pipe and a register access right after reset
// ============================================================================
// The group and the register request are presented in the first cycle
// after reset. The group's loads and stores issue on every load pipe,
// store-address pipe and store-data port in the next cycle, the first that
// issue allowed of the first cycle permits.
task automatic first_cycle_round(int unsigned round);
  int unsigned     loads = WIDTH / 2;
  longint unsigned positions[WIDTH];
  els_op           op;
  logic [63:0]     value;
  bit              parked;
  longint unsigned first_cycle;
  string           what = $sformatf("first cycle round %0d", round);

  // traffic on old lines, and in round 0 a trained wait-table entry
  if (round == 0) train_wait(private_address(OLD_LINE, 0), 300);
  for (int i = 0; i < 6; i++) begin
    void'(add(new_store(private_address(OLD_LINE + (round + i) % OLD_LINES, 8), 8)));
    void'(add(new_load(private_address(OLD_LINE + (round + i + 3) % OLD_LINES, 8), 8)));
  end
  core[0].random_issue = 1'b1;
  tick(4 + round);
  core[0].random_issue = 1'b0;
  old_guard = 1'b1;

  // the group and register request wait in the core during the reset
  fork
    reset_hart0(1 + round % 4);
  join_none
  @(negedge clk_i);
  #2;
  for (int slot = 0; slot < WIDTH; slot++) begin
    if (slot % 2 == 0) begin
      positions[slot] = add(new_load(private_address(slot / 2, 8 * (round % 8)), 8));
    end else begin
      positions[slot] = add(new_store(private_address(8 + slot / 2, 8 * (round % 8)), 8));
    end
  end
  case (round % 4)
    0: csr_read_queue.push_back('0);
    1: begin
      csr_write_address[0].push_back('0);
      csr_write_data[0].push_back(CONTROL_OTHER);
    end
    2: csr_read_queue.push_back(12'h100);
    default: begin
      csr_write_address[0].push_back(12'h100);
      csr_write_data[0].push_back(LOADS_PRESET);
    end
  endcase
  wait fork;
  wait_first_cycle(0);
  first_cycle = els_cycle;

  // the first cycle: a full group and the register request
  for (int slot = 0; slot < WIDTH; slot++) begin
    op = instance_of(positions[slot]);
    require(op != null && op.dispatch_cycle == first_cycle,
            $sformatf("%s: slot %0d not dispatched in the first cycle %0d", what, slot, first_cycle));
  end
  require(csr_request[0].valid === 1'b1 && csr_ready[0] === 1'b1,
          $sformatf("%s: no register access in the first cycle", what));
  if (csr_request[0].valid !== 1'b1) end_test();

  // the next cycle: every load pipe, store-address pipe and store-data port
  for (int pipe = 0; pipe < LOAD_PIPES; pipe++) issue_load(positions[2 * pipe], pipe);
  for (int pipe = 0; pipe < STORE_PIPES; pipe++) issue_store(positions[2 * pipe + 1], pipe);
  for (int port = 0; port < STORE_DATA_PORTS; port++) issue_data(positions[2 * port + 1], port);
  tick(8);
  for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
    op = instance_of(positions[2 * pipe]);
    require(op.issue_cycle == first_cycle + 1 && op.written_back &&
            op.writeback_cycle == op.issue_cycle + 3 &&
            op.value == memory.memory.read_word(op.address),
            $sformatf("%s: load on pipe %0d issued in %0d, written back %0b in %0d with %016h, memory %016h",
                      what, pipe, op.issue_cycle, op.written_back, op.writeback_cycle, op.value,
                      memory.memory.read_word(op.address)));
  end
  for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
    op = instance_of(positions[2 * pipe + 1]);
    require(op.address_cycle == first_cycle + 1 && op.address_done && op.data_done,
            $sformatf("%s: store on pipe %0d issued in %0d, halves %0b/%0b", what, pipe,
                      op.address_cycle, op.address_done, op.data_done));
  end
  finish_case();
  old_guard = 1'b0;

  // results: stores in memory, every operation committed, the register
  for (int slot = 0; slot < WIDTH; slot++) begin
    op = instance_of(positions[slot]);
    require(op != null && op.commit_cycle != 0, $sformatf("%s: slot %0d never committed", what, slot));
    if (op != null && op.kind == OP_STORE) begin
      require(memory.memory.read_word(op.address) == op.data,
              $sformatf("%s: memory %016h after the store of %016h", what,
                        memory.memory.read_word(op.address), op.data));
    end
  end
  case (round % 4)
    0: require(csr_read_data == CONTROL_RESET, $sformatf("%s: CONTROL read %0h", what, csr_read_data));
    1: begin
      read_register('0, value);
      require(value == CONTROL_OTHER, $sformatf("%s: CONTROL %0h after the write", what, value));
      write_control(CONTROL_RESET);
    end
    2: require(csr_read_data == 0, $sformatf("%s: LOADS read %0d", what, csr_read_data));
    default: begin
      read_register(12'h100, value);
      require(value == LOADS_PRESET + loads,
              $sformatf("%s: LOADS %0d after the write of %0d and %0d loads", what, value,
                        LOADS_PRESET, loads));
    end
  endcase

  // the trained wait-table entry was cleared by the reset
  if (round == 0) begin
    probe_parks(300, private_address(2, 16), parked);
    require(!parked, "a load trained before the reset still waits for older store addresses");
  end
endtask

task automatic test_reset_first_cycle();
  for (int round = 0; round < 8; round++) first_cycle_round(round);
  $display("MEASURE first cycles checked %0d", first_cycles_checked);
endtask

// ============================================================================
// Every hart reset together or in overlapping windows
// ============================================================================
task automatic test_reset_all_harts();
  bit stop = 1'b0;
  core[0].random_issue    = 1'b1;
  core[0].random_kills    = 1'b1;
  core[0].source.scripted = 1'b0;
  fork
    begin
      int unsigned count = 0;
      while (!stop) begin
        repeat (reset_random.range(300, 900)) @(posedge clk_i);
        if (stop) break;
        reset_harts(count++ % 2 == 0);
      end
    end
    begin
      run_cycles(cycle_limit);
      stop = 1'b1;
    end
  join
  run_cycles(50);
  $display("MEASURE all harts in reset in %0d cycles, all harts out of reset in one cycle %0d times",
           all_in_reset_cycles, same_first_cycles);
  require(same_first_cycles >= 2, "the harts never left a common reset together");
  require(all_in_reset_cycles >= 10, "the harts were never in reset together");
  for (int hart = 0; hart < int'(active_harts); hart++) begin
    require(core[hart].resets >= 3, $sformatf("hart %0d: only %0d resets", hart, core[hart].resets));
    require(core[hart].first_cycle_groups >= core[hart].resets - 1,
            $sformatf("hart %0d: %0d full first groups after %0d resets", hart,
                      core[hart].first_cycle_groups, core[hart].resets));
  end
endtask

// ============================================================================
// Reset with committed stores held at the drain port
// ============================================================================
// The stores before the reset are lost, so none of them may reach memory;
// the stores after it drain in program order under backpressure.
task automatic reset_drain_round(int unsigned round);
  longint unsigned addresses[6];
  longint unsigned old_words[6];
  longint unsigned order_before;
  longint unsigned positions[6];
  int unsigned     waited = 0;
  string           what = $sformatf("drain round %0d", round);

  knobs.drain_ready_permille = 0;
  for (int i = 0; i < 6; i++) begin
    addresses[i] = private_address(OLD_LINE + (round + i) % OLD_LINES, 8 * i);
    old_words[i] = memory.memory.read_word(addresses[i]);
    void'(add(new_store(addresses[i], 8)));
  end
  core[0].random_issue = 1'b1;
  while (core[0].drain_pending.size() < 6 || drain[0].valid !== 1'b1) begin
    tick();
    if (++waited > CASE_TIMEOUT) begin
      els_fail($sformatf("%s: the stores never waited at the drain port", what));
      end_test();
    end
  end
  tick(round % 4);

  // in odd rounds the memory side turns ready in the cycle the reset falls
  if (round[0]) knobs.drain_ready_permille = 1000;
  order_before = memory.memory.order;
  old_guard    = 1'b1;
  reset_hart0(1 + round % 3);
  knobs.drain_ready_permille = 300;
  after_reset(what);
  for (int i = 0; i < 6; i++) begin
    require(memory.memory.read_word(addresses[i]) == old_words[i],
            $sformatf("%s: a store to %0h from before the reset reached memory", what, addresses[i]));
  end
  require(memory.memory.order == order_before,
          $sformatf("%s: %0d writes reached memory after the reset", what,
                    memory.memory.order - order_before));

  // the next stores drain in order, one word overwritten twice
  for (int i = 0; i < 6; i++) begin
    positions[i] = add(new_store(private_address((round + i) % OLD_LINE, 8 * (i % 3)), 8));
  end
  void'(add(new_load(private_address(round % OLD_LINE, 0), 8)));
  wait_dispatched(positions[5]);
  finish_case();
  for (int i = 3; i < 6; i++) begin
    els_op op = instance_of(positions[i]);
    require(op != null && memory.memory.read_word(op.address) == op.data,
            $sformatf("%s: the store at %0h did not land last", what, op == null ? 0 : op.address));
  end
  old_guard = 1'b0;
endtask

task automatic test_reset_drain();
  for (int round = 0; round < 8; round++) reset_drain_round(round);
  require(core[0].reference.stores_drained >= 48,
          $sformatf("only %0d stores drained", core[0].reference.stores_drained));
endtask

// ============================================================================
// Load-wait table clear
// ============================================================================
// A probe: an older store whose address stays unknown, then a load of the
// given hash to another line. The load parks when its wait-table bit is set.
task automatic probe_parks(int unsigned hash, longint unsigned address, output bit parked);
  longint unsigned store_position;
  longint unsigned load_position;
  els_op           load;
  store_position = add(new_store(private_address(PROBE_LINE, 0), 8));
  load           = new_load(address, 8);
  load.pc_hash   = hash;
  load_position  = add(load);
  wait_dispatched(load_position);
  issue_load(load_position, 0);
  tick(6);
  parked = !instance_of(load_position).written_back;
  issue_store(store_position, 0);
  issue_data(store_position, 0);
  finish_case();
endtask

// One load per cycle with the hash, each issued in the cycle after its
// dispatch, behind a store whose address stays unknown. The wait-table bit
// is read at dispatch. A training violation of the hash is made early in
// the burst, and its replay kill is held back until the burst is over.
// Returns the dispatch cycle of the first and last parked probe, or 0.
longint unsigned train_replay_cycle;

task automatic probe_burst(int unsigned hash, int unsigned count, bit train,
                           output longint unsigned first_parked,
                           output longint unsigned last_parked, output string pattern);
  longint unsigned unknown_position;
  longint unsigned store_position;
  longint unsigned load_position;
  longint unsigned positions[PROBES_MAX];
  els_op           load;
  bit              gap = 1'b0;

  unknown_position = add(new_store(private_address(PROBE_LINE, 0), 8));
  if (train) begin
    store_position = add(new_store(private_address(PROBE_LINE + 1, 0), 8));
    load           = new_load(private_address(PROBE_LINE + 1, 0), 8);
    load.pc_hash   = hash;
    load_position  = add(load);
    wait_dispatched(load_position);
    issue_data(store_position, 0);
    issue_load(load_position, 0);
    tick(2);
  end
  measure_replay    = 1'b1;
  replay_seen_cycle = 0;
  for (int probe = 0; probe < int'(count); probe++) begin
    load         = new_load(private_address(PROBE_LINE + 2 + probe % 8, 8 * (probe / 8)), 8);
    load.pc_hash = hash;
    positions[probe] = add(load);
    if (probe > 0) issue_load(positions[probe-1], 0);
    if (train && probe == 2) issue_store(store_position, 0);
    tick();
  end
  issue_load(positions[count-1], 0);
  tick(8);
  measure_replay     = 1'b0;
  train_replay_cycle = replay_seen_cycle;
  if (train) require(replay_seen_cycle != 0, $sformatf("hash %0d: no training replay", hash));

  first_parked = 0;
  last_parked  = 0;
  pattern      = "";
  for (int probe = 0; probe < int'(count); probe++) begin
    els_op op = instance_of(positions[probe]);
    bit    parked = !op.written_back;
    pattern = {pattern, parked ? "P" : "r"};
    if (op.dispatch_cycle != instance_of(positions[0]).dispatch_cycle + probe) begin
      els_fail($sformatf("hash %0d: probe %0d dispatched in cycle %0d", hash, probe,
                         op.dispatch_cycle));
    end
    if (parked) begin
      if (first_parked == 0) first_parked = op.dispatch_cycle;
      else if (gap) els_fail($sformatf("hash %0d: probes parked again after running ahead: %s",
                                       hash, pattern));
      last_parked = op.dispatch_cycle;
    end else if (first_parked != 0) begin
      gap = 1'b1;
    end
  end

  // let everything finish, then answer the training replay
  issue_store(unknown_position, 0);
  issue_data(unknown_position, 0);
  tick(4);
  foreach (core[0].replay_answers[i]) core[0].replay_answers[i].due = els_cycle;
  finish_case();
endtask

// A violation trains the hash; the case answers its replay itself
task automatic train_hash(int unsigned hash, longint unsigned address);
  longint unsigned store_position;
  longint unsigned load_position;
  els_op           load;
  store_position = add(new_store(address, 8));
  load           = new_load(address, 8);
  load.pc_hash   = hash;
  load_position  = add(load);
  wait_dispatched(load_position);
  issue_data(store_position, 0);
  issue_load(load_position, 0);
  tick(4);
  issue_store(store_position, 0);
  tick(8);
  require(core[0].replay_answers.size() != 0, $sformatf("hash %0d: no training replay", hash));
  foreach (core[0].replay_answers[i]) core[0].replay_answers[i].due = els_cycle;
  finish_case();
endtask

// Bursts after trainings at interval N. The probes dispatched from one or
// two cycles after the training replay park until a clear, those after it
// run ahead, so the cycle after the last parked probe is a clear. Every
// clear of one interval must fall on one phase modulo 2^N, and a round
// whose clear came right after the training parks no probe.
longint unsigned clear_phase[int unsigned];

task automatic wait_clear_rounds(int unsigned interval, int unsigned rounds, int unsigned hash);
  longint unsigned period = 64'd1 << interval;
  longint unsigned replays[$];
  longint unsigned firsts[$];
  longint unsigned lasts[$];
  longint unsigned offset = 0;
  longint unsigned phase = 0;
  bit              learned = 1'b0;

  for (int round = 0; round < int'(rounds); round++) begin
    longint unsigned first_parked;
    longint unsigned last_parked;
    string           pattern;
    tick(reset_random.range(0, 31));
    probe_burst(hash + round, (interval == 0) ? 12 : int'(period) + 10, 1'b1, first_parked,
                last_parked, pattern);
    $display("MEASURE wait clear N=%0d: training replay in %0d, probes from %0d: %s", interval,
             train_replay_cycle, train_replay_cycle - 6, pattern);
    replays.push_back(train_replay_cycle);
    firsts.push_back(first_parked);
    lasts.push_back(last_parked);
    if (first_parked != 0 && !learned) begin
      offset  = first_parked - train_replay_cycle;
      phase   = (last_parked + 1) % period;
      learned = 1'b1;
    end
  end

  if (!learned) begin
    require(interval == 0, $sformatf("N=%0d: no probe parked in %0d rounds", interval, rounds));
    return;
  end
  require(interval != 0, $sformatf("N=0: probes parked after the training in %0d", firsts[0]));
  require(offset <= 1, $sformatf("N=%0d: first parked probe %0d cycles after the training replay",
                                 interval, offset));
  $display("MEASURE wait clear N=%0d: probes park from %0d cycles after the replay, clears at phase %0d",
           interval, offset, phase);
  foreach (replays[round]) begin
    longint unsigned clear = replays[round] + offset;
    while (clear % period != phase) clear++;
    if (clear == replays[round] + offset) begin
      require(firsts[round] == 0,
              $sformatf("N=%0d: probes parked from %0d to %0d, the clear in %0d came first",
                        interval, firsts[round], lasts[round], clear));
    end else begin
      require(firsts[round] == replays[round] + offset && lasts[round] + 1 == clear,
              $sformatf("N=%0d: probes parked from %0d to %0d, expected from %0d to the clear in %0d",
                        interval, firsts[round], lasts[round], replays[round] + offset, clear));
    end
  end
  clear_phase[interval] = phase;
endtask

// The reset value 16: trained early after a reset, the load parks until
// cycle 2^16 of the counter. Sparse probes show it still trained, and a
// burst around the clear finds the clear cycle. The counter phase is taken
// from the N=4 clears after the same reset.
task automatic wait_clear_reset_value();
  longint unsigned first_parked;
  longint unsigned last_parked;
  longint unsigned expected_clear;
  longint unsigned release_cycle;
  string           pattern;
  bit              parked;
  int unsigned     hash = 500;

  tick(2);
  reset_hart0(2);
  wait_first_cycle(0);
  release_cycle = els_cycle;

  write_control(64'h0403);
  clear_phase.delete(4);
  wait_clear_rounds(4, 3, 460);
  write_control(CONTROL_RESET);
  train_hash(hash, private_address(PROBE_LINE + 12, 0));

  // the counter is taken to start near the release, as the N=4 clears show
  expected_clear = release_cycle - 8;
  while (expected_clear % 16 != clear_phase[4]) expected_clear++;
  expected_clear += 64'd1 << 16;
  $display("MEASURE wait clear N=16: release in %0d, N=4 clear phase %0d, clear expected in %0d",
           release_cycle, clear_phase[4], expected_clear);

  while (els_cycle + 4096 + 40 < expected_clear) begin
    tick(4000);
    probe_parks(hash, private_address(PROBE_LINE + 13, 0), parked);
    require(parked, $sformatf("N=16: trained load ran ahead in cycle %0d, clear expected in %0d",
                              els_cycle, expected_clear));
    if (!parked) return;
  end
  while (els_cycle + 24 < expected_clear) tick();
  probe_burst(hash, 40, 1'b0, first_parked, last_parked, pattern);
  $display("MEASURE wait clear N=16 burst: %s, last parked probe in %0d", pattern, last_parked);
  require(last_parked + 1 == expected_clear,
          $sformatf("N=16: last parked probe in %0d, clear expected in %0d", last_parked,
                    expected_clear));
endtask

task automatic test_wait_clear();
  int unsigned small_interval[3] = '{0, 2, 4};
  foreach (small_interval[i]) begin
    write_control(CONTROL_RESET & ~64'h1F00 | (64'(small_interval[i]) << 8));
    wait_clear_rounds(small_interval[i], 6, 400 + 10 * i);
  end
  require(clear_phase.exists(2) && clear_phase.exists(4) && clear_phase[4] % 4 == clear_phase[2],
          "the clears of N=2 and N=4 do not follow one counter");
  if (cycle_limit >= 64'd70000) wait_clear_reset_value();
endtask

// ============================================================================
// Fault answers on the non-speculative port
// ============================================================================
// Each round faults one request: an AMO's locked read or unlocking write,
// an LR read, an SC's conditional write or an I/O read. The operation must
// write back an access fault with its address and trap, nothing more may
// be sent for it, and the program goes on after it. The same access is then
// made again without a fault.
task automatic nonspec_fault_round(int unsigned kind, int unsigned round);
  longint unsigned address = private_address(round % 16, 8 * (round % 4));
  longint unsigned word_before = memory.memory.read_word(address);
  longint unsigned position;
  longint unsigned load_position;
  int unsigned     traps_before = core[0].traps;
  int unsigned     faults_before = memory.nonspec_faults;
  els_op           op;
  string           names[5] = '{"locked read", "unlocking write", "LR read", "conditional write",
                                "I/O read"};
  string           what = $sformatf("fault on the %s, round %0d", names[kind], round);

  void'(add(new_store(private_address((round + 7) % 16, 0), 8)));
  case (kind)
    0, 1: begin
      op = core[0].source.make_atomic(OP_AMO, address, 8);
      op.amo = amo_function_e'(round % 9);
    end
    2: op = core[0].source.make_atomic(OP_LR, address, 8);
    3: begin
      void'(add(core[0].source.make_atomic(OP_LR, address, 8)));
      op = core[0].source.make_atomic(OP_SC, address, 8);
    end
    default: op = new_load(IO_BASE + 8 * round, 4, round[0]);
  endcase
  position      = add(op);
  load_position = add(new_load(address, 8));
  void'(add(new_store(private_address((round + 9) % 16, 8), 8)));
  wait_dispatched(position);

  // fault the chosen request when it is the next one accepted
  core[0].random_issue = 1'b1;
  if (kind == 1) begin
    while (instance_of(position) != null && !instance_of(position).read_seen) tick();
  end else if (kind == 3) begin
    wait_committed(position - 1, what);
  end
  memory.side[0].force_nonspec_fault = 1'b1;
  wait_dispatched(load_position);
  finish_case();

  op = core[0].last_instance.exists(position) ? core[0].last_instance[position] : null;
  require(memory.nonspec_faults == faults_before + 1,
          $sformatf("%s: %0d fault answers given", what, memory.nonspec_faults - faults_before));
  require(op != null && op.written_back && op.exception && op.commit_cycle == 0,
          $sformatf("%s: written back %0b, exception %0b, committed %0b", what,
                    op != null && op.written_back, op != null && op.exception,
                    op != null && op.commit_cycle != 0));
  require(core[0].traps == traps_before + 1,
          $sformatf("%s: %0d traps", what, core[0].traps - traps_before));
  if (kind inside {1, 3}) begin
    require(memory.memory.read_word(address) == word_before,
            $sformatf("%s: memory changed by a faulted write", what));
  end
  op = instance_of(load_position);
  require(op != null && op.commit_cycle != 0,
          $sformatf("%s: the load after the faulting access did not commit", what));

  // the same access again, without a fault
  case (kind)
    0, 1: position = add(core[0].source.make_atomic(OP_AMO, address, 8));
    2: position = add(core[0].source.make_atomic(OP_LR, address, 8));
    3: begin
      void'(add(core[0].source.make_atomic(OP_LR, address, 8)));
      position = add(core[0].source.make_atomic(OP_SC, address, 8));
    end
    default: position = add(new_load(IO_BASE + 8 * round + 4, 4));
  endcase
  void'(add(new_load(address, 8)));
  wait_dispatched(position);
  finish_case();
  op = instance_of(position);
  require(op != null && op.commit_cycle != 0 && !op.exception,
          $sformatf("%s: the access after the fault did not commit", what));
endtask

// +fault_kind=K limits the case to one request kind, in the order of the
// names above
task automatic test_nonspec_fault();
  int kind = -1;
  void'($value$plusargs("fault_kind=%d", kind));
  for (int round = 0; round < 20; round++) begin
    if (kind < 0 || round % 5 == kind) nonspec_fault_round(round % 5, round);
  end
  $display("MEASURE fault answers %0d, traps %0d", memory.nonspec_faults, core[0].traps);
endtask

task automatic test_nonspec_fault_random();
  core[0].random_issue        = 1'b1;
  core[0].random_kills        = 1'b1;
  core[0].source.scripted     = 1'b0;
  memory.nonspec_fault_permille = 30;
  run_cycles(cycle_limit);
  $display("MEASURE fault answers %0d in %0d non-speculative requests", memory.nonspec_faults,
           nonspec_accepted_count);
  require(memory.nonspec_faults >= 10, $sformatf("only %0d fault answers", memory.nonspec_faults));
endtask

task automatic run_reset_case(string name);
  quiet_until = 0;
  old_guard   = 1'b0;
  watch_reset();
  case (name)
    "reset_nonspec":        fork test_reset_nonspec(); join
    "reset_first_cycle":    fork test_reset_first_cycle(); join
    "reset_all_harts":      fork test_reset_all_harts(); join
    "reset_drain":          fork test_reset_drain(); join
    "wait_clear":           fork test_wait_clear(); join
    "nonspec_fault":        fork test_nonspec_fault(); join
    "nonspec_fault_random": fork test_nonspec_fault_random(); join
    "reset_second_edge":    fork test_reset_second_edge(); join
    default: els_fail($sformatf("no reset case %s", name));
  endcase
endtask
