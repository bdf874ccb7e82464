// ============================================================================
// ebr_early_recovery_checker.sv : early-recovery control assertions
// ============================================================================

module ebr_early_recovery_checker
  import ebr_config_pkg::*;
  import ebr_pkg::*;
(
  input logic              clk_i,
  input logic              rst_ni,
  input logic              rob_flush,
  input collector_config_t csr_early_config_q,
  input accepted_event_t   collector_early_event_e1,
  input early_candidate_t  early_resolve_candidate_q,
  input logic              early_csr_no_record_q,

  // Internal state
  input logic                                     lookup_e1,
  input logic                                     write_e1,
  input logic                                     target_write_e1,
  input logic            [EVENT_RECORDS-1:0]      write_onehot,
  input logic                                     lookup_valid_e2_q,
  input distance_entry_t                          entry_e2,
  input logic                                     lookup_enable_e2,
  input logic                                     allocate_e2,
  input logic            [EVENT_RECORDS-1:0]      allocate_onehot_e2,
  input logic            [EVENT_RECORDS-1:0][1:0] record_state_q,
  input logic            [EVENT_RECORDS-1:0][1:0] record_state_d
);

  // ==========================================================================
  // Record states
  // ==========================================================================
  // Same encoding as the unit's own state type
  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] WAITING = 2'd1;
  localparam logic [1:0] MARKED = 2'd2;
  localparam logic [1:0] WRITE = 2'd3;

  localparam int unsigned PREDICT_CONFIDENCE = 2;
  localparam int unsigned WRITE_BOUND = EVENT_RECORDS;

  logic [EVENT_RECORDS-1:0] free;
  logic [EVENT_RECORDS-1:0] write_waiting;
  logic                     untrained_free;
  logic                     predicted_e2;
  logic                     lookup_lost_e1;

  always_comb begin
    untrained_free = 1'b0;
    for (int record = 0; record < EVENT_RECORDS; record++) begin
      free[record]          = record_state_q[record] == FREE;
      write_waiting[record] = record_state_q[record] == WRITE;
      if (((record_state_q[record] == WAITING) || (record_state_q[record] == MARKED))
          && (record_state_d[record] == FREE)) begin
        untrained_free = 1'b1;
      end
    end
  end

  assign predicted_e2 = lookup_valid_e2_q && entry_e2.valid && lookup_enable_e2
                     && (entry_e2.confidence >= CONFIDENCE_W'(PREDICT_CONFIDENCE));

  assign lookup_lost_e1 = collector_early_event_e1.valid && !lookup_e1 && !rob_flush;

  // ==========================================================================
  // Candidate
  // ==========================================================================
  // The enable is sampled with the event in E1, two cycles before the
  // candidate register shows it.
  a_candidate_predicted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) early_resolve_candidate_q.valid |-> $past(
    predicted_e2
  ))
  else
    $error("candidate for tag %0h without a prediction", $sampled(early_resolve_candidate_q.tag));

  a_candidate_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) early_resolve_candidate_q.valid |-> $past(
    csr_early_config_q.early_enable, 2
  ))
  else $error("candidate while early recovery is disabled");

  a_candidate_record_waiting :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    early_resolve_candidate_q.valid && early_resolve_candidate_q.record_valid
    |-> record_state_q[early_resolve_candidate_q.record] == WAITING
  )
  else
    $error(
      "candidate names record %0d, which is not waiting", $sampled(early_resolve_candidate_q.record)
    );

  a_candidate_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
    early_resolve_candidate_q.valid
  ) && !$isunknown(
    early_csr_no_record_q
  ));

  // ==========================================================================
  // Records
  // ==========================================================================
  a_allocate_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) allocate_e2 |-> $onehot(
    allocate_onehot_e2
  ));

  a_allocate_free_only :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    allocate_e2 |-> (allocate_onehot_e2 & ~free) == '0
  )
  else $error("record allocated twice");

  for (genvar record = 0; record < EVENT_RECORDS; record++) begin : g_record
    a_leave_free_by_allocation :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      (record_state_q[record] == FREE) && (record_state_d[record] != FREE)
      |-> allocate_e2 && allocate_onehot_e2[record]
    );

    a_write_frees :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      write_e1 && write_onehot[record] |=> record_state_q[record] == FREE
    );
  end

  // ==========================================================================
  // Table port
  // ==========================================================================
  a_one_access_per_port :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !(lookup_e1 && write_e1) && !(lookup_e1 && target_write_e1)
  )
  else $error("table read and write in one cycle");

  a_write_from_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_e1 |-> $onehot(
    write_onehot
  ) && ((write_onehot & ~write_waiting) == '0));

  a_lookup_only_for_event :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    lookup_e1 |-> collector_early_event_e1.valid
  );

  a_lost_only_when_busy :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    lookup_lost_e1 |-> (free == '0) && (write_waiting != '0) && write_e1
  );

  // Every lookup takes one free record in the next cycle, so once a write
  // waits, at most EVENT_RECORDS - 1 lookups can pass it before every record
  // is busy and the write is forced. Records freed untrained refill the pool,
  // so the bound holds only while none is.
  a_write_progress :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (write_waiting != '0) |-> ##[0:WRITE_BOUND] (write_e1 || rob_flush || untrained_free)
  )
  else $error("a training write waited more than %0d cycles", WRITE_BOUND);

  // ==========================================================================
  // Flush and reset
  // ==========================================================================
  a_flush_clears :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    rob_flush |=> (free == '1) && !early_resolve_candidate_q.valid && !lookup_valid_e2_q
  )
  else $error("records or candidate survive a flush");

  a_flush_no_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rob_flush |-> !write_e1 && !lookup_e1);

  // The no-record pulse leaves the unit registered
  a_flush_no_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rob_flush |=> !early_csr_no_record_q);

  a_reset_clears :
  assert property (
    @(posedge clk_i)
    !rst_ni |=> (free == '1) && !early_resolve_candidate_q.valid && !lookup_valid_e2_q
  );

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_lookup_lost :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lookup_lost_e1);

  c_prediction_without_record :
  cover property (
    @(posedge clk_i) disable iff (!rst_ni)
    early_resolve_candidate_q.valid && !early_resolve_candidate_q.record_valid
  );

  c_untrained_free :
  cover property (@(posedge clk_i) disable iff (!rst_ni) untrained_free);

  // ==========================================================================
  // Proof lemmas
  // ==========================================================================
  // The formal harness clears the early enable and relies on this to cut the
  // candidate free. A lookup carries the enable of its E1 cycle, so the
  // candidate is idle two cycles after a cycle with the enable clear.
  a_candidate_idle_when_disabled :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !csr_early_config_q.early_enable |-> ##2 !early_resolve_candidate_q.valid
  );

endmodule : ebr_early_recovery_checker

bind ebr_early_recovery ebr_early_recovery_checker u_early_recovery_checker (
  .clk_i                    (clk_i),
  .rst_ni                   (rst_ni),
  .rob_flush                (rob_flush),
  .csr_early_config_q       (csr_early_config_q),
  .collector_early_event_e1 (collector_early_event_e1),
  .early_resolve_candidate_q(early_resolve_candidate_q),
  .early_csr_no_record_q    (early_csr_no_record_q),
  .lookup_e1                (lookup_e1),
  .write_e1                 (write_e1),
  .target_write_e1          (target_write_e1),
  .write_onehot             (write_onehot),
  .lookup_valid_e2_q        (lookup_valid_e2_q),
  .entry_e2                 (entry_e2),
  .lookup_enable_e2         (lookup_e2_q.enable),
  .allocate_e2              (allocate_e2),
  .allocate_onehot_e2       (allocate_onehot_e2),
  .record_state_q           (record_state_q),
  .record_state_d           (record_state_d)
);
