// ============================================================================
// els_tb_coverage_cases.svh : coverage closure cases
// ============================================================================

function automatic bit coverage_case(string name);
  case (name)
    "unassigned_kinds", "wake_bound": return 1'b1;
    default: return 1'b0;
  endcase
endfunction

// Random traffic on hart 0 from the default mix
function automatic void coverage_case_knobs(string name);
  case (name)
    "unassigned_kinds": begin
      knobs                 = new();
      active_harts          = 1;
      knobs.shared_permille = 0;
    end
    default: ;
  endcase
endfunction

task automatic run_coverage_case(string name);
  case (name)
    "unassigned_kinds": fork test_unassigned_kinds(); join
    "wake_bound":       fork test_wake_bound(); join
    default: els_fail($sformatf("no coverage case %s", name));
  endcase
endtask

// ============================================================================
// Unassigned kind codes in empty slots
// ============================================================================
// A slot without valid may carry any field, so the empty slots of each group
// get the kind codes that no operation has and random other fields. The
// operations of the group must be taken as if the slots were zero, which the
// core model and the reference model check on every result.
localparam int unsigned UNASSIGNED_KINDS_LEAST = 1000;
localparam int unsigned SLOT_BITS              = $bits(dispatch_slot_t);

task automatic test_unassigned_kinds();
  int unsigned poked = 0;
  int unsigned mixed = 0;

  core[0].source.scripted = 1'b0;
  core[0].random_issue    = 1'b1;
  core[0].random_kills    = 1'b1;

  for (longint unsigned cycle = 0; cycle < cycle_limit; cycle++) begin
    bit operations = 1'b0;
    bit empty      = 1'b0;

    // Inputs are driven at the falling edge, so the slots are changed just
    // after it and the unit samples them at the next rising edge.
    @(negedge clk_i);
    #1;
    if (test_ended) return;
    if (in_reset[0]) continue;
    for (int slot = 0; slot < WIDTH; slot++) begin
      dispatch_slot_t empty_slot;
      if (dispatch[0].slot[slot].valid) begin
        operations = 1'b1;
        continue;
      end
      empty_slot             = SLOT_BITS'({random.next64(), random.next64()});
      empty_slot.valid       = 1'b0;
      empty_slot.kind        = kind_e'(random.chance(500) ? 3'd6 : 3'd7);
      dispatch[0].slot[slot] = empty_slot;
      empty                  = 1'b1;
      poked++;
    end
    if (operations && empty) mixed++;
  end

  core[0].source.idle = 1'b1;
  quiesce(CASE_TIMEOUT);
  $display("MEASURE unassigned kinds in %0d empty slots, %0d of them beside operations", poked,
           mixed);
  require(poked >= UNASSIGNED_KINDS_LEAST, $sformatf("only %0d empty slots took an unassigned kind",
                                                     poked));
  require(mixed >= UNASSIGNED_KINDS_LEAST / 10,
          $sformatf("only %0d groups had operations beside such slots", mixed));
endtask

// ============================================================================
// Longest wait of a woken load
// ============================================================================
// The load queue is filled with loads of one page, and the page's refill is
// held back until every one of them has parked on it. The refill wakes them
// all, so the youngest waits for every older load to take the slot once.
// In the second round the oldest is an LR, which after its replay goes to
// the sequencer, and its result takes the slot once more before the youngest.
localparam longint unsigned WAKE_PAGE      = PRIVATE_BASE + 4 * PAGE_BYTES;
localparam longint unsigned REFILL_HELD    = 64'd1_000_000;
localparam int unsigned     WAKE_BOUND     = LOAD_QUEUE_ENTRIES + 3;

task automatic test_wake_bound();
  els_hart_side side = memory.side[0];
  for (int round = 0; round < 2; round++) begin
    longint unsigned positions[$];
    longint unsigned youngest;
    longint unsigned woken_cycle;
    els_op           youngest_op;
    int unsigned     waited = 0;

    side.pages.delete(WAKE_PAGE);
    side.refill_due[WAKE_PAGE] = els_cycle + REFILL_HELD;
    for (int i = 0; i < LOAD_QUEUE_ENTRIES; i++) begin
      longint unsigned address = WAKE_PAGE + 8 * i;
      if (round == 1 && i == 0) positions.push_back(add(core[0].source.make_atomic(OP_LR, address, 8)));
      else positions.push_back(add(new_load(address, 8)));
    end
    youngest = positions[positions.size()-1];
    wait_dispatched(youngest);
    require(dispatch_status[0].free_loads == 0,
            $sformatf("round %0d: %0d load entries left free", round, dispatch_status[0].free_loads));

    // every load issues and parks on the held refill
    core[0].random_issue = 1'b1;
    foreach (positions[i]) begin
      while (!instance_of(positions[i]).address_issued && waited < CASE_TIMEOUT) begin
        tick();
        waited++;
      end
    end
    tick(6);
    core[0].random_issue = 1'b0;
    foreach (positions[i]) begin
      require(!instance_of(positions[i]).written_back,
              $sformatf("round %0d: %s wrote back before the refill", round,
                        instance_of(positions[i]).describe()));
    end

    // one refill for all of them
    side.refill_due[WAKE_PAGE] = els_cycle;
    tick();
    woken_cycle = els_cycle;
    youngest_op = instance_of(youngest);
    wait_written_back(youngest);

    // the reissued load hits, so it was in L1 three cycles before its writeback
    $display("MEASURE wake bound round %0d: youngest of %0d loads in L1 %0d cycles after the refill (at most %0d)",
             round, LOAD_QUEUE_ENTRIES, youngest_op.writeback_cycle - 3 - woken_cycle, WAKE_BOUND);
    require(youngest_op.writeback_cycle - 3 - woken_cycle <= WAKE_BOUND,
            $sformatf("round %0d: youngest load in L1 %0d cycles after the refill", round,
                      youngest_op.writeback_cycle - 3 - woken_cycle));
    finish_case();
  end
endtask
