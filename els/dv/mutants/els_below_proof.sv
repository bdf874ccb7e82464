// ============================================================================
// els_below_proof.sv : proof harness of the queue-order mask function
// ============================================================================

module els_below_proof
  import els_config_pkg::*;
  import els_pkg::*;
  import els_load_queue_pkg::*;
(
  input  lq_mask_t                    bits,
  input  logic     [LOAD_INDEX_W-1:0] head_index,
  output lq_mask_t                    below,
  output lq_mask_t                    older
);

  assign below = lq_any_below(bits);
  assign older = lq_any_older(bits, head_index);

endmodule : els_below_proof
