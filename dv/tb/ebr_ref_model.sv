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
  // Model records
  // --------------------------------------------------------------------------
  typedef struct {
    int              rob;
    pc_t             pc;
    branch_kind_e    kind;
    bit              compressed;
    bit              current_taken;
    pc_t             current_target;
    frontend_state_t frontend;
    bit              covering_valid;
    int              covering_id;
    int              covering_owner;
    int              covering_replay;
    bit              resolved;
    longint          renamed_cycle;
  } model_branch_t;

  typedef struct {
    bit    destination_valid;
    lreg_t destination_logical;
    preg_t destination_physical;
    bit    branch;
    int    tag;
  } model_log_t;

  typedef struct {
    int  tag;
    bit  taken;
    pc_t target;
  } model_mispredict_t;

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

    function new();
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
      restore_scheduled        = 1'b0;
      restore_cycle            = 0;
      cycle                    = 0;
      window_head              = 0;
      window_size              = 0;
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
      end
    endfunction

    function void violation(input string message);
      violation_queue.push_back(message);
      violation_count++;
    endfunction

    function bit tag_is_live(input int position);
      return live[position % TAGS] && (live_tag[position % TAGS] == position);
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
    function void step(input rename_group_t              group,
                       input commit_t                    commit,
                       input resolution_t [PORTS-1:0]    result,
                       input bit                         in_reset,
                       input bit                         next_in_reset);
      bit                live_start[TAGS];
      int                live_tag_start[TAGS];
      bit                checkpoint_valid_start[CHECKPOINTS];
      int                head_start;
      int                tail_start;
      int                rob_head_start;
      model_mispredict_t next_queue[$];
      int                resolved_queue[$];
      model_mispredict_t winner;
      bit                winner_found;
      model_branch_t     record;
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

      // K stage: replay length from the ROB head of this cycle
      if (recovery_in_kill) begin
        recovery_in_kill = 1'b0;
        replay = recovery_from_checkpoint ? recovery_replay
                                          : rob_gap(rob_head_start, recovery_rob) + 1;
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
          if (!winner_found || tag_before(position, winner.tag)) begin
            winner       = mispredict_queue[entry];
            winner_found = 1'b1;
          end
        end
      end

      if (winner_found) begin
        record = branch_record[winner.tag % TAGS];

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
        kill_next.early       = 1'b0;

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
                                   target: result[port].target});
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
            fresh.resolved        = 1'b0;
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

      window_head = head_start;
      window_size = tag_age(head_start, tail_tag);

      // Results mark their branches resolved unless squashed at this edge
      foreach (resolved_queue[entry]) begin
        branch_record[resolved_queue[entry] % TAGS].resolved = 1'b1;
      end

      // Recovery applied at the end of R2
      if (winner_found) begin
        for (int tag_index = 0; tag_index < TAGS; tag_index++) begin
          if (mask[tag_index]) live[tag_index] = 1'b0;
        end
        tail_tag = tag_step(winner.tag, 1);
        branch_record[winner.tag % TAGS].current_taken  = winner.taken;
        branch_record[winner.tag % TAGS].current_target = winner.target;
        branch_record[winner.tag % TAGS].resolved       = 1'b1;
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
        pointer_valid     = 1'b0;
        replay_counter    = 0;
        recovery_active   = 1'b0;
        recovery_in_kill  = 1'b0;
        restore_scheduled = 1'b0;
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
      end

      mispredict_queue  = next_queue;
      block_now         = recovery_active;
      restore_now       = restore_next;
      expected_restore  = restore_next;
      expected_kill     = kill_next;
      expected_redirect = redirect_next;
      cycle++;
      set_outputs(next_in_reset);
    endfunction

  endclass : ebr_ref_model

endpackage : ebr_ref_model_pkg
