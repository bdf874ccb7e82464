// ============================================================================
// efe_ftq.sv : fetch target queue, restart builder and kill
// ============================================================================

module efe_ftq
  import efe_config_pkg::*;
  import efe_pkg::*;
  import efe_predict_pkg::*;
  import efe_ftq_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Prediction
  input  block_prediction_t predict_ftq_block_i,
  output logic              ftq_predict_ready_o,
  output restart_t          ftq_predict_restart_o,

  // Core side
  input redirect_t core_ftq_redirect_i,
  input flush_t    core_ftq_flush_i,
  input commit_t   core_ftq_commit_i,

  // Branch check
  input  frontend_redirect_t queue_ftq_redirect_i,
  input  check_learn_t       queue_ftq_learn_i,
  input  ftq_pointer_t       queue_ftq_check_pointer_i,
  output check_entry_t       ftq_queue_entry_o,

  // Kill and restart
  output kill_t           ftq_kill_o,
  output restart_lookup_t ftq_restart_o,
  output privilege_e      ftq_privilege_o,
  output pc_t             ftq_restart_pc_o,

  // Lookup sequencer and fill
  output delivery_block_t ftq_cache_block_o,
  input  logic            cache_ftq_take_i,
  input  start_record_t   cache_ftq_start_i,
  input  block_handout_t  cache_ftq_handout_i,
  output logic            ftq_cache_handout_ready_o,
  input  ftq_pointer_t    cache_ftq_fill_pointer_i,
  output vpc_t            ftq_cache_fill_start_o,

  // Fetch
  output block_handout_t ftq_fetch_block_o,
  input  logic           fetch_ftq_ready_i,
  output block_end_t     ftq_fetch_end_o,
  input  logic           fetch_ftq_straddle_valid_i,
  input  ftq_pointer_t   fetch_ftq_straddle_pointer_i,
  output prefetch_t      ftq_fetch_prefetch_o,
  input  logic           fetch_ftq_prefetch_ready_i,

  // Training
  output train_entry_t ftq_train_entry_o,
  input  logic         train_ftq_ready_i,

  // Statistics
  output logic ftq_full_o
);

  localparam int unsigned META_W = $bits(predict_meta_t);

  // ==========================================================================
  // Entries and pointers
  // ==========================================================================
  ftq_block_t                              block_q            [FTQ_ENTRIES];
  predict_state_t                          state_q            [FTQ_ENTRIES];
  ftq_learn_t                              learn_q            [FTQ_ENTRIES];

  ftq_pointer_t                            tail_q;
  ftq_pointer_t                            deliver_q;
  ftq_pointer_t                            free_q;
  ftq_pointer_t                            train_q;
  ftq_pointer_t                            prefetch_q;
  ftq_pointer_t                            tail_d;
  ftq_pointer_t                            deliver_d;
  ftq_pointer_t                            free_d;
  ftq_pointer_t                            train_d;
  ftq_pointer_t                            prefetch_d;

  // Last commit
  logic                                    commit_any_q;
  ftq_pointer_t                            commit_keep_q;
  logic                                    commit_whole_q;
  offset_t                                 commit_offset_q;
  logic                                    commit_any_d;
  ftq_pointer_t                            commit_keep_d;
  logic                                    commit_whole_d;
  offset_t                                 commit_offset_d;

  // Mode, epoch and the full PC of the last restart
  privilege_e                              privilege_q;
  epoch_t                                  epoch_q;
  pc_t                                     restart_pc_q;

  logic           [        LINE_SHIFT-1:0] unused_line_offset;
  logic           [VA_BITS-LINE_SHIFT-1:0] last_hint_line_q;
  logic                                    last_hint_valid_q;

  logic                                    full;
  logic                                    write_block;

  assign full                = (tail_q.index == train_q.index) && (tail_q.wrap != train_q.wrap);
  assign ftq_full_o          = full;
  assign ftq_predict_ready_o = ~full;

  // ==========================================================================
  // Restart choice
  // ==========================================================================
  logic    flush_valid;
  logic    core_valid;
  logic    frontend_valid;
  logic    restart_valid;
  offset_t redirect_offset;

  assign flush_valid     = core_ftq_flush_i.valid;
  assign core_valid      = core_ftq_redirect_i.valid & ~flush_valid;
  assign frontend_valid  = queue_ftq_redirect_i.valid & ~flush_valid & ~core_ftq_redirect_i.valid;
  assign restart_valid   = flush_valid | core_valid | frontend_valid;
  assign redirect_offset = core_ftq_redirect_i.frontend.history_pointer[OFFSET_W-1:0];

  assign write_block     = predict_ftq_block_i.valid & ~full & ~restart_valid;

  // --------------------------------------------------------------------------
  // Commit, applied before a flush in the same cycle
  // --------------------------------------------------------------------------
  ftq_learn_t commit_learn;
  logic       commit_whole;

  assign commit_learn = learn_q[core_ftq_commit_i.ftq_pointer.index];
  assign commit_whole = commit_learn.complete & commit_learn.last_known
                      & (commit_learn.last_offset == core_ftq_commit_i.offset);

  always_comb begin
    commit_any_d    = commit_any_q;
    commit_keep_d   = commit_keep_q;
    commit_whole_d  = commit_whole_q;
    commit_offset_d = commit_offset_q;
    free_d          = free_q;
    if (core_ftq_commit_i.valid) begin
      commit_any_d = 1'b1;
      commit_keep_d = core_ftq_commit_i.ftq_pointer;
      commit_whole_d = commit_whole;
      commit_offset_d = core_ftq_commit_i.offset;
      free_d = commit_whole ? ftq_next(core_ftq_commit_i.ftq_pointer) :
        core_ftq_commit_i.ftq_pointer;
    end
  end

  // --------------------------------------------------------------------------
  // New tail and kill broadcast
  // --------------------------------------------------------------------------
  ftq_pointer_t restart_entry;
  ftq_pointer_t new_tail;
  logic         core_drops_entry;
  offset_t      core_start_offset;
  kill_t        kill;

  assign core_start_offset = block_q[core_ftq_redirect_i.ftq_pointer.index].start.address[WINDOW_SHIFT-1:1];
  assign core_drops_entry = core_ftq_redirect_i.inclusive & (redirect_offset == core_start_offset);

  always_comb begin
    kill              = '0;
    kill.valid        = restart_valid;
    restart_entry     = queue_ftq_redirect_i.pointer;
    new_tail          = ftq_next(queue_ftq_redirect_i.pointer);
    kill.source       = KILL_FRONTEND;
    kill.keep_pointer = queue_ftq_redirect_i.pointer;
    if (flush_valid) begin
      kill.source = KILL_FLUSH;
      if (commit_any_d) begin
        kill.keep_pointer = commit_keep_d;
        new_tail          = ftq_next(commit_keep_d);
      end else begin
        kill.keep_pointer = train_q;
        kill.keep_none    = 1'b1;
        new_tail          = train_q;
      end
      restart_entry = new_tail;
    end else if (core_valid) begin
      kill.source = KILL_CORE;
      kill.keep_pointer = core_ftq_redirect_i.ftq_pointer;
      kill.keep_none = core_drops_entry;
      restart_entry = core_ftq_redirect_i.ftq_pointer;
      new_tail = core_drops_entry ? core_ftq_redirect_i.ftq_pointer :
        ftq_next(core_ftq_redirect_i.ftq_pointer);
    end
  end

  assign ftq_kill_o = kill;

  // --------------------------------------------------------------------------
  // Restart of the prediction pipeline
  // --------------------------------------------------------------------------
  ftq_block_t restart_block;
  vpc_t       frontend_named;
  vpc_t       core_named;

  assign restart_block = block_q[restart_entry.index];
  assign frontend_named = vpc_at_offset(restart_block.predicted_start, queue_ftq_redirect_i.offset);
  assign core_named = vpc_at_offset(restart_block.predicted_start, redirect_offset);

  always_comb begin
    ftq_predict_restart_o        = '0;
    ftq_predict_restart_o.valid  = restart_valid;
    ftq_predict_restart_o.state  = state_q[restart_entry.index];
    ftq_predict_restart_o.source = kill.source;
    if (flush_valid) begin
      ftq_predict_restart_o.pc      = core_ftq_flush_i.pc;
      ftq_predict_restart_o.restore = (new_tail != tail_q);
    end else if (core_valid) begin
      ftq_predict_restart_o.pc           = core_ftq_redirect_i.pc;
      ftq_predict_restart_o.restore      = 1'b1;
      ftq_predict_restart_o.slot         = restart_block.slot;
      ftq_predict_restart_o.named        = 1'b1;
      ftq_predict_restart_o.named_offset = redirect_offset;
      ftq_predict_restart_o.named_pc     = vpc_full(core_named);
      ftq_predict_restart_o.inclusive    = core_ftq_redirect_i.inclusive;
      ftq_predict_restart_o.kind         = core_ftq_redirect_i.kind;
      ftq_predict_restart_o.taken        = core_ftq_redirect_i.taken;
      ftq_predict_restart_o.compressed   = core_ftq_redirect_i.compressed;
    end else begin
      ftq_predict_restart_o.pc           = vpc_full(queue_ftq_redirect_i.pc);
      ftq_predict_restart_o.restore      = 1'b1;
      ftq_predict_restart_o.slot         = restart_block.slot;
      ftq_predict_restart_o.named        = 1'b1;
      ftq_predict_restart_o.named_offset = queue_ftq_redirect_i.offset;
      ftq_predict_restart_o.named_pc     = vpc_full(frontend_named);
      ftq_predict_restart_o.kind         = queue_ftq_redirect_i.kind;
      ftq_predict_restart_o.taken        = queue_ftq_redirect_i.taken;
      ftq_predict_restart_o.compressed   = queue_ftq_redirect_i.compressed;
    end
  end

  // Lookup of the restart PC in the micro-op cache
  always_comb begin
    ftq_restart_o         = '0;
    ftq_restart_o.valid   = restart_valid;
    ftq_restart_o.pointer = new_tail;
    if (flush_valid) begin
      ftq_restart_o.start = vpc_from_full(core_ftq_flush_i.pc);
    end else if (core_valid) begin
      ftq_restart_o.start = vpc_from_full(core_ftq_redirect_i.pc);
    end else begin
      ftq_restart_o.start = queue_ftq_redirect_i.pc;
    end
  end

  // ==========================================================================
  // Learned fields
  // ==========================================================================
  // Findings of the check land first, and a restart in the same cycle edits
  // the result, so the two never race on one entry.
  function automatic ftq_learn_t learn_merge(ftq_learn_t learn, check_findings_t check);
    ftq_learn_t                        result;
    logic         [ACTUAL_COUNT_W-1:0] count;
    branch_slot_t [  BRANCH_SLOTS-1:0] found;
    found  = check.found;
    result = learn;
    count  = learn.actual_count;
    for (int index = 0; index < BRANCH_SLOTS; index++) begin
      if ((ACTUAL_COUNT_W'(index) < check.found_count) && (count < ACTUAL_COUNT_W'(BRANCH_SLOTS))) begin
        result.actual[count[ACTUAL_COUNT_W-2:0]] = found[index];
        count                                    = count + 1'b1;
      end
    end
    result.actual_count = count;
    result.mispredicted = learn.mispredicted | check.mispredicted;
    result.truncated    = learn.truncated | check.truncated;
    if (check.next_valid) begin
      result.next = check.next;
    end
    if (check.last) begin
      result.complete    = 1'b1;
      result.last_known  = 1'b1;
      result.last_offset = check.last_offset;
    end
    return result;
  endfunction

  // Cut after (or, inclusive, before) the instruction at offset, with the
  // named instruction's outcome recorded when it is a control transfer
  function automatic ftq_learn_t learn_cut(ftq_learn_t learn, offset_t offset, logic inclusive,
                                           branch_kind_e kind, logic taken, logic compressed,
                                           vpc_t next, logic mispredicted);
    ftq_learn_t                      result;
    logic       [ACTUAL_COUNT_W-1:0] count;
    logic                            found;
    result = learn;
    count  = '0;
    found  = 1'b0;
    for (int index = 0; index < BRANCH_SLOTS; index++) begin
      result.actual[index].valid = 1'b0;
    end
    for (int index = 0; index < BRANCH_SLOTS; index++) begin
      if ((ACTUAL_COUNT_W'(index) < learn.actual_count)
          && ((learn.actual[index].offset < offset)
              || (!inclusive && (learn.actual[index].offset == offset)))) begin
        result.actual[count[ACTUAL_COUNT_W-2:0]] = learn.actual[index];
        if (learn.actual[index].offset == offset) begin
          result.actual[count[ACTUAL_COUNT_W-2:0]].taken = taken;
          found                                          = 1'b1;
        end
        count = count + 1'b1;
      end
    end
    if (!inclusive && !found && (kind != KIND_NONE) && (count < ACTUAL_COUNT_W'(BRANCH_SLOTS))) begin
      result.actual[count[ACTUAL_COUNT_W-2:0]].valid          = 1'b1;
      result.actual[count[ACTUAL_COUNT_W-2:0]].offset         = offset;
      result.actual[count[ACTUAL_COUNT_W-2:0]].kind           = kind;
      result.actual[count[ACTUAL_COUNT_W-2:0]].compressed     = compressed;
      result.actual[count[ACTUAL_COUNT_W-2:0]].taken          = taken;
      result.actual[count[ACTUAL_COUNT_W-2:0]].low_confidence = 1'b0;
      count                                                   = count + 1'b1;
    end
    result.actual_count = count;
    result.mispredicted = learn.mispredicted | mispredicted;
    result.truncated    = learn.truncated | inclusive | (kind == KIND_NONE) | ~taken;
    result.next         = next;
    result.complete     = 1'b1;
    result.last_known   = ~inclusive;
    result.last_offset  = offset;
    return result;
  endfunction

  ftq_learn_t   merged_learn;
  ftq_learn_t   cut_base;
  ftq_learn_t   cut_learn;
  ftq_pointer_t cut_pointer;
  logic         cut_valid;

  assign merged_learn = learn_merge(
    learn_q[queue_ftq_learn_i.pointer.index], queue_ftq_learn_i.findings
  );

  always_comb begin
    cut_valid   = 1'b0;
    cut_pointer = core_ftq_redirect_i.ftq_pointer;
    if (flush_valid) begin
      cut_valid   = commit_any_d & ~commit_whole_d;
      cut_pointer = commit_keep_d;
    end else if (core_valid) begin
      cut_valid = 1'b1;
    end
    cut_base = (queue_ftq_learn_i.valid && (queue_ftq_learn_i.pointer == cut_pointer))
             ? merged_learn : learn_q[cut_pointer.index];
    if (flush_valid) begin
      cut_learn = learn_cut(
        cut_base,
        commit_offset_d,
        1'b0,
        KIND_NONE,
        1'b0,
        1'b0,
        vpc_from_full(
          core_ftq_flush_i.pc
        ),
        1'b0
      );
    end else begin
      cut_learn = learn_cut(
        cut_base,
        redirect_offset,
        core_ftq_redirect_i.inclusive,
        core_ftq_redirect_i.kind,
        core_ftq_redirect_i.taken,
        core_ftq_redirect_i.compressed,
        vpc_from_full(
          core_ftq_redirect_i.pc
        ),
        1'b1
      );
    end
  end

  // --------------------------------------------------------------------------
  // Block written in P2
  // --------------------------------------------------------------------------
  ftq_block_t new_block;
  ftq_learn_t new_learn;

  always_comb begin
    new_block.predicted_start = predict_ftq_block_i.start;
    new_block.start           = predict_ftq_block_i.start;
    new_block.slot            = predict_ftq_block_i.slot;
    new_block.taken           = predict_ftq_block_i.taken;
    new_block.taken_slot      = predict_ftq_block_i.taken_slot;
    new_block.target          = predict_ftq_block_i.target;
    new_block.next            = predict_ftq_block_i.next;
    new_block.ras_underflow   = predict_ftq_block_i.ras_underflow;

    new_learn                 = '0;
    new_learn.next            = predict_ftq_block_i.next;
    new_learn.actual_count    = '0;
  end

  // --------------------------------------------------------------------------
  // Entry storage
  // --------------------------------------------------------------------------
  vpc_t straddle_start;

  assign straddle_start = vpc_add(
    block_q[fetch_ftq_straddle_pointer_i.index].predicted_start, IMMEDIATE_W'(2)
  );

  always_ff @(posedge clk_i) begin
    if (write_block) begin
      block_q[tail_q.index] <= new_block;
      state_q[tail_q.index] <= predict_ftq_block_i.state;
    end

    // Recorded delivery start
    if (cache_ftq_start_i.valid) begin
      block_q[cache_ftq_start_i.pointer.index].start <= cache_ftq_start_i.start;
    end
    if (fetch_ftq_straddle_valid_i) begin
      block_q[fetch_ftq_straddle_pointer_i.index].start <= straddle_start;
    end

    if (write_block) begin
      learn_q[tail_q.index] <= new_learn;
    end
    if (queue_ftq_learn_i.valid) begin
      learn_q[queue_ftq_learn_i.pointer.index] <= merged_learn;
    end
    if (cut_valid) begin
      learn_q[cut_pointer.index] <= cut_learn;
    end
  end

  // Training metadata is read only at the head, so it sits in a RAM that is
  // read one cycle ahead of the training handout
  logic [META_W-1:0] meta_read;

  efe_ram_1r1w #(
    .DEPTH (FTQ_ENTRIES),
    .WIDTH (META_W),
    .MACROS(MACROS)
  ) u_meta (
    .clk_i          (clk_i),
    .read_enable_i  (1'b1),
    .read_address_i (train_d.index),
    .read_data_o    (meta_read),
    .write_enable_i (write_block),
    .write_address_i(tail_q.index),
    .write_data_i   (predict_ftq_block_i.meta)
  );

  // ==========================================================================
  // Delivery pointer
  // ==========================================================================
  ftq_block_t deliver_block;
  logic       deliver_bypass;

  assign deliver_block  = block_q[deliver_q.index];
  assign deliver_bypass = (deliver_q == tail_q) & write_block;

  // The block being written is offered in its own cycle, so the first block
  // after a restart reaches the sequencer without a cycle in the entry
  always_comb begin
    ftq_cache_block_o         = '0;
    ftq_cache_block_o.pointer = deliver_q;
    if (deliver_bypass) begin
      ftq_cache_block_o.valid = ~restart_valid;
      ftq_cache_block_o.start = predict_ftq_block_i.start;
      ftq_cache_block_o.ends_taken = predict_ftq_block_i.taken;
      ftq_cache_block_o.end_offset = predict_ftq_block_i.taken
                                   ? predict_ftq_block_i.slot[predict_ftq_block_i.taken_slot].offset
                                   : OFFSET_W'(WINDOW_HALVES - 1);
    end else begin
      ftq_cache_block_o.valid = (deliver_q != tail_q) & ~restart_valid;
      ftq_cache_block_o.start = deliver_block.start;
      ftq_cache_block_o.ends_taken = deliver_block.taken;
      ftq_cache_block_o.end_offset = deliver_block.taken
                                   ? deliver_block.slot[deliver_block.taken_slot].offset
                                   : OFFSET_W'(WINDOW_HALVES - 1);
    end
  end

  assign ftq_cache_fill_start_o = block_q[cache_ftq_fill_pointer_i.index].predicted_start;

  // ==========================================================================
  // Fetch handout
  // ==========================================================================
  always_comb begin
    ftq_fetch_block_o           = cache_ftq_handout_i;
    ftq_fetch_block_o.valid     = cache_ftq_handout_i.valid & ~restart_valid;
    ftq_fetch_block_o.privilege = privilege_q;
    ftq_fetch_block_o.epoch     = epoch_q;
  end

  assign ftq_cache_handout_ready_o = fetch_ftq_ready_i;

  // End of a block that fetch took before P2 wrote it, sent from a flop in
  // the cycle after the write
  logic         end_pending_q;
  ftq_pointer_t end_pending_pointer_q;
  block_end_t   end_q;
  logic         end_write;

  assign end_write = write_block & end_pending_q & (end_pending_pointer_q == tail_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_pending_q         <= 1'b0;
      end_pending_pointer_q <= '0;
      end_q                 <= '0;
    end else begin
      if (restart_valid) begin
        end_pending_q <= 1'b0;
      end else if (ftq_fetch_block_o.valid && ftq_fetch_block_o.end_pending && fetch_ftq_ready_i) begin
        end_pending_q         <= 1'b1;
        end_pending_pointer_q <= ftq_fetch_block_o.pointer;
      end else if (end_write) begin
        end_pending_q <= 1'b0;
      end
      end_q.valid <= end_write;
      if (end_write) begin
        end_q.pointer <= tail_q;
        end_q.ends_taken <= predict_ftq_block_i.taken;
        end_q.end_offset <= predict_ftq_block_i.taken
                          ? predict_ftq_block_i.slot[predict_ftq_block_i.taken_slot].offset
                          : OFFSET_W'(WINDOW_HALVES - 1);
      end
    end
  end

  always_comb begin
    ftq_fetch_end_o       = end_q;
    ftq_fetch_end_o.valid = end_q.valid & ~restart_valid;
  end

  // ==========================================================================
  // Prefetch candidates
  // ==========================================================================
  ftq_pointer_t                          prefetch_pointer;
  vpc_t                                  prefetch_start;
  logic         [VA_BITS-LINE_SHIFT-1:0] prefetch_line;
  logic                                  prefetch_pending;
  logic                                  prefetch_new_line;

  assign prefetch_pointer = (ftq_distance(
    train_q, prefetch_q
  ) < ftq_distance(
    train_q, deliver_q
  )) ? deliver_q : prefetch_q;
  assign prefetch_start = block_q[prefetch_pointer.index].predicted_start;
  assign prefetch_line = prefetch_start.address[VA_BITS-1:LINE_SHIFT];
  assign prefetch_pending = (prefetch_pointer != tail_q) & ~prefetch_start.noncanonical;
  assign prefetch_new_line = ~last_hint_valid_q | (prefetch_line != last_hint_line_q);

  always_comb begin
    ftq_fetch_prefetch_o         = '0;
    ftq_fetch_prefetch_o.valid   = prefetch_pending & prefetch_new_line & ~restart_valid;
    ftq_fetch_prefetch_o.address = vpc_full(prefetch_start) & ~PC_W'(LINE_BYTES - 1);
  end

  assign unused_line_offset = prefetch_start.address[LINE_SHIFT-1:0];

  always_comb begin
    prefetch_d = prefetch_pointer;
    if ((prefetch_pointer != tail_q)
        && (!prefetch_pending || !prefetch_new_line || fetch_ftq_prefetch_ready_i)) begin
      prefetch_d = ftq_next(prefetch_pointer);
    end
  end

  // ==========================================================================
  // Training handout
  // ==========================================================================
  ftq_block_t train_block;
  ftq_learn_t train_learn;
  logic       train_valid;

  assign train_block = block_q[train_q.index];
  assign train_learn = learn_q[train_q.index];
  assign train_valid = (train_q != free_q);

  always_comb begin
    ftq_train_entry_o              = '0;
    ftq_train_entry_o.valid        = train_valid;
    ftq_train_entry_o.start        = train_block.predicted_start;
    ftq_train_entry_o.predicted    = train_block.slot;
    ftq_train_entry_o.actual       = train_learn.actual;
    ftq_train_entry_o.mispredicted = train_learn.mispredicted;
    ftq_train_entry_o.truncated    = train_learn.truncated;
    ftq_train_entry_o.next         = train_learn.next;
    ftq_train_entry_o.state        = state_q[train_q.index];
    ftq_train_entry_o.meta         = meta_read;
  end

  assign train_d = (train_valid && train_ftq_ready_i) ? ftq_next(train_q) : train_q;

  // ==========================================================================
  // Check read port
  // ==========================================================================
  ftq_block_t     check_block;
  predict_state_t check_state;

  assign check_block = block_q[queue_ftq_check_pointer_i.index];
  assign check_state = state_q[queue_ftq_check_pointer_i.index];

  always_comb begin
    ftq_queue_entry_o = '0;
    ftq_queue_entry_o.valid = ftq_distance(train_q, queue_ftq_check_pointer_i) <
      ftq_distance(train_q, tail_q);
    ftq_queue_entry_o.start = check_block.predicted_start;
    ftq_queue_entry_o.slot = check_block.slot;
    ftq_queue_entry_o.taken = check_block.taken;
    ftq_queue_entry_o.taken_slot = check_block.taken_slot;
    ftq_queue_entry_o.target = check_block.target;
    ftq_queue_entry_o.ras_underflow = check_block.ras_underflow;
    ftq_queue_entry_o.record_fold = check_state.record_fold;
    ftq_queue_entry_o.path_history = check_state.path_history;
    ftq_queue_entry_o.ras_pointer = check_state.ras_pointer;
    ftq_queue_entry_o.ras_top = check_state.ras_top;
  end

  // ==========================================================================
  // Pointers and control state
  // ==========================================================================
  always_comb begin
    tail_d    = tail_q;
    deliver_d = deliver_q;
    if (restart_valid) begin
      tail_d    = new_tail;
      deliver_d = new_tail;
    end else begin
      if (write_block) begin
        tail_d = ftq_next(tail_q);
      end
      if (cache_ftq_take_i) begin
        deliver_d = ftq_next(deliver_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q            <= '0;
      deliver_q         <= '0;
      free_q            <= '0;
      train_q           <= '0;
      prefetch_q        <= '0;
      commit_any_q      <= 1'b0;
      commit_keep_q     <= '0;
      commit_whole_q    <= 1'b0;
      commit_offset_q   <= '0;
      privilege_q       <= PRIVILEGE_MACHINE;
      epoch_q           <= '0;
      restart_pc_q      <= '0;
      last_hint_valid_q <= 1'b0;
      last_hint_line_q  <= '0;
    end else begin
      tail_q          <= tail_d;
      deliver_q       <= deliver_d;
      free_q          <= free_d;
      train_q         <= train_d;
      prefetch_q      <= restart_valid ? new_tail : prefetch_d;
      commit_any_q    <= commit_any_d;
      commit_keep_q   <= commit_keep_d;
      commit_whole_q  <= commit_whole_d;
      commit_offset_q <= commit_offset_d;
      if (flush_valid) begin
        privilege_q <= core_ftq_flush_i.privilege;
      end
      if (restart_valid) begin
        epoch_q           <= epoch_q + 1'b1;
        restart_pc_q      <= ftq_predict_restart_o.pc;
        last_hint_valid_q <= 1'b0;
      end else if (ftq_fetch_prefetch_o.valid && fetch_ftq_prefetch_ready_i) begin
        last_hint_valid_q <= 1'b1;
        last_hint_line_q  <= prefetch_line;
      end
    end
  end

  assign ftq_privilege_o  = privilege_q;
  assign ftq_restart_pc_o = restart_pc_q;

endmodule : efe_ftq
