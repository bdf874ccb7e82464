// ============================================================================
// ebr_event_collector.sv : wrong-path event filter and oldest pick
// ============================================================================

module ebr_event_collector
  import ebr_config_pkg::*;
  import ebr_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Event ports
  input event_t [EVENT_PORTS-1:0] core_collector_event_e1,

  // Configuration and branch state
  input collector_config_t csr_collector_config_q,
  input branch_position_t  boq_oldest_unresolved_q,

  // Recovery decided in R2
  input recovery_t      resolve_recovery_r2,
  input branch_record_t boq_resolve_record_r2,
  input logic           rob_flush,

  // Taken event and statistics
  output accepted_event_t                     collector_early_event_e1,
  output logic                                collector_csr_false_alarm_q,
  output logic            [EVENT_COUNT_W-1:0] collector_csr_dropped_q
);

  // ==========================================================================
  // Types
  // ==========================================================================
  localparam int unsigned NESTED_SOURCE = EVENT_PORTS;
  localparam int unsigned HISTORY_DEPTH = 2;

  typedef struct packed {
    logic valid;
    rob_t rob;
  } recovery_position_t;

  typedef struct packed {
    logic                        valid;
    rob_t                        rob;
    pc_t                         pc;
    logic [FOLDED_HISTORY_W-1:0] folded_history;
  } nested_event_t;

  // ==========================================================================
  // Recovery history
  // ==========================================================================
  // A recovery that meets a flush in R2 is cancelled by the arbiter, and it
  // is ignored here too so that no stale kill can drop or count an event.
  logic                                   recovery_decided_r2;
  recovery_position_t [HISTORY_DEPTH-1:0] recovery_history_q;

  assign recovery_decided_r2 = resolve_recovery_r2.valid & ~rob_flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recovery_history_q <= '0;
    end else begin
      recovery_history_q[0].valid <= recovery_decided_r2;
      if (recovery_decided_r2) begin
        recovery_history_q[0].rob <= resolve_recovery_r2.rob;
      end
      recovery_history_q[1] <= recovery_history_q[0];
    end
  end

  // ==========================================================================
  // Mispredict under mispredict
  // ==========================================================================
  logic                            oldest_valid_q;
  tag_t                            oldest_tag_q;
  logic                            oldest_changed;
  logic                            nested_qualifies_r2;
  logic          [THRESHOLD_W-1:0] nested_count_q;
  logic          [THRESHOLD_W-1:0] nested_count_base;
  logic          [  THRESHOLD_W:0] nested_count_next;
  logic                            nested_raise_r2;
  nested_event_t                   nested_event_q;

  assign oldest_changed = (boq_oldest_unresolved_q.valid != oldest_valid_q)
                        | (boq_oldest_unresolved_q.valid
                           & (boq_oldest_unresolved_q.tag != oldest_tag_q));

  assign nested_qualifies_r2 = recovery_decided_r2
                             & ~resolve_recovery_r2.early
                             & boq_oldest_unresolved_q.valid
                             & tag_older(
    boq_oldest_unresolved_q.tag, resolve_recovery_r2.tag
  );

  assign nested_count_base = oldest_changed ? '0 : nested_count_q;
  assign nested_count_next = {1'b0, nested_count_base} + (THRESHOLD_W + 1)'(nested_qualifies_r2);

  // Reaching the threshold is tested with greater-or-equal, so a threshold
  // lowered below a running count fires on the next qualifying recovery.
  assign nested_raise_r2 = nested_qualifies_r2
                         & (nested_count_next >= {1'b0, csr_collector_config_q.nested_threshold});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_valid_q <= 1'b0;
      oldest_tag_q   <= '0;
      nested_count_q <= '0;
    end else begin
      oldest_valid_q <= boq_oldest_unresolved_q.valid;
      if (boq_oldest_unresolved_q.valid) begin
        oldest_tag_q <= boq_oldest_unresolved_q.tag;
      end
      if (nested_raise_r2) begin
        nested_count_q <= '0;
      end else begin
        nested_count_q <= nested_count_next[THRESHOLD_W-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nested_event_q <= '0;
    end else begin
      nested_event_q.valid <= nested_raise_r2;
      if (nested_raise_r2) begin
        nested_event_q.rob            <= resolve_recovery_r2.rob;
        nested_event_q.pc             <= boq_resolve_record_r2.pc;
        nested_event_q.folded_history <= boq_resolve_record_r2.folded_history;
      end
    end
  end

  // ==========================================================================
  // E1 sources
  // ==========================================================================
  event_t [EVENT_SOURCES-1:0] source_e1;

  always_comb begin
    for (int port = 0; port < EVENT_PORTS; port++) begin
      source_e1[port] = core_collector_event_e1[port];
    end
    source_e1[NESTED_SOURCE]                = '0;
    source_e1[NESTED_SOURCE].valid          = nested_event_q.valid;
    source_e1[NESTED_SOURCE].event_class    = EVENT_MISPREDICT_NESTED;
    source_e1[NESTED_SOURCE].rob            = nested_event_q.rob;
    source_e1[NESTED_SOURCE].pc             = nested_event_q.pc;
    source_e1[NESTED_SOURCE].folded_history = nested_event_q.folded_history;
  end

  // ==========================================================================
  // E1 filters
  // ==========================================================================
  // The squash by this cycle's R2 recovery is left out of the pick, to keep
  // the late R2 result off the table index path. It drops every event younger
  // than the recovery's branch, so the oldest candidate is kept exactly when
  // any candidate is, and then it is also the oldest kept event.
  logic [EVENT_SOURCES-1:0] class_accepted;
  logic [EVENT_SOURCES-1:0] limit_accepted;
  logic [EVENT_SOURCES-1:0] history_squashed;
  logic [EVENT_SOURCES-1:0] current_squashed;
  logic [EVENT_SOURCES-1:0] no_older_branch;
  logic [EVENT_SOURCES-1:0] candidate_e1;
  logic [EVENT_SOURCES-1:0] kept_e1;
  logic [EVENT_SOURCES-1:0] left_e1;

  // The 64-bit limit compare is built as a tree of (less, equal) pairs,
  // because synthesis otherwise chains it from bit to bit on the port path.
  function automatic logic address_below(input logic [ADDRESS_W-1:0] address,
                                         input logic [ADDRESS_W-1:0] limit);
    logic [ADDRESS_W-1:0] less;
    logic [ADDRESS_W-1:0] equal;
    less  = ~address & limit;
    equal = ~(address ^ limit);
    for (int span = 1; span < ADDRESS_W; span *= 2) begin
      for (int low = 0; low + span < ADDRESS_W; low += 2 * span) begin
        less[low]  = less[low+span] | (equal[low+span] & less[low]);
        equal[low] = equal[low+span] & equal[low];
      end
    end
    return less[0];
  endfunction

  always_comb begin
    for (int source = 0; source < EVENT_SOURCES; source++) begin
      class_accepted[source] = csr_collector_config_q.class_enable[source_e1[source].event_class];
      if (source != NESTED_SOURCE && source_e1[source].event_class == EVENT_MISPREDICT_NESTED) begin
        class_accepted[source] = 1'b0;
      end

      case (source_e1[source].event_class)
        EVENT_NULL_PAGE: begin
          limit_accepted[source] =
            address_below(source_e1[source].address, csr_collector_config_q.null_page_limit);
        end
        EVENT_TLB_MISSES: begin
          limit_accepted[source] = source_e1[source].tlb_misses
                                 >= csr_collector_config_q.tlb_threshold;
        end
        default: begin
          limit_accepted[source] = 1'b1;
        end
      endcase

      history_squashed[source] = 1'b0;
      for (int depth = 0; depth < HISTORY_DEPTH; depth++) begin
        if (recovery_history_q[depth].valid && rob_older(
            recovery_history_q[depth].rob, source_e1[source].rob
          )) begin
          history_squashed[source] = 1'b1;
        end
      end

      current_squashed[source] = recovery_decided_r2 &
        rob_older(resolve_recovery_r2.rob, source_e1[source].rob);

      no_older_branch[source] = ~boq_oldest_unresolved_q.valid | ~rob_older(
        boq_oldest_unresolved_q.rob, source_e1[source].rob);

      candidate_e1[source] = source_e1[source].valid & class_accepted[source]
                           & limit_accepted[source] & ~history_squashed[source];
      kept_e1[source] = candidate_e1[source] & ~current_squashed[source];
      left_e1[source] = kept_e1[source] & ~rob_flush;
    end
  end

  // ==========================================================================
  // Oldest pick
  // ==========================================================================
  // Ages are compared pairwise in parallel with the filters. Of two events at
  // one ROB index the lower source number wins.
  logic [EVENT_SOURCES-1:0][EVENT_SOURCES-1:0] beats;
  logic [EVENT_SOURCES-1:0]                    pick_onehot;

  always_comb begin
    for (int first = 0; first < EVENT_SOURCES; first++) begin
      for (int second = 0; second < EVENT_SOURCES; second++) begin
        if (first < second) begin
          beats[first][second] = ~rob_older(source_e1[second].rob, source_e1[first].rob);
        end else if (first > second) begin
          beats[first][second] = rob_older(source_e1[first].rob, source_e1[second].rob);
        end else begin
          beats[first][second] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int first = 0; first < EVENT_SOURCES; first++) begin
      pick_onehot[first] = candidate_e1[first];
      for (int second = 0; second < EVENT_SOURCES; second++) begin
        if (candidate_e1[second] && !beats[first][second]) begin
          pick_onehot[first] = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Taken event
  // ==========================================================================
  // The valid and the false alarm do not wait for the pick. The oldest kept
  // event has an older unresolved branch exactly when every kept event has
  // one, so the copy is compared with each source on its own.
  accepted_event_t [EVENT_SOURCES-1:0] source_fields;
  accepted_event_t                     picked_e1;
  logic                                any_kept;
  logic                                any_false_alarm;
  logic                                false_alarm_e1;

  always_comb begin
    for (int source = 0; source < EVENT_SOURCES; source++) begin
      source_fields[source].valid          = 1'b0;
      source_fields[source].event_class    = source_e1[source].event_class;
      source_fields[source].rob            = source_e1[source].rob;
      source_fields[source].pc             = source_e1[source].pc;
      source_fields[source].folded_history = source_e1[source].folded_history;
    end
  end

  always_comb begin
    picked_e1 = '0;
    for (int source = 0; source < EVENT_SOURCES; source++) begin
      picked_e1 = picked_e1 |
        (source_fields[source] & {$bits(accepted_event_t) {pick_onehot[source]}});
    end
  end

  assign any_kept        = |kept_e1;
  assign any_false_alarm = |(kept_e1 & no_older_branch);

  always_comb begin
    collector_early_event_e1       = picked_e1;
    collector_early_event_e1.valid = any_kept & ~any_false_alarm & ~rob_flush;
  end

  assign false_alarm_e1 = any_false_alarm & ~rob_flush;

  // ==========================================================================
  // Dropped count
  // ==========================================================================
  logic [EVENT_COUNT_W-1:0] left_count;
  logic [EVENT_COUNT_W-1:0] dropped_e1;

  always_comb begin
    left_count = '0;
    for (int source = 0; source < EVENT_SOURCES; source++) begin
      left_count = left_count + EVENT_COUNT_W'(left_e1[source]);
    end
    dropped_e1 = (left_count == '0) ? '0 : left_count - EVENT_COUNT_W'(1);
  end

  // ==========================================================================
  // Statistics
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      collector_csr_false_alarm_q <= 1'b0;
      collector_csr_dropped_q     <= '0;
    end else begin
      collector_csr_false_alarm_q <= false_alarm_e1;
      collector_csr_dropped_q     <= dropped_e1;
    end
  end

endmodule : ebr_event_collector
