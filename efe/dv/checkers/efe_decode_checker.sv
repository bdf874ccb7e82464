// ============================================================================
// efe_decode_checker.sv : decode unit assertions
// ============================================================================

module efe_decode_checker
  import efe_config_pkg::*;
  import efe_pkg::*;
  import efe_fetch_pkg::*;
(
  input logic           clk_i,
  input logic           rst_ni,
  input aligned_chunk_t fetch_decode_chunk_i,
  input kill_t          ftq_kill_i,
  input logic           queue_build_hold_i,
  input uop_chunk_t     decode_queue_chunk_o
);

  default clocking checker_clock @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  uop_chunk_t chunk;
  assign chunk = decode_queue_chunk_o;

  // ==========================================================================
  // Flow
  // ==========================================================================
  chunk_held :
  assert property (chunk.valid && queue_build_hold_i && !ftq_kill_i.valid |=>
                   chunk.valid && $stable(
    decode_queue_chunk_o
  ))
  else $error("chunk changed under hold");

  chunk_killed :
  assert property (ftq_kill_i.valid |=> !chunk.valid)
  else $error("chunk left after a kill");

  chunk_passed :
  assert property (!queue_build_hold_i && !ftq_kill_i.valid |=> chunk.valid == $past(
    fetch_decode_chunk_i.valid
  ) && (!chunk.valid || (chunk.pointer == $past(
    fetch_decode_chunk_i.pointer
  ) && chunk.slot_valid == $past(
    fetch_decode_chunk_i.slot_valid
  ) && chunk.last == $past(
    fetch_decode_chunk_i.last
  ) && chunk.fault == $past(
    fetch_decode_chunk_i.fault
  ))))
  else $error("chunk lost, repeated or altered in decode");

  chunk_slots_packed :
  assert property (chunk.valid |-> ((chunk.slot_valid + 1'b1) & chunk.slot_valid) == '0)
  else $error("micro-op slots not filled from slot 0");

  chunk_fault_last :
  assert property (chunk.valid && chunk.fault != FAULT_NONE |-> chunk.last)
  else $error("fault on a chunk that does not end its block");

  // ==========================================================================
  // Micro-op fields
  // ==========================================================================
  for (genvar slot = 0; slot < WIDTH; slot++) begin : g_slot
    uop_t uop;
    logic faulting;
    assign uop = chunk.uop[slot];
    assign faulting = (chunk.fault != FAULT_NONE) &&
                      ((slot == WIDTH - 1) || !chunk.slot_valid[(slot+1)%WIDTH]);

    fault_uop_zero :
    assert property (chunk.valid && chunk.slot_valid[slot] && faulting |->
                     (uop & ~uop_t'({OFFSET_W{1'b1}})) == '0)
    else $error("fetch-fault micro-op is not zero");

    no_integer_zero :
    assert property (chunk.valid && chunk.slot_valid[slot] |->
                     !(uop.destination.kind == REGISTER_INTEGER && uop.destination.index == '0) &&
                     !(uop.source1.kind == REGISTER_INTEGER && uop.source1.index == '0) &&
                     !(uop.source2.kind == REGISTER_INTEGER && uop.source2.index == '0))
    else $error("x0 given as an integer register");

    kind_on_branches :
    assert property (chunk.valid && chunk.slot_valid[slot] && !faulting |->
                     (uop.unit == UNIT_BRANCH) == (uop.branch_kind != KIND_NONE))
    else $error("branch kind on a micro-op of another unit");

    illegal_fields :
    assert property (chunk.valid && chunk.slot_valid[slot] && uop.unit == UNIT_ILLEGAL |->
                     uop.op == '0 && !uop.use_immediate && uop.destination == '0 &&
                     uop.source1 == '0 && uop.source2 == '0 && uop.source3 == '0 &&
                     (!uop.compressed || uop.immediate[31:16] == '0))
    else $error("illegal micro-op carries fields");
  end

endmodule : efe_decode_checker
