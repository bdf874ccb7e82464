// ============================================================================
// efe_uop_queue_checker.sv : queue order, merge and output assertions
// ============================================================================

module efe_uop_queue_checker
  import efe_config_pkg::*;
  import efe_pkg::*;
  import efe_predict_pkg::*;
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
  input logic                                       cut_any,
  input logic                                       fault_stop_q,
  input check_entry_t                               entry,
  input vpc_t               [            WIDTH-1:0] pc,
  input uop_t               [            WIDTH-1:0] uop,
  input branch_kind_e       [            WIDTH-1:0] kind,
  input logic               [            WIDTH-1:0] keep,
  input logic               [            WIDTH-1:0] cut,
  input delivered_uop_t     [            WIDTH-1:0] incoming,
  input frontend_redirect_t                         redirect,
  input check_learn_t                               learn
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

  // ==========================================================================
  // Fetch-fault stop
  // ==========================================================================
  logic fault_written;
  logic stop_clear;
  logic after_fault_q;

  always_comb begin
    fault_written = 1'b0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      if (take && incoming[slot].valid
          && ((incoming[slot].exception == EXCEPTION_PAGE)
              || (incoming[slot].exception == EXCEPTION_ACCESS))) begin
        fault_written = 1'b1;
      end
    end
  end

  assign stop_clear = ftq_kill_i.valid && (ftq_kill_i.source != KILL_FRONTEND);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_fault_q <= 1'b0;
    end else if (stop_clear) begin
      after_fault_q <= 1'b0;
    end else if (fault_written) begin
      after_fault_q <= 1'b1;
    end
  end

  fault_chunk_not_redirected :
  assert property (fault_written |-> !redirect.valid)
  else $error("front-end redirect raised on a fetch-fault chunk");

  nothing_written_after_fault :
  assert property (after_fault_q |-> !take)
  else $error("micro-op written after a fetch fault");

  no_redirect_after_fault :
  assert property (after_fault_q |-> !queue_ftq_redirect_o.valid)
  else $error("front-end redirect after a fetch fault");

  no_frontend_kill_after_fault :
  assert property (after_fault_q |-> !ftq_kill_i.valid || (ftq_kill_i.source != KILL_FRONTEND))
  else $error("front-end kill after a fetch fault");

  stop_follows_fault :
  assert property (fault_stop_q == after_fault_q)
  else $error("fault stop disagrees with the written fault");

  // ==========================================================================
  // Register-target calls
  // ==========================================================================
  branch_slot_t predicted;
  pc_t          predicted_target;
  pc_t          redirect_pc;

  assign predicted        = entry.slot[entry.taken_slot];
  assign predicted_target = vpc_full(entry.target) & ~PC_W'(1);
  assign redirect_pc      = vpc_full(redirect.pc);

  for (genvar slot = 0; slot < WIDTH; slot++) begin : g_call
    logic                      register_call;
    logic                      at_predicted;
    logic                      covers_predicted;
    pc_t                       fall_through;
    logic [ACTUAL_COUNT_W-1:0] finding;

    assign register_call = take && keep[slot] && (kind[slot] == KIND_CALL)
                         && (uop[slot].op == OP_JALR);
    assign at_predicted = entry.taken && (uop[slot].offset == predicted.offset);
    assign covers_predicted = at_predicted
                            || (entry.taken && !uop[slot].compressed
                                && (uop[slot].offset + 1'b1 == predicted.offset));
    assign fall_through = vpc_full(
      vpc_add(pc[slot], uop[slot].compressed ? IMMEDIATE_W'(2) : IMMEDIATE_W'(4))
    );

    always_comb begin
      finding = '0;
      for (int older = 0; older < slot; older++) begin
        if (keep[older] && (kind[older] != KIND_NONE)) begin
          finding = finding + 1'b1;
        end
      end
    end

    call_is_jal_or_jalr :
    assert property (take && keep[slot] && (kind[slot] == KIND_CALL) |->
                     (uop[slot].op == OP_JAL) || (uop[slot].op == OP_JALR))
    else $error("call with an op other than JAL or JALR");

    register_call_cut_only_at_taken_slot :
    assert property (register_call && !covers_predicted |-> !cut[slot])
    else $error("register-target call not predicted and cut");

    register_call_redirect_not_taken :
    assert property (register_call && redirect.valid && (redirect.offset == uop[slot].offset) |->
                     !redirect.taken && (redirect_pc == fall_through))
    else $error("front-end redirect of a register-target call to a computed target");

    register_call_taken_as_predicted :
    assert property (register_call && incoming[slot].record.predicted_taken |->
                     at_predicted && (predicted.kind == KIND_CALL)
                     && (incoming[slot].record.predicted_target == predicted_target))
    else $error("register-target call predicted taken to a target the prediction did not give");

    register_call_falls_through :
    assert property (register_call && !incoming[slot].record.predicted_taken |->
                     incoming[slot].record.predicted_target == fall_through)
    else $error("register-target call sent not taken to a target other than its fall-through");

    register_call_finding_taken :
    assert property (register_call && (finding < ACTUAL_COUNT_W'(BRANCH_SLOTS)) |->
                     learn.findings.found[finding[ACTUAL_COUNT_W-2:0]].taken
                     == incoming[slot].record.predicted_taken)
    else $error("register-target call trained with a direction it was not sent with");
  end

endmodule : efe_uop_queue_checker
