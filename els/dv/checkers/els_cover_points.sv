// ============================================================================
// els_cover_points.sv : test plan cover points of the load-store unit
// ============================================================================

module els_cover_points
  import els_config_pkg::*;
  import els_pkg::*;
  import els_load_queue_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Block ports
  input dispatch_group_t                          core_els_dispatch_i,
  input load_issue_t       [      LOAD_PIPES-1:0] core_els_load_issue_i,
  input store_issue_t      [     STORE_PIPES-1:0] core_els_store_issue_i,
  input store_data_issue_t [STORE_DATA_PORTS-1:0] core_els_store_data_i,
  input commit_t                                  core_els_commit_i,
  input kill_t                                    core_els_kill_i,
  input replay_t                                  els_core_replay_o,
  input load_response_t    [      LOAD_PIPES-1:0] memory_els_load_response_i,
  input wake_t                                    memory_els_wake_i,
  input line_loss_t                               memory_els_line_loss_i,
  input drain_t                                   els_memory_drain_o,
  input logic                                     memory_els_drain_ready_i,
  input nonspec_request_t                         els_memory_nonspec_request_o,
  input logic                                     memory_els_nonspec_ready_i,
  input reservation_hold_t                        els_memory_reservation_hold_o,
  input csr_request_t                             csr_els_request_i,
  input logic                                     els_csr_ready_o,

  // Nets between units
  input dispatch_status_t                    dispatch_status_q,
  input lq_t                                 load_queue_head_q,
  input sq_t                                 store_queue_head_q,
  input load_static_t      [ LOAD_PIPES-1:0] load_queue_load_pipe_static_l1,
  input load_slot_t                          load_queue_load_pipe_slot_l1,
  input sq_search_t        [ LOAD_PIPES-1:0] load_pipe_store_queue_search_l2,
  input sq_search_result_t [ LOAD_PIPES-1:0] store_queue_load_pipe_search_l2,
  input sq_entry_read_t    [ LOAD_PIPES-1:0] store_queue_load_pipe_entry_l3,
  input lq_write_t         [ LOAD_PIPES-1:0] load_pipe_load_queue_write_l3,
  input store_static_t     [STORE_PIPES-1:0] store_queue_store_pipe_static_s1,
  input store_slot_t                         store_queue_store_pipe_slot_s1,
  input sq_write_t         [STORE_PIPES-1:0] store_pipe_store_queue_write_s3,
  input sq_mask_t                            store_queue_data_valid_q,
  input lq_mask_t          [STORE_PIPES-1:0] load_queue_order_violation_s4,
  input lq_head_t                            load_queue_atomic_head_q,
  input sq_head_t                            store_queue_atomic_head_q,
  input atomic_result_t                      atomic_load_queue_result_q,
  input irrevocable_t                        atomic_irrevocable_q,
  input config_t                             csr_config_q,

  // Unit state
  input lq_mask_t                            load_queue_valid,
  input lq_mask_t                            load_queue_performed,
  input lq_mask_t                            load_queue_address_valid,
  input lq_static_t [LOAD_QUEUE_ENTRIES-1:0] load_queue_static,
  input lq_access_t [LOAD_QUEUE_ENTRIES-1:0] load_queue_access,
  input park_e      [LOAD_QUEUE_ENTRIES-1:0] load_queue_park,
  input lq_mask_t                            load_queue_ready,
  input lq_mask_t                            order_entry_killed,
  input lq_mask_t                            order_loss_mask,
  input logic                                order_outstanding,
  input logic                                order_pick_valid,
  input logic       [                   2:0] atomic_state,
  input logic       [                   1:0] atomic_operation,
  input logic                                atomic_start,
  input logic                                atomic_reservation_valid,
  input line_t                               atomic_reservation_line
);

  // ==========================================================================
  // Encodings
  // ==========================================================================
  // Sequencer states and operations as the RTL encodes them
  localparam logic [2:0] STATE_FIRST = 3'd1;
  localparam logic [2:0] STATE_READ = 3'd2;
  localparam logic [2:0] STATE_COMPUTE = 3'd3;
  localparam logic [2:0] STATE_WRITE = 3'd4;
  localparam logic [2:0] STATE_WRITE_WAIT = 3'd5;
  localparam logic [2:0] STATE_RESULT = 3'd6;
  localparam logic [2:0] STATE_RETIRE = 3'd7;
  localparam logic [1:0] OPERATION_AMO = 2'd0;
  localparam logic [1:0] OPERATION_LR = 2'd1;
  localparam logic [1:0] OPERATION_SC = 2'd2;
  localparam logic [1:0] OPERATION_IO = 2'd3;

  localparam int unsigned LAST_LOAD_PIPE = LOAD_PIPES - 1;
  localparam int unsigned LAST_STORE_PIPE = STORE_PIPES - 1;

  function automatic line_t line_of(input paddr_t address);
    return address[PADDR_W-1:6];
  endfunction

  function automatic int unsigned queue_distance(input int unsigned entry, input lq_t head);
    return (entry >= int'(head.index)) ? entry - int'(head.index)
                                       : entry + LOAD_QUEUE_ENTRIES - int'(head.index);
  endfunction

  logic kill_any;
  logic flush;
  logic kill_exclusive;
  logic kill_inclusive;

  assign flush          = core_els_kill_i.flush;
  assign kill_any       = core_els_kill_i.valid | core_els_kill_i.flush;
  assign kill_exclusive = core_els_kill_i.valid & ~core_els_kill_i.inclusive & ~flush;
  assign kill_inclusive = core_els_kill_i.valid & core_els_kill_i.inclusive & ~flush;

  // ==========================================================================
  // Load pipe stages
  // ==========================================================================
  // The ROB index and kind of each stage follow the L1 entry read, and the
  // L2 search answer is kept for L3.
  logic              [LOAD_PIPES-1:0] load_valid_l1;
  logic              [LOAD_PIPES-1:0] load_valid_l2_q;
  logic              [LOAD_PIPES-1:0] load_valid_l3_q;
  rob_t              [LOAD_PIPES-1:0] load_rob_l2_q;
  rob_t              [LOAD_PIPES-1:0] load_rob_l3_q;
  kind_e             [LOAD_PIPES-1:0] load_kind_l2_q;
  kind_e             [LOAD_PIPES-1:0] load_kind_l3_q;
  logic              [LOAD_PIPES-1:0] load_io_l3_q;
  sq_search_result_t [LOAD_PIPES-1:0] search_l3_q;
  wake_t                              wake_q;

  always_comb begin
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      load_valid_l1[pipe] = core_els_load_issue_i[pipe].valid;
    end
    load_valid_l1[LAST_LOAD_PIPE] |= load_queue_load_pipe_slot_l1.valid
                                   & ~load_queue_load_pipe_slot_l1.sequencer;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_l2_q <= '0;
      load_valid_l3_q <= '0;
      wake_q          <= '0;
    end else begin
      wake_q <= memory_els_wake_i;
      for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
        load_valid_l2_q[pipe] <= load_valid_l1[pipe] & ~rob_killed(
          load_queue_load_pipe_static_l1[pipe].rob, core_els_kill_i
        );
        load_valid_l3_q[pipe] <= load_valid_l2_q[pipe] & ~rob_killed(
          load_rob_l2_q[pipe], core_els_kill_i
        );
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      load_rob_l2_q[pipe]  <= load_queue_load_pipe_static_l1[pipe].rob;
      load_kind_l2_q[pipe] <= load_queue_load_pipe_static_l1[pipe].kind;
      load_rob_l3_q[pipe]  <= load_rob_l2_q[pipe];
      load_kind_l3_q[pipe] <= load_kind_l2_q[pipe];
      load_io_l3_q[pipe]   <= memory_els_load_response_i[pipe].io;
      search_l3_q[pipe]    <= store_queue_load_pipe_search_l2[pipe];
    end
  end

  // ==========================================================================
  // Store-address pipe stages
  // ==========================================================================
  logic  [STORE_PIPES-1:0] store_valid_s1;
  logic  [STORE_PIPES-1:0] store_valid_s2_q;
  logic  [STORE_PIPES-1:0] store_valid_s3_q;
  logic  [STORE_PIPES-1:0] store_valid_s4_q;
  rob_t  [STORE_PIPES-1:0] store_rob_s2_q;
  rob_t  [STORE_PIPES-1:0] store_rob_s3_q;
  rob_t  [STORE_PIPES-1:0] store_rob_s4_q;
  kind_e [STORE_PIPES-1:0] store_kind_s2_q;
  kind_e [STORE_PIPES-1:0] store_kind_s3_q;
  kind_e [STORE_PIPES-1:0] store_kind_s4_q;
  logic  [STORE_PIPES-1:0] store_written_s4_q;
  sq_t   [STORE_PIPES-1:0] store_index_s4_q;

  always_comb begin
    for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
      store_valid_s1[pipe] = core_els_store_issue_i[pipe].valid;
    end
    store_valid_s1[LAST_STORE_PIPE] |= store_queue_store_pipe_slot_s1.valid;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_valid_s2_q   <= '0;
      store_valid_s3_q   <= '0;
      store_valid_s4_q   <= '0;
      store_written_s4_q <= '0;
    end else begin
      for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
        store_valid_s2_q[pipe] <= store_valid_s1[pipe] & ~rob_killed(
          store_queue_store_pipe_static_s1[pipe].rob, core_els_kill_i
        );
        store_valid_s3_q[pipe] <= store_valid_s2_q[pipe] & ~rob_killed(
          store_rob_s2_q[pipe], core_els_kill_i
        );
        store_valid_s4_q[pipe] <= store_valid_s3_q[pipe] & ~rob_killed(
          store_rob_s3_q[pipe], core_els_kill_i
        );
        store_written_s4_q[pipe] <= store_pipe_store_queue_write_s3[pipe].valid
                                  & store_pipe_store_queue_write_s3[pipe].address_valid
                                  & ~store_pipe_store_queue_write_s3[pipe].parked
                                  & ~rob_killed(
          store_rob_s3_q[pipe], core_els_kill_i
        );
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
      store_rob_s2_q[pipe]   <= store_queue_store_pipe_static_s1[pipe].rob;
      store_kind_s2_q[pipe]  <= store_queue_store_pipe_static_s1[pipe].kind;
      store_rob_s3_q[pipe]   <= store_rob_s2_q[pipe];
      store_kind_s3_q[pipe]  <= store_kind_s2_q[pipe];
      store_rob_s4_q[pipe]   <= store_rob_s3_q[pipe];
      store_kind_s4_q[pipe]  <= store_kind_s3_q[pipe];
      store_index_s4_q[pipe] <= store_pipe_store_queue_write_s3[pipe].index;
    end
  end

  // ==========================================================================
  // Kill, inclusive kill and flush per stage
  // ==========================================================================
  // A stage is counted when the kill reaches the operation in it
  logic [6:0] stage_valid;
  rob_t [6:0] stage_rob;
  logic [6:0] stage_exclusive;
  logic [6:0] stage_inclusive;
  logic [6:0] stage_flush;

  always_comb begin
    stage_valid = '0;
    stage_rob   = '0;
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      if (load_valid_l1[pipe]) begin
        stage_valid[0] = 1'b1;
        stage_rob[0]   = load_queue_load_pipe_static_l1[pipe].rob;
      end
      if (load_valid_l2_q[pipe]) begin
        stage_valid[1] = 1'b1;
        stage_rob[1]   = load_rob_l2_q[pipe];
      end
      if (load_valid_l3_q[pipe]) begin
        stage_valid[2] = 1'b1;
        stage_rob[2]   = load_rob_l3_q[pipe];
      end
    end
    for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
      if (store_valid_s1[pipe]) begin
        stage_valid[3] = 1'b1;
        stage_rob[3]   = store_queue_store_pipe_static_s1[pipe].rob;
      end
      if (store_valid_s2_q[pipe]) begin
        stage_valid[4] = 1'b1;
        stage_rob[4]   = store_rob_s2_q[pipe];
      end
      if (store_valid_s3_q[pipe]) begin
        stage_valid[5] = 1'b1;
        stage_rob[5]   = store_rob_s3_q[pipe];
      end
      if (store_valid_s4_q[pipe]) begin
        stage_valid[6] = 1'b1;
        stage_rob[6]   = store_rob_s4_q[pipe];
      end
    end
    for (int stage = 0; stage < 7; stage++) begin
      stage_exclusive[stage] = stage_valid[stage] & kill_exclusive &
        rob_older(core_els_kill_i.rob, stage_rob[stage]);
      stage_inclusive[stage] = stage_valid[stage] &
        kill_inclusive & ~rob_older(stage_rob[stage], core_els_kill_i.rob);
      stage_flush[stage] = stage_valid[stage] & flush;
    end
  end

  // ==========================================================================
  // Park conditions in L3
  // ==========================================================================
  logic [LOAD_PIPES-1:0] park_fill;
  logic [LOAD_PIPES-1:0] park_refill;
  logic [LOAD_PIPES-1:0] park_retry;
  logic [LOAD_PIPES-1:0] park_partial;
  logic [LOAD_PIPES-1:0] park_alias;
  logic [LOAD_PIPES-1:0] park_atomic_store;
  logic [LOAD_PIPES-1:0] park_forward_off;
  logic [LOAD_PIPES-1:0] park_store_data;
  logic [LOAD_PIPES-1:0] park_wait_table;
  logic [LOAD_PIPES-1:0] park_speculation_off;
  logic [LOAD_PIPES-1:0] park_lr;
  logic [LOAD_PIPES-1:0] park_io;
  logic [LOAD_PIPES-1:0] fill_with_response;
  logic [LOAD_PIPES-1:0] fill_after_response;
  logic [LOAD_PIPES-1:0] refill_with_response;
  logic [LOAD_PIPES-1:0] refill_after_response;
  logic [LOAD_PIPES-1:0] data_write_at_l3;

  always_comb begin
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      lq_write_t      write;
      sq_entry_read_t entry;
      logic           drain_park;
      logic           same_word;
      write = load_pipe_load_queue_write_l3[pipe];
      entry = store_queue_load_pipe_entry_l3[pipe];
      drain_park = write.valid & (write.park == PARK_STORE_DRAIN);
      same_word = entry.word == write.physical[PADDR_W-1:3];

      park_fill[pipe] = write.valid & (write.park == PARK_FILL);
      park_refill[pipe] = write.valid & (write.park == PARK_REFILL);
      park_retry[pipe] = write.valid & (write.park == PARK_RETRY);
      park_partial[pipe]         = drain_park & same_word & ~search_l3_q[pipe].atomic
                                 & csr_config_q.forward_enable & ((write.mask & ~entry.mask) != '0);
      park_alias[pipe] = drain_park & ~same_word & ~search_l3_q[pipe].atomic;
      park_atomic_store[pipe] = drain_park & search_l3_q[pipe].atomic;
      park_forward_off[pipe] = drain_park & ~csr_config_q.forward_enable;
      park_store_data[pipe] = write.valid & (write.park == PARK_STORE_DATA);
      park_wait_table[pipe]      = write.valid & (write.park == PARK_ADDRESSES)
                                 & csr_config_q.speculation_enable;
      park_speculation_off[pipe] = write.valid & (write.park == PARK_ADDRESSES)
                                 & ~csr_config_q.speculation_enable;
      park_lr[pipe]              = write.valid & (write.park == PARK_SEQUENCER)
                                 & (load_kind_l3_q[pipe] == KIND_LR);
      park_io[pipe]              = write.valid & (write.park == PARK_SEQUENCER)
                                 & (load_kind_l3_q[pipe] == KIND_LOAD) & load_io_l3_q[pipe];

      fill_with_response[pipe] = park_fill[pipe] & wake_q.fill[write.handle];
      fill_after_response[pipe] = park_fill[pipe] & memory_els_wake_i.fill[write.handle];
      refill_with_response[pipe] = park_refill[pipe] & wake_q.refill;
      refill_after_response[pipe] = park_refill[pipe] & memory_els_wake_i.refill;

      data_write_at_l3[pipe] = 1'b0;
      for (int port = 0; port < STORE_DATA_PORTS; port++) begin
        data_write_at_l3[pipe] |= park_store_data[pipe] & core_els_store_data_i[port].valid
                                & (core_els_store_data_i[port].index == write.store);
      end
    end
  end

  // ==========================================================================
  // Queue state searches
  // ==========================================================================
  // Loads waiting on unknown store addresses, loads parked on a fill that
  // comes in this cycle, and the oldest fence that has not performed
  logic        [STORE_PIPES-1:0] store_tlb_park;
  logic        [STORE_PIPES-1:0] store_tlb_park_waiters;
  logic                          fill_for_parked;
  logic                          fence_open;
  int unsigned                   fence_distance;

  always_comb begin
    fill_for_parked = 1'b0;
    fence_open      = 1'b0;
    fence_distance  = LOAD_QUEUE_ENTRIES;
    for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
      if (load_queue_valid[entry] && !load_queue_performed[entry]) begin
        if (load_queue_park[entry] == PARK_FILL &&
            memory_els_wake_i.fill[load_queue_access[entry].handle]) begin
          fill_for_parked = 1'b1;
        end
        if (load_queue_static[entry].kind == KIND_FENCE && queue_distance(
            entry, load_queue_head_q
          ) < fence_distance) begin
          fence_open     = 1'b1;
          fence_distance = queue_distance(entry, load_queue_head_q);
        end
      end
    end
    for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
      sq_write_t write;
      write                        = store_pipe_store_queue_write_s3[pipe];
      store_tlb_park[pipe]         = write.valid & write.parked;
      store_tlb_park_waiters[pipe] = 1'b0;
      for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
        if (load_queue_valid[entry] && !load_queue_performed[entry] &&
            load_queue_park[entry] == PARK_ADDRESSES &&
            sq_older(
            write.index, load_queue_static[entry].store_boundary
          )) begin
          store_tlb_park_waiters[pipe] = store_tlb_park[pipe];
        end
      end
    end
  end

  // A load performs in L3 behind the oldest open fence, and a performed load
  // older than that fence reads the same line or another one
  logic [LOAD_PIPES-1:0] fence_one_line;
  logic [LOAD_PIPES-1:0] fence_two_lines;

  always_comb begin
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      lq_write_t write;
      logic      behind;
      write = load_pipe_load_queue_write_l3[pipe];
      behind = write.valid & write.performed & write.address_valid & fence_open &
        (queue_distance(int'(write.index.index), load_queue_head_q) > fence_distance);
      fence_one_line[pipe] = 1'b0;
      fence_two_lines[pipe] = 1'b0;
      for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
        if (behind && load_queue_valid[entry] && load_queue_performed[entry] &&
            load_queue_address_valid[entry] && load_queue_static[entry].kind == KIND_LOAD &&
            queue_distance(
            entry, load_queue_head_q
          ) < fence_distance) begin
          if (line_of(load_queue_access[entry].physical) == line_of(write.physical)) begin
            fence_one_line[pipe] = 1'b1;
          end else begin
            fence_two_lines[pipe] = 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Store data against S4
  // ==========================================================================
  logic [STORE_PIPES-1:0] data_before_s4;
  logic [STORE_PIPES-1:0] data_in_s4;
  logic [STORE_PIPES-1:0] data_after_s4;
  logic [STORE_PIPES-1:0] amo_violation;

  always_comb begin
    for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
      logic written;
      written = 1'b0;
      for (int port = 0; port < STORE_DATA_PORTS; port++) begin
        written |= core_els_store_data_i[port].valid
                 & (core_els_store_data_i[port].index == store_index_s4_q[pipe]);
      end
      data_before_s4[pipe] = store_written_s4_q[pipe]
                           & store_queue_data_valid_q[store_index_s4_q[pipe].index];
      data_in_s4[pipe] = store_written_s4_q[pipe] & written;
      data_after_s4[pipe] = store_written_s4_q[pipe]
                          & ~store_queue_data_valid_q[store_index_s4_q[pipe].index] & ~written;
      amo_violation[pipe] = store_valid_s4_q[pipe] & (store_kind_s4_q[pipe] == KIND_AMO)
                          & (load_queue_order_violation_s4[pipe] != '0);
    end
  end

  // ==========================================================================
  // Line loss against the load pipes
  // ==========================================================================
  logic loss_with_response;
  logic loss_with_hit;
  logic loss_in_l3;
  logic loss_in_park;

  always_comb begin
    loss_with_response = 1'b0;
    loss_with_hit      = 1'b0;
    loss_in_l3         = 1'b0;
    loss_in_park       = 1'b0;
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      load_response_t response;
      lq_write_t      write;
      response = memory_els_load_response_i[pipe];
      write    = load_pipe_load_queue_write_l3[pipe];
      if (memory_els_line_loss_i.valid && response.valid && line_of(
          response.address
        ) == memory_els_line_loss_i.line) begin
        if (response.result inside {RESULT_MISS, RESULT_RETRY}) loss_with_response = 1'b1;
        if (response.result == RESULT_HIT) loss_with_hit = 1'b1;
      end
      if (memory_els_line_loss_i.valid && write.valid && write.address_valid && line_of(
          write.physical
        ) == memory_els_line_loss_i.line) begin
        if (write.performed) loss_in_l3 = 1'b1;
        if (write.park != PARK_NONE) loss_in_park = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Meetings
  // ==========================================================================
  logic     search_meets_s3;
  logic     load_in_flight;
  lq_mask_t violation_any;
  logic     store_s3_write;
  logic     group_valid;
  logic     group_full;
  logic     every_pipe_issues;

  always_comb begin
    search_meets_s3 = 1'b0;
    for (int load_pipe = 0; load_pipe < LOAD_PIPES; load_pipe++) begin
      for (int store_pipe = 0; store_pipe < STORE_PIPES; store_pipe++) begin
        sq_search_t search;
        sq_write_t  write;
        search = load_pipe_store_queue_search_l2[load_pipe];
        write  = store_pipe_store_queue_write_s3[store_pipe];
        if (search.valid && write.valid && write.address_valid &&
            search.word == write.physical[SEARCH_MSB:3] && (search.mask & write.mask) != '0 &&
            sq_older(
            write.index, search.boundary
          )) begin
          search_meets_s3 = 1'b1;
        end
      end
    end
    load_in_flight = (load_valid_l2_q | load_valid_l3_q) != '0;
    store_s3_write = 1'b0;
    violation_any  = '0;
    for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
      violation_any |= load_queue_order_violation_s4[pipe];
    end
    for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
      store_s3_write |= store_pipe_store_queue_write_s3[pipe].valid;
    end

    group_valid = 1'b0;
    group_full  = 1'b1;
    for (int slot = 0; slot < WIDTH; slot++) begin
      group_valid |= core_els_dispatch_i.slot[slot].valid;
      group_full &= core_els_dispatch_i.slot[slot].valid;
    end
    every_pipe_issues = 1'b1;
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      every_pipe_issues &= core_els_load_issue_i[pipe].valid;
    end
    for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
      every_pipe_issues &= core_els_store_issue_i[pipe].valid;
    end
  end

  // Kill one and two cycles after a replay, at the replayed load
  logic replay_1_q;
  logic replay_2_q;
  rob_t replay_rob_1_q;
  rob_t replay_rob_2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_1_q <= 1'b0;
      replay_2_q <= 1'b0;
    end else begin
      replay_1_q <= els_core_replay_o.valid;
      replay_2_q <= replay_1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    replay_rob_1_q <= els_core_replay_o.rob;
    replay_rob_2_q <= replay_rob_1_q;
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  logic first_acceptance;
  logic sc_start;
  logic sc_covered;
  logic lost_since_lr_q;
  logic io_store_drained_q;
  logic fence_io_dispatched_q;
  logic io_read_accepted;

  assign first_acceptance = els_memory_nonspec_request_o.valid & memory_els_nonspec_ready_i
                          & (atomic_state == STATE_FIRST);
  assign sc_start = atomic_start & (load_queue_atomic_head_q.kind == KIND_SC);
  assign sc_covered = atomic_reservation_valid & (atomic_reservation_line == line_of(
    store_queue_atomic_head_q.physical
  ));
  assign io_read_accepted = els_memory_nonspec_request_o.valid & memory_els_nonspec_ready_i
                          & (els_memory_nonspec_request_o.kind == NONSPEC_IO_READ);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_since_lr_q       <= 1'b0;
      io_store_drained_q    <= 1'b0;
      fence_io_dispatched_q <= 1'b0;
    end else begin
      if (els_memory_nonspec_request_o.valid && memory_els_nonspec_ready_i &&
          els_memory_nonspec_request_o.kind == NONSPEC_LR_READ) begin
        lost_since_lr_q <= 1'b0;
      end else if (atomic_reservation_valid && memory_els_line_loss_i.valid &&
                   memory_els_line_loss_i.line == atomic_reservation_line) begin
        lost_since_lr_q <= 1'b1;
      end

      if (io_read_accepted) begin
        io_store_drained_q    <= 1'b0;
        fence_io_dispatched_q <= 1'b0;
      end else begin
        if (els_memory_drain_o.valid && memory_els_drain_ready_i && els_memory_drain_o.io) begin
          io_store_drained_q <= 1'b1;
        end
        for (int slot = 0; slot < WIDTH; slot++) begin
          if (core_els_dispatch_i.slot[slot].valid &&
              core_els_dispatch_i.slot[slot].kind == KIND_FENCE &&
              core_els_dispatch_i.slot[slot].predecessor.device_output &&
              core_els_dispatch_i.slot[slot].successor.device_input && !kill_any) begin
            fence_io_dispatched_q <= 1'b1;
          end
        end
      end
    end
  end

  // AMO function and size at the locked read
  logic       locked_read;
  logic [8:0] amo_word;
  logic [8:0] amo_double;

  assign locked_read = els_memory_nonspec_request_o.valid & memory_els_nonspec_ready_i
                     & (els_memory_nonspec_request_o.kind == NONSPEC_LOCKED_READ);

  always_comb begin
    for (int function_code = 0; function_code < 9; function_code++) begin
      amo_word[function_code] = locked_read
                              & (load_queue_atomic_head_q.amo_function == amo_function_e'(function_code))
                              & (els_memory_nonspec_request_o.size == SIZE_WORD);
      amo_double[function_code] = locked_read
                                & (load_queue_atomic_head_q.amo_function == amo_function_e'(function_code))
                                & (els_memory_nonspec_request_o.size == SIZE_DOUBLE);
    end
  end

  // Reservation hold that runs its full length
  logic [7:0] hold_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_cycles_q <= '0;
    end else if (els_memory_reservation_hold_o.valid) begin
      hold_cycles_q <= (hold_cycles_q == 8'hFF) ? hold_cycles_q : hold_cycles_q + 8'd1;
    end else begin
      hold_cycles_q <= '0;
    end
  end

  // First cycle after reset
  logic ready_seen_q;
  logic first_cycle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_seen_q <= 1'b0;
    end else if (els_csr_ready_o) begin
      ready_seen_q <= 1'b1;
    end
  end

  assign first_cycle = els_csr_ready_o & ~ready_seen_q;

  // An issue needs an entry dispatched the cycle before, so the issue on
  // every pipe comes in the second cycle
  logic second_cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_cycle_q <= 1'b0;
    end else begin
      second_cycle_q <= first_cycle;
    end
  end

  // Forwarded loads by size and offset
  logic [7:0] forward_byte;
  logic [7:0] forward_half;
  logic [7:0] forward_word;
  logic [7:0] forward_double;

  always_comb begin
    forward_byte   = '0;
    forward_half   = '0;
    forward_word   = '0;
    forward_double = '0;
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      lq_write_t write;
      write = load_pipe_load_queue_write_l3[pipe];
      for (int offset = 0; offset < 8; offset++) begin
        if (write.valid && write.forwarded) begin
          forward_byte[offset] |= write.mask == size_mask(SIZE_BYTE, 3'(offset));
          forward_half[offset] |= write.mask == size_mask(SIZE_HALF, 3'(offset));
          forward_word[offset] |= write.mask == size_mask(SIZE_WORD, 3'(offset));
          forward_double[offset] |= write.mask == size_mask(SIZE_DOUBLE, 3'(offset));
        end
      end
    end
  end

  // Full queues whose live entries straddle the end
  logic load_queue_wrapped_full;
  logic store_queue_wrapped_full;

  assign load_queue_wrapped_full = (dispatch_status_q.load_tail.index == load_queue_head_q.index)
                                 & (dispatch_status_q.load_tail.wrap != load_queue_head_q.wrap)
                                 & (load_queue_head_q.index != '0);
  assign store_queue_wrapped_full = (dispatch_status_q.store_tail.index == store_queue_head_q.index)
                                  & (dispatch_status_q.store_tail.wrap != store_queue_head_q.wrap)
                                  & (store_queue_head_q.index != '0);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  default clocking cover_clock @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // park conditions
  c_park_fill :
  cover property (|park_fill);
  c_park_refill :
  cover property (|park_refill);
  c_park_retry :
  cover property (|park_retry);
  c_park_partial :
  cover property (|park_partial);
  c_park_alias :
  cover property (|park_alias);
  c_park_atomic_store :
  cover property (|park_atomic_store);
  c_park_forward_off :
  cover property (|park_forward_off);
  c_park_store_data :
  cover property (|park_store_data);
  c_park_wait_table :
  cover property (|park_wait_table);
  c_park_speculation_off :
  cover property (|park_speculation_off);
  c_park_lr :
  cover property (|park_lr);
  c_park_io :
  cover property (|park_io);
  c_park_store_tlb :
  cover property (|store_tlb_park);

  // wake in the response cycle and the next
  c_fill_with_response :
  cover property (|fill_with_response);
  c_fill_after_response :
  cover property (|fill_after_response);
  c_refill_with_response :
  cover property (|refill_with_response);
  c_refill_after_response :
  cover property (|refill_after_response);

  // store data against S4
  c_data_before_s4 :
  cover property (|data_before_s4);
  c_data_in_s4 :
  cover property (|data_in_s4);
  c_data_after_s4 :
  cover property (|data_after_s4);
  c_store_tlb_miss_waiting_loads :
  cover property (|store_tlb_park_waiters);

  // kill, inclusive kill and flush per stage
  c_kill_l1 :
  cover property (stage_exclusive[0]);
  c_kill_l2 :
  cover property (stage_exclusive[1]);
  c_kill_l3 :
  cover property (stage_exclusive[2]);
  c_kill_s1 :
  cover property (stage_exclusive[3]);
  c_kill_s2 :
  cover property (stage_exclusive[4]);
  c_kill_s3 :
  cover property (stage_exclusive[5]);
  c_kill_s4 :
  cover property (stage_exclusive[6]);
  c_inclusive_kill_l1 :
  cover property (stage_inclusive[0]);
  c_inclusive_kill_l2 :
  cover property (stage_inclusive[1]);
  c_inclusive_kill_l3 :
  cover property (stage_inclusive[2]);
  c_inclusive_kill_s1 :
  cover property (stage_inclusive[3]);
  c_inclusive_kill_s2 :
  cover property (stage_inclusive[4]);
  c_inclusive_kill_s3 :
  cover property (stage_inclusive[5]);
  c_inclusive_kill_s4 :
  cover property (stage_inclusive[6]);
  c_flush_l1 :
  cover property (stage_flush[0]);
  c_flush_l2 :
  cover property (stage_flush[1]);
  c_flush_l3 :
  cover property (stage_flush[2]);
  c_flush_s1 :
  cover property (stage_flush[3]);
  c_flush_s2 :
  cover property (stage_flush[4]);
  c_flush_s3 :
  cover property (stage_flush[5]);
  c_flush_s4 :
  cover property (stage_flush[6]);

  // full queues across the wrap
  c_load_queue_wrapped_full :
  cover property (load_queue_wrapped_full);
  c_store_queue_wrapped_full :
  cover property (store_queue_wrapped_full);

  // store-load violations
  c_violation_pipe_0 :
  cover property (load_queue_order_violation_s4[0] != '0);
  if (STORE_PIPES > 1) begin : g_second_store_pipe
    c_violation_pipe_1_large :
    cover property (load_queue_order_violation_s4[1] != '0);
    c_two_violations_large :
    cover property ((load_queue_order_violation_s4[0] != '0)
                    && (load_queue_order_violation_s4[1] != '0));
  end
  c_violation_two_loads :
  cover property ($countones(load_queue_order_violation_s4[0]) > 1);
  c_violation_with_loss :
  cover property ((load_queue_order_violation_s4 != '0) && (order_loss_mask != '0));

  // forwarding at every size and offset
  c_forward_byte_0 :
  cover property (forward_byte[0]);
  c_forward_byte_1 :
  cover property (forward_byte[1]);
  c_forward_byte_2 :
  cover property (forward_byte[2]);
  c_forward_byte_3 :
  cover property (forward_byte[3]);
  c_forward_byte_4 :
  cover property (forward_byte[4]);
  c_forward_byte_5 :
  cover property (forward_byte[5]);
  c_forward_byte_6 :
  cover property (forward_byte[6]);
  c_forward_byte_7 :
  cover property (forward_byte[7]);
  c_forward_half_0 :
  cover property (forward_half[0]);
  c_forward_half_2 :
  cover property (forward_half[2]);
  c_forward_half_4 :
  cover property (forward_half[4]);
  c_forward_half_6 :
  cover property (forward_half[6]);
  c_forward_word_0 :
  cover property (forward_word[0]);
  c_forward_word_4 :
  cover property (forward_word[4]);
  c_forward_double :
  cover property (forward_double[0]);

  // line loss against a load's response, L3 and parking
  c_loss_with_response :
  cover property (loss_with_response);
  c_loss_with_hit :
  cover property (loss_with_hit);
  c_loss_in_l3 :
  cover property (loss_in_l3);
  c_loss_in_park :
  cover property (loss_in_park);

  // fences and atomics
  c_fence_between_loads_one_line :
  cover property (|fence_one_line);
  c_fence_between_loads_two_lines :
  cover property (|fence_two_lines);
  c_younger_load_before_amo_address :
  cover property (|amo_violation);
  c_younger_load_after_amo_address :
  cover property (|park_atomic_store);
  c_sc_after_reservation_loss :
  cover property (sc_start && !atomic_reservation_valid && lost_since_lr_q);
  c_sc_reservation_mismatch :
  cover property (sc_start && atomic_reservation_valid && !sc_covered);
  c_io_store_fence_io_load :
  cover property (io_read_accepted && io_store_drained_q && fence_io_dispatched_q);
  c_reservation_hold_expiry :
  cover property (!els_memory_reservation_hold_o.valid
                  && hold_cycles_q == 8'(RESERVATION_HOLD_CYCLES) && atomic_reservation_valid);

  // flush in each sequencer state
  c_flush_amo_first :
  cover property (flush && atomic_operation == OPERATION_AMO && atomic_state == STATE_FIRST);
  c_flush_amo_read :
  cover property (flush && atomic_operation == OPERATION_AMO && atomic_state == STATE_READ);
  c_flush_amo_compute :
  cover property (flush && atomic_operation == OPERATION_AMO && atomic_state == STATE_COMPUTE);
  c_flush_amo_write :
  cover property (flush && atomic_operation == OPERATION_AMO && atomic_state == STATE_WRITE);
  c_flush_amo_write_wait :
  cover property (flush && atomic_operation == OPERATION_AMO && atomic_state == STATE_WRITE_WAIT);
  c_flush_amo_result :
  cover property (flush && atomic_operation == OPERATION_AMO && atomic_state == STATE_RESULT);
  c_flush_amo_retire :
  cover property (flush && atomic_operation == OPERATION_AMO && atomic_state == STATE_RETIRE);
  c_flush_lr_first :
  cover property (flush && atomic_operation == OPERATION_LR && atomic_state == STATE_FIRST);
  c_flush_lr_read :
  cover property (flush && atomic_operation == OPERATION_LR && atomic_state == STATE_READ);
  c_flush_lr_result :
  cover property (flush && atomic_operation == OPERATION_LR && atomic_state == STATE_RESULT);
  c_flush_lr_retire :
  cover property (flush && atomic_operation == OPERATION_LR && atomic_state == STATE_RETIRE);
  c_flush_sc_first :
  cover property (flush && atomic_operation == OPERATION_SC && atomic_state == STATE_FIRST);
  c_flush_sc_wait :
  cover property (flush && atomic_operation == OPERATION_SC
                  && (atomic_state == STATE_READ || atomic_state == STATE_WRITE_WAIT));
  c_flush_sc_result :
  cover property (flush && atomic_operation == OPERATION_SC && atomic_state == STATE_RESULT);
  c_flush_sc_retire :
  cover property (flush && atomic_operation == OPERATION_SC && atomic_state == STATE_RETIRE);
  c_flush_io_first :
  cover property (flush && atomic_operation == OPERATION_IO && atomic_state == STATE_FIRST);
  c_flush_io_read :
  cover property (flush && atomic_operation == OPERATION_IO && atomic_state == STATE_READ);
  c_flush_io_result :
  cover property (flush && atomic_operation == OPERATION_IO && atomic_state == STATE_RESULT);
  c_flush_io_retire :
  cover property (flush && atomic_operation == OPERATION_IO && atomic_state == STATE_RETIRE);

  // every AMO function at both sizes
  c_amo_swap_word :
  cover property (amo_word[AMO_SWAP]);
  c_amo_add_word :
  cover property (amo_word[AMO_ADD]);
  c_amo_xor_word :
  cover property (amo_word[AMO_XOR]);
  c_amo_and_word :
  cover property (amo_word[AMO_AND]);
  c_amo_or_word :
  cover property (amo_word[AMO_OR]);
  c_amo_min_word :
  cover property (amo_word[AMO_MIN]);
  c_amo_max_word :
  cover property (amo_word[AMO_MAX]);
  c_amo_minu_word :
  cover property (amo_word[AMO_MINU]);
  c_amo_maxu_word :
  cover property (amo_word[AMO_MAXU]);
  c_amo_swap_double :
  cover property (amo_double[AMO_SWAP]);
  c_amo_add_double :
  cover property (amo_double[AMO_ADD]);
  c_amo_xor_double :
  cover property (amo_double[AMO_XOR]);
  c_amo_and_double :
  cover property (amo_double[AMO_AND]);
  c_amo_or_double :
  cover property (amo_double[AMO_OR]);
  c_amo_min_double :
  cover property (amo_double[AMO_MIN]);
  c_amo_max_double :
  cover property (amo_double[AMO_MAX]);
  c_amo_minu_double :
  cover property (amo_double[AMO_MINU]);
  c_amo_maxu_double :
  cover property (amo_double[AMO_MAXU]);

  // replays and kills
  c_kill_one_after_replay :
  cover property (replay_1_q && kill_inclusive && core_els_kill_i.rob == replay_rob_1_q);
  c_kill_two_after_replay :
  cover property (replay_2_q && kill_inclusive && core_els_kill_i.rob == replay_rob_2_q);
  c_kill_drops_replay :
  cover property (((violation_any | order_loss_mask) & order_entry_killed) != '0);
  c_replay_behind_outstanding :
  cover property (order_outstanding && ((violation_any | order_loss_mask) != '0) && !order_pick_valid);

  // other meeting rules
  c_search_meets_s3 :
  cover property (search_meets_s3);
  c_control_write_with_load :
  cover property (csr_els_request_i.valid && csr_els_request_i.write && els_csr_ready_o
                  && csr_els_request_i.address == '0 && load_in_flight);
  c_sequencer_before_replay :
  cover property (atomic_load_queue_result_q.valid && (load_queue_ready != '0));
  c_group_with_kill :
  cover property (group_valid && kill_any);
  c_commit_with_kill :
  cover property ((core_els_commit_i.loads != '0 || core_els_commit_i.stores != '0) && kill_any);
  c_drain_with_kill :
  cover property (els_memory_drain_o.valid && memory_els_drain_ready_i && kill_any);
  c_data_write_at_l3_read :
  cover property (|data_write_at_l3);
  c_s3_with_fill_wake :
  cover property (store_s3_write && fill_for_parked);
  c_flush_after_acceptance :
  cover property (flush && atomic_irrevocable_q.valid);
  c_kill_at_acceptance :
  cover property (first_acceptance && core_els_kill_i.valid && !flush);
  c_flush_at_acceptance :
  cover property (first_acceptance && flush);

  // first cycle after reset
  c_first_cycle_register :
  cover property (first_cycle && csr_els_request_i.valid);
  c_first_cycle_full_group :
  cover property (first_cycle && group_full);
  c_second_cycle_every_pipe :
  cover property (second_cycle_q && every_pipe_issues);

endmodule : els_cover_points

bind els_top els_cover_points u_cover_points (
  .clk_i                           (clk_i),
  .rst_ni                          (rst_sync_n),
  .core_els_dispatch_i             (core_els_dispatch_i),
  .core_els_load_issue_i           (core_els_load_issue_i),
  .core_els_store_issue_i          (core_els_store_issue_i),
  .core_els_store_data_i           (core_els_store_data_i),
  .core_els_commit_i               (core_els_commit_i),
  .core_els_kill_i                 (core_els_kill_i),
  .els_core_replay_o               (els_core_replay_o),
  .memory_els_load_response_i      (memory_els_load_response_i),
  .memory_els_wake_i               (memory_els_wake_i),
  .memory_els_line_loss_i          (memory_els_line_loss_i),
  .els_memory_drain_o              (els_memory_drain_o),
  .memory_els_drain_ready_i        (memory_els_drain_ready_i),
  .els_memory_nonspec_request_o    (els_memory_nonspec_request_o),
  .memory_els_nonspec_ready_i      (memory_els_nonspec_ready_i),
  .els_memory_reservation_hold_o   (els_memory_reservation_hold_o),
  .csr_els_request_i               (csr_els_request_i),
  .els_csr_ready_o                 (els_csr_ready_o),
  .dispatch_status_q               (dispatch_status_q),
  .load_queue_head_q               (load_queue_head_q),
  .store_queue_head_q              (store_queue_head_q),
  .load_queue_load_pipe_static_l1  (load_queue_load_pipe_static_l1),
  .load_queue_load_pipe_slot_l1    (load_queue_load_pipe_slot_l1),
  .load_pipe_store_queue_search_l2 (load_pipe_store_queue_search_l2),
  .store_queue_load_pipe_search_l2 (store_queue_load_pipe_search_l2),
  .store_queue_load_pipe_entry_l3  (store_queue_load_pipe_entry_l3),
  .load_pipe_load_queue_write_l3   (load_pipe_load_queue_write_l3),
  .store_queue_store_pipe_static_s1(store_queue_store_pipe_static_s1),
  .store_queue_store_pipe_slot_s1  (store_queue_store_pipe_slot_s1),
  .store_pipe_store_queue_write_s3 (store_pipe_store_queue_write_s3),
  .store_queue_data_valid_q        (store_queue_data_valid_q),
  .load_queue_order_violation_s4   (load_queue_order_violation_s4),
  .load_queue_atomic_head_q        (load_queue_atomic_head_q),
  .store_queue_atomic_head_q       (store_queue_atomic_head_q),
  .atomic_load_queue_result_q      (atomic_load_queue_result_q),
  .atomic_irrevocable_q            (atomic_irrevocable_q),
  .csr_config_q                    (csr_config_q),
  .load_queue_valid                (u_load_queue.valid_q),
  .load_queue_performed            (u_load_queue.performed_q),
  .load_queue_address_valid        (u_load_queue.address_valid_q),
  .load_queue_static               (u_load_queue.static_q),
  .load_queue_access               (u_load_queue.access_q),
  .load_queue_park                 (u_load_queue.park_q),
  .load_queue_ready                (u_load_queue.u_park.ready),
  .order_entry_killed              (u_order.entry_killed),
  .order_loss_mask                 (u_order.loss_mask_q),
  .order_outstanding               (u_order.outstanding_q),
  .order_pick_valid                (u_order.pick_valid),
  .atomic_state                    (u_atomic.state_q),
  .atomic_operation                (u_atomic.operation_q.operation),
  .atomic_start                    (u_atomic.start),
  .atomic_reservation_valid        (u_atomic.reservation_valid_q),
  .atomic_reservation_line         (u_atomic.reservation_line_q)
);
