// ============================================================================
// els_tb_corner_cases.svh : corner cases for the cover points
// ============================================================================

function automatic bit corner_case(string name);
  case (name)
    "corner_flush_sequencer", "corner_control_write", "corner_two_violations",
    "corner_violation_loss", "corner_data_at_l3", "corner_reservation", "corner_loss_meets",
    "corner_replay_meets":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

function automatic void corner_case_knobs(string name);
  case (name)
    "corner_flush_sequencer": begin
      knobs.nonspec_ready_permille = 500;
      knobs.nonspec_latency_max    = 6;
    end
    // the case answers each replay late, so that the next one meets it
    "corner_replay_meets": knobs.replay_delay_max = 12;
    default: ;
  endcase
endfunction

// ============================================================================
// Flush in every cycle of an AMO, LR, SC and I/O load
// ============================================================================
// Unlike flush_atomic, the flush also comes after the first acceptance, where
// it must leave the operation at the head to finish and squash the rest.
task automatic corner_flush_sequencer();
  for (int kind = 0; kind < 4; kind++) begin
    for (int delay = 0; delay < 24; delay++) begin
      longint unsigned address = private_address(kind, 8);
      longint unsigned position;
      els_op           op;
      int unsigned     waited = 0;
      case (kind)
        0: begin
          op     = core[0].source.make_atomic(OP_AMO, address, 8);
          op.amo = AMO_MAX;
        end
        1: op = core[0].source.make_atomic(OP_LR, address, 8);
        2: begin
          void'(add(core[0].source.make_atomic(OP_LR, address, 8)));
          op = core[0].source.make_atomic(OP_SC, address, 8);
        end
        default: op = new_load(IO_BASE + 8 * (delay % 8), 8);
      endcase
      position = add(op);
      void'(add(new_load(address, 8)));
      wait_dispatched(position + 1);
      core[0].random_issue = 1'b1;
      while (core[0].head_op() != instance_of(position) && waited < CASE_TIMEOUT) begin
        tick();
        waited++;
      end
      tick(delay);
      core[0].forced_kill  = 1'b1;
      core[0].forced_flush = 1'b1;
      tick();
      core[0].forced_flush = 1'b0;
      finish_case();
    end
  end
endtask

// ============================================================================
// CONTROL write while loads are in the pipes
// ============================================================================
// The value written is the one CONTROL holds, so the loads behave the same
// whether they see the old or the new value.
task automatic corner_control_write();
  for (int round = 0; round < 4; round++) begin
    longint unsigned positions[$];
    for (int i = 0; i < 4 * LOAD_PIPES; i++) begin
      positions.push_back(add(new_load(private_address(i % 4, 8 * (i % 8)), 8)));
    end
    wait_dispatched(positions[positions.size()-1]);
    for (int cycle = 0; cycle < 4; cycle++) begin
      for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
        issue_load(positions[cycle*LOAD_PIPES+pipe], pipe);
      end
      if (cycle == round % 3) begin
        csr_write_address[0].push_back('0);
        csr_write_data[0].push_back(CONTROL_RESET);
      end
      tick();
    end
    finish_case();
  end
endtask

// ============================================================================
// Violations meeting each other and a line loss
// ============================================================================
// Every store pipe checks its own younger performed loads in the same S4
// cycle, and one store catches two loads of its word.
task automatic corner_two_violations();
  for (int round = 0; round < 4; round++) begin
    longint unsigned stores[STORE_PIPES];
    longint unsigned loads[$];
    int unsigned     replays_before = core[0].replays;
    for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
      stores[pipe] = add(new_store(private_address(pipe + 4 * round[0], 8), 8));
    end
    for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
      loads.push_back(add(new_load(private_address(pipe + 4 * round[0], 8), 8)));
      loads.push_back(add(new_load(private_address(pipe + 4 * round[0], 12), 4)));
    end
    wait_dispatched(loads[loads.size()-1]);
    for (int pipe = 0; pipe < STORE_PIPES; pipe++) issue_data(stores[pipe], pipe % STORE_DATA_PORTS);
    for (int i = 0; i < loads.size(); i++) begin
      issue_load(loads[i], i % LOAD_PIPES);
      if (i % LOAD_PIPES == LOAD_PIPES - 1) tick();
    end
    tick(5);
    for (int pipe = 0; pipe < STORE_PIPES; pipe++) issue_store(stores[pipe], pipe);
    tick(8);
    require(core[0].replays == replays_before + 1,
            $sformatf("round %0d: %0d replays, expected one for the oldest load", round,
                      core[0].replays - replays_before));
    finish_case();
  end
endtask

// A store's S4 meets cycle c+2 of a loss that catches another load, which an
// older load of unknown address keeps unbound
task automatic corner_violation_loss();
  for (int offset = -1; offset <= 1; offset++) begin
    longint unsigned older;
    longint unsigned store;
    longint unsigned caught;
    longint unsigned lost;
    int unsigned     replays_before = core[0].replays;
    older  = add(new_load(private_address(9, 0), 8));
    store  = add(new_store(private_address(10, 0), 8));
    caught = add(new_load(private_address(10, 0), 8));
    lost   = add(new_load(private_address(11, 0), 8));
    wait_dispatched(lost);
    issue_data(store, 0);
    issue_load(caught, 0);
    issue_load(lost, LOAD_PIPES - 1);
    tick(5);
    issue_store(store, 0);
    tick(2 + offset);
    memory.side[0].loss_queue.push_back(els_line(private_address(11, 0)));
    tick(8);
    require(core[0].replays > replays_before, $sformatf("offset %0d: no replay", offset));
    finish_case();
  end
endtask

// ============================================================================
// Store data written in the L3 cycle of a load that picked the store
// ============================================================================
task automatic corner_data_at_l3();
  for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
    for (int delay = 1; delay <= 3; delay++) begin
      longint unsigned store;
      longint unsigned load;
      store = add(new_store(private_address(pipe, 16), 8));
      load  = add(new_load(private_address(pipe, 16), 8));
      wait_dispatched(load);
      issue_store(store, 0);
      tick(4);
      issue_load(load, pipe);
      tick(delay);
      issue_data(store, 0);
      tick();
      wait_written_back(load);
      finish_case();
    end
  end
endtask

// ============================================================================
// Reservation: the hold runs out, the SC misses it, a loss clears it
// ============================================================================
task automatic corner_reservation();
  for (int round = 0; round < 3; round++) begin
    longint unsigned address = private_address(12, 0);
    longint unsigned lr;
    longint unsigned sc;
    els_op           sc_op;
    lr = add(core[0].source.make_atomic(OP_LR, address, 8));
    wait_dispatched(lr);
    finish_case();
    case (round)
      0: tick(RESERVATION_HOLD_CYCLES + 16);
      2: begin
        memory.side[0].loss_queue.push_back(els_line(address));
        tick(4);
      end
      default: ;
    endcase
    sc_op = core[0].source.make_atomic(OP_SC, round == 1 ? private_address(13, 0) : address, 8);
    sc    = add(sc_op);
    wait_dispatched(sc);
    finish_case();
  end
endtask

// ============================================================================
// Line loss in the response cycle, the L3 cycle and the parking cycle
// ============================================================================
task automatic corner_loss_meets();
  for (int answer = 0; answer < 3; answer++) begin
    for (int stage = 1; stage <= 2; stage++) begin
      longint unsigned older;
      longint unsigned load;
      longint unsigned address = private_address(14 + answer, 0);
      older = add(new_load(private_address(13, 0), 8));
      load  = add(new_load(address, 8));
      wait_dispatched(load);
      if (answer == 1) memory.side[0].force_answer = ANSWER_MISS;
      if (answer == 2) memory.side[0].force_answer = ANSWER_RETRY;
      issue_load(load, LOAD_PIPES - 1);
      tick(stage);
      memory.side[0].loss_queue.push_back(els_line(address));
      tick(4);
      finish_case();
    end
  end
endtask

// ============================================================================
// Replay pick meeting a kill, and a younger replay behind an outstanding one
// ============================================================================
// Mode 0 kills the caught load in the S4 cycle of its store, which drops the
// replay. Mode 1 lets the first replay wait for its answer while a second
// store catches a younger load.
task automatic corner_replay_meets();
  for (int mode = 0; mode < 2; mode++) begin
    for (int round = 0; round < 3; round++) begin
      longint unsigned first_store;
      longint unsigned first_load;
      longint unsigned second_store;
      longint unsigned second_load;
      first_store  = add(new_store(private_address(2, 0), 8));
      first_load   = add(new_load(private_address(2, 0), 8));
      second_store = add(new_store(private_address(3, 0), 8));
      second_load  = add(new_load(private_address(3, 0), 8));
      wait_dispatched(second_load);
      issue_data(first_store, 0);
      issue_load(first_load, 0);
      tick();
      issue_data(second_store, 0);
      issue_load(second_load, 0);
      tick(5);
      issue_store(first_store, 0);
      if (mode == 0) begin
        tick(3 + round - 1);
        core[0].forced_kill      = 1'b1;
        core[0].forced_inclusive = 1'b1;
        core[0].forced_kill_rob  = instance_of(first_load).rob;
        tick();
      end else begin
        tick(1 + round);
        issue_store(second_store, 0);
        tick();
      end
      tick(8);
      finish_case();
    end
  end
endtask

task automatic run_corner_case(string name);
  case (name)
    "corner_flush_sequencer": fork corner_flush_sequencer(); join
    "corner_control_write":   fork corner_control_write(); join
    "corner_two_violations":  fork corner_two_violations(); join
    "corner_violation_loss":  fork corner_violation_loss(); join
    "corner_data_at_l3":      fork corner_data_at_l3(); join
    "corner_reservation":     fork corner_reservation(); join
    "corner_loss_meets":      fork corner_loss_meets(); join
    "corner_replay_meets":    fork corner_replay_meets(); join
    default: els_fail($sformatf("no corner case %s", name));
  endcase
endtask
