// ============================================================================
// ebr_early_recovery.sv : distance predictor and early-recovery control
// ============================================================================

module ebr_early_recovery
  import ebr_config_pkg::*;
  import ebr_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Accepted event and configuration
  input accepted_event_t   collector_early_event_e1,
  input collector_config_t csr_early_config_q,

  // Rename log
  input  rob_t       walker_early_rob_head_q,
  output rob_t       early_walker_rob_e2,
  input  log_entry_t walker_early_entry_e2,

  // Branch order queue
  output tag_t           early_boq_tag_e2,
  input  branch_record_t boq_early_record_e2,
  input  branch_state_e  boq_early_state_e2,
  input  tag_mask_t      boq_live_q,
  input  branch_record_t boq_resolve_record_r2,

  // Resolution arbiter
  input  recovery_t                      resolve_recovery_r2,
  input  marked_resolution_t [PORTS-1:0] resolve_early_marked_r1,
  input  logic                           rob_flush,
  output early_candidate_t               early_resolve_candidate_q,

  // Statistics
  output logic early_csr_no_record_q
);

  // ==========================================================================
  // Types and constants
  // ==========================================================================
  localparam int unsigned ENTRY_W = DISTANCE_W + CONFIDENCE_W;
  localparam int unsigned PREDICT_CONFIDENCE = 2;
  localparam int unsigned TAG_SPAN = 2 ** TAG_INDEX_W;

  typedef logic [DISTANCE_INDEX_W-1:0] distance_index_t;
  typedef logic [TARGET_INDEX_W-1:0] target_index_t;
  typedef logic [DISTANCE_W-1:0] distance_t;
  typedef logic [CONFIDENCE_W-1:0] confidence_t;

  typedef enum logic [1:0] {
    RECORD_FREE    = 2'd0,
    RECORD_WAITING = 2'd1,
    RECORD_MARKED  = 2'd2,
    RECORD_WRITE   = 2'd3
  } record_state_e;

  typedef struct packed {
    distance_index_t index;
    rob_t            event_rob;
    distance_entry_t lookup;
    tag_t            marked_tag;
    distance_entry_t update;
    logic            target_write;
    pc_t             target;
  } event_record_t;

  typedef struct packed {
    rob_t            rob;
    distance_index_t index;
    logic            enable;
  } lookup_t;


  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic confidence_t confidence_up(input confidence_t value);
    return (value == '1) ? value : value + 1'b1;
  endfunction

  function automatic confidence_t confidence_down(input confidence_t value);
    return (value == '0) ? value : value - 1'b1;
  endfunction

  function automatic distance_entry_t train_squash(
    input distance_entry_t old, input distance_t distance, input logic same_distance);
    distance_entry_t result;
    result.valid = 1'b1;
    if (!old.valid) begin
      result.distance   = distance;
      result.confidence = CONFIDENCE_W'(1);
    end else if (same_distance) begin
      result.distance   = old.distance;
      result.confidence = confidence_up(old.confidence);
    end else if (old.confidence == '0) begin
      result.distance   = distance;
      result.confidence = '0;
    end else begin
      result.distance   = old.distance;
      result.confidence = old.confidence - 1'b1;
    end
    return result;
  endfunction

  function automatic rob_t rob_back(input rob_t from, input distance_t step);
    rob_t result;
    if ({1'b0, from.index} >= (ROB_INDEX_W + 1)'(step)) begin
      result.index = ROB_INDEX_W'({1'b0, from.index} - (ROB_INDEX_W + 1)'(step));
      result.wrap  = from.wrap;
    end else begin
      result.index = ROB_INDEX_W'({1'b0, from.index} + (ROB_INDEX_W + 1)'(ROB_ENTRIES)
                                  - (ROB_INDEX_W + 1)'(step));
      result.wrap = ~from.wrap;
    end
    return result;
  endfunction

  // Tells whether the low DISTANCE_W bits of rob_distance(branch, event) equal
  // the distance, with the subtraction on the event side. The recovery's
  // branch arrives late, so it meets only the final compare.
  function automatic logic distance_matches(input rob_t branch, input rob_t event_rob,
                                            input distance_t distance);
    distance_t same_lap;
    distance_t other_lap;
    same_lap  = DISTANCE_W'(event_rob.index - distance);
    other_lap = DISTANCE_W'(event_rob.index + DISTANCE_W'(ROB_ENTRIES) - distance);
    return (branch.wrap == event_rob.wrap) ? (branch.index == same_lap)
                                           : (branch.index == other_lap);
  endfunction

  function automatic logic indirect_kind(input branch_kind_e kind);
    return (kind == KIND_INDIRECT) || (kind == KIND_RETURN);
  endfunction

  // ==========================================================================
  // Record state
  // ==========================================================================
  record_state_e [EVENT_RECORDS-1:0] record_state_q;
  record_state_e [EVENT_RECORDS-1:0] record_state_d;
  event_record_t [EVENT_RECORDS-1:0] record_q;
  event_record_t [EVENT_RECORDS-1:0] record_d;

  logic          [EVENT_RECORDS-1:0] record_load;
  logic          [EVENT_RECORDS-1:0] record_free;
  logic          [EVENT_RECORDS-1:0] record_write_waiting;
  logic                              records_busy;
  logic                              write_waiting;

  always_comb begin
    for (int record = 0; record < EVENT_RECORDS; record++) begin
      record_free[record]          = record_state_q[record] == RECORD_FREE;
      record_write_waiting[record] = record_state_q[record] == RECORD_WRITE;
    end
  end

  assign records_busy  = ~|record_free;
  assign write_waiting = |record_write_waiting;

  // ==========================================================================
  // Training write select
  // ==========================================================================
  // Oldest event first, lower record on a tie. Event numbers of waiting
  // writes can be stale, so the order may not be total; the lowest waiting
  // record then goes instead to keep the writes moving.
  logic          [EVENT_RECORDS-1:0][EVENT_RECORDS-1:0] write_beats;
  logic          [EVENT_RECORDS-1:0]                    oldest_write;
  logic          [EVENT_RECORDS-1:0]                    lowest_write;
  logic          [EVENT_RECORDS-1:0]                    write_onehot;
  event_record_t                                        write_record;

  always_comb begin
    for (int record = 0; record < EVENT_RECORDS; record++) begin
      for (int other = 0; other < EVENT_RECORDS; other++) begin
        if (other < record) begin
          write_beats[record][other] =
            rob_older(record_q[record].event_rob, record_q[other].event_rob);
        end else if (other > record) begin
          write_beats[record][other] =
            ~rob_older(record_q[other].event_rob, record_q[record].event_rob);
        end else begin
          write_beats[record][other] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int record = 0; record < EVENT_RECORDS; record++) begin
      oldest_write[record] = record_write_waiting[record];
      for (int other = 0; other < EVENT_RECORDS; other++) begin
        oldest_write[record] &= ~record_write_waiting[other] | write_beats[record][other];
      end
    end

    lowest_write = '0;
    for (int record = EVENT_RECORDS - 1; record >= 0; record--) begin
      if (record_write_waiting[record]) begin
        lowest_write = EVENT_RECORDS'(1) << record;
      end
    end

    write_onehot = (|oldest_write) ? oldest_write : lowest_write;
  end

  always_comb begin
    write_record = '0;
    for (int record = 0; record < EVENT_RECORDS; record++) begin
      write_record |= record_q[record] & {$bits(event_record_t) {write_onehot[record]}};
    end
  end

  // ==========================================================================
  // E1: table port
  // ==========================================================================
  // A lookup takes the port, unless every record is busy and a write waits:
  // that write then goes and the event is lost, because otherwise a steady
  // stream of events could hold every record forever.
  distance_index_t lookup_index_e1;
  target_index_t   lookup_target_index_e1;
  logic            lookup_e1;
  logic            write_e1;

  assign lookup_index_e1        = distance_index_t'(collector_early_event_e1.pc[10:1]
                                                    ^ collector_early_event_e1.folded_history);
  assign lookup_target_index_e1 = lookup_index_e1[TARGET_INDEX_W-1:0];

  assign lookup_e1 = collector_early_event_e1.valid & ~(records_busy & write_waiting) & ~rob_flush;

  // Port controls with the event valid last
  // The event valid is formed behind this cycle's recovery in the collector.
  // The write is therefore written out for each value of the valid and picked
  // by it at the end. The write goes when one waits and no lookup takes the
  // port. The table index comes from the pick and meets only the last mux of
  // each address.
  logic event_valid_e1;
  logic event_write_e1;
  logic idle_write_e1;
  logic event_target_write_e1;
  logic idle_target_write_e1;

  assign event_valid_e1        = collector_early_event_e1.valid;
  assign event_write_e1        = write_waiting & records_busy & ~rob_flush;
  assign idle_write_e1         = write_waiting & ~rob_flush;
  assign event_target_write_e1 = event_write_e1 & write_record.target_write;
  assign idle_target_write_e1  = idle_write_e1 & write_record.target_write;

  assign write_e1              = event_valid_e1 ? event_write_e1 : idle_write_e1;

  // ==========================================================================
  // Valid bit updates
  // ==========================================================================
  // A table write sets its valid bit one cycle later, so the late write
  // enable loads two flops instead of reaching every valid bit. The bits are
  // read only in E2, and a lookup never shares its E1 cycle with a write, so
  // every lookup still sees exactly the writes made before its E1.
  logic            valid_update_q;
  logic            valid_update_target_q;
  distance_index_t valid_update_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_update_q        <= 1'b0;
      valid_update_target_q <= 1'b0;
    end else begin
      valid_update_q        <= write_e1;
      valid_update_target_q <= write_e1 & write_record.target_write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_waiting) begin
      valid_update_index_q <= write_record.index;
    end
  end

  // ==========================================================================
  // Distance table
  // ==========================================================================
  logic            [DISTANCE_ENTRIES-1:0] distance_valid_q;
  logic            [         ENTRY_W-1:0] distance_read_e2;
  logic                                   distance_ram_enable;
  distance_index_t                        distance_ram_address;

  assign distance_ram_enable  = ~rob_flush & (event_valid_e1 | write_waiting);
  assign distance_ram_address = write_e1 ? write_record.index : lookup_index_e1;

  ebr_ram_1rw #(
    .DEPTH (DISTANCE_ENTRIES),
    .WIDTH (ENTRY_W),
    .MACROS(CHECKPOINT_MACROS)
  ) u_distance_table (
    .clk_i       (clk_i),
    .enable_i    (distance_ram_enable),
    .write_i     (write_e1),
    .address_i   (distance_ram_address),
    .write_data_i({write_record.update.distance, write_record.update.confidence}),
    .read_data_o (distance_read_e2)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      distance_valid_q <= '0;
    end else if (valid_update_q) begin
      distance_valid_q[valid_update_index_q] <= 1'b1;
    end
  end

  // ==========================================================================
  // Indirect-target table
  // ==========================================================================
  logic          [TARGET_ENTRIES-1:0] target_valid_q;
  pc_t                                target_read_e2;
  logic                               target_write_e1;
  logic                               target_ram_enable;
  target_index_t                      target_ram_address;

  assign target_write_e1 = event_valid_e1 ? event_target_write_e1 : idle_target_write_e1;
  assign target_ram_enable  = event_valid_e1
      ? ~rob_flush & (~(records_busy & write_waiting) | write_record.target_write)
      : idle_target_write_e1;
  assign target_ram_address = target_write_e1 ? write_record.index[TARGET_INDEX_W-1:0]
                                              : lookup_target_index_e1;

  ebr_ram_1rw #(
    .DEPTH (TARGET_ENTRIES),
    .WIDTH (PC_W),
    .MACROS(CHECKPOINT_MACROS)
  ) u_target_table (
    .clk_i       (clk_i),
    .enable_i    (target_ram_enable),
    .write_i     (target_write_e1),
    .address_i   (target_ram_address),
    .write_data_i(write_record.target),
    .read_data_o (target_read_e2)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_valid_q <= '0;
    end else if (valid_update_target_q) begin
      target_valid_q[valid_update_index_q[TARGET_INDEX_W-1:0]] <= 1'b1;
    end
  end

  // ==========================================================================
  // E1 to E2 register
  // ==========================================================================
  // The enable travels with the event, so a register write after E1 does not
  // change what happens to it. The fields are loaded every cycle and read
  // only after a lookup, which keeps the late event valid off their enables.
  logic    lookup_valid_e2_q;
  lookup_t lookup_e2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_e2_q <= 1'b0;
    end else begin
      lookup_valid_e2_q <= lookup_e1;
    end
  end

  always_ff @(posedge clk_i) begin
    lookup_e2_q.rob    <= collector_early_event_e1.rob;
    lookup_e2_q.index  <= lookup_index_e1;
    lookup_e2_q.enable <= csr_early_config_q.early_enable;
  end

  // ==========================================================================
  // E2: valid bits
  // ==========================================================================
  // The valid bits are read in E2 from the registered index
  logic distance_valid_e2;
  logic target_valid_e2;

  assign distance_valid_e2 = distance_valid_q[lookup_e2_q.index];
  assign target_valid_e2   = target_valid_q[lookup_e2_q.index[TARGET_INDEX_W-1:0]];

  // ==========================================================================
  // E2: entry check and target position
  // ==========================================================================
  // The RAM output is undefined after idle cycles, so the entry is forced to
  // zero whenever no valid entry was looked up. The target position takes
  // the distance masked by the lookup alone, to keep the valid-bit read off
  // the walker and queue reads. It can differ only when the entry is not
  // valid, and then nothing is predicted.
  distance_entry_t entry_e2;
  distance_t       read_distance_e2;
  logic            predict_e2;
  rob_t            target_rob_e2;
  logic            in_window_e2;

  always_comb begin
    entry_e2.valid      = lookup_valid_e2_q & distance_valid_e2;
    entry_e2.distance   = distance_read_e2[ENTRY_W-1:CONFIDENCE_W] & {DISTANCE_W{entry_e2.valid}};
    entry_e2.confidence = distance_read_e2[CONFIDENCE_W-1:0] & {CONFIDENCE_W{entry_e2.valid}};
  end

  assign read_distance_e2 = distance_read_e2[ENTRY_W-1:CONFIDENCE_W]
                          & {DISTANCE_W{lookup_valid_e2_q}};

  assign predict_e2 = entry_e2.valid & lookup_e2_q.enable
                    & (entry_e2.confidence >= CONFIDENCE_W'(PREDICT_CONFIDENCE));

  assign target_rob_e2 = rob_back(lookup_e2_q.rob, read_distance_e2);
  assign early_walker_rob_e2 = target_rob_e2;

  assign in_window_e2 = (read_distance_e2 != '0)
                      & ((ROB_INDEX_W + 1)'(read_distance_e2) < (ROB_INDEX_W + 1)'(ROB_ENTRIES))
                      & ~rob_older(
    target_rob_e2, walker_early_rob_head_q
  ) & ~rob_older(
    lookup_e2_q.rob, walker_early_rob_head_q
  );

  // ==========================================================================
  // E2: target branch and new path
  // ==========================================================================
  logic [TAG_SPAN-1:0] live_span_e2;
  logic                squashed_e2;
  logic                path_valid_e2;
  logic                new_taken_e2;
  pc_t                 new_target_e2;
  logic                eligible_e2;

  assign early_boq_tag_e2 = walker_early_entry_e2.tag;

  // Tag numbers past TAGS read as not live
  assign live_span_e2 = TAG_SPAN'(boq_live_q);

  assign squashed_e2 = resolve_recovery_r2.valid & rob_older(
    resolve_recovery_r2.rob, lookup_e2_q.rob
  );

  always_comb begin
    path_valid_e2 = 1'b0;
    new_taken_e2  = 1'b1;
    new_target_e2 = target_read_e2;
    case (boq_early_record_e2.kind)
      KIND_CONDITIONAL: begin
        path_valid_e2 = 1'b1;
        new_taken_e2  = ~boq_early_record_e2.current_taken;
        new_target_e2 = boq_early_record_e2.current_target;
      end
      KIND_INDIRECT, KIND_RETURN: begin
        path_valid_e2 = target_valid_e2;
      end
      default: begin
        path_valid_e2 = 1'b0;
      end
    endcase
  end

  assign eligible_e2 = predict_e2 & in_window_e2
                     & walker_early_entry_e2.branch
                     & live_span_e2[walker_early_entry_e2.tag.index]
                     & (boq_early_state_e2 == STATE_UNRESOLVED)
                     & path_valid_e2
                     & ~squashed_e2
                     & ~rob_flush;

  // ==========================================================================
  // E2: record allocation
  // ==========================================================================
  logic [EVENT_RECORDS-1:0] allocate_onehot_e2;
  logic [     RECORD_W-1:0] allocate_record_e2;
  logic                     allocate_e2;
  logic                     no_record_e2;

  always_comb begin
    allocate_onehot_e2 = '0;
    allocate_record_e2 = '0;
    for (int record = EVENT_RECORDS - 1; record >= 0; record--) begin
      if (record_free[record]) begin
        allocate_onehot_e2 = EVENT_RECORDS'(1) << record;
        allocate_record_e2 = RECORD_W'(record);
      end
    end
  end

  assign allocate_e2  = lookup_valid_e2_q & ~records_busy & ~rob_flush;

  assign no_record_e2 = lookup_valid_e2_q & records_busy & ~rob_flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_csr_no_record_q <= 1'b0;
    end else begin
      early_csr_no_record_q <= no_record_e2;
    end
  end

  // ==========================================================================
  // Candidate register
  // ==========================================================================
  logic             candidate_valid_q;
  early_candidate_t candidate_e2;
  early_candidate_t candidate_q;

  always_comb begin
    candidate_e2.valid        = eligible_e2;
    candidate_e2.tag          = walker_early_entry_e2.tag;
    candidate_e2.event_rob    = lookup_e2_q.rob;
    candidate_e2.record_valid = ~records_busy;
    candidate_e2.record       = allocate_record_e2;
    candidate_e2.taken        = new_taken_e2;
    candidate_e2.target       = new_target_e2;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_valid_q <= 1'b0;
    end else begin
      candidate_valid_q <= eligible_e2;
    end
  end

  // The fields are loaded at every lookup, so the late eligible check drives
  // the valid flop alone
  always_ff @(posedge clk_i) begin
    if (lookup_valid_e2_q) begin
      candidate_q <= candidate_e2;
    end
  end

  always_comb begin
    early_resolve_candidate_q       = candidate_q;
    early_resolve_candidate_q.valid = candidate_valid_q;
  end

  // ==========================================================================
  // Record update
  // ==========================================================================
  // Outcomes are taken in their own stage (R2 for a recovery, R1 for a marked
  // result). Both marked and squashed tags are live, so a plain age compare
  // with the winner stands in for the squash mask bit.
  logic            [EVENT_RECORDS-1:0] own_recovery;
  logic            [EVENT_RECORDS-1:0] event_squashed;
  logic            [EVENT_RECORDS-1:0] event_committed;
  logic            [EVENT_RECORDS-1:0] marked_squashed;
  logic            [EVENT_RECORDS-1:0] marked_open;
  logic            [EVENT_RECORDS-1:0] write_done;
  logic            [EVENT_RECORDS-1:0] marked_match;
  logic            [EVENT_RECORDS-1:0] marked_correct;
  branch_kind_e                        marked_kind            [EVENT_RECORDS];
  pc_t                                 marked_target          [EVENT_RECORDS];
  logic                                recovery_r2;
  logic                                squash_target_write_r2;
  distance_entry_t                     allocate_update_e2;

  assign recovery_r2 = resolve_recovery_r2.valid & ~rob_flush;
  assign squash_target_write_r2 = ~resolve_recovery_r2.early & indirect_kind(
    boq_resolve_record_r2.kind
  );

  // Outcome of each record
  always_comb begin
    for (int record = 0; record < EVENT_RECORDS; record++) begin
      own_recovery[record]    = recovery_r2 & resolve_recovery_r2.early
                              & early_resolve_candidate_q.record_valid
                              & (early_resolve_candidate_q.record == RECORD_W'(record));
      event_squashed[record] = recovery_r2 &
        rob_older(resolve_recovery_r2.rob, record_q[record].event_rob);
      event_committed[record] = rob_older(record_q[record].event_rob, walker_early_rob_head_q);
      marked_squashed[record] = recovery_r2 &
        tag_older(resolve_recovery_r2.tag, record_q[record].marked_tag);
      marked_open[record]     = (record_state_q[record] == RECORD_MARKED)
                              & ~marked_squashed[record] & ~rob_flush;
      write_done[record]      = record_write_waiting[record] & write_onehot[record]
                              & (event_valid_e1 ? event_write_e1 : idle_write_e1);

      marked_match[record] = 1'b0;
      marked_correct[record] = 1'b0;
      marked_kind[record] = KIND_CONDITIONAL;
      marked_target[record] = '0;
      for (int port = PORTS - 1; port >= 0; port--) begin
        if (resolve_early_marked_r1[port].valid
            && (resolve_early_marked_r1[port].record == RECORD_W'(record))
            && (resolve_early_marked_r1[port].tag == record_q[record].marked_tag)) begin
          marked_match[record]   = 1'b1;
          marked_correct[record] = resolve_early_marked_r1[port].correct;
          marked_kind[record]    = resolve_early_marked_r1[port].kind;
          marked_target[record]  = resolve_early_marked_r1[port].target;
        end
      end
    end
  end

  // A record taken for an event that this cycle's recovery squashes is
  // trained at once
  assign allocate_update_e2 = train_squash(
    entry_e2,
    DISTANCE_W'(rob_distance(
      resolve_recovery_r2.rob, lookup_e2_q.rob
    )),
    distance_matches(
      resolve_recovery_r2.rob, lookup_e2_q.rob, entry_e2.distance)
  );

  // Next state
  always_comb begin
    record_state_d = record_state_q;
    record_d       = record_q;
    record_load    = '0;

    for (int record = 0; record < EVENT_RECORDS; record++) begin
      unique case (record_state_q[record])
        RECORD_FREE: begin
          if (allocate_e2 && allocate_onehot_e2[record]) begin
            record_state_d[record]        = squashed_e2 ? RECORD_WRITE : RECORD_WAITING;
            record_load[record]           = 1'b1;
            record_d[record].index        = lookup_e2_q.index;
            record_d[record].event_rob    = lookup_e2_q.rob;
            record_d[record].lookup       = entry_e2;
            record_d[record].update       = allocate_update_e2;
            record_d[record].target_write = squashed_e2 & squash_target_write_r2;
            record_d[record].target       = resolve_recovery_r2.target;
          end
        end

        RECORD_WAITING: begin
          if (own_recovery[record]) begin
            record_state_d[record]      = RECORD_MARKED;
            record_load[record]         = 1'b1;
            record_d[record].marked_tag = resolve_recovery_r2.tag;
          end else if (event_squashed[record]) begin
            record_state_d[record] = RECORD_WRITE;
            record_load[record] = 1'b1;
            record_d[record].update = train_squash(
              record_q[record].lookup,
              DISTANCE_W'(rob_distance(
                resolve_recovery_r2.rob, record_q[record].event_rob
              )),
              distance_matches(
                resolve_recovery_r2.rob,
                record_q[record].event_rob,
                record_q[record].lookup.distance)
            );
            record_d[record].target_write = squash_target_write_r2;
            record_d[record].target = resolve_recovery_r2.target;
          end else if (event_committed[record]) begin
            if (record_q[record].lookup.valid) begin
              record_state_d[record] = RECORD_WRITE;
              record_load[record] = 1'b1;
              record_d[record].update = record_q[record].lookup;
              record_d[record].update.confidence =
                confidence_down(record_q[record].lookup.confidence);
              record_d[record].target_write = 1'b0;
            end else begin
              record_state_d[record] = RECORD_FREE;
            end
          end
        end

        RECORD_MARKED: begin
          if (marked_squashed[record]) begin
            // A marked result at the same edge as its squash is ignored
            record_state_d[record] = RECORD_FREE;
          end
        end

        RECORD_WRITE: begin
          // Freed by its table write, below
        end
      endcase

      if (rob_flush) begin
        record_state_d[record] = RECORD_FREE;
      end
    end

    // Table writes and marked results come late, so they join last
    for (int record = 0; record < EVENT_RECORDS; record++) begin
      if (write_done[record]) begin
        record_state_d[record] = RECORD_FREE;
      end
      if (marked_open[record] && marked_match[record]) begin
        record_state_d[record] = RECORD_WRITE;
        record_load[record] = 1'b1;
        record_d[record].update = record_q[record].lookup;
        record_d[record].update.valid = 1'b1;
        record_d[record].update.confidence = marked_correct[record] ? confidence_up(
          record_q[record].lookup.confidence) : confidence_down(record_q[record].lookup.confidence);
        record_d[record].target_write = ~marked_correct[record] &
          indirect_kind(marked_kind[record]);
        record_d[record].target = marked_target[record];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_state_q <= {EVENT_RECORDS{RECORD_FREE}};
    end else begin
      record_state_q <= record_state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int record = 0; record < EVENT_RECORDS; record++) begin
      if (record_load[record]) begin
        record_q[record] <= record_d[record];
      end
    end
  end

endmodule : ebr_early_recovery
