// ============================================================================
// ebr_event_collector_tb.sv : random unit testbench of the event collector
// ============================================================================

module ebr_event_collector_tb;

  import ebr_config_pkg::*;
  import ebr_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int DEFAULT_CYCLES = 20000;
  localparam int RESET_CYCLES   = 3;
  localparam int SOURCES        = EVENT_PORTS + 1;
  localparam int BRANCH_SPACING = (ROB_ENTRIES + TAGS - 1) / TAGS;
  localparam int WINDOW_MARGIN  = 8;

  int cycles;
  int seed;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic                     clk;
  logic                     rst_n;
  event_t [EVENT_PORTS-1:0] events;
  collector_config_t        config_q;
  branch_position_t         oldest;
  recovery_t                recovery;
  branch_record_t           record;
  logic                     flush;
  accepted_event_t          taken_event;
  logic                     false_alarm;
  logic [EVENT_COUNT_W-1:0] dropped;

  ebr_event_collector dut (
    .clk_i                       (clk),
    .rst_ni                      (rst_n),
    .core_collector_event_e1     (events),
    .csr_collector_config_q      (config_q),
    .boq_oldest_unresolved_q     (oldest),
    .resolve_recovery_r2         (recovery),
    .boq_resolve_record_r2       (record),
    .rob_flush                   (flush),
    .collector_early_event_e1    (taken_event),
    .collector_csr_false_alarm_q (false_alarm),
    .collector_csr_dropped_q     (dropped)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // ROB positions are unbounded sequence numbers and ages are plain integer
  // compares. Branches sit on every BRANCH_SPACING-th position, so a branch's
  // tag sequence number is its position divided by the spacing.
  typedef struct {
    bit          valid;
    int          event_class;
    int          rob_seq;
    longint      pc;
    int          history;
    longint unsigned address;
    int          misses;
  } model_event_t;

  // Stimulus of the cycle
  model_event_t port_event [EVENT_PORTS];
  bit           oldest_valid;
  int           oldest_seq;
  bit           recovery_valid;
  bit           recovery_early;
  int           recovery_seq;
  longint       record_pc;
  int           record_history;
  bit           flush_now;

  bit [EVENT_CLASSES-1:0] class_mask;
  longint unsigned        null_limit;
  int                     tlb_limit;
  int                     nested_limit;
  bit                     early_on;

  // State
  bit     recent_valid [2];
  int     recent_seq [2];
  bit     last_oldest_valid;
  int     last_oldest_seq;
  int     nested_count;
  bit     nested_valid;
  int     nested_seq;
  longint nested_pc;
  int     nested_history;

  // Expected outputs
  bit     expect_valid;
  bit     expect_false_alarm;
  int     expect_dropped;
  bit     previous_false_alarm;
  int     previous_dropped;
  int     expect_source;
  bit     expect_raise;

  int head_seq;
  int focus_seq;
  int cycle;
  int errors;
  bit in_reset;

  // ==========================================================================
  // Coverage counts
  // ==========================================================================
  int count_taken;
  int count_nested_taken;
  int count_nested_raised;
  int count_nested_filtered;
  int count_false_alarm;
  int count_dropped_many;
  int count_tie;
  int count_history_squash;
  int count_current_squash;
  int count_flush_drop;
  int count_port_nested;
  int count_null_edge;
  int count_tlb_edge;
  int count_masked;
  int count_reset;
  int count_rob_wrap;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic rob_t to_rob(input int seq);
    rob_t value;
    value.index = ROB_INDEX_W'(seq % ROB_ENTRIES);
    value.wrap  = 1'((seq / ROB_ENTRIES) % 2);
    return value;
  endfunction

  function automatic tag_t to_tag(input int seq);
    tag_t value;
    value.index = TAG_INDEX_W'(seq % TAGS);
    value.wrap  = 1'((seq / TAGS) % 2);
    return value;
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic longint unsigned random_long();
    return {$urandom, $urandom};
  endfunction

  function automatic int clamp_window(input int seq);
    if (seq < head_seq + WINDOW_MARGIN) begin
      return head_seq + WINDOW_MARGIN;
    end
    if (seq > head_seq + ROB_ENTRIES - WINDOW_MARGIN) begin
      return head_seq + ROB_ENTRIES - WINDOW_MARGIN;
    end
    return seq;
  endfunction

  function automatic int near_focus(input int spread);
    return clamp_window(focus_seq + $urandom_range(2 * spread) - spread);
  endfunction

  function automatic int branch_at_or_after(input int seq);
    return ((seq + BRANCH_SPACING - 1) / BRANCH_SPACING) * BRANCH_SPACING;
  endfunction

  task automatic model_reset();
    recent_valid      = '{default: 1'b0};
    recent_seq        = '{default: 0};
    last_oldest_valid = 1'b0;
    last_oldest_seq   = 0;
    nested_count      = 0;
    nested_valid      = 1'b0;
  endtask

  // ==========================================================================
  // Configuration
  // ==========================================================================
  task automatic choose_config();
    int pick;

    pick = $urandom_range(3);
    case (pick)
      0:       class_mask = '1;
      1:       class_mask = EVENT_CLASSES'($urandom);
      2:       class_mask = ~(EVENT_CLASSES'(1) << $urandom_range(EVENT_CLASSES - 1));
      default: class_mask = EVENT_CLASSES'(1) << $urandom_range(EVENT_CLASSES - 1);
    endcase

    pick = $urandom_range(4);
    case (pick)
      0:       null_limit = 64'h1000;
      1:       null_limit = 64'h0;
      2:       null_limit = '1;
      3:       null_limit = random_long();
      default: null_limit = longint'($urandom_range(65535));
    endcase

    tlb_limit    = $urandom_range((1 << TLB_MISS_W) - 1);
    nested_limit = chance(80) ? $urandom_range(4) : $urandom_range((1 << THRESHOLD_W) - 1);
    early_on     = chance(80);
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  task automatic choose_stimulus();
    int pick;
    int other;

    // Window and focus drift
    head_seq  = head_seq + $urandom_range(3);
    focus_seq = chance(2) ? clamp_window(head_seq + $urandom_range(ROB_ENTRIES))
                          : clamp_window(focus_seq + $urandom_range(4));

    if (chance(1)) begin
      choose_config();
    end

    // Oldest unresolved branch, held for long stretches
    if (chance(8)) begin
      oldest_valid = chance(85);
      oldest_seq   = branch_at_or_after(clamp_window(focus_seq - $urandom_range(64)));
    end
    if (oldest_seq < head_seq + WINDOW_MARGIN) begin
      oldest_seq = branch_at_or_after(head_seq + WINDOW_MARGIN);
    end

    // Recovery in R2
    recovery_valid = chance(20);
    recovery_early = chance(25);
    if (oldest_valid && chance(75)) begin
      recovery_seq = oldest_seq + BRANCH_SPACING * $urandom_range(24, 1);
    end else begin
      recovery_seq = near_focus(48);
    end
    recovery_seq   = branch_at_or_after(clamp_window(recovery_seq));
    if (recovery_seq > head_seq + ROB_ENTRIES - WINDOW_MARGIN) begin
      recovery_seq = recovery_seq - BRANCH_SPACING;
    end
    record_pc      = random_long();
    record_history = $urandom_range((1 << FOLDED_HISTORY_W) - 1);

    flush_now = chance(3);

    // Port events
    for (int port = 0; port < EVENT_PORTS; port++) begin
      port_event[port].valid       = chance(40);
      port_event[port].event_class = $urandom_range(EVENT_CLASSES - 1);
      port_event[port].rob_seq     = near_focus(chance(80) ? 24 : ROB_ENTRIES / 2);
      port_event[port].pc          = random_long();
      port_event[port].history     = $urandom_range((1 << FOLDED_HISTORY_W) - 1);
      port_event[port].misses      = $urandom_range((1 << TLB_MISS_W) - 1);
      if (chance(50)) begin
        port_event[port].misses = tlb_limit + $urandom_range(2) - 1;
        if (port_event[port].misses < 0) begin
          port_event[port].misses = 0;
        end
        if (port_event[port].misses >= (1 << TLB_MISS_W)) begin
          port_event[port].misses = (1 << TLB_MISS_W) - 1;
        end
      end

      pick = $urandom_range(5);
      case (pick)
        0:       port_event[port].address = null_limit - 1;
        1:       port_event[port].address = null_limit;
        2:       port_event[port].address = null_limit + 1;
        3:       port_event[port].address = 0;
        4:       port_event[port].address = $urandom_range(8191);
        default: port_event[port].address = random_long();
      endcase

      if (port > 0 && chance(15)) begin
        other = $urandom_range(port - 1);
        port_event[port].rob_seq = port_event[other].rob_seq;
      end
    end
  endtask

  task automatic drive_inputs();
    for (int port = 0; port < EVENT_PORTS; port++) begin
      events[port].valid          = port_event[port].valid;
      events[port].event_class    = event_class_e'(port_event[port].event_class);
      events[port].rob            = to_rob(port_event[port].rob_seq);
      events[port].pc             = port_event[port].pc;
      events[port].folded_history = FOLDED_HISTORY_W'(port_event[port].history);
      events[port].address        = port_event[port].address;
      events[port].tlb_misses     = TLB_MISS_W'(port_event[port].misses);
      if (!port_event[port].valid && chance(50)) begin
        events[port].rob = to_rob(head_seq + $urandom_range(ROB_ENTRIES - 1));
      end
    end

    config_q                  = '0;
    config_q.early_enable     = early_on;
    config_q.class_enable     = class_mask;
    config_q.null_page_limit  = null_limit;
    config_q.nested_threshold = THRESHOLD_W'(nested_limit);
    config_q.tlb_threshold    = TLB_MISS_W'(tlb_limit);

    oldest.valid = oldest_valid;
    oldest.tag   = to_tag(oldest_seq / BRANCH_SPACING);
    oldest.rob   = to_rob(oldest_seq);

    recovery                = '0;
    recovery.valid          = recovery_valid;
    recovery.early          = recovery_early;
    recovery.tag            = to_tag(recovery_seq / BRANCH_SPACING);
    recovery.rob            = to_rob(recovery_seq);
    recovery.record         = RECORD_W'($urandom);
    recovery.squash_mask    = tag_mask_t'({$urandom, $urandom, $urandom, $urandom});
    recovery.taken          = 1'($urandom);
    recovery.target         = random_long();

    record                  = '0;
    record.pc               = record_pc;
    record.folded_history   = FOLDED_HISTORY_W'(record_history);
    record.rob              = to_rob(recovery_seq);
    record.predicted_target = random_long();

    flush = flush_now;
  endtask

  // ==========================================================================
  // Expected outputs
  // ==========================================================================
  bit     kept [SOURCES];
  int     source_seq [SOURCES];
  int     source_class [SOURCES];
  longint source_pc [SOURCES];
  int     source_history [SOURCES];

  task automatic model_outputs();
    bit decided;
    bit changed;
    bit qualifies;
    bit passed_filter;
    int count;
    int kept_count;

    decided = recovery_valid && !flush_now;

    // Nested counter of this R2 cycle
    changed   = (oldest_valid != last_oldest_valid)
             || (oldest_valid && oldest_seq != last_oldest_seq);
    qualifies = decided && !recovery_early && oldest_valid && oldest_seq < recovery_seq;
    count     = changed ? 0 : nested_count;
    if (qualifies) begin
      count++;
    end
    expect_raise = qualifies && count >= nested_limit;

    // Sources
    for (int source = 0; source < SOURCES; source++) begin
      if (source < EVENT_PORTS) begin
        kept[source]           = port_event[source].valid;
        source_seq[source]     = port_event[source].rob_seq;
        source_class[source]   = port_event[source].event_class;
        source_pc[source]      = port_event[source].pc;
        source_history[source] = port_event[source].history;
      end else begin
        kept[source]           = nested_valid;
        source_seq[source]     = nested_seq;
        source_class[source]   = int'(EVENT_MISPREDICT_NESTED);
        source_pc[source]      = nested_pc;
        source_history[source] = nested_history;
      end
    end

    // Filters
    for (int source = 0; source < SOURCES; source++) begin
      if (!kept[source]) begin
        continue;
      end
      passed_filter = class_mask[source_class[source]];
      if (source < EVENT_PORTS) begin
        if (source_class[source] == int'(EVENT_MISPREDICT_NESTED)) begin
          passed_filter = 1'b0;
          count_port_nested++;
        end
        if (source_class[source] == int'(EVENT_NULL_PAGE)) begin
          if (port_event[source].address == null_limit) begin
            count_null_edge++;
          end
          if (!(port_event[source].address < null_limit)) begin
            passed_filter = 1'b0;
          end
        end
        if (source_class[source] == int'(EVENT_TLB_MISSES)) begin
          if (port_event[source].misses == tlb_limit) begin
            count_tlb_edge++;
          end
          if (port_event[source].misses < tlb_limit) begin
            passed_filter = 1'b0;
          end
        end
      end
      if (!class_mask[source_class[source]]) begin
        count_masked++;
      end
      if (source == EVENT_PORTS && !passed_filter) begin
        count_nested_filtered++;
      end
      kept[source] = passed_filter;
      if (!kept[source]) begin
        continue;
      end

      if (flush_now) begin
        kept[source] = 1'b0;
        count_flush_drop++;
        continue;
      end
      for (int depth = 0; depth < 2; depth++) begin
        if (recent_valid[depth] && recent_seq[depth] < source_seq[source]) begin
          kept[source] = 1'b0;
        end
      end
      if (!kept[source]) begin
        count_history_squash++;
        continue;
      end
      if (decided && recovery_seq < source_seq[source]) begin
        kept[source] = 1'b0;
        count_current_squash++;
      end
    end

    // Oldest, lower source number on a tie
    expect_source = -1;
    kept_count    = 0;
    for (int source = 0; source < SOURCES; source++) begin
      if (kept[source]) begin
        kept_count++;
        if (expect_source < 0 || source_seq[source] < source_seq[expect_source]) begin
          expect_source = source;
        end
      end
    end
    for (int source = 0; source < SOURCES; source++) begin
      if (kept[source] && source != expect_source && expect_source >= 0
          && source_seq[source] == source_seq[expect_source]) begin
        count_tie++;
      end
    end

    expect_dropped     = (kept_count > 0) ? kept_count - 1 : 0;
    expect_false_alarm = 1'b0;
    expect_valid       = 1'b0;
    if (expect_source >= 0) begin
      expect_false_alarm = !oldest_valid || !(oldest_seq < source_seq[expect_source]);
      expect_valid       = !expect_false_alarm;
    end
  endtask

  // ==========================================================================
  // Output check
  // ==========================================================================
  task automatic check_outputs();
    rob_t expected_rob;

    if (taken_event.valid !== expect_valid) begin
      $error("cycle %0d: event valid %b, expected %b (source %0d)", cycle, taken_event.valid,
             expect_valid, expect_source);
      errors++;
    end
    if (expect_valid) begin
      expected_rob = to_rob(source_seq[expect_source]);
      if (taken_event.rob !== expected_rob
          || int'(taken_event.event_class) != source_class[expect_source]
          || taken_event.pc !== source_pc[expect_source]
          || int'(taken_event.folded_history) != source_history[expect_source]) begin
        $error("cycle %0d: event class %0d rob %h pc %h, expected source %0d %0d %h %h",
               cycle, taken_event.event_class, taken_event.rob, taken_event.pc, expect_source,
               source_class[expect_source], expected_rob, source_pc[expect_source]);
        errors++;
      end
      count_taken++;
      if (expect_source == EVENT_PORTS) begin
        count_nested_taken++;
      end
    end
    if (false_alarm !== previous_false_alarm) begin
      $error("cycle %0d: false alarm %b, expected %b", cycle, false_alarm, previous_false_alarm);
      errors++;
    end
    if (previous_false_alarm) begin
      count_false_alarm++;
    end
    if (int'(dropped) != previous_dropped || $isunknown(dropped)) begin
      $error("cycle %0d: dropped %0d, expected %0d", cycle, dropped, previous_dropped);
      errors++;
    end
    if (previous_dropped >= 2) begin
      count_dropped_many++;
    end
  endtask

  // ==========================================================================
  // Model state step
  // ==========================================================================
  task automatic model_step();
    bit decided;
    bit changed;
    bit qualifies;

    if (in_reset) begin
      model_reset();
      return;
    end

    decided   = recovery_valid && !flush_now;
    changed   = (oldest_valid != last_oldest_valid)
             || (oldest_valid && oldest_seq != last_oldest_seq);
    qualifies = decided && !recovery_early && oldest_valid && oldest_seq < recovery_seq;
    if (changed) begin
      nested_count = 0;
    end
    if (qualifies) begin
      nested_count++;
    end
    if (expect_raise) begin
      nested_count = 0;
      count_nested_raised++;
    end

    nested_valid = expect_raise;
    if (expect_raise) begin
      nested_seq     = recovery_seq;
      nested_pc      = record_pc;
      nested_history = record_history;
    end

    last_oldest_valid = oldest_valid;
    if (oldest_valid) begin
      last_oldest_seq = oldest_seq;
    end

    recent_valid[1] = recent_valid[0];
    recent_seq[1]   = recent_seq[0];
    recent_valid[0] = decided;
    recent_seq[0]   = recovery_seq;
  endtask

  // ==========================================================================
  // Main loop
  // ==========================================================================
  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = DEFAULT_CYCLES;
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    errors    = 0;
    head_seq  = 0;
    focus_seq = ROB_ENTRIES / 2;
    oldest_valid = 1'b0;
    oldest_seq   = 0;
    choose_config();
    model_reset();

    rst_n    = 1'b0;
    in_reset = 1'b1;
    events   = '0;
    config_q = '0;
    oldest   = '0;
    recovery = '0;
    record   = '0;
    flush    = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n    = 1'b1;
    in_reset = 1'b0;

    for (cycle = 0; cycle < cycles; cycle++) begin
      // Reset in mid-traffic, with traffic in the first cycle after it
      if (cycle > 0 && cycle % 5000 == 2500) begin
        rst_n    = 1'b0;
        in_reset = 1'b1;
        count_reset++;
      end
      if (in_reset && cycle % 5000 == 2500 + RESET_CYCLES) begin
        rst_n    = 1'b1;
        in_reset = 1'b0;
      end

      if (head_seq / ROB_ENTRIES != (head_seq + 3) / ROB_ENTRIES) begin
        count_rob_wrap++;
      end

      choose_stimulus();
      drive_inputs();
      model_outputs();
      #2;
      if (!in_reset) begin
        check_outputs();
      end

      // The statistics outputs are registered, so this cycle's expected
      // values are compared in the next one. Reset leaves them at zero.
      previous_false_alarm = !in_reset && expect_false_alarm;
      previous_dropped     = in_reset ? 0 : expect_dropped;
      @(posedge clk);
      model_step();
      @(negedge clk);
    end

    $display("taken %0d (nested %0d), nested raised %0d, nested filtered %0d",
             count_taken, count_nested_taken, count_nested_raised, count_nested_filtered);
    $display("false alarms %0d, several dropped %0d, ties %0d, port class 4 %0d",
             count_false_alarm, count_dropped_many, count_tie, count_port_nested);
    $display("squashed by history %0d, by current %0d, by flush %0d, masked %0d",
             count_history_squash, count_current_squash, count_flush_drop, count_masked);
    $display("null-page edge %0d, TLB edge %0d, resets %0d, ROB wraps %0d",
             count_null_edge, count_tlb_edge, count_reset, count_rob_wrap);

    // A case that never happened counts as a failure
    if (count_nested_taken == 0 || count_nested_filtered == 0 || count_false_alarm == 0 ||
        count_dropped_many == 0 || count_tie == 0 || count_history_squash == 0 ||
        count_current_squash == 0 || count_flush_drop == 0 || count_port_nested == 0 ||
        count_null_edge == 0 || count_tlb_edge == 0 || count_masked == 0 ||
        count_rob_wrap == 0 || (cycles > 2500 && count_reset == 0)) begin
      $error("a required case was not reached");
      errors++;
    end

    if (errors != 0) begin
      $display("TEST ebr_event_collector_tb FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $display("%0d cycles, seed %0d", cycles, seed);
    $display("TEST ebr_event_collector_tb PASSED");
    $finish;
  end

endmodule : ebr_event_collector_tb
