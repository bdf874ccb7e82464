// ============================================================================
// els_dispatch.sv : queue allocation, credits and tail roll-back
// ============================================================================

module els_dispatch
  import els_config_pkg::*;
  import els_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Dispatch group
  input  dispatch_group_t             core_dispatch_group,
  output allocation_t     [WIDTH-1:0] dispatch_allocation_a,

  // Credits and tails
  output dispatch_status_t dispatch_status_q,

  // Queue heads and tail restore
  input lq_t         load_queue_head_q,
  input sq_t         store_queue_head_q,
  input lq_restore_t load_queue_restore_q,
  input sq_restore_t store_queue_restore_q,

  // Kill and flush
  input kill_t core_kill
);

  // body

endmodule : els_dispatch
