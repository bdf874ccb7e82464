// ============================================================================
// efe_direction_checker.sv : direction predictor assertions
// ============================================================================

module efe_direction_checker
  import efe_config_pkg::*;
  import efe_pkg::*;
  import efe_predict_pkg::*;
(
  input logic                                  clk_i,
  input logic                                  rst_ni,
  input logic                                  tagged_enable_i,
  input logic                                  advance_i,
  input vpc_t                                  lookup_pc_p0_i,
  input direction_history_t                    lookup_history_p0_i,
  input direction_slot_t    [BRANCH_SLOTS-1:0] direction_slot_p2_o,
  input direction_meta_t                       direction_meta_p2_o,
  input direction_update_t                     update_i
);

  direction_meta_t meta;
  logic            result_held_q;

  assign meta = direction_meta_p2_o;

  // The P2 outputs hold a result only after the first advance. The flag is
  // cleared at a clock edge in reset, so a reset held from power-on without
  // a falling edge clears it too.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      result_held_q <= 1'b0;
    end else if (advance_i) begin
      result_held_q <= 1'b1;
    end
  end

  known_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
    {update_i.valid, update_i.clear, advance_i}
  ))
  else $error("unknown update or advance");

  clear_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(update_i.valid && update_i.clear))
  else $error("training during the clear walk");

  known_update_meta :
  assert property (@(posedge clk_i) disable iff (!rst_ni) update_i.valid |-> !$isunknown(
    {update_i.meta, update_i.outcome_valid}
  ))
  else $error("training with unknown metadata");

  provider_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_held_q |-> (meta.provider <= TABLE_ID_W'(TAGGED_TABLES)))
  else $error("provider past the last table");

  // Each slot's direction and confidence follow its provider's counter
  for (genvar slot = 0; slot < BRANCH_SLOTS; slot++) begin : g_slot
    logic provider_taken;
    logic provider_weak;

    assign provider_taken = (meta.provider == '0) ? meta.bimodal_counter[slot][1]
                                                  : meta.provider_counter[slot][2];
    assign provider_weak  = (meta.provider == '0)
                          ? (meta.bimodal_counter[slot] inside {2'd1, 2'd2})
                          : (meta.provider_counter[slot] inside {3'd3, 3'd4});

    direction_from_provider :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_held_q |-> (direction_slot_p2_o[slot].taken == provider_taken))
    else $error("slot direction differs from its provider counter");

    confidence_from_provider :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_held_q |-> (direction_slot_p2_o[slot].low_confidence == provider_weak))
    else $error("slot confidence differs from its provider counter");
  end

  bimodal_provider_without_tagged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (advance_i && !tagged_enable_i) |=> (meta.provider == '0))
  else $error("tagged provider with tagged tables disabled");

endmodule : efe_direction_checker
