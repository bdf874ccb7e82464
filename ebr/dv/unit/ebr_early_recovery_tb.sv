// ============================================================================
// ebr_early_recovery_tb.sv : random unit testbench of early recovery
// ============================================================================

module ebr_early_recovery_tb;

  import ebr_config_pkg::*;
  import ebr_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int DEFAULT_CYCLES  = 60000;
  localparam int RESET_CYCLES    = 3;
  localparam int SITES           = 4;
  localparam int NOISE_SITES     = 8;
  localparam int SWITCH_EVENTS   = 12;
  localparam int THRESHOLD       = 2;
  localparam int MAX_CONFIDENCE  = 3;

  localparam int RECORD_FREE     = 0;
  localparam int RECORD_WAITING  = 1;
  localparam int RECORD_MARKED   = 2;
  localparam int RECORD_WRITE    = 3;

  localparam int WRITE_OTHER     = 0;
  localparam int WRITE_WRONG     = 1;

  int cycles;
  int seed;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic                           clk;
  logic                           rst_n;
  accepted_event_t                event_e1;
  collector_config_t              config_q;
  rob_t                           rob_head;
  rob_t                           walker_rob_e2;
  log_entry_t                     walker_entry_e2;
  tag_t                           boq_tag_e2;
  branch_record_t                 boq_record_e2;
  branch_state_e                  boq_state_e2;
  tag_mask_t                      boq_live;
  branch_record_t                 boq_record_r2;
  recovery_t                      recovery_r2;
  marked_resolution_t [PORTS-1:0] marked_r1;
  logic                           flush;
  early_candidate_t               candidate;
  logic                           no_record_q;

  ebr_early_recovery dut (
    .clk_i                     (clk),
    .rst_ni                    (rst_n),
    .collector_early_event_e1  (event_e1),
    .csr_early_config_q        (config_q),
    .walker_early_rob_head_q   (rob_head),
    .early_walker_rob_e2       (walker_rob_e2),
    .walker_early_entry_e2     (walker_entry_e2),
    .early_boq_tag_e2          (boq_tag_e2),
    .boq_early_record_e2       (boq_record_e2),
    .boq_early_state_e2        (boq_state_e2),
    .boq_live_q                (boq_live),
    .boq_resolve_record_r2     (boq_record_r2),
    .resolve_recovery_r2       (recovery_r2),
    .resolve_early_marked_r1   (marked_r1),
    .rob_flush                 (flush),
    .early_resolve_candidate_q (candidate),
    .early_csr_no_record_q     (no_record_q)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Core model
  // ==========================================================================
  // Instructions and tags are numbered by unbounded sequence numbers. Index
  // and wrap bit are formed only at the ports, so neither the core model nor
  // the reference model shares wrap arithmetic with the design.
  int             head_seq;
  int             tail_seq;
  int             tag_head_seq;
  int             tag_tail_seq;
  int             rename_hold;

  int             rob_inst_seq  [ROB_ENTRIES];
  int             rob_tag_seq   [ROB_ENTRIES];
  log_entry_t     log_memory    [ROB_ENTRIES];

  branch_record_t boq_record    [TAGS];
  branch_state_e  boq_state     [TAGS];
  int             tag_inst_seq  [TAGS];
  bit             actual_taken  [TAGS];
  pc_t            actual_target [TAGS];
  int             resolve_cycle [TAGS];
  int             resolved_cycle[TAGS];

  typedef struct {
    int  tag_seq;
    int  rob_seq;
    bit  taken;
    pc_t target;
  } mispredict_t;

  mispredict_t r2_list   [$];
  mispredict_t next_list [$];

  // Wrong-path event sites
  pc_t site_pc      [SITES];
  int  site_history [SITES];
  int  site_distance[SITES];
  pc_t site_target  [SITES];
  int  switch_count;
  bit  switch_liar;
  pc_t noise_pc     [NOISE_SITES];
  int  noise_history[NOISE_SITES];

  // Traffic phase
  int  event_percent;
  int  mispredict_percent;
  bit  early_enable;

  int  cycle;
  int  errors;

  // ==========================================================================
  // Reference model of the unit
  // ==========================================================================
  typedef struct {
    int  state;
    int  index;
    int  event_seq;
    bit  lookup_valid;
    int  lookup_distance;
    int  lookup_confidence;
    int  marked_tag_seq;
    int  update_distance;
    int  update_confidence;
    int  update_kind;
    bit  target_write;
    pc_t target;
  } model_record_t;

  typedef struct {
    int  record;
    int  tag_seq;
    bit  correct;
    int  kind;
    pc_t target;
  } model_marked_t;

  bit            table_valid      [DISTANCE_ENTRIES];
  int            table_distance   [DISTANCE_ENTRIES];
  int            table_confidence [DISTANCE_ENTRIES];
  bit            table_demoted    [DISTANCE_ENTRIES];
  bit            target_valid     [TARGET_ENTRIES];
  pc_t           target_value     [TARGET_ENTRIES];

  model_record_t records [EVENT_RECORDS];

  bit            e2_valid;
  int            e2_seq;
  int            e2_index;
  bit            e2_distance_valid;
  int            e2_distance;
  int            e2_confidence;
  bit            e2_target_valid;
  pc_t           e2_target;
  bit            e2_enable;

  bit            model_candidate_valid;
  int            model_candidate_tag_seq;
  int            model_candidate_event_seq;
  bit            model_candidate_record_valid;
  int            model_candidate_record;
  bit            model_candidate_taken;
  pc_t           model_candidate_target;


  // ==========================================================================
  // Stimulus of one cycle
  // ==========================================================================
  bit            do_flush;
  int            commit_count;
  int            result_tag_seq [$];
  model_marked_t marked_now [$];
  bit            recovery_valid;
  bit            recovery_early;
  int            winner_tag_seq;
  int            winner_rob_seq;
  bit            winner_taken;
  pc_t           winner_target;
  bit            event_valid;
  int            event_seq;
  pc_t           event_pc;
  int            event_history;
  bit            model_no_record;
  bit            model_no_record_q;
  int            model_target_seq;
  bit            model_target_check;

  // ==========================================================================
  // Coverage counts
  // ==========================================================================
  int count_candidate;
  int count_early;
  int count_confirmed;
  int count_undone;
  int count_squash_training;
  int count_commit_training;
  int count_marked_squashed;
  int count_lost;
  int count_forced_write;
  int count_no_record;
  int count_busy_prediction;
  int count_wrong_stop;
  int count_candidate_dropped;
  int count_flush;
  int count_reset;
  int count_disabled_event;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // Positions before the first instruction wrap like any other
  function automatic rob_t to_rob(input int seq);
    rob_t value;
    int   position;
    int   span;
    span        = 2 * int'(ROB_ENTRIES);
    position    = ((seq % span) + span) % span;
    value.index = ROB_INDEX_W'(position % int'(ROB_ENTRIES));
    value.wrap  = 1'(position / int'(ROB_ENTRIES));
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

  function automatic pc_t random_pc();
    return {$urandom, $urandom} & ~64'h1;
  endfunction

  function automatic bit tag_live(input int tag_seq);
    return tag_seq >= tag_head_seq && tag_seq < tag_tail_seq;
  endfunction

  // Live tag number at a tag index, or -1
  function automatic int live_tag_at(input int index);
    int tag_seq;
    tag_seq = tag_head_seq + ((index - (tag_head_seq % TAGS) + TAGS) % TAGS);
    return (tag_seq < tag_tail_seq) ? tag_seq : -1;
  endfunction

  function automatic int table_index(input pc_t pc, input int history);
    return ((int'(pc[10:1]) ^ history) % DISTANCE_ENTRIES);
  endfunction

  function automatic bit indirect(input int kind);
    return kind == int'(KIND_INDIRECT) || kind == int'(KIND_RETURN);
  endfunction

  function automatic bit mispredicted(input int tag_index, input bit taken, input pc_t target);
    return (taken != boq_record[tag_index].current_taken)
        || (taken && boq_record[tag_index].current_taken
            && target != boq_record[tag_index].current_target);
  endfunction

  // Oldest unresolved or marked live branch, or -1
  function automatic int oldest_unresolved_seq();
    for (int tag_seq = tag_head_seq; tag_seq < tag_tail_seq; tag_seq++) begin
      if (boq_state[tag_seq % TAGS] != STATE_RESOLVED) begin
        return tag_inst_seq[tag_seq % TAGS];
      end
    end
    return -1;
  endfunction

  // ==========================================================================
  // Reset of both models
  // ==========================================================================
  task automatic models_reset();
    head_seq     = 0;
    tail_seq     = 0;
    tag_head_seq = 0;
    tag_tail_seq = 0;
    rename_hold  = 0;
    r2_list.delete();
    for (int index = 0; index < ROB_ENTRIES; index++) begin
      rob_inst_seq[index] = -1;
      rob_tag_seq[index]  = -1;
      log_memory[index]   = '0;
    end
    for (int index = 0; index < TAGS; index++) begin
      boq_record[index]     = '0;
      boq_state[index]      = STATE_RESOLVED;
      tag_inst_seq[index]   = -1;
      resolve_cycle[index]  = 0;
      resolved_cycle[index] = 0;
    end

    for (int index = 0; index < DISTANCE_ENTRIES; index++) begin
      table_valid[index]   = 1'b0;
      table_demoted[index] = 1'b0;
    end
    for (int index = 0; index < TARGET_ENTRIES; index++) begin
      target_valid[index] = 1'b0;
    end
    for (int record = 0; record < EVENT_RECORDS; record++) begin
      records[record].state = RECORD_FREE;
    end
    e2_valid              = 1'b0;
    model_candidate_valid = 1'b0;
    model_no_record_q     = 1'b0;
  endtask

  // ==========================================================================
  // Comparison of the registered outputs
  // ==========================================================================
  task automatic check_candidate();
    if (candidate.valid !== model_candidate_valid) begin
      $error("cycle %0d: candidate valid %b, expected %b", cycle, candidate.valid,
             model_candidate_valid);
      errors++;
      return;
    end
    if (!model_candidate_valid) begin
      return;
    end
    if (candidate.tag !== to_tag(model_candidate_tag_seq)
        || candidate.event_rob !== to_rob(model_candidate_event_seq)
        || candidate.record_valid !== model_candidate_record_valid
        || (model_candidate_record_valid
            && int'(candidate.record) != model_candidate_record)
        || candidate.taken !== model_candidate_taken
        || candidate.target !== model_candidate_target) begin
      $error("cycle %0d: candidate tag %0h event %0h record %b/%0d taken %b target %h, %s",
             cycle, candidate.tag, candidate.event_rob, candidate.record_valid,
             candidate.record, candidate.taken, candidate.target, "payload differs");
      $error("cycle %0d: expected tag %0h event %0h record %b/%0d taken %b target %h", cycle,
             to_tag(model_candidate_tag_seq), to_rob(model_candidate_event_seq),
             model_candidate_record_valid, model_candidate_record, model_candidate_taken,
             model_candidate_target);
      errors++;
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Results first, because an early candidate loses to a result for its own
  // tag in the same cycle; then the oldest select; then the event, which the
  // collector would drop if this cycle's recovery squashed it.
  task automatic choose_results();
    int taken_ports;
    int index;

    result_tag_seq.delete();
    marked_now.delete();
    taken_ports = 0;
    for (int tag_seq = tag_head_seq; tag_seq < tag_tail_seq && taken_ports < PORTS;
         tag_seq++) begin
      index = tag_seq % TAGS;
      if (boq_state[index] != STATE_RESOLVED && resolve_cycle[index] <= cycle && chance(70)) begin
        result_tag_seq.push_back(tag_seq);
        taken_ports++;
      end
    end
  endtask

  task automatic choose_recovery();
    bit  candidate_kept;
    int  index;

    recovery_valid = 1'b0;
    recovery_early = 1'b0;

    // Port mispredicts still live
    foreach (r2_list[entry]) begin
      if (tag_live(r2_list[entry].tag_seq)
          && (!recovery_valid || r2_list[entry].tag_seq < winner_tag_seq)) begin
        recovery_valid = 1'b1;
        winner_tag_seq = r2_list[entry].tag_seq;
        winner_rob_seq = r2_list[entry].rob_seq;
        winner_taken   = r2_list[entry].taken;
        winner_target  = r2_list[entry].target;
      end
    end

    // Early candidate
    if (model_candidate_valid) begin
      index          = model_candidate_tag_seq % TAGS;
      candidate_kept = tag_live(model_candidate_tag_seq)
                    && boq_state[index] == STATE_UNRESOLVED;
      foreach (result_tag_seq[entry]) begin
        if (result_tag_seq[entry] == model_candidate_tag_seq) begin
          candidate_kept = 1'b0;
        end
      end
      foreach (r2_list[entry]) begin
        if (tag_live(r2_list[entry].tag_seq)
            && r2_list[entry].rob_seq < model_candidate_event_seq) begin
          candidate_kept = 1'b0;
        end
      end
      if (do_flush) begin
        candidate_kept = 1'b0;
      end
      if (!candidate_kept) begin
        count_candidate_dropped++;
      end else if (!recovery_valid || model_candidate_tag_seq < winner_tag_seq) begin
        recovery_valid = 1'b1;
        recovery_early = 1'b1;
        winner_tag_seq = model_candidate_tag_seq;
        winner_rob_seq = tag_inst_seq[index];
        winner_taken   = model_candidate_taken;
        winner_target  = model_candidate_target;
      end
    end

    if (do_flush) begin
      recovery_valid = 1'b0;
    end
  endtask

  // A branch that a site event points back to, or -1
  function automatic int site_branch(input int distance);
    int start;
    int count;
    int tag_seq;
    int index;
    int position;

    count = tag_tail_seq - tag_head_seq;
    if (count == 0) begin
      return -1;
    end
    start = $urandom_range(count - 1);
    for (int step = 0; step < count; step++) begin
      tag_seq  = tag_head_seq + (start + step) % count;
      index    = tag_seq % TAGS;
      position = tag_inst_seq[index] + distance;
      if (boq_state[index] == STATE_UNRESOLVED
          && (boq_record[index].kind == KIND_CONDITIONAL || indirect(int'(boq_record[index].kind)))
          && resolve_cycle[index] >= cycle + 6
          && position < tail_seq
          && (!recovery_valid || position <= winner_rob_seq)) begin
        return tag_seq;
      end
    end
    return -1;
  endfunction

  task automatic choose_event();
    int  site;
    int  tag_seq;
    int  index;
    int  oldest;
    int  limit;

    event_valid = 1'b0;
    if (do_flush || !chance(event_percent) || head_seq == tail_seq) begin
      return;
    end

    if (chance(65)) begin
      // Site event behind a chosen branch
      site    = $urandom_range(SITES - 1);
      tag_seq = site_branch(site_distance[site]);
      if (tag_seq < 0) begin
        return;
      end
      index         = tag_seq % TAGS;
      event_seq     = tag_inst_seq[index] + site_distance[site];
      event_pc      = site_pc[site];
      event_history = site_history[site];

      // Site 0 alternates between true and false evidence
      if (site == 0) begin
        switch_count++;
        if (switch_count % SWITCH_EVENTS == 0) begin
          switch_liar = ~switch_liar;
        end
      end
      if (site == 0 && switch_liar) begin
        actual_taken[index]  = boq_record[index].current_taken;
        actual_target[index] = boq_record[index].current_target;
      end else if (boq_record[index].kind == KIND_CONDITIONAL) begin
        actual_taken[index]  = ~boq_record[index].current_taken;
        actual_target[index] = boq_record[index].current_target;
      end else begin
        actual_taken[index]  = 1'b1;
        actual_target[index] = site_target[site];
      end
    end else begin
      // Noise event anywhere behind an unresolved branch
      oldest = oldest_unresolved_seq();
      if (oldest < 0) begin
        return;
      end
      limit = (recovery_valid && winner_rob_seq < tail_seq - 1) ? winner_rob_seq : tail_seq - 1;
      if (limit <= oldest) begin
        return;
      end
      event_seq     = $urandom_range(limit, oldest + 1);
      site          = $urandom_range(NOISE_SITES - 1);
      event_pc      = noise_pc[site];
      event_history = noise_history[site];
    end
    event_valid = 1'b1;
  endtask

  task automatic choose_commit();
    int index;
    int limit;

    commit_count = 0;
    limit        = chance(80) ? $urandom_range(WIDTH) : 0;
    while (commit_count < limit && head_seq + commit_count < tail_seq) begin
      index = (head_seq + commit_count) % ROB_ENTRIES;
      if (log_memory[index].branch) begin
        if (boq_state[rob_tag_seq[index] % TAGS] != STATE_RESOLVED
            || resolved_cycle[rob_tag_seq[index] % TAGS] + 3 > cycle) begin
          break;
        end
      end
      commit_count++;
    end
  endtask

  // ==========================================================================
  // Drive
  // ==========================================================================
  task automatic drive_inputs();
    int index;
    int port;

    flush            = do_flush;
    rob_head         = to_rob(head_seq);
    config_q         = '0;
    config_q.early_enable = early_enable;
    config_q.class_enable = '1;

    for (int live_index = 0; live_index < TAGS; live_index++) begin
      boq_live[live_index] = live_tag_at(live_index) >= 0;
    end

    // Event
    event_e1 = '0;
    if (event_valid) begin
      event_e1.valid          = 1'b1;
      event_e1.event_class    = event_class_e'($urandom_range(7));
      event_e1.rob            = to_rob(event_seq);
      event_e1.pc             = event_pc;
      event_e1.folded_history = FOLDED_HISTORY_W'(event_history);
    end else begin
      event_e1.pc             = random_pc();
      event_e1.folded_history = FOLDED_HISTORY_W'($urandom);
    end
    if (event_valid && !early_enable) begin
      count_disabled_event++;
    end

    // Marked results of this cycle
    marked_r1 = '0;
    port      = 0;
    foreach (result_tag_seq[entry]) begin
      index = result_tag_seq[entry] % TAGS;
      if (boq_state[index] == STATE_MARKED && !do_flush) begin
        marked_r1[port].valid   = 1'b1;
        marked_r1[port].record  = boq_record[index].record;
        marked_r1[port].tag     = to_tag(result_tag_seq[entry]);
        marked_r1[port].correct = !mispredicted(index, actual_taken[index], actual_target[index]);
        marked_r1[port].kind    = boq_record[index].kind;
        marked_r1[port].target  = actual_target[index];
        marked_now.push_back('{int'(boq_record[index].record), result_tag_seq[entry],
                               marked_r1[port].correct, int'(boq_record[index].kind),
                               actual_target[index]});
      end
      port++;
    end

    // Recovery
    recovery_r2   = '0;
    boq_record_r2 = boq_record[$urandom_range(TAGS - 1)];
    if (recovery_valid) begin
      index                    = winner_tag_seq % TAGS;
      recovery_r2.valid        = 1'b1;
      recovery_r2.tag          = to_tag(winner_tag_seq);
      recovery_r2.rob          = to_rob(winner_rob_seq);
      recovery_r2.taken        = winner_taken;
      recovery_r2.target       = winner_target;
      recovery_r2.early        = recovery_early;
      recovery_r2.record       = RECORD_W'(model_candidate_record);
      boq_record_r2            = boq_record[index];
      for (int mask_index = 0; mask_index < TAGS; mask_index++) begin
        recovery_r2.squash_mask[mask_index] = 1'b1;
      end
      for (int tag_seq = tag_head_seq; tag_seq <= winner_tag_seq; tag_seq++) begin
        recovery_r2.squash_mask[tag_seq % TAGS] = 1'b0;
      end
    end
  endtask

  // Log and queue answers to the unit's own E2 addresses
  task automatic answer_e2();
    #1;
    if ($isunknown(walker_rob_e2)) begin
      walker_entry_e2 = '0;
    end else begin
      walker_entry_e2 = log_memory[walker_rob_e2.index % ROB_ENTRIES];
    end
    #1;
    if ($isunknown(boq_tag_e2)) begin
      boq_record_e2 = '0;
      boq_state_e2  = STATE_RESOLVED;
    end else begin
      boq_record_e2 = boq_record[boq_tag_e2.index % TAGS];
      boq_state_e2  = boq_state[boq_tag_e2.index % TAGS];
    end
    #1;
  endtask

  // ==========================================================================
  // Reference model step
  // ==========================================================================
  function automatic int raise(input int confidence);
    return (confidence < MAX_CONFIDENCE) ? confidence + 1 : confidence;
  endfunction

  function automatic int lower(input int confidence);
    return (confidence > 0) ? confidence - 1 : 0;
  endfunction

  // Squash training by this cycle's recovery
  task automatic squash_train(inout model_record_t record);
    int distance;
    distance           = record.event_seq - winner_rob_seq;
    record.state       = RECORD_WRITE;
    record.update_kind = WRITE_OTHER;
    if (!record.lookup_valid) begin
      record.update_distance   = distance;
      record.update_confidence = 1;
    end else if (record.lookup_distance == distance) begin
      record.update_distance   = distance;
      record.update_confidence = raise(record.lookup_confidence);
    end else if (record.lookup_confidence == 0) begin
      record.update_distance   = distance;
      record.update_confidence = 0;
    end else begin
      record.update_distance   = record.lookup_distance;
      record.update_confidence = record.lookup_confidence - 1;
    end
    record.target_write = !recovery_early && indirect(int'(boq_record[winner_tag_seq % TAGS].kind));
    record.target       = winner_target;
    count_squash_training++;
  endtask

  task automatic model_step();
    bit            any_free;
    bit            any_write;
    int            free_record;
    int            write_record;
    bit            lookup;
    bit            lost;
    bit            write_go;
    bit            predict;
    int            target_seq;
    int            target_tag_seq;
    int            index;
    bit            eligible;
    bit            next_candidate_valid;
    int            next_candidate_tag_seq;
    bit            next_taken;
    pc_t           next_target;
    model_record_t next_records [EVENT_RECORDS];
    bit            own;
    bit            lookup_enable;
    int            event_index;
    int            target_index;

    // Record pool at the start of the cycle
    any_free     = 1'b0;
    any_write    = 1'b0;
    free_record  = -1;
    write_record = -1;
    for (int record = EVENT_RECORDS - 1; record >= 0; record--) begin
      if (records[record].state == RECORD_FREE) begin
        any_free    = 1'b1;
        free_record = record;
      end
    end
    for (int record = 0; record < EVENT_RECORDS; record++) begin
      if (records[record].state == RECORD_WRITE) begin
        if (!any_write || records[record].event_seq < records[write_record].event_seq) begin
          write_record = record;
        end
        any_write = 1'b1;
      end
    end

    model_no_record = !do_flush && e2_valid && !any_free;

    // E2
    next_candidate_valid = 1'b0;
    model_target_check   = 1'b0;
    if (e2_valid && e2_distance_valid) begin
      model_target_check = 1'b1;
      model_target_seq   = e2_seq - e2_distance;
    end
    if (e2_valid && !do_flush) begin
      predict = e2_enable && e2_distance_valid && e2_confidence >= THRESHOLD;
      target_seq = e2_seq - e2_distance;
      if (predict && e2_distance >= 1 && target_seq >= head_seq && e2_seq >= head_seq) begin
        index = target_seq % ROB_ENTRIES;
        if (rob_inst_seq[index] != target_seq) begin
          $error("cycle %0d: testbench lost instruction %0d", cycle, target_seq);
          errors++;
        end
        eligible       = log_memory[index].branch;
        target_tag_seq = rob_tag_seq[index];
        if (eligible) begin
          eligible = tag_live(target_tag_seq)
                  && boq_state[target_tag_seq % TAGS] == STATE_UNRESOLVED;
        end
        if (eligible) begin
          case (boq_record[target_tag_seq % TAGS].kind)
            KIND_CONDITIONAL: begin
              next_taken  = ~boq_record[target_tag_seq % TAGS].current_taken;
              next_target = boq_record[target_tag_seq % TAGS].current_target;
            end
            KIND_INDIRECT, KIND_RETURN: begin
              eligible    = e2_target_valid;
              next_taken  = 1'b1;
              next_target = e2_target;
            end
            default: begin
              eligible = 1'b0;
            end
          endcase
        end
        if (recovery_valid && winner_rob_seq < e2_seq) begin
          eligible = 1'b0;
        end
        if (eligible) begin
          next_candidate_valid   = 1'b1;
          next_candidate_tag_seq = target_tag_seq;
          count_candidate++;
          if (!any_free) begin
            count_busy_prediction++;
          end
        end
      end

      if (!predict && e2_distance_valid && e2_confidence < THRESHOLD
          && table_demoted[e2_index]) begin
        count_wrong_stop++;
        table_demoted[e2_index] = 1'b0;
      end
    end

    // Training of every record
    next_records = records;
    for (int record = 0; record < EVENT_RECORDS; record++) begin
      case (records[record].state)
        RECORD_WAITING: begin
          own = recovery_valid && recovery_early && model_candidate_record_valid
             && model_candidate_record == record;
          if (own) begin
            next_records[record].state          = RECORD_MARKED;
            next_records[record].marked_tag_seq = winner_tag_seq;
          end else if (recovery_valid && winner_rob_seq < records[record].event_seq) begin
            squash_train(next_records[record]);
          end else if (records[record].event_seq < head_seq) begin
            if (records[record].lookup_valid) begin
              next_records[record].state             = RECORD_WRITE;
              next_records[record].update_kind       = WRITE_OTHER;
              next_records[record].update_distance   = records[record].lookup_distance;
              next_records[record].update_confidence = lower(records[record].lookup_confidence);
              next_records[record].target_write      = 1'b0;
            end else begin
              next_records[record].state = RECORD_FREE;
            end
            count_commit_training++;
          end
        end

        RECORD_MARKED: begin
          if (recovery_valid && records[record].marked_tag_seq > winner_tag_seq) begin
            next_records[record].state = RECORD_FREE;
            count_marked_squashed++;
          end else begin
            foreach (marked_now[entry]) begin
              if (marked_now[entry].record == record
                  && marked_now[entry].tag_seq == records[record].marked_tag_seq) begin
                next_records[record].state           = RECORD_WRITE;
                next_records[record].update_distance = records[record].lookup_distance;
                if (marked_now[entry].correct) begin
                  next_records[record].update_kind       = WRITE_OTHER;
                  next_records[record].update_confidence = raise(records[record].lookup_confidence);
                  next_records[record].target_write      = 1'b0;
                end else begin
                  next_records[record].update_kind       = WRITE_WRONG;
                  next_records[record].update_confidence = lower(records[record].lookup_confidence);
                  next_records[record].target_write      = indirect(marked_now[entry].kind);
                  next_records[record].target            = marked_now[entry].target;
                end
              end
            end
          end
        end

        default: begin
        end
      endcase
    end

    // Table port
    lookup   = event_valid && !(!any_free && any_write) && !do_flush;
    lookup_enable = early_enable;
    lost     = event_valid && !any_free && any_write && !do_flush;
    write_go = any_write && !lookup && !do_flush;
    if (lost) begin
      count_lost++;
    end
    if (write_go && !any_free) begin
      count_forced_write++;
    end

    event_index  = table_index(event_pc, event_history);
    target_index = event_index % TARGET_ENTRIES;

    if (write_go) begin
      index = records[write_record].index;
      table_demoted[index] = records[write_record].update_kind == WRITE_WRONG
                          && records[write_record].lookup_confidence >= THRESHOLD
                          && records[write_record].update_confidence < THRESHOLD;
      table_valid[index]      = 1'b1;
      table_distance[index]   = records[write_record].update_distance;
      table_confidence[index] = records[write_record].update_confidence;
      if (records[write_record].target_write) begin
        target_valid[index % TARGET_ENTRIES] = 1'b1;
        target_value[index % TARGET_ENTRIES] = records[write_record].target;
      end
      next_records[write_record].state = RECORD_FREE;
    end

    // Allocation in E2
    if (e2_valid && !do_flush && any_free) begin
      next_records[free_record].state             = RECORD_WAITING;
      next_records[free_record].index             = e2_index;
      next_records[free_record].event_seq         = e2_seq;
      next_records[free_record].lookup_valid      = e2_distance_valid;
      next_records[free_record].lookup_distance   = e2_distance;
      next_records[free_record].lookup_confidence = e2_confidence;
      if (recovery_valid && winner_rob_seq < e2_seq) begin
        squash_train(next_records[free_record]);
      end
    end
    if (model_no_record) begin
      count_no_record++;
    end

    // Candidate register
    if (next_candidate_valid) begin
      model_candidate_tag_seq      = next_candidate_tag_seq;
      model_candidate_event_seq    = e2_seq;
      model_candidate_record_valid = any_free;
      model_candidate_record       = any_free ? free_record : 0;
      model_candidate_taken        = next_taken;
      model_candidate_target       = next_target;
    end
    model_candidate_valid = next_candidate_valid;

    records  = next_records;
    e2_valid = lookup;

    // E1 reads after this cycle's write, which never meets a lookup
    if (lookup) begin
      e2_seq            = event_seq;
      e2_index          = event_index;
      e2_distance_valid = table_valid[event_index];
      e2_distance       = table_valid[event_index] ? table_distance[event_index] : 0;
      e2_confidence     = table_valid[event_index] ? table_confidence[event_index] : 0;
      e2_target_valid   = target_valid[target_index];
      e2_target         = target_value[target_index];
      e2_enable         = lookup_enable;
    end

    if (do_flush) begin
      for (int record = 0; record < EVENT_RECORDS; record++) begin
        records[record].state = RECORD_FREE;
      end
    end
  endtask

  // ==========================================================================
  // Core model step
  // ==========================================================================
  task automatic rename();
    int  count;
    int  index;
    int  tag_index;
    int  kind_pick;
    int  latency_pick;
    pc_t pc;

    if (rename_hold > 0) begin
      rename_hold--;
      return;
    end
    count = $urandom_range(WIDTH);
    for (int slot = 0; slot < count; slot++) begin
      if (tail_seq - head_seq >= ROB_ENTRIES) begin
        break;
      end
      index = tail_seq % ROB_ENTRIES;
      rob_inst_seq[index]                    = tail_seq;
      log_memory[index]                      = '0;
      log_memory[index].destination_valid    = chance(70);
      log_memory[index].destination_logical  = lreg_t'($urandom_range(LOG_REGS - 1));
      log_memory[index].destination_physical = preg_t'($urandom_range(PHYS_REGS - 1));
      rob_tag_seq[index]                     = -1;

      if (chance(25) && tag_tail_seq - tag_head_seq < TAGS) begin
        tag_index = tag_tail_seq % TAGS;
        log_memory[index].branch = 1'b1;
        log_memory[index].tag    = to_tag(tag_tail_seq);
        rob_tag_seq[index]       = tag_tail_seq;

        pc        = random_pc();
        kind_pick = $urandom_range(99);
        boq_record[tag_index]                  = '0;
        boq_record[tag_index].pc               = pc;
        boq_record[tag_index].rob              = to_rob(tail_seq);
        boq_record[tag_index].compressed       = 1'($urandom);
        boq_record[tag_index].predicted_target = pc + 64'({$urandom_range(4095), 1'b0});
        if (kind_pick < 60) begin
          boq_record[tag_index].kind            = KIND_CONDITIONAL;
          boq_record[tag_index].predicted_taken = 1'($urandom);
        end else begin
          boq_record[tag_index].kind            = (kind_pick < 75) ? KIND_INDIRECT
                                                : (kind_pick < 87) ? KIND_RETURN
                                                : (kind_pick < 94) ? KIND_JUMP : KIND_CALL;
          boq_record[tag_index].predicted_taken = 1'b1;
        end
        boq_record[tag_index].current_taken  = boq_record[tag_index].predicted_taken;
        boq_record[tag_index].current_target = boq_record[tag_index].predicted_target;
        boq_state[tag_index]                 = STATE_UNRESOLVED;
        tag_inst_seq[tag_index]              = tail_seq;

        actual_taken[tag_index]  = boq_record[tag_index].predicted_taken;
        actual_target[tag_index] = boq_record[tag_index].predicted_target;
        if (chance(mispredict_percent)) begin
          if (boq_record[tag_index].kind == KIND_CONDITIONAL) begin
            actual_taken[tag_index] = ~actual_taken[tag_index];
          end else if (indirect(int'(boq_record[tag_index].kind))) begin
            actual_target[tag_index] = site_target[$urandom_range(SITES - 1)];
          end
        end

        latency_pick = $urandom_range(99);
        resolve_cycle[tag_index] = cycle + ((latency_pick < 65) ? $urandom_range(30, 3)
                                          : (latency_pick < 95) ? $urandom_range(120, 30)
                                          : $urandom_range(400, 150));
        tag_tail_seq++;
      end
      tail_seq++;
    end
  endtask

  task automatic core_step();
    int index;

    // Results
    next_list.delete();
    foreach (result_tag_seq[entry]) begin
      index = result_tag_seq[entry] % TAGS;
      if (boq_state[index] == STATE_MARKED) begin
        if (mispredicted(index, actual_taken[index], actual_target[index])) begin
          count_undone++;
        end else begin
          count_confirmed++;
        end
      end
      if (mispredicted(index, actual_taken[index], actual_target[index])) begin
        next_list.push_back('{result_tag_seq[entry], tag_inst_seq[index], actual_taken[index],
                              actual_target[index]});
      end
      boq_state[index]      = STATE_RESOLVED;
      resolved_cycle[index] = cycle;
    end
    r2_list = next_list;

    // Recovery
    if (recovery_valid) begin
      index = winner_tag_seq % TAGS;
      boq_record[index].current_taken  = winner_taken;
      boq_record[index].current_target = winner_target;
      if (recovery_early) begin
        boq_state[index]         = STATE_MARKED;
        boq_record[index].record = model_candidate_record_valid
                                 ? RECORD_W'(model_candidate_record) : '0;
        count_early++;
      end else begin
        boq_state[index] = STATE_RESOLVED;
      end
      tag_tail_seq = winner_tag_seq + 1;
      tail_seq     = winner_rob_seq + 1;
      rename_hold  = 2;
      next_list.delete();
      foreach (r2_list[entry]) begin
        if (r2_list[entry].tag_seq <= winner_tag_seq) begin
          next_list.push_back(r2_list[entry]);
        end
      end
      r2_list = next_list;
    end

    // Commit
    for (int position = 0; position < commit_count; position++) begin
      index = (head_seq + position) % ROB_ENTRIES;
      if (log_memory[index].branch) begin
        tag_head_seq++;
      end
    end
    head_seq = head_seq + commit_count;

    // Flush
    if (do_flush) begin
      head_seq     = tail_seq;
      tag_head_seq = tag_tail_seq;
      r2_list.delete();
      count_flush++;
    end

    rename();
  endtask

  // ==========================================================================
  // Traffic phases and sites
  // ==========================================================================
  task automatic new_phase();
    int pick;
    pick               = $urandom_range(99);
    event_percent      = (pick < 35) ? 85 : (pick < 75) ? 35 : 10;
    mispredict_percent = $urandom_range(12, 3);
    early_enable       = chance(90);
  endtask

  task automatic new_sites();
    for (int site = 0; site < SITES; site++) begin
      site_pc[site]       = random_pc();
      site_history[site]  = $urandom_range(1023);
      site_distance[site] = $urandom_range(24, 2);
      site_target[site]   = random_pc();
    end
    for (int site = 0; site < NOISE_SITES; site++) begin
      noise_pc[site]      = random_pc();
      noise_history[site] = $urandom_range(1023);
    end
    switch_count = 0;
    switch_liar  = 1'b0;
  endtask

  // ==========================================================================
  // Reset in mid-traffic
  // ==========================================================================
  task automatic apply_reset();
    rst_n = 1'b0;
    for (int step = 0; step < RESET_CYCLES; step++) begin
      // Inputs are ignored while reset is held
      event_e1.valid    = 1'($urandom);
      recovery_r2.valid = 1'($urandom);
      flush             = 1'($urandom);
      @(negedge clk);
      if (candidate.valid !== 1'b0 || no_record_q !== 1'b0) begin
        $error("cycle %0d: candidate or count active in reset", cycle);
        errors++;
      end
    end
    event_e1    = '0;
    recovery_r2 = '0;
    marked_r1   = '0;
    flush       = 1'b0;
    rst_n       = 1'b1;
    models_reset();
    count_reset++;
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

    errors          = 0;
    rst_n           = 1'b0;
    event_e1        = '0;
    config_q        = '0;
    rob_head        = '0;
    walker_entry_e2 = '0;
    boq_record_e2   = '0;
    boq_state_e2    = STATE_RESOLVED;
    boq_live        = '0;
    boq_record_r2   = '0;
    recovery_r2     = '0;
    marked_r1       = '0;
    flush           = 1'b0;
    models_reset();
    new_sites();
    new_phase();
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < cycles; cycle++) begin
      if (cycle != 0 && (cycle == cycles / 3 || cycle == (2 * cycles) / 3)) begin
        apply_reset();
      end
      if (cycle % 700 == 0) begin
        new_phase();
      end
      if (cycle % 20000 == 10000) begin
        new_sites();
      end

      check_candidate();

      do_flush = chance(1) && chance(20);
      choose_commit();
      choose_results();
      choose_recovery();
      choose_event();
      drive_inputs();
      answer_e2();

      // The no-record output is registered and shows the pulse of the
      // previous cycle
      model_step();
      if (no_record_q !== model_no_record_q) begin
        $error("cycle %0d: no-record pulse %b, expected %b", cycle, no_record_q,
               model_no_record_q);
        errors++;
      end
      model_no_record_q = model_no_record;
      if (model_target_check && walker_rob_e2 !== to_rob(model_target_seq)) begin
        $error("cycle %0d: log read at %0h, expected %0h", cycle, walker_rob_e2,
               to_rob(model_target_seq));

        errors++;
      end
      core_step();
      @(negedge clk);
    end

    // A case that never happened counts as a failure
    $display("candidates %0d (with every record busy %0d, dropped in R2 %0d), early %0d",
             count_candidate, count_busy_prediction, count_candidate_dropped, count_early);
    $display("confirmed %0d, undone %0d, stopped by wrong guesses %0d", count_confirmed,
             count_undone, count_wrong_stop);
    $display("training: squash %0d, commit %0d, marked squashed %0d", count_squash_training,
             count_commit_training, count_marked_squashed);
    $display("lost lookups %0d, forced writes %0d, no record %0d, flushes %0d, resets %0d",
             count_lost, count_forced_write, count_no_record, count_flush, count_reset);
    if (count_candidate == 0 || count_busy_prediction == 0 || count_early == 0
        || count_confirmed == 0 || count_undone == 0 || count_wrong_stop == 0
        || count_squash_training == 0 || count_commit_training == 0
        || count_marked_squashed == 0 || count_lost == 0 || count_forced_write == 0
        || count_flush == 0 || count_reset == 0 || count_disabled_event == 0) begin
      $error("a required case was not reached");
      errors++;
    end

    if (errors != 0) begin
      $display("TEST ebr_early_recovery_tb FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $display("%0d cycles, seed %0d", cycles, seed);
    $display("TEST ebr_early_recovery_tb PASSED");
    $finish;
  end

endmodule : ebr_early_recovery_tb
