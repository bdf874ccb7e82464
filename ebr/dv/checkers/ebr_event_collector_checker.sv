// ============================================================================
// ebr_event_collector_checker.sv : event collector assertions
// ============================================================================

module ebr_event_collector_checker
  import ebr_config_pkg::*;
  import ebr_pkg::*;
(
  input logic                                  clk_i,
  input logic                                  rst_ni,
  input event_t            [  EVENT_PORTS-1:0] core_collector_event_e1,
  input collector_config_t                     csr_collector_config_q,
  input branch_position_t                      boq_oldest_unresolved_q,
  input recovery_t                             resolve_recovery_r2,
  input branch_record_t                        boq_resolve_record_r2,
  input logic                                  rob_flush,
  input accepted_event_t                       collector_early_event_e1,
  input logic                                  collector_csr_false_alarm_q,
  input logic              [EVENT_COUNT_W-1:0] collector_csr_dropped_q
);

  // ==========================================================================
  // Age helpers
  // ==========================================================================
  // Indices are placed on a line twice the structure's size. Of two values
  // less than one size apart, the one further along (modulo the line) is younger.
  function automatic logic line_older(input int unsigned first, input int unsigned second,
                                      input int unsigned size);
    int unsigned gap;
    gap = (second + 2 * size - first) % (2 * size);
    return (gap != 0) && (gap < size);
  endfunction

  function automatic int unsigned rob_position(input rob_t rob);
    return rob.wrap ? ROB_ENTRIES + int'(rob.index) : int'(rob.index);
  endfunction

  function automatic int unsigned tag_position(input tag_t tag);
    return tag.wrap ? TAGS + int'(tag.index) : int'(tag.index);
  endfunction

  function automatic logic rob_before(input rob_t first, input rob_t second);
    return line_older(rob_position(first), rob_position(second), ROB_ENTRIES);
  endfunction

  function automatic logic tag_before(input tag_t first, input tag_t second);
    return line_older(tag_position(first), tag_position(second), TAGS);
  endfunction

  // ==========================================================================
  // Reference recoveries and nested counter
  // ==========================================================================
  logic                        model_decided;
  logic [                 1:0] model_recent_valid_q;
  rob_t [                 1:0] model_recent_rob_q;

  logic                        model_oldest_valid_q;
  tag_t                        model_oldest_tag_q;
  logic [       THRESHOLD_W:0] model_count_q;
  logic [       THRESHOLD_W:0] model_count;
  logic                        model_qualifies;
  logic                        model_raise;

  logic                        model_nested_valid_q;
  rob_t                        model_nested_rob_q;
  pc_t                         model_nested_pc_q;
  logic [FOLDED_HISTORY_W-1:0] model_nested_history_q;

  always_comb begin
    model_decided = resolve_recovery_r2.valid && !rob_flush;
    model_qualifies = model_decided && !resolve_recovery_r2.early
                   && boq_oldest_unresolved_q.valid
                   && tag_before(boq_oldest_unresolved_q.tag, resolve_recovery_r2.tag);

    model_count = model_count_q;
    if (boq_oldest_unresolved_q.valid != model_oldest_valid_q
        || (boq_oldest_unresolved_q.valid
            && boq_oldest_unresolved_q.tag != model_oldest_tag_q)) begin
      model_count = '0;
    end
    if (model_qualifies) begin
      model_count = model_count + 1'b1;
    end
    model_raise = model_qualifies
               && (model_count >= (THRESHOLD_W + 1)'(csr_collector_config_q.nested_threshold));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_recent_valid_q   <= '0;
      model_recent_rob_q     <= '0;
      model_oldest_valid_q   <= 1'b0;
      model_oldest_tag_q     <= '0;
      model_count_q          <= '0;
      model_nested_valid_q   <= 1'b0;
      model_nested_rob_q     <= '0;
      model_nested_pc_q      <= '0;
      model_nested_history_q <= '0;
    end else begin
      model_recent_valid_q   <= {model_recent_valid_q[0], model_decided};
      model_recent_rob_q     <= {model_recent_rob_q[0], resolve_recovery_r2.rob};
      model_oldest_valid_q   <= boq_oldest_unresolved_q.valid;
      model_oldest_tag_q     <= boq_oldest_unresolved_q.tag;
      model_count_q          <= model_raise ? '0 : model_count;
      model_nested_valid_q   <= model_raise;
      model_nested_rob_q     <= resolve_recovery_r2.rob;
      model_nested_pc_q      <= boq_resolve_record_r2.pc;
      model_nested_history_q <= boq_resolve_record_r2.folded_history;
    end
  end

  // ==========================================================================
  // Reference filters and pick
  // ==========================================================================
  localparam int SOURCES = EVENT_PORTS + 1;

  logic                                source_valid      [SOURCES];
  event_class_e                        source_class      [SOURCES];
  rob_t                                source_rob        [SOURCES];
  pc_t                                 source_pc         [SOURCES];
  logic         [FOLDED_HISTORY_W-1:0] source_history    [SOURCES];
  logic                                source_kept       [SOURCES];

  int                                  model_best;
  int                                  model_kept_count;
  logic                                model_false_alarm;
  logic                                model_taken;
  logic         [   EVENT_COUNT_W-1:0] model_dropped;

  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      if (source < EVENT_PORTS) begin
        source_valid[source]   = core_collector_event_e1[source].valid;
        source_class[source]   = core_collector_event_e1[source].event_class;
        source_rob[source]     = core_collector_event_e1[source].rob;
        source_pc[source]      = core_collector_event_e1[source].pc;
        source_history[source] = core_collector_event_e1[source].folded_history;
      end else begin
        source_valid[source]   = model_nested_valid_q;
        source_class[source]   = EVENT_MISPREDICT_NESTED;
        source_rob[source]     = model_nested_rob_q;
        source_pc[source]      = model_nested_pc_q;
        source_history[source] = model_nested_history_q;
      end

      source_kept[source] = source_valid[source] && !rob_flush
                         && csr_collector_config_q.class_enable[source_class[source]];
      if (source < EVENT_PORTS) begin
        if (source_class[source] == EVENT_MISPREDICT_NESTED) begin
          source_kept[source] = 1'b0;
        end
        if (source_class[source] == EVENT_NULL_PAGE
            && !(core_collector_event_e1[source].address
                 < csr_collector_config_q.null_page_limit)) begin
          source_kept[source] = 1'b0;
        end
        if (source_class[source] == EVENT_TLB_MISSES
            && core_collector_event_e1[source].tlb_misses
               < csr_collector_config_q.tlb_threshold) begin
          source_kept[source] = 1'b0;
        end
      end
      if (model_decided && rob_before(resolve_recovery_r2.rob, source_rob[source])) begin
        source_kept[source] = 1'b0;
      end
      for (int depth = 0; depth < 2; depth++) begin
        if (model_recent_valid_q[depth] && rob_before(
            model_recent_rob_q[depth], source_rob[source]
          )) begin
          source_kept[source] = 1'b0;
        end
      end
    end

    model_best       = -1;
    model_kept_count = 0;
    for (int source = 0; source < SOURCES; source++) begin
      if (source_kept[source]) begin
        model_kept_count++;
        if (model_best < 0 || rob_before(source_rob[source], source_rob[model_best])) begin
          model_best = source;
        end
      end
    end

    model_false_alarm = 1'b0;
    model_taken       = 1'b0;
    if (model_best >= 0) begin
      model_false_alarm = !boq_oldest_unresolved_q.valid ||
        !rob_before(boq_oldest_unresolved_q.rob, source_rob[model_best]);
      model_taken = !model_false_alarm;
    end
    model_dropped = (model_kept_count > 0) ? EVENT_COUNT_W'(model_kept_count - 1) : '0;
  end

  // ==========================================================================
  // Taken event
  // ==========================================================================
  a_event_valid :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    collector_early_event_e1.valid == model_taken
  )
  else
    $error(
      "event valid %b, expected %b (source %0d)",
      $sampled(
        collector_early_event_e1.valid
      ),
      $sampled(
        model_taken
      ),
      $sampled(
        model_best
      )
    );

  a_event_payload :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    model_taken |-> collector_early_event_e1.event_class == source_class[model_best]
                 && collector_early_event_e1.rob == source_rob[model_best]
                 && collector_early_event_e1.pc == source_pc[model_best]
                 && collector_early_event_e1.folded_history == source_history[model_best]
  )
  else
    $error(
      "event rob %0h pc %h, expected source %0d rob %0h pc %h",
      $sampled(
        collector_early_event_e1.rob
      ),
      $sampled(
        collector_early_event_e1.pc
      ),
      $sampled(
        model_best
      ),
      $sampled(
        source_rob[model_best]
      ),
      $sampled(
        source_pc[model_best]
      )
    );

  a_nested_only_inside :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    collector_early_event_e1.valid
    && collector_early_event_e1.event_class == EVENT_MISPREDICT_NESTED
    |-> model_best == EVENT_PORTS
  );

  // ==========================================================================
  // Statistics
  // ==========================================================================
  // The pulses leave the unit registered and are compared with the expected
  // values of the previous cycle
  logic                     model_false_alarm_q;
  logic [EVENT_COUNT_W-1:0] model_dropped_q;
  logic                     event_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_false_alarm_q <= 1'b0;
      model_dropped_q     <= '0;
      event_taken_q       <= 1'b0;
    end else begin
      model_false_alarm_q <= model_false_alarm;
      model_dropped_q     <= model_dropped;
      event_taken_q       <= collector_early_event_e1.valid;
    end
  end

  a_false_alarm :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    collector_csr_false_alarm_q == model_false_alarm_q
  )
  else
    $error(
      "false alarm %b, expected %b",
      $sampled(
        collector_csr_false_alarm_q
      ),
      $sampled(
        model_false_alarm_q
      )
    );

  a_false_alarm_not_taken :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !(collector_csr_false_alarm_q && event_taken_q)
  );

  a_dropped :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    collector_csr_dropped_q == model_dropped_q
  )
  else
    $error(
      "dropped %0d, expected %0d", $sampled(collector_csr_dropped_q), $sampled(model_dropped_q)
    );

  // ==========================================================================
  // Flush
  // ==========================================================================
  a_flush_quiet :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    rob_flush |-> !collector_early_event_e1.valid
  );

  a_flush_quiet_statistics :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    rob_flush |=> !collector_csr_false_alarm_q && collector_csr_dropped_q == '0
  );

  // ==========================================================================
  // Coverage
  // ==========================================================================
  c_nested_taken :
  cover property (
    @(posedge clk_i) disable iff (!rst_ni)
    collector_early_event_e1.valid && model_best == EVENT_PORTS
  );

  c_several_dropped :
  cover property (
    @(posedge clk_i) disable iff (!rst_ni)
    collector_csr_dropped_q >= EVENT_COUNT_W'(2)
  );

  c_false_alarm :
  cover property (@(posedge clk_i) disable iff (!rst_ni) collector_csr_false_alarm_q);

endmodule : ebr_event_collector_checker

bind ebr_event_collector ebr_event_collector_checker u_event_collector_checker (
  .clk_i                      (clk_i),
  .rst_ni                     (rst_ni),
  .core_collector_event_e1    (core_collector_event_e1),
  .csr_collector_config_q     (csr_collector_config_q),
  .boq_oldest_unresolved_q    (boq_oldest_unresolved_q),
  .resolve_recovery_r2        (resolve_recovery_r2),
  .boq_resolve_record_r2      (boq_resolve_record_r2),
  .rob_flush                  (rob_flush),
  .collector_early_event_e1   (collector_early_event_e1),
  .collector_csr_false_alarm_q(collector_csr_false_alarm_q),
  .collector_csr_dropped_q    (collector_csr_dropped_q)
);
