// ============================================================================
// efe_ftq_checker.sv : FTQ pointer, restart and handout assertions
// ============================================================================

module efe_ftq_checker
  import efe_config_pkg::*;
  import efe_pkg::*;
  import efe_predict_pkg::*;
  import efe_ftq_pkg::*;
(
  input logic               clk_i,
  input logic               rst_ni,
  input block_prediction_t  predict_ftq_block_i,
  input logic               ftq_predict_ready_o,
  input restart_t           ftq_predict_restart_o,
  input redirect_t          core_ftq_redirect_i,
  input flush_t             core_ftq_flush_i,
  input commit_t            core_ftq_commit_i,
  input frontend_redirect_t queue_ftq_redirect_i,
  input kill_t              ftq_kill_o,
  input delivery_block_t    ftq_cache_block_o,
  input logic               cache_ftq_take_i,
  input block_handout_t     ftq_fetch_block_o,
  input train_entry_t       ftq_train_entry_o,
  input logic               train_ftq_ready_i,
  input ftq_pointer_t       tail_q,
  input ftq_pointer_t       deliver_q,
  input ftq_pointer_t       free_q,
  input ftq_pointer_t       train_q,
  input logic               write_block,
  input logic               full,
  input logic               core_valid,
  input offset_t            redirect_offset,
  input ftq_learn_t         cut_base
);

  default clocking checker_clock @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic [FTQ_INDEX_W:0] live;
  logic [FTQ_INDEX_W:0] freed;
  logic [FTQ_INDEX_W:0] delivered;

  assign live      = ftq_distance(train_q, tail_q);
  assign freed     = ftq_distance(train_q, free_q);
  assign delivered = ftq_distance(train_q, deliver_q);

  // ==========================================================================
  // Pointers
  // ==========================================================================
  occupancy_bounded :
  assert property (live <= (FTQ_INDEX_W + 1)'(FTQ_ENTRIES))
  else $error("FTQ holds more than its entries");

  pointers_ordered :
  assert property ((delivered <= live) && (freed <= live))
  else $error("delivery or free pointer past the tail");

  full_matches_count :
  assert property (full == (live == (FTQ_INDEX_W + 1)'(FTQ_ENTRIES)))
  else $error("full flag disagrees with the occupancy");

  no_overwrite :
  assert property (write_block |-> !full && predict_ftq_block_i.valid)
  else $error("write into a full FTQ");

  ready_when_not_full :
  assert property (ftq_predict_ready_o == !full)
  else $error("prediction held without a full FTQ");

  tail_steps_by_one :
  assert property (!ftq_kill_o.valid |=> (ftq_distance($past(tail_q), tail_q) <= 1))
  else $error("tail moved by more than one block without a restart");

  train_in_order :
  assert property (ftq_train_entry_o.valid && train_ftq_ready_i && !ftq_kill_o.valid |=>
                   train_q == ftq_next(
    $past(train_q)
  ))
  else $error("training skipped an entry");

  train_only_freed :
  assert property (ftq_train_entry_o.valid |-> (freed != '0))
  else $error("entry trained before commit freed it");

  // ==========================================================================
  // Restart priority
  // ==========================================================================
  flush_wins :
  assert property (core_ftq_flush_i.valid |-> ftq_kill_o.valid && ftq_kill_o.source == KILL_FLUSH)
  else $error("flush lost to another restart");

  core_beats_frontend :
  assert property (core_ftq_redirect_i.valid && !core_ftq_flush_i.valid |->
                   ftq_kill_o.valid && ftq_kill_o.source == KILL_CORE)
  else $error("core redirect lost to a front-end redirect");

  frontend_alone :
  assert property (queue_ftq_redirect_i.valid && !core_ftq_redirect_i.valid
                   && !core_ftq_flush_i.valid |->
                   ftq_kill_o.valid && ftq_kill_o.source == KILL_FRONTEND)
  else $error("front-end redirect dropped");

  restart_with_kill :
  assert property (ftq_predict_restart_o.valid == ftq_kill_o.valid)
  else $error("restart and kill disagree");

  // ==========================================================================
  // Port rules of the core
  // ==========================================================================
  redirect_names_live :
  assert property (core_ftq_redirect_i.valid && !core_ftq_flush_i.valid |-> ftq_distance(
    train_q, core_ftq_redirect_i.ftq_pointer
  ) < live)
  else $error("redirect names an entry that is not live");

  commit_names_delivered :
  assert property (core_ftq_commit_i.valid |-> ftq_distance(
    train_q, core_ftq_commit_i.ftq_pointer
  ) < delivered)
  else $error("commit names an entry not yet delivered");

  // ==========================================================================
  // Learned transfers at a core redirect
  // ==========================================================================
  // A redirect names a delivered micro-op, and the check reported every
  // delivered transfer before or with it, so a named transfer is already
  // learned with the redirect's kind and length unless two come before it.
  logic named_learned;
  logic named_matches;
  int   learned_before;

  always_comb begin
    named_learned  = 1'b0;
    named_matches  = 1'b0;
    learned_before = 0;
    for (int index = 0; index < BRANCH_SLOTS; index++) begin
      if (ACTUAL_COUNT_W'(index) < cut_base.actual_count) begin
        if (cut_base.actual[index].offset < redirect_offset) begin
          learned_before++;
        end
        if (cut_base.actual[index].offset == redirect_offset) begin
          named_learned = 1'b1;
          named_matches = (cut_base.actual[index].kind == core_ftq_redirect_i.kind)
                        && (cut_base.actual[index].compressed == core_ftq_redirect_i.compressed);
        end
      end
    end
  end

  named_transfer_learned :
  assert property (core_valid && !core_ftq_redirect_i.inclusive
                   && (core_ftq_redirect_i.kind != KIND_NONE) |->
                   named_learned || (learned_before == BRANCH_SLOTS))
  else $error("redirect names a transfer that the check never reported");

  named_transfer_agrees :
  assert property (core_valid && !core_ftq_redirect_i.inclusive
                   && (core_ftq_redirect_i.kind != KIND_NONE) && named_learned |-> named_matches)
  else $error("learned transfer differs from the redirect in kind or length");

  // ==========================================================================
  // Handouts
  // ==========================================================================
  take_offered :
  assert property (cache_ftq_take_i |-> ftq_cache_block_o.valid)
  else $error("lookup took a block that was not offered");

  no_handout_in_kill :
  assert property (ftq_kill_o.valid |-> !ftq_fetch_block_o.valid && !ftq_cache_block_o.valid)
  else $error("block handed out in a kill cycle");

  fetch_handout_live :
  assert property (ftq_fetch_block_o.valid |-> (ftq_distance(
    train_q, ftq_fetch_block_o.pointer
  ) < live) || (ftq_fetch_block_o.pointer == tail_q))
  else $error("fetch handed a block that is not in the FTQ");

endmodule : efe_ftq_checker
