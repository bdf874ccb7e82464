// ============================================================================
// els_load_pipe_checker.sv : load pipe assertions
// ============================================================================

module els_load_pipe_checker
  import els_config_pkg::*;
  import els_pkg::*;
#(
  parameter int unsigned PIPE = 0
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  input load_issue_t           core_load_issue,
  input load_slot_t            load_queue_load_pipe_slot_l1,
  input load_request_t         load_pipe_memory_request_q,
  input wake_t                 memory_wake,
  input sq_search_t            load_pipe_store_queue_search_l2,
  input lq_write_t             load_pipe_load_queue_write_l3,
  input writeback_t            load_pipe_writeback_q,
  input kill_t                 core_kill,
  input load_pipe_statistics_t load_pipe_csr_statistics_q,
  input sq_search_result_t     search_l3_q,
  input sq_entry_read_t        store_queue_load_pipe_entry_l3,
  input load_response_t        response_l3_q,
  input byte_mask_t            mask_l3,
  input logic                  sequencer_l3,
  input exception_e            exception_l3,
  input logic                  forward_l3,
  input logic                  cache_data_l3,
  input config_t               csr_config_q
);

  // ==========================================================================
  // Shadow of the pipe
  // ==========================================================================
  // Valid and irrevocable bits follow each stage, ignoring kills, so a
  // stage that the shadow marks empty must be empty in the design too.
  logic  [2:0] issued_q;
  logic  [2:0] irrevocable_q;
  logic        issued_l1;
  wake_t       wake_previous_q;
  logic        irrevocable_l1;

  assign issued_l1 = core_load_issue.valid | load_queue_load_pipe_slot_l1.valid;
  assign irrevocable_l1 = load_queue_load_pipe_slot_l1.valid
                        & load_queue_load_pipe_slot_l1.irrevocable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q        <= '0;
      irrevocable_q   <= '0;
      wake_previous_q <= '0;
    end else begin
      wake_previous_q <= memory_wake;
      issued_q        <= {issued_q[1:0], issued_l1};
      irrevocable_q   <= {irrevocable_q[1:0], irrevocable_l1};
    end
  end

  // ==========================================================================
  // Slot and issue
  // ==========================================================================
  a_slot_last_pipe_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(PIPE != LOAD_PIPES - 1) || (!load_queue_load_pipe_slot_l1.valid));

`ifndef FORMAL
  a_inputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
    {core_load_issue.valid, load_queue_load_pipe_slot_l1.valid, core_kill.valid, core_kill.flush}
  ));
`endif

  a_sequencer_sends_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(load_queue_load_pipe_slot_l1.valid && load_queue_load_pipe_slot_l1.sequencer) || (!load_pipe_memory_request_q.valid));

  // ==========================================================================
  // Stage timing
  // ==========================================================================
  a_request_after_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(load_pipe_memory_request_q.valid) || (issued_q[0]));

  a_search_in_l2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(load_pipe_store_queue_search_l2.valid) || (issued_q[0]));

  a_write_in_l3 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(load_pipe_load_queue_write_l3.valid) || (issued_q[1]));

  a_writeback_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(load_pipe_writeback_q.valid) || ($past(
    load_pipe_load_queue_write_l3.valid && load_pipe_load_queue_write_l3.performed
  )));

  a_writeback_three_after_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(load_pipe_writeback_q.valid) || (issued_q[2]));

`ifndef FORMAL
  a_writeback_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(load_pipe_writeback_q.valid) || (!$isunknown(
    {load_pipe_writeback_q.rob, load_pipe_writeback_q.exception, load_pipe_writeback_q.data}
  )));
`endif

  // ==========================================================================
  // Kill
  // ==========================================================================
  a_flush_stops_writeback :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(core_kill.flush && !irrevocable_q[1]) || (!load_pipe_writeback_q.valid));

  a_flush_stops_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(core_kill.flush) || (!load_pipe_memory_request_q.valid));

  a_flush_stops_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(core_kill.flush && !irrevocable_q[1]) || (!load_pipe_load_queue_write_l3.valid));

  // ==========================================================================
  // Entry write
  // ==========================================================================
  a_performed_or_parked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(load_pipe_load_queue_write_l3.valid) || (load_pipe_load_queue_write_l3.performed != (load_pipe_load_queue_write_l3.park != PARK_NONE)));

  a_forward_performs :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(load_pipe_load_queue_write_l3.valid && load_pipe_load_queue_write_l3.forwarded) || (load_pipe_load_queue_write_l3.performed && load_pipe_load_queue_write_l3.address_valid));

  a_woken_needs_event_park :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(load_pipe_load_queue_write_l3.valid && load_pipe_load_queue_write_l3.woken) || (load_pipe_load_queue_write_l3.park inside {PARK_FILL, PARK_REFILL, PARK_RETRY}));

  // A fill named by the response in its own L2 cycle or in L3 wakes the load
  a_fill_wake_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(load_pipe_load_queue_write_l3.valid && load_pipe_load_queue_write_l3.park == PARK_FILL &&
    (memory_wake.fill[load_pipe_load_queue_write_l3.handle] ||
     wake_previous_q.fill[load_pipe_load_queue_write_l3.handle])) || (load_pipe_load_queue_write_l3.woken));

  a_refill_wake_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(load_pipe_load_queue_write_l3.valid && load_pipe_load_queue_write_l3.park == PARK_REFILL &&
    (memory_wake.refill || wake_previous_q.refill)) || (load_pipe_load_queue_write_l3.woken));

  // ==========================================================================
  // Forward source
  // ==========================================================================
  // The store queue checker proves the L2 pick to be the youngest older
  // store on the word. In L3 a load forwards from that pick only when the
  // full address matches, the store covers every byte and has its data,
  // and it takes cache data only when there was no pick. Any other load
  // with a pick parks.
  logic pick_usable_l3;

  assign pick_usable_l3 =
    search_l3_q.match && !search_l3_q.atomic && csr_config_q.forward_enable &&
    store_queue_load_pipe_entry_l3.data_valid &&
    store_queue_load_pipe_entry_l3.word == response_l3_q.address[PADDR_W-1:3] &&
    (store_queue_load_pipe_entry_l3.mask & mask_l3) == mask_l3;

  a_forward_from_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(load_pipe_load_queue_write_l3.valid && forward_l3) ||
    (pick_usable_l3 && load_pipe_load_queue_write_l3.forwarded &&
     load_pipe_load_queue_write_l3.store == search_l3_q.store));

  a_cache_without_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(load_pipe_load_queue_write_l3.valid && cache_data_l3) || !search_l3_q.match);

  a_pick_forwards_or_parks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(load_pipe_load_queue_write_l3.valid && search_l3_q.match && !sequencer_l3 &&
      exception_l3 == EXCEPTION_NONE) ||
    forward_l3 || load_pipe_load_queue_write_l3.park != PARK_NONE);

  // ==========================================================================
  // Statistics
  // ==========================================================================
  a_load_count_matches_writeback :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_pipe_csr_statistics_q.load == load_pipe_writeback_q.valid);

  a_one_park_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
    {load_pipe_csr_statistics_q.miss_park, load_pipe_csr_statistics_q.tlb_park,
                load_pipe_csr_statistics_q.partial_park, load_pipe_csr_statistics_q.wait_park}
  ) <= 1);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_forward :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    load_pipe_load_queue_write_l3.valid && load_pipe_load_queue_write_l3.forwarded);

  c_park_on_data :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    load_pipe_load_queue_write_l3.valid && load_pipe_load_queue_write_l3.park == PARK_STORE_DATA);

  c_fill_in_l2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    load_pipe_load_queue_write_l3.valid && load_pipe_load_queue_write_l3.park == PARK_FILL &&
    load_pipe_load_queue_write_l3.woken);

  c_back_to_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    load_pipe_writeback_q.valid && $past(load_pipe_writeback_q.valid));

endmodule : els_load_pipe_checker

bind els_load_pipe els_load_pipe_checker #(
  .PIPE(PIPE)
) u_checker (
  .clk_i                          (clk_i),
  .rst_ni                         (rst_ni),
  .core_load_issue                (core_load_issue),
  .load_queue_load_pipe_slot_l1   (slot_l1),
  .load_pipe_memory_request_q     (load_pipe_memory_request_q),
  .memory_wake                    (memory_wake),
  .load_pipe_store_queue_search_l2(load_pipe_store_queue_search_l2),
  .load_pipe_load_queue_write_l3  (load_pipe_load_queue_write_l3),
  .load_pipe_writeback_q          (load_pipe_writeback_q),
  .core_kill                      (core_kill),
  .load_pipe_csr_statistics_q     (load_pipe_csr_statistics_q),
  .search_l3_q                    (search_l3_q),
  .store_queue_load_pipe_entry_l3 (store_queue_load_pipe_entry_l3),
  .response_l3_q                  (response_l3_q),
  .mask_l3                        (stage_l3_q.mask),
  .sequencer_l3                   (stage_l3_q.sequencer),
  .exception_l3                   (exception_l3),
  .forward_l3                     (forward_l3),
  .cache_data_l3                  (cache_data_l3),
  .csr_config_q                   (csr_config_q)
);
