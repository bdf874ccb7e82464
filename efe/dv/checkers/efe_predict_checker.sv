// ============================================================================
// efe_predict_checker.sv : prediction pipeline assertions
// ============================================================================

module efe_predict_checker
  import efe_config_pkg::*;
  import efe_pkg::*;
  import efe_predict_pkg::*;
(
  input logic              clk_i,
  input logic              rst_ni,
  input csr_config_t       csr_config_i,
  input restart_t          ftq_predict_restart_i,
  input block_prediction_t predict_ftq_block_o,
  input logic              ftq_predict_ready_i,
  input train_update_t     train_predict_update_i,
  input logic              train_predict_clearing_i,
  input predict_events_t   predict_csr_events_o,

  input logic [NEXT_BLOCK_ENTRIES-1:0]                       next_block_valid_q,
  input logic [NEXT_BLOCK_ENTRIES-1:0]                       next_block_confident_q,
  input logic [NEXT_BLOCK_ENTRIES-1:0][NEXT_BLOCK_TAG_W-1:0] next_block_tag_q,
  input vpc_t [NEXT_BLOCK_ENTRIES-1:0]                       next_block_target_q
);

  block_prediction_t block;
  logic              written;

  assign block   = predict_ftq_block_o;
  assign written = block.valid && ftq_predict_ready_i;

  // ==========================================================================
  // Path model
  // ==========================================================================
  // Every written block starts where the block written before it said the
  // path goes, or at the PC of a restart in between. The model is cleared at
  // a clock edge in reset, so a reset held from power-on clears it too.
  logic expected_valid_q;
  vpc_t expected_start_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      expected_valid_q <= 1'b0;
      expected_start_q <= '0;
    end else if (ftq_predict_restart_i.valid) begin
      expected_valid_q <= 1'b1;
      expected_start_q <= vpc_from_full(ftq_predict_restart_i.pc);
    end else if (written) begin
      expected_valid_q <= 1'b1;
      expected_start_q <= block.next;
    end
  end

  path_followed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (written && expected_valid_q) |-> (block.start == expected_start_q))
  else $error("block written at %h, path expected %h", block.start, expected_start_q);

  nothing_before_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) block.valid |-> expected_valid_q)
  else $error("block written before any restart");

  restart_wins :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ftq_predict_restart_i.valid |-> !block.valid)
  else $error("block written in a restart cycle");

  // ==========================================================================
  // Block shape
  // ==========================================================================
  known_outputs :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
    {block.valid, predict_csr_events_o}
  ))
  else $error("unknown block valid or event");

  next_is_target_or_window_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    block.valid |-> (block.next == (block.taken ? block.target : vpc_window_end(
    block.start
  ))))
  else $error("next PC is neither the taken target nor the window end");

  taken_slot_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (block.valid && block.taken) |->
      (block.slot[block.taken_slot].valid && block.slot[block.taken_slot].taken))
  else $error("taken block without a valid taken slot");

  nothing_past_taken_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (block.valid && block.slot[0].taken) |-> !block.slot[1].valid)
  else $error("slot predicted past the taken slot");

  slots_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (block.valid && block.slot[0].valid && block.slot[1].valid) |->
      (block.slot[0].offset < block.slot[1].offset))
  else $error("branch slots out of order");

  sequential_while_clearing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (block.valid && train_predict_clearing_i) |->
      (!block.slot[0].valid && !block.slot[1].valid && !block.taken))
  else $error("block predicted from the tables during the clear walk");

  underflow_on_return :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (block.valid && block.ras_underflow) |->
      (block.taken && (block.slot[block.taken_slot].kind == KIND_RETURN)
       && (block.state.ras_depth == '0)))
  else $error("underflow marked on a block that does not pop an empty stack");

  // ==========================================================================
  // Hold and override
  // ==========================================================================
  held_block_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (block.valid && !ftq_predict_ready_i) ##1 !ftq_predict_restart_i.valid |->
      (block.valid && (block.start == $past(
    block.start
  )) && (block.state == $past(
    block.state
  ))))
  else $error("held block changed");

  override_only_on_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    predict_csr_events_o.overridden |-> written)
  else $error("override without a written block");

  event_counts_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    predict_csr_events_o.block_predicted == written)
  else $error("block event differs from the FTQ write");

  // ==========================================================================
  // Disabled predictors
  // ==========================================================================
  no_underflow_without_stack :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (block.valid && !csr_config_i.return_stack) |-> !block.ras_underflow)
  else $error("underflow marked with the return stack disabled");

  no_next_block_write_when_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
    !csr_config_i.next_block
  ) && $stable(
    csr_config_i.next_block
  ) |-> !train_predict_update_i.next_block_write)
  else $error("disabled next-block predictor trained");

  // ==========================================================================
  // Next-block table model
  // ==========================================================================
  // Every training write is applied to a model of the table by the rules of
  // the next-block predictor. The table must hold the model's valid and
  // confident bits, and its tag and next PC in every valid entry.
  typedef struct packed {
    logic                        valid;
    logic                        confident;
    logic [NEXT_BLOCK_TAG_W-1:0] tag;
    vpc_t                        target;
  } table_entry_t;

  table_entry_t      [NEXT_BLOCK_ENTRIES-1:0] held;
  table_entry_t      [NEXT_BLOCK_ENTRIES-1:0] model_q;
  table_entry_t      [NEXT_BLOCK_ENTRIES-1:0] model_d;
  next_block_entry_t                          trained;
  int                                         differing_entry;
  table_entry_t                               differing_held;
  table_entry_t                               differing_model;

  assign trained = train_predict_update_i.next_block_entry;

  always_comb begin
    for (int entry = 0; entry < NEXT_BLOCK_ENTRIES; entry++) begin
      held[entry].valid     = next_block_valid_q[entry];
      held[entry].confident = next_block_confident_q[entry];
      held[entry].tag       = next_block_tag_q[entry];
      held[entry].target    = next_block_target_q[entry];
    end
  end

  always_comb begin
    int   entry;
    logic holds_tag;

    // Allocation moves onto the lowest entry already holding the tag
    entry = int'(train_predict_update_i.next_block_index);
    if (train_predict_update_i.next_block_allocate) begin
      for (int candidate = NEXT_BLOCK_ENTRIES - 1; candidate >= 0; candidate--) begin
        if (model_q[candidate].valid && (model_q[candidate].tag == trained.tag)) begin
          entry = candidate;
        end
      end
    end
    holds_tag = model_q[entry].valid && (model_q[entry].tag == trained.tag);

    model_d   = model_q;
    if (train_predict_update_i.next_block_write && train_predict_update_i.next_block_allocate
        && !holds_tag) begin
      model_d[entry].valid     = 1'b1;
      model_d[entry].confident = 1'b0;
      model_d[entry].tag       = trained.tag;
      model_d[entry].target    = trained.target;
    end else if (train_predict_update_i.next_block_write && holds_tag) begin
      if (trained.valid && (trained.target == model_q[entry].target)) begin
        model_d[entry].confident = 1'b1;
      end else if (model_q[entry].confident) begin
        model_d[entry].confident = 1'b0;
      end else if (trained.valid) begin
        model_d[entry].target = trained.target;
      end else begin
        model_d[entry].valid = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) model_q <= '0;
    else model_q <= model_d;
  end

  // Lowest entry that differs from the model, or -1
  always_comb begin
    differing_entry = -1;
    differing_held  = '0;
    differing_model = '0;
    for (int entry = NEXT_BLOCK_ENTRIES - 1; entry >= 0; entry--) begin
      if ((held[entry].valid != model_q[entry].valid)
          || (held[entry].confident != model_q[entry].confident)
          || (model_q[entry].valid && ((held[entry].tag != model_q[entry].tag)
          || (held[entry].target != model_q[entry].target)))) begin
        differing_entry = entry;
        differing_held  = held[entry];
        differing_model = model_q[entry];
      end
    end
  end

  function automatic string describe(table_entry_t entry);
    return $sformatf(
      "valid %0b confident %0b tag %h next %h",
      entry.valid,
      entry.confident,
      entry.tag,
      entry.target.address
    );
  endfunction

  next_block_table_as_trained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) differing_entry < 0)
  else
    $error(
      "next-block entry %0d holds %s, trained to %s",
      $sampled(
        differing_entry
      ),
      describe(
        $sampled(differing_held)
      ),
      describe(
        $sampled(differing_model)
      )
    );

endmodule : efe_predict_checker
