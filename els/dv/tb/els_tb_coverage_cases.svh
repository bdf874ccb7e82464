// ============================================================================
// els_tb_coverage_cases.svh : coverage closure cases
// ============================================================================

function automatic bit coverage_case(string name);
  case (name)
    "unassigned_kinds": return 1'b1;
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
