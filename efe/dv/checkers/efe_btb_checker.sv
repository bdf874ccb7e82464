// ============================================================================
// efe_btb_checker.sv : block target buffer assertions
// ============================================================================

module efe_btb_checker
  import efe_config_pkg::*;
  import efe_pkg::*;
  import efe_predict_pkg::*;
(
  input logic                          clk_i,
  input logic                          rst_ni,
  input logic                          advance_i,
  input vpc_t                          lookup_pc_p0_i,
  input logic                          btb_hit_p2_o,
  input logic       [   BTB_WAY_W-1:0] btb_way_p2_o,
  input logic       [   BTB_SET_W-1:0] btb_set_p2_o,
  input btb_slot_t  [BRANCH_SLOTS-1:0] btb_slot_p2_o,
  input logic                          write_i,
  input logic       [    BTB_WAYS-1:0] write_way_mask_i,
  input logic       [   BTB_SET_W-1:0] write_set_i,
  input logic                          write_allocate_i,
  input btb_entry_t                    write_entry_i
);

  known_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({write_i, advance_i}))
  else $error("unknown write enable or advance");

  known_write_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |-> !$isunknown(
    {write_set_i, write_way_mask_i}
  ))
  else $error("unknown write address");

  one_way_per_training_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (write_i && (write_way_mask_i != '1)) |-> $onehot(
    write_way_mask_i
  ))
  else $error("training write to several ways");

  allocate_one_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (write_i && write_allocate_i) |-> $onehot(
    write_way_mask_i
  ))
  else $error("allocation without a single way");

  written_slots_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (write_i && write_entry_i.slot[0].valid && write_entry_i.slot[1].valid) |->
      (write_entry_i.slot[0].offset < write_entry_i.slot[1].offset))
  else $error("entry written with slots out of order");

  no_gap_in_written_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (write_i && write_entry_i.slot[1].valid) |-> write_entry_i.slot[0].valid)
  else $error("entry written with slot 1 but no slot 0");

  valid_entry_has_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (write_i && write_entry_i.valid) |-> write_entry_i.slot[0].valid)
  else $error("valid entry written without a slot");

endmodule : efe_btb_checker
