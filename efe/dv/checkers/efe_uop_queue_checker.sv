// ============================================================================
// efe_uop_queue_checker.sv : queue order, merge and output assertions
// ============================================================================

module efe_uop_queue_checker
  import efe_config_pkg::*;
  import efe_pkg::*;
  import efe_ftq_pkg::*;
(
  input logic                                       clk_i,
  input logic                                       rst_ni,
  input stream_chunk_t                              cache_queue_chunk_i,
  input logic                                       queue_cache_ready_o,
  input uop_chunk_t                                 decode_queue_chunk_i,
  input logic                                       queue_build_hold_o,
  input frontend_redirect_t                         queue_ftq_redirect_o,
  input kill_t                                      ftq_kill_i,
  input uop_group_t                                 queue_rename_group_o,
  input logic                                       rename_queue_ready_i,
  input logic               [UOP_QUEUE_COUNT_W-1:0] count_q,
  input ftq_pointer_t                               expected_q,
  input logic                                       cut_pending_q,
  input logic                                       take_stream,
  input logic                                       take_build,
  input logic                                       take,
  input logic                                       chunk_last,
  input logic                                       cut_any
);

  default clocking checker_clock @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ==========================================================================
  // Occupancy and merge
  // ==========================================================================
  count_bounded :
  assert property (count_q <= UOP_QUEUE_COUNT_W'(UOP_QUEUE_ENTRIES))
  else $error("micro-op queue overrun");

  one_path_per_cycle :
  assert property (!(take_stream && take_build))
  else $error("both paths written in one cycle");

  write_in_order :
  assert property (take_stream |-> cache_queue_chunk_i.pointer == expected_q)
  else $error("stream chunk written out of FTQ order");

  build_in_order :
  assert property (take_build |-> decode_queue_chunk_i.pointer == expected_q)
  else $error("build chunk written out of FTQ order");

  block_advances_by_one :
  assert property (!ftq_kill_i.valid |=> (expected_q == $past(
    expected_q
  )) || (expected_q == ftq_next(
    $past(expected_q)
  )))
  else $error("a block was skipped");

  nothing_after_cut :
  assert property (cut_pending_q |-> !take)
  else $error("micro-op written between a cut and its redirect");

  cut_redirects_next :
  assert property (queue_ftq_redirect_o.valid |-> cut_pending_q)
  else $error("front-end redirect without a cut");

  // ==========================================================================
  // Output group
  // ==========================================================================
  for (genvar slot = 1; slot < WIDTH; slot++) begin : g_slot
    filled_from_zero :
    assert property (queue_rename_group_o[slot].valid |-> queue_rename_group_o[slot-1].valid)
    else $error("gap in the output group");

    program_order :
    assert property (queue_rename_group_o[slot].valid |->
                     (queue_rename_group_o[slot].ftq_pointer
                      == queue_rename_group_o[slot-1].ftq_pointer)
                     ? (queue_rename_group_o[slot].uop.offset
                        > queue_rename_group_o[slot-1].uop.offset)
                     : (ftq_distance(
      queue_rename_group_o[slot-1].ftq_pointer, queue_rename_group_o[slot].ftq_pointer
    ) < (FTQ_INDEX_W + 1)'(FTQ_ENTRIES)))
    else $error("output group out of program order");
  end

  group_held :
  assert property (queue_rename_group_o[0].valid && !rename_queue_ready_i && !ftq_kill_i.valid |=>
                   $stable(
    queue_rename_group_o
  ))
  else $error("held group changed");

  // ==========================================================================
  // Holds
  // ==========================================================================
  build_held_until_taken :
  assert property (decode_queue_chunk_i.valid && !queue_build_hold_o |->
                   take_build || ftq_kill_i.valid
                   || ftq_older(
    decode_queue_chunk_i.pointer, expected_q
  ))
  else $error("build chunk released without being written");

  stream_taken_only_in_order :
  assert property (queue_cache_ready_o |-> cache_queue_chunk_i.valid)
  else $error("stream ready without a chunk");

  last_or_cut_closes_block :
  assert property (take && (chunk_last || cut_any) && !ftq_kill_i.valid |=> expected_q == ftq_next(
    $past(expected_q)
  ))
  else $error("block end did not move the merge to the next block");

endmodule : efe_uop_queue_checker
