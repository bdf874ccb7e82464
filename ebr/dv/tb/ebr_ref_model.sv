// ============================================================================
// ebr_ref_model.sv : transaction-level model of the branch stream
// ============================================================================

package ebr_ref_model_pkg;

  import ebr_config_pkg::*;
  import ebr_pkg::*;

  // --------------------------------------------------------------------------
  // Positions on the wrap circle
  // --------------------------------------------------------------------------
  // Tags and ROB indices are kept as wrap * size + index, so ages follow from
  // plain differences modulo twice the size.
  localparam int TAG_CIRCLE = 2 * TAGS;
  localparam int ROB_CIRCLE = 2 * ROB_ENTRIES;

  function automatic int tag_position(input tag_t tag);
    return int'(tag.wrap) * TAGS + int'(tag.index);
  endfunction

  function automatic tag_t tag_value(input int position);
    tag_t tag;
    tag.wrap  = position >= TAGS;
    tag.index = TAG_INDEX_W'(position % TAGS);
    return tag;
  endfunction

  function automatic int rob_position(input rob_t rob);
    return int'(rob.wrap) * ROB_ENTRIES + int'(rob.index);
  endfunction

  function automatic rob_t rob_value(input int position);
    rob_t rob;
    rob.wrap  = position >= ROB_ENTRIES;
    rob.index = ROB_INDEX_W'(position % ROB_ENTRIES);
    return rob;
  endfunction

  function automatic int tag_step(input int position, input int step);
    return (position + step) % TAG_CIRCLE;
  endfunction

  function automatic int tag_age(input int head, input int position);
    return (position - head + TAG_CIRCLE) % TAG_CIRCLE;
  endfunction

  // First argument strictly older than the second
  function automatic bit tag_before(input int first, input int second);
    int gap;
    gap = (second - first + TAG_CIRCLE) % TAG_CIRCLE;
    return (gap != 0) && (gap < TAGS);
  endfunction

  function automatic int rob_gap(input int first, input int second);
    return (second - first + ROB_CIRCLE) % ROB_CIRCLE;
  endfunction

  // First argument strictly older than the second
  function automatic bit rob_before(input int first, input int second);
    int gap;
    gap = rob_gap(first, second);
    return (gap != 0) && (gap < ROB_ENTRIES);
  endfunction

  function automatic freelist_head_t freelist_advance(input freelist_head_t head, input int step);
    return freelist_head_t'((int'(head) + step) % FREELIST_ENTRIES);
  endfunction

  function automatic rename_map_t identity_map();
    rename_map_t map;
    for (int register = 0; register < LOG_REGS; register++) begin
      map[register] = preg_t'(register);
    end
    return map;
  endfunction

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  localparam int          REGISTER_CONTROL    = 'h000;
  localparam int          REGISTER_NULL_PAGE  = 'h008;
  localparam int          REGISTER_THRESHOLDS = 'h010;
  localparam int          REGISTER_COUNTERS   = 'h100;
  localparam int          COUNTERS            = 9;

  localparam logic [63:0] CONTROL_RESET       = 64'h0000_0000_0000_FF01;
  localparam logic [63:0] NULL_PAGE_RESET     = 64'h0000_0000_0000_1000;
  localparam logic [63:0] THRESHOLDS_RESET    = 64'h0000_0000_0000_0403;

  // Counter number is (address - REGISTER_COUNTERS) / 8
  localparam int          COUNT_MISPREDICTS     = 0;
  localparam int          COUNT_RESTORES        = 1;
  localparam int          COUNT_WALKS           = 2;
  localparam int          COUNT_EARLY           = 3;
  localparam int          COUNT_EARLY_CONFIRMED = 4;
  localparam int          COUNT_EARLY_UNDONE    = 5;
  localparam int          COUNT_FALSE_ALARMS    = 6;
  localparam int          COUNT_EVENTS_DROPPED  = 7;
  localparam int          COUNT_NO_RECORD       = 8;

  localparam int          CONFIDENCE_MAX        = 3;
  localparam int          CONFIDENCE_PREDICT    = 2;
  localparam int          NESTED_SOURCE         = EVENT_PORTS;

  // --------------------------------------------------------------------------
  // Model records
  // --------------------------------------------------------------------------
  typedef struct {
    int                          rob;
    pc_t                         pc;
    branch_kind_e                kind;
    bit                          compressed;
    bit                          current_taken;
    pc_t                         current_target;
    frontend_state_t             frontend;
    logic [FOLDED_HISTORY_W-1:0] folded_history;
    bit                          covering_valid;
    int                          covering_id;
    int                          covering_owner;
    int                          covering_replay;
    bit                          resolved;
    bit                          marked;
    bit                          record_valid;
    int                          record_id;
    longint                      renamed_cycle;
  } model_branch_t;

  typedef struct {
    bit    destination_valid;
    lreg_t destination_logical;
    preg_t destination_physical;
    bit    branch;
    int    tag;
  } model_log_t;

  // Port mispredicts and the early candidate share one form in R2
  typedef struct {
    int  tag;
    bit  taken;
    pc_t target;
    bit  was_marked;
    bit  early;
    int  event_rob;
    bit  record_valid;
    int  record_id;
  } model_mispredict_t;

  typedef struct {
    bit valid;
    int distance;
    int confidence;
  } model_distance_t;

  typedef struct {
    bit  valid;
    pc_t target;
  } model_target_t;

  typedef struct {
    event_class_e                event_class;
    int                          rob;
    pc_t                         pc;
    logic [FOLDED_HISTORY_W-1:0] folded_history;
    int                          source;
  } model_event_t;

  typedef struct {
    longint       cycle;
    model_event_t raised;
  } model_nested_t;

  typedef struct {
    bit              valid;
    model_event_t    taken;
    int              index;
    model_distance_t distance;
    model_target_t   target;
    bit              early_enable;
  } model_lookup_t;

  typedef enum int {
    RECORD_FREE,
    RECORD_WAITING,
    RECORD_MARKED,
    RECORD_PENDING
  } record_state_e;

  typedef struct {
    record_state_e   state;
    int              index;
    int              event_rob;
    model_distance_t read_entry;
    int              marked_tag;
    model_distance_t write_entry;
    bit              write_target;
    pc_t             target;
  } model_record_t;

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------
  class ebr_ref_model;

    // Outputs expected in the next cycle
    rename_status_t expected_status;
    restore_t       expected_restore;
    kill_t          expected_kill;
    redirect_t      expected_redirect;
    logic           expected_csr_ready;
    csr_response_t  expected_csr_response;
    bit             reset_expected;

    // Rule violations seen in the stream, one message each
    string          violation_queue[$];
    int unsigned    violation_count;

    // Branch order
    bit             live[TAGS];
    int             live_tag[TAGS];
    model_branch_t  branch_record[TAGS];
    int             head_tag;
    int             tail_tag;

    // Rename log and maps
    int             rob_head;
    model_log_t     log_entry[ROB_ENTRIES];
    rename_map_t    map_after[ROB_ENTRIES];
    freelist_head_t freelist_after[ROB_ENTRIES];
    rename_map_t    speculative_map;
    rename_map_t    committed_map;
    freelist_head_t committed_freelist;

    // Checkpoint policy
    bit             checkpoint_valid[CHECKPOINTS];
    int             checkpoint_owner[CHECKPOINTS];
    int             replay_counter;
    bit             pointer_valid;
    int             pointer_id;
    int             pointer_owner;

    // Recovery in progress
    model_mispredict_t mispredict_queue[$];
    bit             block_now;
    restore_t       restore_now;
    bit             recovery_active;
    int             recovery_tag;
    bit             recovery_in_kill;
    bit             recovery_from_checkpoint;
    int             recovery_replay;
    int             recovery_length;
    int             recovery_rob;
    rename_map_t    recovery_map;
    freelist_head_t recovery_freelist;
    bit             restore_scheduled;
    longint         restore_cycle;
    longint         cycle;

    // Print every recovery decision
    bit             trace;

    // Tags that were live in the last cycle or handed out at its end
    int             window_head;
    int             window_size;

    // Wrong-path events, early recovery and registers, off unless asked for
    bit             early_model;

    // Configuration registers
    bit                       early_enable;
    logic [EVENT_CLASSES-1:0] class_enable;
    logic [ADDRESS_W-1:0]     null_page_limit;
    int                       nested_threshold;
    int                       tlb_threshold;
    logic [CSR_DATA_W-1:0]    counter[COUNTERS];
    int                       counter_step[COUNTERS];
    int                       counter_delay[COUNTERS];

    // Tables, records and stage registers
    model_distance_t   distance_table[DISTANCE_ENTRIES];
    model_target_t     target_table[TARGET_ENTRIES];
    model_record_t     event_record[EVENT_RECORDS];
    model_lookup_t     lookup_stage;
    bit                candidate_valid;
    model_mispredict_t candidate;
    model_nested_t     nested_queue[$];
    int                nested_count;
    bit                nested_oldest_valid;
    int                nested_oldest;

    // Oldest open branch as the collector sees it in this cycle, and the one
    // it sees in the next: the oldest open at the start of this cycle, else
    // the first branch of the group accepted in this cycle
    bit                oldest_seen_valid;
    int                oldest_seen_tag;
    int                oldest_seen_rob;
    bit                oldest_start_valid;
    int                oldest_start_tag;
    int                oldest_start_rob;

    // R2 winners of this cycle (0) and the two before, as ROB positions
    bit                decision_valid[3];
    int                decision_rob[3];

    // State at the start of the cycle
    bit                live_begin[TAGS];
    int                live_tag_begin[TAGS];
    bit                resolved_begin[TAGS];
    bit                marked_begin[TAGS];
    int                head_begin;
    int                rob_head_begin;
    model_record_t     record_begin[EVENT_RECORDS];

    function new();
      early_model = 1'b0;
      clear();
      set_outputs(1'b1);
    endfunction

    // ------------------------------------------------------------------------
    // Reset state
    // ------------------------------------------------------------------------
    function void clear();
      for (int index = 0; index < TAGS; index++) begin
        live[index]     = 1'b0;
        live_tag[index] = 0;
      end
      head_tag           = 0;
      tail_tag           = 0;
      rob_head           = 0;
      speculative_map    = identity_map();
      committed_map      = identity_map();
      committed_freelist = '0;
      for (int id = 0; id < CHECKPOINTS; id++) begin
        checkpoint_valid[id] = 1'b0;
        checkpoint_owner[id] = 0;
      end
      replay_counter           = 0;
      pointer_valid            = 1'b0;
      pointer_id               = 0;
      pointer_owner            = 0;
      mispredict_queue.delete();
      block_now                = 1'b0;
      restore_now              = '0;
      recovery_active          = 1'b0;
      recovery_tag             = 0;
      recovery_in_kill         = 1'b0;
      recovery_from_checkpoint = 1'b0;
      recovery_length          = 0;
      restore_scheduled        = 1'b0;
      restore_cycle            = 0;
      cycle                    = 0;
      window_head              = 0;
      window_size              = 0;
      clear_early();
    endfunction

    function void clear_early();
      early_enable     = CONTROL_RESET[0];
      class_enable     = CONTROL_RESET[15:8];
      null_page_limit  = NULL_PAGE_RESET;
      nested_threshold = int'(THRESHOLDS_RESET[3:0]);
      tlb_threshold    = int'(THRESHOLDS_RESET[11:8]);
      for (int number = 0; number < COUNTERS; number++) begin
        counter[number]      = '0;
        counter_step[number] = 0;
        counter_delay[number] = 0;
      end
      for (int entry = 0; entry < DISTANCE_ENTRIES; entry++) begin
        distance_table[entry] = '{valid: 1'b0, distance: 0, confidence: 0};
      end
      for (int entry = 0; entry < TARGET_ENTRIES; entry++) begin
        target_table[entry] = '{valid: 1'b0, target: '0};
      end
      for (int number = 0; number < EVENT_RECORDS; number++) begin
        free_record(number);
      end
      lookup_stage.valid    = 1'b0;
      candidate_valid       = 1'b0;
      candidate             = '{default: 0};
      nested_queue.delete();
      nested_count          = 0;
      nested_oldest_valid   = 1'b0;
      nested_oldest         = 0;
      oldest_seen_valid     = 1'b0;
      oldest_seen_tag       = 0;
      oldest_seen_rob       = 0;
      oldest_start_valid    = 1'b0;
      oldest_start_tag      = 0;
      oldest_start_rob      = 0;
      for (int age = 0; age < 3; age++) begin
        decision_valid[age] = 1'b0;
        decision_rob[age]   = 0;
      end
      expected_csr_response = '0;
    endfunction

    function void free_record(input int number);
      event_record[number].state        = RECORD_FREE;
      event_record[number].index        = 0;
      event_record[number].event_rob    = 0;
      event_record[number].read_entry   = '{valid: 1'b0, distance: 0, confidence: 0};
      event_record[number].marked_tag   = 0;
      event_record[number].write_entry  = '{valid: 1'b0, distance: 0, confidence: 0};
      event_record[number].write_target = 1'b0;
      event_record[number].target       = '0;
    endfunction

    function void set_outputs(input bit next_in_reset);
      int live_count;
      live_count = 0;
      for (int index = 0; index < TAGS; index++) begin
        live_count += int'(live[index]);
      end
      expected_status.free_tags = TAG_COUNT_W'(TAGS - live_count);
      expected_status.next_tag  = tag_value(tail_tag);
      expected_status.block     = recovery_active;
      expected_csr_ready        = 1'b1;
      reset_expected         = 1'b0;

      // In-reset values
      if (next_in_reset) begin
        expected_status.free_tags = '0;
        expected_status.block     = 1'b1;
        expected_csr_ready        = 1'b0;
        reset_expected         = 1'b1;
        expected_restore          = '0;
        expected_kill             = '0;
        expected_redirect         = '0;
        expected_csr_response     = '0;
      end
    endfunction

    function void violation(input string message);
      violation_queue.push_back(message);
      violation_count++;
    endfunction

    function bit tag_is_live(input int position);
      return live[position % TAGS] && (live_tag[position % TAGS] == position);
    endfunction

    function bit tag_was_live(input int position);
      return live_begin[position % TAGS] && (live_tag_begin[position % TAGS] == position);
    endfunction

    // ------------------------------------------------------------------------
    // Rule checks on a kill seen at the outputs
    // ------------------------------------------------------------------------
    // Call before step() of the cycle in which the kill is visible.
    function void check_kill(input kill_t kill);
      int winner;
      int position;
      bit younger;
      if (!kill.valid) return;
      winner = tag_position(kill.tag);

      if (!tag_is_live(winner)) begin
        violation($sformatf("kill names tag %0d:%0d that is not live",
                            kill.tag.wrap, kill.tag.index));
      end

      for (int age = 0; age < window_size; age++) begin
        position = tag_step(window_head, age);
        younger  = tag_before(winner, position);
        if (kill.squash_mask[position % TAGS] != younger) begin
          violation($sformatf("squash mask bit %0d is %0b for tag %0d:%0d, winner %0d:%0d",
                              position % TAGS, kill.squash_mask[position % TAGS],
                              position >= TAGS, position % TAGS,
                              kill.tag.wrap, kill.tag.index));
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // One clock cycle
    // ------------------------------------------------------------------------
    function void step(input rename_group_t                group,
                       input commit_t                      commit,
                       input resolution_t [PORTS-1:0]      result,
                       input event_t [EVENT_PORTS-1:0]     events,
                       input csr_request_t                 request,
                       input bit                           in_reset,
                       input bit                           next_in_reset);
      bit                live_start[TAGS];
      int                live_tag_start[TAGS];
      bit                checkpoint_valid_start[CHECKPOINTS];
      int                head_start;
      int                tail_start;
      int                rob_head_start;
      model_mispredict_t next_queue[$];
      model_mispredict_t kept_queue[$];
      int                resolved_queue[$];
      model_mispredict_t winner;
      bit                winner_found;
      model_branch_t     record;
      model_branch_t     winner_record;
      bit                use_checkpoint;
      tag_mask_t         mask;
      int                replay;
      int                winner_index;
      int                head_index;
      bit                accept;
      int                free_checkpoints;
      int                branch_count;
      int                slot_count;
      int                destination_count;
      int                chosen_slot;
      int                chosen_id;
      int                chosen_tag;
      int                slot_replay[WIDTH];
      int                position;
      int                index;
      model_log_t        item;
      model_branch_t     fresh;
      kill_t             kill_next;
      redirect_t         redirect_next;
      restore_t          restore_next;

      if (in_reset) begin
        clear();
        set_outputs(next_in_reset);
        return;
      end

      // Restore taken by rename ahead of this cycle's group
      if (restore_now.valid) speculative_map = restore_now.map;

      accept           = !block_now;
      live_start       = live;
      live_tag_start   = live_tag;
      head_start       = head_tag;
      tail_start       = tail_tag;
      rob_head_start   = rob_head;
      checkpoint_valid_start = checkpoint_valid;
      kill_next        = '0;
      redirect_next    = '0;
      restore_next     = '0;
      mask             = '0;
      winner_record    = branch_record[0];
      begin_cycle();

      // K stage: replay length from the ROB head of this cycle
      if (recovery_in_kill) begin
        recovery_in_kill = 1'b0;
        replay = recovery_from_checkpoint ? recovery_replay
                                          : rob_gap(rob_head_start, recovery_rob) + 1;
        recovery_length   = replay;
        restore_cycle     = cycle + 1 + (replay + WIDTH - 1) / WIDTH;
        restore_scheduled = 1'b1;
        if (trace) begin
          $display("MODEL cycle %0d kill of tag %0d, base %s, replay %0d, ROB head %0d, restore in cycle %0d",
                   cycle, recovery_tag, recovery_from_checkpoint ? "checkpoint" : "committed",
                   replay, rob_head_start, restore_cycle);
        end
      end

      // R2: oldest mispredict, older or equal against a recovery in progress
      winner_found = 1'b0;
      winner       = '{default: 0};
      if (!commit.flush) begin
        foreach (mispredict_queue[entry]) begin
          position = mispredict_queue[entry].tag;
          if (!(live_start[position % TAGS] && live_tag_start[position % TAGS] == position)) continue;
          if (block_now && tag_before(recovery_tag, position)) continue;
          kept_queue.push_back(mispredict_queue[entry]);
          if (!winner_found || tag_before(position, winner.tag)) begin
            winner       = mispredict_queue[entry];
            winner_found = 1'b1;
          end
        end

        // Early candidate from E2 joins the same select
        if (early_model && candidate_valid && candidate_kept(result, kept_queue)) begin
          if (!winner_found || tag_before(candidate.tag, winner.tag)) begin
            winner       = candidate;
            winner_found = 1'b1;
          end
        end
      end

      if (winner_found) begin
        record        = branch_record[winner.tag % TAGS];
        winner_record = record;

        use_checkpoint = record.covering_valid &&
                         checkpoint_valid[record.covering_id] &&
                         checkpoint_owner[record.covering_id] == record.covering_owner &&
                         tag_age(head_start, record.covering_owner) <=
                         tag_age(head_start, winner.tag);

        head_index   = head_start % TAGS;
        winner_index = winner.tag % TAGS;
        for (int tag_index = 0; tag_index < TAGS; tag_index++) begin
          mask[tag_index] = ((tag_index - head_index + TAGS) % TAGS) >
                            ((winner_index - head_index + TAGS) % TAGS);
        end

        kill_next.valid       = 1'b1;
        kill_next.tag         = tag_value(winner.tag);
        kill_next.rob         = rob_value(record.rob);
        kill_next.squash_mask = mask;
        kill_next.early       = winner.early;

        redirect_next.valid    = 1'b1;
        redirect_next.pc       = winner.taken ? winner.target
                                              : record.pc + (record.compressed ? 64'd2 : 64'd4);
        redirect_next.frontend = record.frontend;
        redirect_next.kind     = record.kind;
        redirect_next.taken    = winner.taken;

        recovery_active          = 1'b1;
        recovery_tag             = winner.tag;
        recovery_in_kill         = 1'b1;
        recovery_from_checkpoint = use_checkpoint;
        recovery_replay          = record.covering_replay;
        recovery_rob             = record.rob;
        recovery_map             = map_after[record.rob % ROB_ENTRIES];
        recovery_freelist        = freelist_after[record.rob % ROB_ENTRIES];
        restore_scheduled        = 1'b0;
        if (trace) begin
          $display("MODEL cycle %0d R2 winner tag %0d ROB %0d renamed in %0d, covering %0b id %0d owner %0d replay %0d, checkpoint %0b owner %0d, head %0d",
                   cycle, winner.tag, record.rob, record.renamed_cycle, record.covering_valid,
                   record.covering_id, record.covering_owner, record.covering_replay,
                   checkpoint_valid[record.covering_id], checkpoint_owner[record.covering_id],
                   head_start);
          if (winner.early) begin
            $display("MODEL cycle %0d early recovery of tag %0d from the event at ROB %0d, record %0d (%0b), new path %0b %h",
                     cycle, winner.tag, winner.event_rob, winner.record_id, winner.record_valid,
                     winner.taken, winner.target);
          end
        end
      end

      // R1: intake and mispredict check
      if (!commit.flush) begin
        for (int port = 0; port < PORTS; port++) begin
          if (!result[port].valid) continue;
          position = tag_position(result[port].tag);
          if (!(live_start[position % TAGS] && live_tag_start[position % TAGS] == position)) continue;
          record = branch_record[position % TAGS];
          resolved_queue.push_back(position);
          if ((result[port].taken != record.current_taken) ||
              (result[port].taken && record.current_taken &&
               result[port].target != record.current_target)) begin
            next_queue.push_back('{tag: position, taken: result[port].taken,
                                   target: result[port].target, was_marked: record.marked,
                                   early: 1'b0, event_rob: 0, record_valid: 1'b0,
                                   record_id: 0});
          end
        end
      end

      // Commit
      for (int offset = 0; offset < int'(commit.count); offset++) begin
        position = (rob_head_start + offset) % ROB_CIRCLE;
        item     = log_entry[position % ROB_ENTRIES];
        if (item.destination_valid) begin
          committed_map[item.destination_logical] = item.destination_physical;
          committed_freelist = freelist_advance(committed_freelist, 1);
        end
        if (item.branch) begin
          if (item.tag != head_tag || !tag_is_live(head_tag)) begin
            violation($sformatf("committed branch at ROB %0d has tag %0d, queue head is %0d (live %0b)",
                                position, item.tag, head_tag, tag_is_live(head_tag)));
          end
          live[head_tag % TAGS] = 1'b0;
          head_tag = tag_step(head_tag, 1);
        end
      end
      rob_head = commit.flush ? rob_position(commit.flush_head)
                              : (rob_head_start + int'(commit.count)) % ROB_CIRCLE;

      // Checkpoints of owners that stopped being live
      for (int id = 0; id < CHECKPOINTS; id++) begin
        position = checkpoint_owner[id];
        if (checkpoint_valid[id] &&
            !(live_start[position % TAGS] && live_tag_start[position % TAGS] == position)) begin
          checkpoint_valid[id] = 1'b0;
        end
      end

      // Rename group
      if (accept) begin
        free_checkpoints = 0;
        for (int id = 0; id < CHECKPOINTS; id++) begin
          free_checkpoints += int'(!checkpoint_valid_start[id]);
        end

        slot_count  = 0;
        chosen_slot = -1;
        for (int slot = 0; slot < WIDTH; slot++) begin
          if (!group.slot[slot].valid) continue;
          slot_count++;
          slot_replay[slot] = replay_counter + slot + 1;
          if (slot_replay[slot] > REPLAY_MAX + 1) slot_replay[slot] = REPLAY_MAX + 1;
          if (group.slot[slot].branch && chosen_slot < 0 && slot_replay[slot] > REPLAY_MAX) begin
            chosen_slot = slot;
          end
        end
        if (chosen_slot < 0 && free_checkpoints > CHECKPOINT_RESERVE) begin
          for (int slot = 0; slot < WIDTH; slot++) begin
            if (group.slot[slot].valid && group.slot[slot].branch &&
                group.slot[slot].info.low_confidence) begin
              chosen_slot = slot;
              break;
            end
          end
        end

        chosen_id = -1;
        if (chosen_slot >= 0) begin
          for (int id = 0; id < CHECKPOINTS; id++) begin
            if (!checkpoint_valid_start[id]) begin
              chosen_id = id;
              break;
            end
          end
          if (chosen_id < 0) begin
            violation($sformatf("no free checkpoint for the branch in slot %0d", chosen_slot));
            chosen_slot = -1;
          end
        end

        branch_count      = 0;
        destination_count = 0;
        chosen_tag        = 0;
        for (int slot = 0; slot < WIDTH; slot++) begin
          if (!group.slot[slot].valid) continue;
          index = int'(group.slot[slot].rob.index);

          item.destination_valid    = group.slot[slot].destination_valid;
          item.destination_logical  = group.slot[slot].destination_logical;
          item.destination_physical = group.slot[slot].destination_physical;
          item.branch               = group.slot[slot].branch;
          item.tag                  = tag_step(tail_start, branch_count);

          if (group.slot[slot].destination_valid) begin
            speculative_map[group.slot[slot].destination_logical] =
              group.slot[slot].destination_physical;
            destination_count++;
          end
          map_after[index]      = speculative_map;
          freelist_after[index] = freelist_advance(group.freelist_head, destination_count);

          if (group.slot[slot].branch) begin
            position = item.tag;
            if (live_start[position % TAGS]) begin
              violation($sformatf("group hands out tag index %0d, which is still live",
                                  position % TAGS));
            end

            fresh.rob             = rob_position(group.slot[slot].rob);
            fresh.pc              = group.slot[slot].info.pc;
            fresh.kind            = group.slot[slot].info.kind;
            fresh.compressed      = group.slot[slot].info.compressed;
            fresh.current_taken   = group.slot[slot].info.predicted_taken;
            fresh.current_target  = group.slot[slot].info.predicted_target;
            fresh.frontend        = group.slot[slot].info.frontend;
            fresh.folded_history  = group.slot[slot].info.folded_history;
            fresh.resolved        = 1'b0;
            fresh.marked          = 1'b0;
            fresh.record_valid    = 1'b0;
            fresh.record_id       = 0;
            fresh.renamed_cycle   = cycle;
            if (slot == chosen_slot) begin
              chosen_tag            = position;
              fresh.covering_valid  = 1'b1;
              fresh.covering_id     = chosen_id;
              fresh.covering_owner  = position;
              fresh.covering_replay = 0;
            end else if (chosen_slot >= 0 && slot > chosen_slot) begin
              fresh.covering_valid  = 1'b1;
              fresh.covering_id     = chosen_id;
              fresh.covering_owner  = chosen_tag;
              fresh.covering_replay = slot - chosen_slot;
            end else begin
              fresh.covering_valid  = pointer_valid;
              fresh.covering_id     = pointer_id;
              fresh.covering_owner  = pointer_owner;
              fresh.covering_replay = slot_replay[slot];
            end

            branch_record[position % TAGS] = fresh;
            live[position % TAGS]          = 1'b1;
            live_tag[position % TAGS]      = position;
            branch_count++;
          end

          log_entry[index] = item;
        end

        if (branch_count > int'(expected_status.free_tags)) begin
          violation($sformatf("group holds %0d branches with %0d free tags",
                              branch_count, expected_status.free_tags));
        end

        tail_tag = tag_step(tail_start, branch_count);
        if (trace && chosen_slot >= 0) begin
          $display("MODEL cycle %0d checkpoint %0d to tag %0d in slot %0d, ROB %0d, counter %0d, %0d free",
                   cycle, chosen_id, chosen_tag, chosen_slot,
                   rob_position(group.slot[chosen_slot].rob), replay_counter, free_checkpoints);
        end
        if (chosen_slot >= 0) begin
          checkpoint_valid[chosen_id] = 1'b1;
          checkpoint_owner[chosen_id] = chosen_tag;
          replay_counter              = slot_count - 1 - chosen_slot;
          pointer_valid               = 1'b1;
          pointer_id                  = chosen_id;
          pointer_owner               = chosen_tag;
        end else begin
          replay_counter = replay_counter + slot_count;
          if (replay_counter > REPLAY_MAX + 1) replay_counter = REPLAY_MAX + 1;
        end
      end

      // First branch of the group, when nothing was open at the start
      if (accept && !oldest_start_valid) begin
        for (int slot = 0; slot < WIDTH; slot++) begin
          if (group.slot[slot].valid && group.slot[slot].branch) begin
            oldest_start_valid = 1'b1;
            oldest_start_tag   = tail_start;
            oldest_start_rob   = rob_position(group.slot[slot].rob);
            break;
          end
        end
      end

      window_head = head_start;
      window_size = tag_age(head_start, tail_tag);

      // Results mark their branches resolved unless squashed at this edge
      foreach (resolved_queue[entry]) begin
        branch_record[resolved_queue[entry] % TAGS].resolved = 1'b1;
        branch_record[resolved_queue[entry] % TAGS].marked   = 1'b0;
      end

      // Recovery applied at the end of R2
      if (winner_found) begin
        for (int tag_index = 0; tag_index < TAGS; tag_index++) begin
          if (mask[tag_index]) live[tag_index] = 1'b0;
        end
        tail_tag = tag_step(winner.tag, 1);
        branch_record[winner.tag % TAGS].current_taken  = winner.taken;
        branch_record[winner.tag % TAGS].current_target = winner.target;
        branch_record[winner.tag % TAGS].resolved       = !winner.early;
        branch_record[winner.tag % TAGS].marked         = winner.early;
        branch_record[winner.tag % TAGS].record_valid   = winner.early && winner.record_valid;
        branch_record[winner.tag % TAGS].record_id      = winner.record_id;
        record         = branch_record[winner.tag % TAGS];
        replay_counter = record.covering_replay;
        pointer_valid  = record.covering_valid;
        pointer_id     = record.covering_id;
        pointer_owner  = record.covering_owner;
      end

      // Flush, the oldest recovery of all
      // The next tag keeps its value of this cycle, so tags of a group
      // presented with the flush are never handed out.
      if (commit.flush) begin
        for (int tag_index = 0; tag_index < TAGS; tag_index++) begin
          live[tag_index] = 1'b0;
        end
        tail_tag = tail_start;
        head_tag = tail_start;
        for (int id = 0; id < CHECKPOINTS; id++) begin
          checkpoint_valid[id] = 1'b0;
        end
        pointer_valid      = 1'b0;
        replay_counter     = 0;
        oldest_start_valid = 1'b0;
        recovery_active    = 1'b0;
        recovery_in_kill   = 1'b0;
        restore_scheduled  = 1'b0;
        next_queue.delete();
        restore_next.valid         = 1'b1;
        restore_next.map           = committed_map;
        restore_next.freelist_head = committed_freelist;
      end else if (restore_scheduled && restore_cycle == cycle + 1) begin
        restore_scheduled          = 1'b0;
        recovery_active            = 1'b0;
        restore_next.valid         = 1'b1;
        restore_next.map           = recovery_map;
        restore_next.freelist_head = recovery_freelist;
        counter_step[(recovery_length == 0) ? COUNT_RESTORES : COUNT_WALKS]++;
      end

      if (early_model) begin
        event_step(events, commit, result, winner_found, winner, winner_record, mask);
      end
      register_step(request);

      mispredict_queue  = next_queue;
      block_now         = recovery_active;
      restore_now       = restore_next;
      expected_restore  = restore_next;
      expected_kill     = kill_next;
      expected_redirect = redirect_next;
      cycle++;
      set_outputs(next_in_reset);
    endfunction

    // ------------------------------------------------------------------------
    // Start of a cycle
    // ------------------------------------------------------------------------
    function void begin_cycle();
      for (int tag_index = 0; tag_index < TAGS; tag_index++) begin
        live_begin[tag_index]     = live[tag_index];
        live_tag_begin[tag_index] = live_tag[tag_index];
        resolved_begin[tag_index] = branch_record[tag_index].resolved;
        marked_begin[tag_index]   = branch_record[tag_index].marked;
      end
      head_begin     = head_tag;
      rob_head_begin = rob_head;
      record_begin   = event_record;

      // The collector sees the oldest open branch one cycle late
      oldest_seen_valid = oldest_start_valid;
      oldest_seen_tag   = oldest_start_tag;
      oldest_seen_rob   = oldest_start_rob;
      oldest_open(oldest_start_valid, oldest_start_tag);
      oldest_start_rob  = branch_record[oldest_start_tag % TAGS].rob;
      for (int number = 0; number < COUNTERS; number++) begin
        counter_step[number] = 0;
      end
    endfunction

    // Live branch that is unresolved or marked
    function bit tag_open(input int position);
      return tag_was_live(position) && !resolved_begin[position % TAGS];
    endfunction

    // ------------------------------------------------------------------------
    // R2 checks of the early candidate
    // ------------------------------------------------------------------------
    function bit candidate_kept(input resolution_t [PORTS-1:0] result,
                                input model_mispredict_t kept_queue[$]);
      int position;
      position = candidate.tag;

      if (!tag_was_live(position)) return 1'b0;
      if (resolved_begin[position % TAGS] || marked_begin[position % TAGS]) return 1'b0;

      // The resolution wins
      for (int port = 0; port < PORTS; port++) begin
        if (result[port].valid && tag_position(result[port].tag) == position) return 1'b0;
      end

      if (block_now && tag_before(recovery_tag, position)) return 1'b0;

      // Evidence squashed by a kept port mispredict
      foreach (kept_queue[entry]) begin
        if (rob_before(branch_record[kept_queue[entry].tag % TAGS].rob, candidate.event_rob)) begin
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    // ------------------------------------------------------------------------
    // Wrong-path event stages, records and training
    // ------------------------------------------------------------------------
    function void event_step(input event_t [EVENT_PORTS-1:0] events,
                             input commit_t                  commit,
                             input resolution_t [PORTS-1:0]  result,
                             input bit                       winner_found,
                             input model_mispredict_t        winner,
                             input model_branch_t            winner_record,
                             input tag_mask_t                mask);
      int                write_record;
      bit                all_busy;
      bit                forced_write;
      bit                lookup_wanted;
      model_lookup_t     lookup_next;
      bit                candidate_next_valid;
      model_mispredict_t candidate_next;

      // Owner of the table port in this cycle
      write_record = oldest_pending();
      all_busy     = 1'b1;
      for (int number = 0; number < EVENT_RECORDS; number++) begin
        if (record_begin[number].state == RECORD_FREE) all_busy = 1'b0;
      end
      forced_write = all_busy && (write_record >= 0);

      // The nested count clears when the oldest open branch seen changes
      if (oldest_seen_valid != nested_oldest_valid ||
          (oldest_seen_valid && oldest_seen_tag != nested_oldest)) begin
        nested_count = 0;
      end
      nested_oldest_valid = oldest_seen_valid;
      nested_oldest       = oldest_seen_tag;

      // Outcome of the R2 winner
      decision_valid[0] = winner_found;
      decision_rob[0]   = winner_record.rob;
      if (winner_found) begin
        recovery_outcome(winner, winner_record, mask, oldest_seen_valid, oldest_seen_tag);
      end

      // Outcome of marked branches in R1
      if (!commit.flush) marked_outcome(result, winner_found, mask);

      // E2
      candidate_next_valid = 1'b0;
      candidate_next       = '{default: 0};
      if (lookup_stage.valid && !commit.flush) begin
        entry_stage(winner_found, winner, winner_record, candidate_next_valid, candidate_next);
      end

      // Events whose instruction committed
      if (!commit.flush) commit_outcome();

      // E1
      lookup_next.valid = 1'b0;
      lookup_wanted     = 1'b0;
      intake_stage(events, commit.flush, forced_write, lookup_next, lookup_wanted);

      // Training write through the lookup port
      if (!commit.flush && write_record >= 0 && (forced_write || !lookup_wanted)) begin
        training_write(write_record);
      end

      if (commit.flush) begin
        for (int number = 0; number < EVENT_RECORDS; number++) free_record(number);
        lookup_next.valid    = 1'b0;
        candidate_next_valid = 1'b0;
      end

      lookup_stage    = lookup_next;
      candidate_valid = candidate_next_valid;
      candidate       = candidate_next;
      decision_valid[2] = decision_valid[1];
      decision_rob[2]   = decision_rob[1];
      decision_valid[1] = decision_valid[0];
      decision_rob[1]   = decision_rob[0];
    endfunction

    function void oldest_open(output bit found, output int position);
      found    = 1'b0;
      position = 0;
      for (int age = 0; age < TAGS; age++) begin
        if (tag_open(tag_step(head_begin, age))) begin
          found    = 1'b1;
          position = tag_step(head_begin, age);
          return;
        end
      end
    endfunction

    // Oldest waiting write, by event age
    function int oldest_pending();
      int chosen;
      chosen = -1;
      for (int number = 0; number < EVENT_RECORDS; number++) begin
        if (record_begin[number].state != RECORD_PENDING) continue;
        if (chosen < 0 ||
            rob_before(record_begin[number].event_rob, record_begin[chosen].event_rob)) begin
          chosen = number;
        end
      end
      return chosen;
    endfunction

    function void recovery_outcome(input model_mispredict_t winner,
                                   input model_branch_t     winner_record,
                                   input tag_mask_t         mask,
                                   input bit                oldest_valid,
                                   input int                oldest);
      model_event_t raised;

      // Statistics
      if (winner.early) begin
        counter_step[COUNT_EARLY]++;
      end else begin
        counter_step[COUNT_MISPREDICTS]++;
        if (winner.was_marked) counter_step[COUNT_EARLY_UNDONE]++;
      end

      // Mispredict under an older open branch
      if (!winner.early && oldest_valid && tag_before(oldest, winner.tag)) begin
        nested_count++;
        if (nested_count >= nested_threshold) begin
          nested_count          = 0;
          raised.event_class    = EVENT_MISPREDICT_NESTED;
          raised.rob            = winner_record.rob;
          raised.pc             = winner_record.pc;
          raised.folded_history = winner_record.folded_history;
          raised.source         = NESTED_SOURCE;
          nested_queue.push_back('{cycle: cycle + 1, raised: raised});
          if (trace) begin
            $display("MODEL cycle %0d nested mispredict event for tag %0d ROB %0d, oldest open tag %0d",
                     cycle, winner.tag, winner_record.rob, oldest);
          end
        end
      end

      // Records squashed by the recovery
      for (int number = 0; number < EVENT_RECORDS; number++) begin
        case (event_record[number].state)
          RECORD_WAITING: begin
            if (winner.early && winner.record_valid && winner.record_id == number) begin
              event_record[number].state      = RECORD_MARKED;
              event_record[number].marked_tag = winner.tag;
            end else if (rob_before(winner_record.rob, event_record[number].event_rob)) begin
              squash_training(number, winner, winner_record);
            end
          end
          RECORD_MARKED: begin
            if (mask[event_record[number].marked_tag % TAGS] &&
                tag_was_live(event_record[number].marked_tag)) begin
              free_record(number);
            end
          end
          default: begin
          end
        endcase
      end
    endfunction

    function void squash_training(input int                number,
                                  input model_mispredict_t winner,
                                  input model_branch_t     winner_record);
      int              distance;
      model_distance_t entry;
      model_distance_t written;

      distance = rob_gap(winner_record.rob, event_record[number].event_rob);
      entry    = event_record[number].read_entry;
      if (!entry.valid) begin
        written = '{valid: 1'b1, distance: distance, confidence: 1};
      end else if (entry.distance == distance) begin
        written = '{valid: 1'b1, distance: distance,
                    confidence: (entry.confidence < CONFIDENCE_MAX) ? entry.confidence + 1
                                                                    : CONFIDENCE_MAX};
      end else if (entry.confidence > 0) begin
        written = '{valid: 1'b1, distance: entry.distance, confidence: entry.confidence - 1};
      end else begin
        written = '{valid: 1'b1, distance: distance, confidence: 0};
      end

      event_record[number].state        = RECORD_PENDING;
      event_record[number].write_entry  = written;
      event_record[number].write_target = !winner.early &&
                                          (winner_record.kind == KIND_INDIRECT ||
                                           winner_record.kind == KIND_RETURN);
      event_record[number].target       = winner.target;
      if (trace) begin
        $display("MODEL cycle %0d record %0d squashed by tag %0d, distance %0d, entry %0d:%0d:%0d",
                 cycle, number, winner.tag, distance, written.valid, written.distance,
                 written.confidence);
      end
    endfunction

    function void marked_outcome(input resolution_t [PORTS-1:0] result,
                                 input bit                      winner_found,
                                 input tag_mask_t               mask);
      int              position;
      int              number;
      bit              matched;
      model_branch_t   branch;
      model_distance_t entry;

      for (int port = 0; port < PORTS; port++) begin
        if (!result[port].valid) continue;
        position = tag_position(result[port].tag);
        if (!tag_was_live(position) || !marked_begin[position % TAGS]) continue;

        // A squash at the same edge wins
        if (winner_found && mask[position % TAGS]) continue;

        branch  = branch_record[position % TAGS];
        matched = !((result[port].taken != branch.current_taken) ||
                    (result[port].taken && branch.current_taken &&
                     result[port].target != branch.current_target));
        if (matched) counter_step[COUNT_EARLY_CONFIRMED]++;
        if (!branch.record_valid) continue;

        number = branch.record_id;
        if (event_record[number].state != RECORD_MARKED ||
            event_record[number].marked_tag != position) begin
          violation($sformatf("model: record %0d does not wait for marked tag %0d", number,
                              position));
          continue;
        end

        entry = event_record[number].read_entry;
        if (matched) begin
          entry.confidence = (entry.confidence < CONFIDENCE_MAX) ? entry.confidence + 1
                                                                 : CONFIDENCE_MAX;
        end else begin
          entry.confidence = (entry.confidence > 0) ? entry.confidence - 1 : 0;
        end
        event_record[number].state        = RECORD_PENDING;
        event_record[number].write_entry  = entry;
        event_record[number].write_target = !matched && (branch.kind == KIND_INDIRECT ||
                                                         branch.kind == KIND_RETURN);
        event_record[number].target       = result[port].target;
        if (trace) begin
          $display("MODEL cycle %0d marked tag %0d resolves %s, record %0d entry %0d:%0d",
                   cycle, position, matched ? "on the new path" : "off the new path", number,
                   entry.distance, entry.confidence);
        end
      end
    endfunction

    function void commit_outcome();
      model_distance_t entry;
      for (int number = 0; number < EVENT_RECORDS; number++) begin
        if (event_record[number].state != RECORD_WAITING) continue;
        if (!rob_before(event_record[number].event_rob, rob_head)) continue;
        entry = event_record[number].read_entry;
        if (!entry.valid) begin
          free_record(number);
          continue;
        end
        entry.confidence = (entry.confidence > 0) ? entry.confidence - 1 : 0;
        event_record[number].state        = RECORD_PENDING;
        event_record[number].write_entry  = entry;
        event_record[number].write_target = 1'b0;
      end
    endfunction

    function void training_write(input int number);
      int index;
      index = event_record[number].index;
      distance_table[index % DISTANCE_ENTRIES] = event_record[number].write_entry;
      if (event_record[number].write_target) begin
        target_table[index % TARGET_ENTRIES] = '{valid: 1'b1,
                                                 target: event_record[number].target};
      end
      if (trace) begin
        $display("MODEL cycle %0d record %0d writes entry %0d: %0d:%0d:%0d%s", cycle, number,
                 index % DISTANCE_ENTRIES, event_record[number].write_entry.valid,
                 event_record[number].write_entry.distance,
                 event_record[number].write_entry.confidence,
                 event_record[number].write_target ? " and its target" : "");
      end
      free_record(number);
    endfunction

    // ------------------------------------------------------------------------
    // E2: record, entry check and target branch
    // ------------------------------------------------------------------------
    function void entry_stage(input bit                 winner_found,
                              input model_mispredict_t  winner,
                              input model_branch_t      winner_record,
                              output bit                next_valid,
                              output model_mispredict_t next);
      model_lookup_t stage;
      int            number;
      int            target_rob;
      int            position;
      model_log_t    target_log;
      model_branch_t branch;
      bit            taken;
      pc_t           target;

      stage      = lookup_stage;
      next_valid = 1'b0;
      next       = '{default: 0};

      // Record
      number = -1;
      for (int slot = 0; slot < EVENT_RECORDS; slot++) begin
        if (record_begin[slot].state == RECORD_FREE) begin
          number = slot;
          break;
        end
      end
      if (number < 0) begin
        counter_step[COUNT_NO_RECORD]++;
      end else begin
        free_record(number);
        event_record[number].state      = RECORD_WAITING;
        event_record[number].index      = stage.index;
        event_record[number].event_rob  = stage.taken.rob;
        event_record[number].read_entry = stage.distance;
      end

      // Squashed by the recovery decided in this cycle
      if (winner_found && rob_before(winner_record.rob, stage.taken.rob)) begin
        if (number >= 0) squash_training(number, winner, winner_record);
        return;
      end

      if (!(stage.early_enable && stage.distance.valid &&
            stage.distance.confidence >= CONFIDENCE_PREDICT)) begin
        return;
      end

      // Target inside the live window
      target_rob = (stage.taken.rob - stage.distance.distance + ROB_CIRCLE) % ROB_CIRCLE;
      if (!(rob_gap(rob_head_begin, stage.taken.rob) < ROB_ENTRIES &&
            rob_gap(rob_head_begin, target_rob) < rob_gap(rob_head_begin, stage.taken.rob))) begin
        return;
      end

      target_log = log_entry[target_rob % ROB_ENTRIES];
      if (!target_log.branch) return;
      position = target_log.tag;
      if (!tag_open(position) || marked_begin[position % TAGS]) return;

      // New path
      branch = branch_record[position % TAGS];
      case (branch.kind)
        KIND_CONDITIONAL: begin
          taken  = !branch.current_taken;
          target = branch.current_target;
        end
        KIND_INDIRECT, KIND_RETURN: begin
          if (!stage.target.valid) return;
          taken  = 1'b1;
          target = stage.target.target;
        end
        default: begin
          return;
        end
      endcase

      next_valid = 1'b1;
      next       = '{tag: position, taken: taken, target: target, was_marked: 1'b0,
                     early: 1'b1, event_rob: stage.taken.rob, record_valid: number >= 0,
                     record_id: (number >= 0) ? number : 0};
      if (trace) begin
        $display("MODEL cycle %0d E2 candidate tag %0d ROB %0d from the event at ROB %0d, distance %0d",
                 cycle, position, target_rob, stage.taken.rob, stage.distance.distance);
      end
    endfunction

    // ------------------------------------------------------------------------
    // E1: filters, oldest event, false alarm and table read
    // ------------------------------------------------------------------------
    function bit event_accepted(input event_t offered);
      case (offered.event_class)
        EVENT_MISPREDICT_NESTED: return 1'b0;
        EVENT_NULL_PAGE:         if (!(offered.address < null_page_limit)) return 1'b0;
        EVENT_TLB_MISSES:        if (!(int'(offered.tlb_misses) >= tlb_threshold)) return 1'b0;
        default: begin
        end
      endcase
      return class_enable[offered.event_class];
    endfunction

    function bit squashed_at_intake(input int event_rob);
      for (int age = 0; age < 3; age++) begin
        if (decision_valid[age] && rob_before(decision_rob[age], event_rob)) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void intake_stage(input event_t [EVENT_PORTS-1:0] events,
                               input bit                       flush,
                               input bit                       forced_write,
                               output model_lookup_t           lookup_next,
                               output bit                      lookup_wanted);
      model_event_t                left[$];
      model_event_t                offered;
      model_event_t                taken;
      model_nested_t               later[$];
      bit                          false_alarm;
      int                          index;
      logic [FOLDED_HISTORY_W-1:0] table_index;

      lookup_next.valid = 1'b0;
      lookup_wanted     = 1'b0;

      // Port events
      for (int port = 0; port < EVENT_PORTS; port++) begin
        if (!events[port].valid || !event_accepted(events[port])) continue;
        offered.event_class    = events[port].event_class;
        offered.rob            = rob_position(events[port].rob);
        offered.pc             = events[port].pc;
        offered.folded_history = events[port].folded_history;
        offered.source         = port;
        if (flush || squashed_at_intake(offered.rob)) continue;
        left.push_back(offered);
      end

      // Event raised by the nested count
      foreach (nested_queue[entry]) begin
        if (nested_queue[entry].cycle > cycle) begin
          later.push_back(nested_queue[entry]);
        end else if (nested_queue[entry].cycle == cycle) begin
          offered = nested_queue[entry].raised;
          if (flush || !class_enable[EVENT_MISPREDICT_NESTED] ||
              squashed_at_intake(offered.rob)) continue;
          left.push_back(offered);
        end
      end
      nested_queue = later;

      if (left.size() == 0) return;

      // Oldest by ROB index, lower source first on a tie
      taken = left[0];
      foreach (left[entry]) begin
        if (rob_before(left[entry].rob, taken.rob)) taken = left[entry];
      end
      counter_step[COUNT_EVENTS_DROPPED] += left.size() - 1;

      false_alarm = !oldest_seen_valid || !rob_before(oldest_seen_rob, taken.rob);
      if (trace) begin
        $display("MODEL cycle %0d E1 event class %0d from source %0d at ROB %0d%s%s", cycle,
                 taken.event_class, taken.source, taken.rob, false_alarm ? ", false alarm" : "",
                 (!false_alarm && forced_write) ? ", lookup lost to a training write" : "");
      end
      if (false_alarm) begin
        counter_step[COUNT_FALSE_ALARMS]++;
        return;
      end

      lookup_wanted = 1'b1;
      if (forced_write) return;

      table_index             = taken.pc[10:1] ^ taken.folded_history;
      index                   = int'(table_index);
      lookup_next.valid       = 1'b1;
      lookup_next.taken       = taken;
      lookup_next.index       = index;
      lookup_next.early_enable = early_enable;
      lookup_next.distance    = distance_table[index % DISTANCE_ENTRIES];
      lookup_next.target      = target_table[index % TARGET_ENTRIES];
    endfunction

    // ------------------------------------------------------------------------
    // Register port
    // ------------------------------------------------------------------------
    function logic [CSR_DATA_W-1:0] register_read(input int address);
      logic [CSR_DATA_W-1:0] data;
      data = '0;
      case (address)
        REGISTER_CONTROL: begin
          data[0]    = early_enable;
          data[15:8] = class_enable;
        end
        REGISTER_NULL_PAGE: begin
          data = null_page_limit;
        end
        REGISTER_THRESHOLDS: begin
          data[3:0]  = 4'(nested_threshold);
          data[11:8] = 4'(tlb_threshold);
        end
        default: begin
          if (address >= REGISTER_COUNTERS && address < REGISTER_COUNTERS + 8 * COUNTERS &&
              address % 8 == 0) begin
            data = counter[(address - REGISTER_COUNTERS) / 8];
          end
        end
      endcase
      return data;
    endfunction

    function void register_write(input int address, input logic [CSR_DATA_W-1:0] data);
      case (address)
        REGISTER_CONTROL: begin
          early_enable = data[0];
          class_enable = data[15:8];
        end
        REGISTER_NULL_PAGE: begin
          null_page_limit = data;
        end
        REGISTER_THRESHOLDS: begin
          nested_threshold = int'(data[3:0]);
          tlb_threshold    = int'(data[11:8]);
        end
        default: begin
          if (address >= REGISTER_COUNTERS && address < REGISTER_COUNTERS + 8 * COUNTERS &&
              address % 8 == 0) begin
            counter[(address - REGISTER_COUNTERS) / 8] = data;
          end
        end
      endcase
    endfunction

    // Reads see the registers before this cycle's counts and writes
    function void register_step(input csr_request_t request);
      expected_csr_response = '0;
      if (request.valid && !request.write) begin
        expected_csr_response.valid = 1'b1;
        expected_csr_response.data  = register_read(int'(request.address));
      end

      // Counts reach the counters one cycle after their stage
      for (int number = 0; number < COUNTERS; number++) begin
        counter[number] += CSR_DATA_W'(counter_delay[number]);
        counter_delay[number] = counter_step[number];
      end
      if (request.valid && request.write) begin
        register_write(int'(request.address), request.write_data);
      end
    endfunction

  endclass : ebr_ref_model

endpackage : ebr_ref_model_pkg
