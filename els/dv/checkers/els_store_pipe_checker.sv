// ============================================================================
// els_store_pipe_checker.sv : store-address pipe assertions
// ============================================================================

module els_store_pipe_checker
  import els_config_pkg::*;
  import els_pkg::*;
#(
  parameter int unsigned PIPE = 0
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  input store_slot_t           store_queue_store_pipe_slot_s1,
  input translation_request_t  store_pipe_memory_request_q,
  input translation_response_t memory_store_pipe_response_s2,
  input sq_write_t             store_pipe_store_queue_write_s3,
  input violation_search_t     store_pipe_load_queue_search_s3,
  input address_completion_t   store_pipe_completion_q,
  input kill_t                 core_kill,
  input logic                  store_pipe_csr_tlb_park_q,
  input logic                  live_s1,
  input logic                  misaligned_s1,
  input logic                  valid_s2_q,
  input logic                  live_s3,
  input logic                  park_s3,
  input logic                  valid_s4_q,
  input logic                  live_s4,
  input rob_t                  rob_s4_q
);

`ifndef FORMAL
  // ==========================================================================
  // Stage valids
  // ==========================================================================
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
    {
      store_pipe_memory_request_q.valid,
      store_pipe_store_queue_write_s3.valid,
      store_pipe_load_queue_search_s3.valid,
      store_pipe_completion_q.valid,
      store_pipe_csr_tlb_park_q
    }
  ));
`endif

  a_slot_last_pipe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !((PIPE != STORE_PIPES - 1)) || (!store_queue_store_pipe_slot_s1.valid));

  // ==========================================================================
  // Translation
  // ==========================================================================
  a_request_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(live_s1 && misaligned_s1) || (!store_pipe_memory_request_q.valid));

  a_request_from_s1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(store_pipe_memory_request_q.valid) || (valid_s2_q));

  a_request_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(store_pipe_memory_request_q.valid) || (memory_store_pipe_response_s2.valid));

  a_response_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(memory_store_pipe_response_s2.valid) || (store_pipe_memory_request_q.valid));

  // ==========================================================================
  // S3
  // ==========================================================================
  a_write_or_park :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(store_pipe_store_queue_write_s3.valid) || (store_pipe_store_queue_write_s3.parked != store_pipe_store_queue_write_s3.address_valid));

  a_park_no_exception :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(store_pipe_store_queue_write_s3.valid && store_pipe_store_queue_write_s3.parked) || (store_pipe_store_queue_write_s3.exception == EXCEPTION_NONE));

  a_search_with_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(store_pipe_load_queue_search_s3.valid) || (store_pipe_store_queue_write_s3.valid && store_pipe_store_queue_write_s3.address_valid &&
      store_pipe_store_queue_write_s3.exception == EXCEPTION_NONE &&
      store_pipe_load_queue_search_s3.store == store_pipe_store_queue_write_s3.index));

  a_search_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(store_pipe_load_queue_search_s3.valid) || (store_pipe_load_queue_search_s3.mask != '0));

  a_woken_parked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(store_pipe_store_queue_write_s3.woken) || (store_pipe_store_queue_write_s3.parked));

  a_park_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(live_s3 && park_s3) || (store_pipe_csr_tlb_park_q));

  // ==========================================================================
  // Address completion
  // ==========================================================================
  // Every S3 that is not parked completes two cycles later unless a kill
  // reaches it in S4, and nothing else completes
  a_s3_to_s4 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(live_s3 && !park_s3) || (valid_s4_q));

  a_s4_from_s3 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(valid_s4_q) || ($past(
    live_s3 && !park_s3
  )));

  a_s4_completes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(live_s4) || (store_pipe_completion_q.valid && store_pipe_completion_q.rob == $past(
    rob_s4_q
  )));

  a_completion_from_s4 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(store_pipe_completion_q.valid) || ($past(
    live_s4
  )));

  a_killed_s4 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(valid_s4_q && rob_killed(
    rob_s4_q, core_kill
  )) || (!store_pipe_completion_q.valid));

  a_parked_no_completion :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(live_s3 && park_s3) || (!valid_s4_q));

endmodule : els_store_pipe_checker

bind els_store_pipe els_store_pipe_checker #(.PIPE(PIPE)) u_checker (.*);
