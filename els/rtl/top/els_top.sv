// ============================================================================
// els_top.sv : load-store unit, top level
// ============================================================================

module els_top
  import els_config_pkg::*;
  import els_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Dispatch
  input  dispatch_group_t  core_els_dispatch_i,
  output dispatch_status_t els_core_dispatch_status_o,

  // Load issue
  input  load_issue_t [LOAD_PIPES-1:0] core_els_load_issue_i,
  output logic        [LOAD_PIPES-1:0] els_core_load_issue_allowed_o,

  // Store-address issue
  input  store_issue_t [STORE_PIPES-1:0] core_els_store_issue_i,
  output logic         [STORE_PIPES-1:0] els_core_store_issue_allowed_o,

  // Store-data issue
  input store_data_issue_t [STORE_DATA_PORTS-1:0] core_els_store_data_i,

  // Writeback and completions
  output writeback_t          [      LOAD_PIPES-1:0] els_core_writeback_o,
  output address_completion_t [     STORE_PIPES-1:0] els_core_address_completion_o,
  output data_completion_t    [STORE_DATA_PORTS-1:0] els_core_data_completion_o,

  // Commit
  input  commit_t       core_els_commit_i,
  output commit_limit_t els_core_commit_limit_o,
  output logic          els_core_head_performing_o,

  // Kill, flush and replay
  input  kill_t   core_els_kill_i,
  output replay_t els_core_replay_o,

  // Loads to the memory side
  output load_request_t  [LOAD_PIPES-1:0] els_memory_load_request_o,
  input  load_response_t [LOAD_PIPES-1:0] memory_els_load_response_i,

  // Store translation
  output translation_request_t  [STORE_PIPES-1:0] els_memory_translation_request_o,
  input  translation_response_t [STORE_PIPES-1:0] memory_els_translation_response_i,

  // Wake events and line loss
  input wake_t      memory_els_wake_i,
  input line_loss_t memory_els_line_loss_i,

  // Drain
  output drain_t els_memory_drain_o,
  input  logic   memory_els_drain_ready_i,

  // Non-speculative accesses
  output nonspec_request_t  els_memory_nonspec_request_o,
  input  logic              memory_els_nonspec_ready_i,
  input  nonspec_response_t memory_els_nonspec_response_i,
  output reservation_hold_t els_memory_reservation_hold_o,

  // Register port
  input  csr_request_t  csr_els_request_i,
  output logic          els_csr_ready_o,
  output csr_response_t els_csr_response_o
);

  localparam int unsigned LAST_LOAD_PIPE = LOAD_PIPES - 1;
  localparam int unsigned LAST_STORE_PIPE = STORE_PIPES - 1;

  // Outputs that are high in every cycle out of reset, one flop each: the
  // load pipes and store pipes that take no slot, then the register port
  localparam int unsigned OPEN_PORTS = LAST_LOAD_PIPE + LAST_STORE_PIPE + 1;
  localparam int unsigned CSR_OPEN_PORT = OPEN_PORTS - 1;

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic                  rst_sync_n;
  logic [OPEN_PORTS-1:0] reset_port_open_q;

  els_reset_sync #(
    .COPIES(OPEN_PORTS)
  ) u_reset_sync (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .rst_sync_no(rst_sync_n),
    .rst_copy_no(reset_port_open_q)
  );

  // ==========================================================================
  // Internal nets
  // ==========================================================================
  allocation_t           [             WIDTH-1:0] dispatch_allocation_a;
  dispatch_status_t                               dispatch_status_q;
  logic                  [             WIDTH-1:0] order_load_queue_wait_a;

  lq_t                                            load_queue_head_q;
  lq_restore_t                                    load_queue_restore_q;
  load_static_t          [        LOAD_PIPES-1:0] load_queue_load_pipe_static_l1;
  load_slot_t                                     load_queue_load_pipe_slot_l1;
  logic                                           load_queue_issue_allowed_q;
  logic                                           load_queue_atomic_taken_l1;
  lq_mask_t              [       STORE_PIPES-1:0] load_queue_order_violation_s4;
  loss_snapshot_t                                 load_queue_order_loss_c1;
  rob_t                  [LOAD_QUEUE_ENTRIES-1:0] load_queue_rob_q;
  pc_hash_t              [LOAD_QUEUE_ENTRIES-1:0] load_queue_pc_hash_q;
  commit_limit_t                                  load_queue_commit_limit_q;
  lq_head_t                                       load_queue_atomic_head_q;

  sq_t                                            store_queue_head_q;
  sq_restore_t                                    store_queue_restore_q;
  store_static_t         [       STORE_PIPES-1:0] store_queue_store_pipe_static_s1;
  store_slot_t                                    store_queue_store_pipe_slot_s1;
  logic                                           store_queue_issue_allowed_q;
  data_completion_t      [  STORE_DATA_PORTS-1:0] store_queue_data_completion_q;
  sq_search_result_t     [        LOAD_PIPES-1:0] store_queue_load_pipe_search_l2;
  sq_entry_read_t        [        LOAD_PIPES-1:0] store_queue_load_pipe_entry_l3;
  sq_mask_t                                       store_queue_data_valid_q;
  sq_pointer_t                                    store_queue_oldest_unknown_q;
  drain_t                                         store_queue_drain_q;
  sq_head_t                                       store_queue_atomic_head_q;
  logic                                           store_queue_csr_drain_q;

  load_slot_t            [        LOAD_PIPES-1:0] load_pipe_slot_l1;
  lq_t                   [        LOAD_PIPES-1:0] load_pipe_load_queue_index_l1;
  load_request_t         [        LOAD_PIPES-1:0] load_pipe_memory_request_q;
  sq_search_t            [        LOAD_PIPES-1:0] load_pipe_store_queue_search_l2;
  sq_t                   [        LOAD_PIPES-1:0] load_pipe_store_queue_pick_l3;
  lq_write_t             [        LOAD_PIPES-1:0] load_pipe_load_queue_write_l3;
  writeback_t            [        LOAD_PIPES-1:0] load_pipe_writeback_q;
  load_pipe_statistics_t [        LOAD_PIPES-1:0] load_pipe_csr_statistics_q;

  store_slot_t           [       STORE_PIPES-1:0] store_pipe_slot_s1;
  sq_t                   [       STORE_PIPES-1:0] store_pipe_store_queue_index_s1;
  translation_request_t  [       STORE_PIPES-1:0] store_pipe_memory_request_q;
  sq_write_t             [       STORE_PIPES-1:0] store_pipe_store_queue_write_s3;
  violation_search_t     [       STORE_PIPES-1:0] store_pipe_load_queue_search_s3;
  address_completion_t   [       STORE_PIPES-1:0] store_pipe_completion_q;
  logic                  [       STORE_PIPES-1:0] store_pipe_csr_tlb_park_q;

  replay_t                                        order_replay_q;
  lq_mask_t                                       order_load_queue_hold_q;
  logic                                           order_csr_violation_q;
  logic                                           order_csr_ordering_q;
  logic                                           order_csr_line_loss_q;

  logic                                           atomic_store_queue_release_q;
  irrevocable_t                                   atomic_irrevocable_q;
  logic                                           atomic_head_performing_q;
  nonspec_request_t                               atomic_nonspec_request_q;
  atomic_result_t                                 atomic_load_queue_result_q;
  reservation_hold_t                              atomic_reservation_hold_q;
  logic                                           atomic_csr_amo_q;
  logic                                           atomic_csr_sc_failure_q;

  csr_response_t                                  csr_response_q;
  config_t                                        csr_config_q;
  statistics_t                                    unit_csr_statistics;

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  els_dispatch u_dispatch (
    .clk_i                (clk_i),
    .rst_ni               (rst_sync_n),
    .core_dispatch_group  (core_els_dispatch_i),
    .dispatch_allocation_a(dispatch_allocation_a),
    .dispatch_status_q    (dispatch_status_q),
    .load_queue_head_q    (load_queue_head_q),
    .store_queue_head_q   (store_queue_head_q),
    .load_queue_restore_q (load_queue_restore_q),
    .store_queue_restore_q(store_queue_restore_q),
    .core_kill            (core_els_kill_i)
  );

  // ==========================================================================
  // Load queue
  // ==========================================================================
  els_load_queue u_load_queue (
    .clk_i                          (clk_i),
    .rst_ni                         (rst_sync_n),
    .dispatch_allocation_a          (dispatch_allocation_a),
    .order_load_queue_wait_a        (order_load_queue_wait_a),
    .load_queue_head_q              (load_queue_head_q),
    .load_queue_restore_q           (load_queue_restore_q),
    .core_commit                    (core_els_commit_i),
    .core_kill                      (core_els_kill_i),
    .atomic_irrevocable_q           (atomic_irrevocable_q),
    .atomic_nonspec_request_q       (atomic_nonspec_request_q),
    .memory_nonspec_ready           (memory_els_nonspec_ready_i),
    .load_pipe_load_queue_index_l1  (load_pipe_load_queue_index_l1),
    .load_queue_load_pipe_static_l1 (load_queue_load_pipe_static_l1),
    .load_queue_load_pipe_slot_l1   (load_queue_load_pipe_slot_l1),
    .load_queue_issue_allowed_q     (load_queue_issue_allowed_q),
    .atomic_load_queue_result_q     (atomic_load_queue_result_q),
    .load_queue_atomic_taken_l1     (load_queue_atomic_taken_l1),
    .load_pipe_load_queue_write_l3  (load_pipe_load_queue_write_l3),
    .memory_wake                    (memory_els_wake_i),
    .store_queue_head_q             (store_queue_head_q),
    .store_queue_data_valid_q       (store_queue_data_valid_q),
    .store_queue_oldest_unknown_q   (store_queue_oldest_unknown_q),
    .store_pipe_load_queue_search_s3(store_pipe_load_queue_search_s3),
    .load_queue_order_violation_s4  (load_queue_order_violation_s4),
    .memory_line_loss               (memory_els_line_loss_i),
    .load_queue_order_loss_c1       (load_queue_order_loss_c1),
    .load_queue_rob_q               (load_queue_rob_q),
    .load_queue_pc_hash_q           (load_queue_pc_hash_q),
    .order_load_queue_hold_q        (order_load_queue_hold_q),
    .load_queue_commit_limit_q      (load_queue_commit_limit_q),
    .load_queue_atomic_head_q       (load_queue_atomic_head_q)
  );

  // ==========================================================================
  // Store queue
  // ==========================================================================
  els_store_queue u_store_queue (
    .clk_i                           (clk_i),
    .rst_ni                          (rst_sync_n),
    .dispatch_allocation_a           (dispatch_allocation_a),
    .store_queue_head_q              (store_queue_head_q),
    .store_queue_restore_q           (store_queue_restore_q),
    .core_commit                     (core_els_commit_i),
    .core_kill                       (core_els_kill_i),
    .atomic_irrevocable_q            (atomic_irrevocable_q),
    .atomic_nonspec_request_q        (atomic_nonspec_request_q),
    .memory_nonspec_ready            (memory_els_nonspec_ready_i),
    .store_pipe_store_queue_index_s1 (store_pipe_store_queue_index_s1),
    .store_queue_store_pipe_static_s1(store_queue_store_pipe_static_s1),
    .store_queue_store_pipe_slot_s1  (store_queue_store_pipe_slot_s1),
    .store_queue_issue_allowed_q     (store_queue_issue_allowed_q),
    .memory_wake                     (memory_els_wake_i),
    .store_pipe_store_queue_write_s3 (store_pipe_store_queue_write_s3),
    .core_store_data                 (core_els_store_data_i),
    .store_queue_data_completion_q   (store_queue_data_completion_q),
    .load_pipe_store_queue_search_l2 (load_pipe_store_queue_search_l2),
    .store_queue_load_pipe_search_l2 (store_queue_load_pipe_search_l2),
    .load_pipe_store_queue_pick_l3   (load_pipe_store_queue_pick_l3),
    .store_queue_load_pipe_entry_l3  (store_queue_load_pipe_entry_l3),
    .store_queue_data_valid_q        (store_queue_data_valid_q),
    .store_queue_oldest_unknown_q    (store_queue_oldest_unknown_q),
    .store_queue_drain_q             (store_queue_drain_q),
    .memory_drain_ready              (memory_els_drain_ready_i),
    .store_queue_atomic_head_q       (store_queue_atomic_head_q),
    .atomic_store_queue_release_q    (atomic_store_queue_release_q),
    .store_queue_csr_drain_q         (store_queue_csr_drain_q)
  );

  // ==========================================================================
  // Load pipes
  // ==========================================================================
  // Only the last pipe takes the replay and sequencer slot
  for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_load_pipe
    assign load_pipe_slot_l1[pipe] = (pipe == LAST_LOAD_PIPE) ? load_queue_load_pipe_slot_l1 : '0;

    els_load_pipe #(
      .PIPE(pipe)
    ) u_load_pipe (
      .clk_i                          (clk_i),
      .rst_ni                         (rst_sync_n),
      .core_load_issue                (core_els_load_issue_i[pipe]),
      .load_queue_load_pipe_slot_l1   (load_pipe_slot_l1[pipe]),
      .load_pipe_load_queue_index_l1  (load_pipe_load_queue_index_l1[pipe]),
      .load_queue_load_pipe_static_l1 (load_queue_load_pipe_static_l1[pipe]),
      .load_pipe_memory_request_q     (load_pipe_memory_request_q[pipe]),
      .memory_load_pipe_response_l2   (memory_els_load_response_i[pipe]),
      .memory_wake                    (memory_els_wake_i),
      .load_pipe_store_queue_search_l2(load_pipe_store_queue_search_l2[pipe]),
      .store_queue_load_pipe_search_l2(store_queue_load_pipe_search_l2[pipe]),
      .load_pipe_store_queue_pick_l3  (load_pipe_store_queue_pick_l3[pipe]),
      .store_queue_load_pipe_entry_l3 (store_queue_load_pipe_entry_l3[pipe]),
      .load_pipe_load_queue_write_l3  (load_pipe_load_queue_write_l3[pipe]),
      .load_pipe_writeback_q          (load_pipe_writeback_q[pipe]),
      .core_kill                      (core_els_kill_i),
      .csr_config_q                   (csr_config_q),
      .load_pipe_csr_statistics_q     (load_pipe_csr_statistics_q[pipe])
    );
  end

  // ==========================================================================
  // Store-address pipes
  // ==========================================================================
  // Only the last pipe takes the store replay slot
  for (genvar pipe = 0; pipe < STORE_PIPES; pipe++) begin : g_store_pipe
    assign store_pipe_slot_s1[pipe] = (pipe == LAST_STORE_PIPE) ? store_queue_store_pipe_slot_s1
                                                                : '0;

    els_store_pipe #(
      .PIPE(pipe)
    ) u_store_pipe (
      .clk_i                           (clk_i),
      .rst_ni                          (rst_sync_n),
      .core_store_issue                (core_els_store_issue_i[pipe]),
      .store_queue_store_pipe_slot_s1  (store_pipe_slot_s1[pipe]),
      .store_pipe_store_queue_index_s1 (store_pipe_store_queue_index_s1[pipe]),
      .store_queue_store_pipe_static_s1(store_queue_store_pipe_static_s1[pipe]),
      .store_pipe_memory_request_q     (store_pipe_memory_request_q[pipe]),
      .memory_store_pipe_response_s2   (memory_els_translation_response_i[pipe]),
      .memory_wake                     (memory_els_wake_i),
      .store_pipe_store_queue_write_s3 (store_pipe_store_queue_write_s3[pipe]),
      .store_pipe_load_queue_search_s3 (store_pipe_load_queue_search_s3[pipe]),
      .store_pipe_completion_q         (store_pipe_completion_q[pipe]),
      .core_kill                       (core_els_kill_i),
      .store_pipe_csr_tlb_park_q       (store_pipe_csr_tlb_park_q[pipe])
    );
  end

  // ==========================================================================
  // Ordering unit
  // ==========================================================================
  els_order u_order (
    .clk_i                        (clk_i),
    .rst_ni                       (rst_sync_n),
    .dispatch_allocation_a        (dispatch_allocation_a),
    .order_load_queue_wait_a      (order_load_queue_wait_a),
    .load_queue_order_violation_s4(load_queue_order_violation_s4),
    .load_queue_order_loss_c1     (load_queue_order_loss_c1),
    .load_queue_head_q            (load_queue_head_q),
    .load_queue_rob_q             (load_queue_rob_q),
    .load_queue_pc_hash_q         (load_queue_pc_hash_q),
    .order_replay_q               (order_replay_q),
    .order_load_queue_hold_q      (order_load_queue_hold_q),
    .core_kill                    (core_els_kill_i),
    .memory_line_loss             (memory_els_line_loss_i),
    .csr_config_q                 (csr_config_q),
    .order_csr_violation_q        (order_csr_violation_q),
    .order_csr_ordering_q         (order_csr_ordering_q),
    .order_csr_line_loss_q        (order_csr_line_loss_q)
  );

  // ==========================================================================
  // Atomic sequencer
  // ==========================================================================
  els_atomic u_atomic (
    .clk_i                       (clk_i),
    .rst_ni                      (rst_sync_n),
    .load_queue_atomic_head_q    (load_queue_atomic_head_q),
    .store_queue_atomic_head_q   (store_queue_atomic_head_q),
    .atomic_store_queue_release_q(atomic_store_queue_release_q),
    .core_commit                 (core_els_commit_i),
    .core_kill                   (core_els_kill_i),
    .atomic_irrevocable_q        (atomic_irrevocable_q),
    .atomic_head_performing_q    (atomic_head_performing_q),
    .atomic_nonspec_request_q    (atomic_nonspec_request_q),
    .memory_nonspec_ready        (memory_els_nonspec_ready_i),
    .memory_nonspec_response     (memory_els_nonspec_response_i),
    .atomic_load_queue_result_q  (atomic_load_queue_result_q),
    .load_queue_atomic_taken_l1  (load_queue_atomic_taken_l1),
    .memory_line_loss            (memory_els_line_loss_i),
    .atomic_reservation_hold_q   (atomic_reservation_hold_q),
    .atomic_csr_amo_q            (atomic_csr_amo_q),
    .atomic_csr_sc_failure_q     (atomic_csr_sc_failure_q)
  );

  // ==========================================================================
  // Statistics
  // ==========================================================================
  // Every pulse comes from a unit flop, so each counter runs one cycle
  // behind its event.
  always_comb begin
    unit_csr_statistics.stores           = store_queue_csr_drain_q;
    unit_csr_statistics.violations       = order_csr_violation_q;
    unit_csr_statistics.ordering_replays = order_csr_ordering_q;
    unit_csr_statistics.store_tlb_parks  = store_pipe_csr_tlb_park_q;
    unit_csr_statistics.amos             = atomic_csr_amo_q;
    unit_csr_statistics.sc_failures      = atomic_csr_sc_failure_q;
    unit_csr_statistics.line_losses      = order_csr_line_loss_q;
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      unit_csr_statistics.loads[pipe]          = load_pipe_csr_statistics_q[pipe].load;
      unit_csr_statistics.forwards[pipe]       = load_pipe_csr_statistics_q[pipe].forward;
      unit_csr_statistics.miss_parks[pipe]     = load_pipe_csr_statistics_q[pipe].miss_park;
      unit_csr_statistics.load_tlb_parks[pipe] = load_pipe_csr_statistics_q[pipe].tlb_park;
      unit_csr_statistics.partial_parks[pipe]  = load_pipe_csr_statistics_q[pipe].partial_park;
      unit_csr_statistics.wait_parks[pipe]     = load_pipe_csr_statistics_q[pipe].wait_park;
    end
  end

  // ==========================================================================
  // Register block
  // ==========================================================================
  els_csr u_csr (
    .clk_i              (clk_i),
    .rst_ni             (rst_sync_n),
    .csr_els_request_i  (csr_els_request_i),
    .csr_ready_q        (reset_port_open_q[CSR_OPEN_PORT]),
    .csr_response_q     (csr_response_q),
    .csr_config_q       (csr_config_q),
    .unit_csr_statistics(unit_csr_statistics)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================
  // Output flops hold their after-reset values. One gate each forces the
  // in-reset values while the synchronized reset is low.
  always_comb begin
    els_core_dispatch_status_o = dispatch_status_q;
    els_core_dispatch_status_o.free_loads  = dispatch_status_q.free_loads
                                           & {LOAD_COUNT_W{rst_sync_n}};
    els_core_dispatch_status_o.free_stores = dispatch_status_q.free_stores
                                           & {STORE_COUNT_W{rst_sync_n}};
    els_core_dispatch_status_o.block = dispatch_status_q.block | ~rst_sync_n;
  end

  // Pipes other than the last are never taken by the block, so their issue
  // allowed comes straight from a copy of the synchronizer's last stage.
  for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_load_allowed
    if (pipe == LAST_LOAD_PIPE) begin : g_last
      assign els_core_load_issue_allowed_o[pipe] = load_queue_issue_allowed_q & rst_sync_n;
    end else begin : g_other
      assign els_core_load_issue_allowed_o[pipe] = reset_port_open_q[pipe];
    end
  end

  for (genvar pipe = 0; pipe < STORE_PIPES; pipe++) begin : g_store_allowed
    if (pipe == LAST_STORE_PIPE) begin : g_last
      assign els_core_store_issue_allowed_o[pipe] = store_queue_issue_allowed_q & rst_sync_n;
    end else begin : g_other
      assign els_core_store_issue_allowed_o[pipe] = reset_port_open_q[LAST_LOAD_PIPE+pipe];
    end
  end

  assign els_core_writeback_o             = load_pipe_writeback_q;
  assign els_core_address_completion_o    = store_pipe_completion_q;
  assign els_core_data_completion_o       = store_queue_data_completion_q;
  assign els_core_commit_limit_o          = load_queue_commit_limit_q;
  assign els_core_head_performing_o       = atomic_head_performing_q;
  assign els_core_replay_o                = order_replay_q;
  assign els_memory_load_request_o        = load_pipe_memory_request_q;
  assign els_memory_translation_request_o = store_pipe_memory_request_q;
  assign els_memory_drain_o               = store_queue_drain_q;
  assign els_memory_nonspec_request_o     = atomic_nonspec_request_q;
  assign els_memory_reservation_hold_o    = atomic_reservation_hold_q;

  assign els_csr_ready_o                  = reset_port_open_q[CSR_OPEN_PORT];
  assign els_csr_response_o               = csr_response_q;

endmodule : els_top
