// ============================================================================
// efe_top_checker.sv : port rules and reset behaviour of the front end
// ============================================================================

module efe_top_checker
  import efe_config_pkg::*;
  import efe_pkg::*;
  import efe_ftq_pkg::*;
(
  input logic           clk_i,
  input logic           rst_ni,
  input logic           rst_sync_n,
  input uop_group_t     efe_rename_group_o,
  input logic           rename_efe_ready_i,
  input redirect_t      core_efe_redirect_i,
  input flush_t         core_efe_flush_i,
  input commit_t        core_efe_commit_i,
  input fetch_request_t efe_memory_request_o,
  input fetch_cancel_t  efe_memory_cancel_o,
  input prefetch_t      efe_memory_prefetch_o,
  input logic           efe_csr_ready_o,
  input kill_t          ftq_kill
);

  default clocking checker_clock @(posedge clk_i);
  endclocking

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Flops take an asynchronous reset that was already low at time zero only
  // at the first clock edge, so the check starts one edge later
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  quiet_in_reset :
  assert property (started_q && !rst_sync_n |-> !efe_rename_group_o[0].valid && !efe_memory_request_o.valid
                                   && !efe_memory_cancel_o.valid && !efe_memory_prefetch_o.valid
                                   && !efe_csr_ready_o)
  else $error("output active while the block is in reset");

  // ==========================================================================
  // Outputs known after reset
  // ==========================================================================
  for (genvar slot = 0; slot < WIDTH; slot++) begin : g_slot
    slot_valid_known :
    assert property (disable iff (!rst_sync_n) !$isunknown(efe_rename_group_o[slot].valid))
    else $error("output slot valid unknown");
  end

  control_known :
  assert property (disable iff (!rst_sync_n) !$isunknown(
    {
      efe_memory_request_o.valid,
      efe_memory_cancel_o.valid,
      efe_memory_prefetch_o.valid,
      efe_csr_ready_o
    }
  ))
  else $error("control output unknown");

  // ==========================================================================
  // Port rules
  // ==========================================================================
  // A redirect names a delivered micro-op, so it never names one still held
  // in the output group
  redirect_not_held :
  assert property (disable iff (!rst_sync_n)
                   core_efe_redirect_i.valid && !core_efe_flush_i.valid
                   && efe_rename_group_o[0].valid && !rename_efe_ready_i |->
                   ftq_distance(
    core_efe_redirect_i.ftq_pointer, efe_rename_group_o[0].ftq_pointer
  ) < (FTQ_INDEX_W + 1)'(FTQ_ENTRIES))
  else $error("redirect names a micro-op younger than the held group");

  group_after_kill :
  assert property (disable iff (!rst_sync_n)
                   ftq_kill.valid && (ftq_kill.source == KILL_FLUSH) |=> !efe_rename_group_o[0].valid)
  else $error("micro-op presented in the cycle after a flush");

endmodule : efe_top_checker
