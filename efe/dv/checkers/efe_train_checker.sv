// ============================================================================
// efe_train_checker.sv : training and clear walk assertions
// ============================================================================

module efe_train_checker
  import efe_config_pkg::*;
  import efe_pkg::*;
  import efe_predict_pkg::*;
(
  input logic          clk_i,
  input logic          rst_ni,
  input csr_config_t   csr_config_i,
  input train_entry_t  ftq_train_entry_i,
  input logic          train_ftq_ready_o,
  input train_update_t train_predict_update_o,
  input logic          train_predict_clearing_o
);

  train_update_t update;

  assign update = train_predict_update_o;

  known_outputs :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
    {
      train_ftq_ready_o,
      train_predict_clearing_o,
      update.btb_write,
      update.next_block_write,
      update.indirect_write,
      update.direction.valid,
      update.direction.clear
    }
  ))
  else $error("unknown training control");

  known_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(ftq_train_entry_i.valid))
  else $error("unknown training entry valid");

  clear_walk_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !train_predict_clearing_o |=> !train_predict_clearing_o)
  else $error("clear walk started again");

  // Cycles since the end of reset, saturating past the walk. The count is
  // cleared at a clock edge in reset, so a reset held from power-on without
  // a falling edge clears it too.
  logic [CLEAR_ROW_W:0] cycles_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cycles_q <= '0;
    end else if (cycles_q <= (CLEAR_ROW_W + 1)'(CLEAR_ROWS)) begin
      cycles_q <= cycles_q + 1'b1;
    end
  end

  clear_walk_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cycles_q < (CLEAR_ROW_W + 1)'(CLEAR_ROWS)) |-> train_predict_clearing_o)
  else $error("clear walk shorter than the largest table");

  only_clear_rows_while_clearing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    update.direction.clear |->
      (!update.direction.valid && !update.next_block_write && !update.btb_allocate))
  else $error("training write during the clear walk");

  trained_only_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (update.direction.valid || update.next_block_write) |->
      $past(
    ftq_train_entry_i.valid && !train_predict_clearing_o
  ))
  else $error("training write without a committed entry, or during the clear walk");

  one_way_per_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (update.btb_write && !update.direction.clear) |-> $onehot(
    update.btb_way_mask
  ))
  else $error("buffer training write to several ways");

  disabled_indirect_untrained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (update.indirect_write && !update.direction.clear) |-> $past(
    csr_config_i.indirect
  ))
  else $error("disabled indirect table trained");

  disabled_next_block_untrained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) update.next_block_write |-> $past(
    csr_config_i.next_block
  ))
  else $error("disabled next-block predictor trained");

  truncated_block_writes_counters_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ftq_train_entry_i.valid && !train_predict_clearing_o && ftq_train_entry_i.truncated) |=>
      (!update.btb_write && !update.indirect_write
       && !update.next_block_write))
  else $error("truncated block wrote a target table");

endmodule : efe_train_checker
