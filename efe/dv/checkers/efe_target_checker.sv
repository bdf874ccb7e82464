// ============================================================================
// efe_target_checker.sv : return stack and indirect table assertions
// ============================================================================

module efe_target_checker
  import efe_config_pkg::*;
  import efe_pkg::*;
  import efe_predict_pkg::*;
(
  input logic                                   clk_i,
  input logic                                   rst_ni,
  input vpc_t                                   ras_top_o,
  input logic            [   RAS_POINTER_W-1:0] ras_pointer_o,
  input logic            [     RAS_DEPTH_W-1:0] ras_depth_o,
  input logic                                   ras_push_i,
  input logic                                   ras_pop_i,
  input vpc_t                                   ras_push_address_i,
  input logic                                   ras_restore_i,
  input logic            [   RAS_POINTER_W-1:0] ras_restore_pointer_i,
  input vpc_t                                   ras_restore_top_i,
  input logic            [     RAS_DEPTH_W-1:0] ras_restore_depth_i,
  input logic                                   ras_restore_push_i,
  input logic                                   ras_restore_pop_i,
  input vpc_t                                   ras_restore_push_address_i,
  input logic                                   advance_i,
  input vpc_t                                   lookup_pc_p0_i,
  input logic            [  PATH_HISTORY_W-1:0] lookup_path_p0_i,
  input logic                                   indirect_valid_p2_o,
  input vpc_t                                   indirect_target_p2_o,
  input logic            [INDIRECT_INDEX_W-1:0] indirect_index_p2_o,
  input logic                                   indirect_write_i,
  input logic            [INDIRECT_INDEX_W-1:0] indirect_write_index_i,
  input indirect_entry_t                        indirect_write_entry_i
);

  known_controls :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
    {ras_push_i, ras_pop_i, ras_restore_i, indirect_write_i}
  ))
  else $error("unknown return stack or indirect control");

  push_or_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(ras_push_i && ras_pop_i) && !(ras_restore_push_i && ras_restore_pop_i))
  else $error("push and pop in one cycle");

  restore_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ras_restore_i |-> !(ras_push_i || ras_pop_i))
  else $error("block push or pop in a restore cycle");

  depth_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ras_depth_o <= RAS_DEPTH_W'(RAS_ENTRIES))
  else $error("return stack depth past its size");

  // Without a restore the depth moves by one step at most, and only on a push or pop
  depth_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !ras_restore_i && !ras_push_i && !ras_pop_i |=> $stable(
    ras_depth_o
  ) && $stable(
    ras_pointer_o
  ))
  else $error("return stack moved without a push or pop");

  push_saturates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ras_push_i && !ras_restore_i) |=>
      (ras_depth_o == (($past(
    ras_depth_o
  ) == RAS_DEPTH_W'(RAS_ENTRIES)) ? $past(
    ras_depth_o
  ) : $past(
    ras_depth_o
  ) + 1'b1)))
  else $error("push depth");

  pushed_on_top :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ras_push_i && !ras_restore_i) |=> (ras_top_o == $past(
    ras_push_address_i
  )))
  else $error("pushed address is not on top");

  restored_top :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ras_restore_i && !ras_restore_push_i && !ras_restore_pop_i) |=>
      ((ras_top_o == $past(
    ras_restore_top_i
  )) && (ras_depth_o == $past(
    ras_restore_depth_i
  ))))
  else $error("restore did not repair the top entry");

  known_indirect_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) indirect_write_i |-> !$isunknown(
    {indirect_write_index_i, indirect_write_entry_i.valid}
  ))
  else $error("unknown indirect write");

endmodule : efe_target_checker
