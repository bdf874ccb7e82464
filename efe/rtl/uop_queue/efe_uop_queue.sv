// ============================================================================
// efe_uop_queue.sv : branch check, in-order merge and micro-op queue
// ============================================================================

module efe_uop_queue
  import efe_config_pkg::*;
  import efe_pkg::*;
  import efe_predict_pkg::*;
  import efe_ftq_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Stream path
  input  stream_chunk_t cache_queue_chunk_i,
  output logic          queue_cache_ready_o,

  // Build path
  input  uop_chunk_t decode_queue_chunk_i,
  output logic       queue_build_hold_o,

  // FTQ
  output ftq_pointer_t       queue_ftq_check_pointer_o,
  input  check_entry_t       ftq_queue_entry_i,
  output frontend_redirect_t queue_ftq_redirect_o,
  output check_learn_t       queue_ftq_learn_o,

  // Kill
  input kill_t        ftq_kill_i,
  input ftq_pointer_t ftq_restart_pointer_i,
  input pc_t          ftq_restart_pc_i,
  input redirect_t    core_queue_redirect_i,

  // Rename
  output uop_group_t queue_rename_group_o,
  input  logic       rename_queue_ready_i,

  // Statistics
  output queue_events_t queue_events_o
);

  localparam int unsigned ENTRIES = UOP_QUEUE_ENTRIES;
  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam int unsigned COUNT_W = UOP_QUEUE_COUNT_W;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [COUNT_W-1:0] count_t;

  function automatic index_t index_add(index_t start, count_t step);
    logic [COUNT_W:0] sum;
    sum = (COUNT_W + 1)'(start) + (COUNT_W + 1)'(step);
    if (sum >= (COUNT_W + 1)'(ENTRIES)) begin
      sum = sum - (COUNT_W + 1)'(ENTRIES);
    end
    return index_t'(sum);
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================
  delivered_uop_t     entry_q       [ENTRIES];
  index_t             head_q;
  count_t             count_q;
  uop_group_t         out_q;
  ftq_pointer_t       expected_q;
  logic               cut_pending_q;
  logic               fault_stop_q;
  frontend_redirect_t redirect_q;
  check_learn_t       learn_q;

  logic               kill;
  logic               kill_all;
  logic               kill_core;
  logic               fault_kept;

  assign kill      = ftq_kill_i.valid;
  assign kill_all  = kill & (ftq_kill_i.source == KILL_FLUSH);
  assign kill_core = kill & (ftq_kill_i.source == KILL_CORE);

  // ==========================================================================
  // Merge
  // ==========================================================================
  // Blocks are written strictly in FTQ order. A chunk of a block already
  // passed (the rest of a block cut by the check) is taken and dropped.
  // After a kept fetch-fault micro-op nothing is written until a core
  // redirect or flush. Chunks of younger blocks are held meanwhile, and that
  // kill empties both paths.
  check_entry_t entry;
  logic         room;
  logic         can_write;
  logic         stream_stale;
  logic         build_stale;
  logic         stream_match;
  logic         build_match;
  logic         take_stream;
  logic         take_build;
  logic         take;

  assign queue_ftq_check_pointer_o = expected_q;
  assign entry = ftq_queue_entry_i;

  assign room = (count_t'(ENTRIES) - count_q) >= count_t'(WIDTH);
  assign can_write = room & entry.valid & ~cut_pending_q & ~fault_stop_q & ~kill;
  assign stream_stale = cache_queue_chunk_i.valid & ftq_older(
    cache_queue_chunk_i.pointer, expected_q
  );
  assign build_stale = decode_queue_chunk_i.valid & ftq_older(
    decode_queue_chunk_i.pointer, expected_q
  );
  assign stream_match = cache_queue_chunk_i.valid & (cache_queue_chunk_i.pointer == expected_q);
  assign build_match = decode_queue_chunk_i.valid & (decode_queue_chunk_i.pointer == expected_q);
  assign take_stream = stream_match & can_write;
  assign take_build = build_match & can_write & ~stream_match;
  assign take = take_stream | take_build;

  assign queue_cache_ready_o = stream_stale | take_stream;
  assign queue_build_hold_o  = decode_queue_chunk_i.valid ? ~(build_stale | take_build | kill)
                                                          : ~room;

  // --------------------------------------------------------------------------
  // Selected chunk
  // --------------------------------------------------------------------------
  offset_t             end_offset;
  uop_t    [WIDTH-1:0] uop;
  logic    [WIDTH-1:0] slot_valid;
  logic                chunk_last;
  logic                chunk_fault;
  vpc_t                base;

  assign end_offset = entry.taken ? entry.slot[entry.taken_slot].offset
                                  : OFFSET_W'(WINDOW_HALVES - 1);
  assign base = vpc_window_base(entry.start);

  // The path is chosen by the pointer match alone, which is the same choice
  // whenever a chunk is taken, so that the FTQ's entry check and the room
  // count reach only the write enables
  always_comb begin
    if (stream_match) begin
      uop         = cache_queue_chunk_i.uop;
      chunk_last  = cache_queue_chunk_i.end_half > {1'b0, end_offset};
      chunk_fault = 1'b0;
      for (int slot = 0; slot < WIDTH; slot++) begin
        slot_valid[slot] = cache_queue_chunk_i.slot_valid[slot]
                         & (cache_queue_chunk_i.uop[slot].offset <= end_offset);
      end
    end else begin
      // Micro-ops past the predicted end are dropped on this path too
      uop         = decode_queue_chunk_i.uop;
      chunk_last  = decode_queue_chunk_i.last;
      chunk_fault = decode_queue_chunk_i.fault != FAULT_NONE;
      for (int slot = 0; slot < WIDTH; slot++) begin
        slot_valid[slot] = decode_queue_chunk_i.slot_valid[slot]
                         & (decode_queue_chunk_i.uop[slot].offset <= end_offset);
        if (slot_valid[slot] && entry.taken
            && ((decode_queue_chunk_i.uop[slot].offset == end_offset)
                || (!decode_queue_chunk_i.uop[slot].compressed
                    && (decode_queue_chunk_i.uop[slot].offset + 1'b1 == end_offset)))) begin
          chunk_last = 1'b1;
        end
      end
    end
  end

  // Control-transfer kind as the check sees it. A fetch-fault micro-op holds
  // zeros, which read as a conditional branch, so it counts as no transfer.
  branch_kind_e [WIDTH-1:0] kind;
  logic         [WIDTH-1:0] fault_slot;

  always_comb begin
    fault_slot = '0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      if (chunk_fault && decode_queue_chunk_i.slot_valid[slot]
          && ((slot == WIDTH - 1) || !decode_queue_chunk_i.slot_valid[slot+1])) begin
        fault_slot[slot] = 1'b1;
      end
    end
    for (int slot = 0; slot < WIDTH; slot++) begin
      kind[slot] = (fault_slot[slot] || (uop[slot].unit != UNIT_BRANCH)) ? KIND_NONE
                                                                         : uop[slot].branch_kind;
    end
  end

  // ==========================================================================
  // Branch check
  // ==========================================================================
  branch_slot_t                    taken_slot;
  vpc_t         [       WIDTH-1:0] pc;
  vpc_t         [       WIDTH-1:0] target;
  vpc_t         [       WIDTH-1:0] fall_through;
  logic         [       WIDTH-1:0] jump;
  logic         [       WIDTH-1:0] direct;
  logic         [       WIDTH-1:0] at_taken;
  logic         [       WIDTH-1:0] matched_taken;
  logic         [       WIDTH-1:0] covers_taken;
  logic         [       WIDTH-1:0] cut;
  logic         [       WIDTH-1:0] keep;
  logic                            cut_any;
  logic         [      SLOT_W-1:0] cut_slot;
  logic         [      SLOT_W-1:0] last_slot;
  logic         [SLOT_COUNT_W-1:0] in_count;

  assign taken_slot = entry.slot[entry.taken_slot];

  always_comb begin
    for (int slot = 0; slot < WIDTH; slot++) begin
      pc[slot] = base;
      pc[slot].address[WINDOW_SHIFT-1:0] = {uop[slot].offset, 1'b0};
      target[slot] = vpc_add(pc[slot], uop[slot].immediate);
      fall_through[slot] =
        vpc_add(pc[slot], uop[slot].compressed ? IMMEDIATE_W'(2) : IMMEDIATE_W'(4));

      // A JALR call has a register target and is checked as an indirect jump.
      // A call's op is OP_JAL or OP_JALR, which differ in bit 0 alone, so one
      // bit tells them apart on the write-select path.
      jump[slot] = (kind[slot] == KIND_JUMP)
                 | ((kind[slot] == KIND_CALL) & (uop[slot].op[0] == OP_JAL[0]));
      direct[slot] = (kind[slot] == KIND_CONDITIONAL) | jump[slot];
      at_taken[slot] = entry.taken & (uop[slot].offset == taken_slot.offset);
      matched_taken[slot] = at_taken[slot] & (kind[slot] == taken_slot.kind);
      covers_taken[slot]  = entry.taken
                          & (at_taken[slot]
                             | (~uop[slot].compressed & (uop[slot].offset + 1'b1 == taken_slot.offset)));

      // A direct jump or call or a return that is not the predicted taken
      // slot, and a predicted taken slot with no transfer of its kind, both
      // cut here
      cut[slot] = slot_valid[slot] & ~fault_slot[slot]
                & (((jump[slot] | (kind[slot] == KIND_RETURN)) & ~matched_taken[slot])
                   | (covers_taken[slot] & ~matched_taken[slot]));
    end
  end

  always_comb begin
    cut_any  = 1'b0;
    cut_slot = '0;
    keep     = '0;
    for (int slot = WIDTH - 1; slot >= 0; slot--) begin
      if (cut[slot]) begin
        cut_any  = 1'b1;
        cut_slot = SLOT_W'(slot);
      end
    end
    for (int slot = 0; slot < WIDTH; slot++) begin
      keep[slot] = slot_valid[slot] & (~cut_any | (SLOT_W'(slot) <= cut_slot));
    end
    in_count  = '0;
    last_slot = '0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      if (keep[slot]) begin
        in_count  = in_count + 1'b1;
        last_slot = SLOT_W'(slot);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Front-end redirect
  // --------------------------------------------------------------------------
  uop_t               cut_uop;
  uop_t               last_uop;
  logic               target_wrong;
  frontend_redirect_t redirect;
  vpc_t               return_target;

  assign cut_uop = uop[cut_slot];
  assign last_uop = uop[last_slot];
  assign return_target = vpc_from_full(entry.ras_top);
  assign target_wrong  = ~cut_any & matched_taken[last_slot] & direct[last_slot]
                       & keep[last_slot] & (target[last_slot] != entry.target);

  // A taken slot before the block's first instruction, which a straddling
  // predecessor moved past it, leaves the block's last chunk empty. The
  // block then falls through to its own start.
  logic empty_taken;
  vpc_t empty_next;

  assign empty_taken = entry.taken & chunk_last & ~(|keep);
  assign empty_next  = stream_match ? pc[0] : decode_queue_chunk_i.end_address;

  always_comb begin
    redirect            = '0;
    redirect.valid      = take & (cut_any | target_wrong | empty_taken);
    redirect.pointer    = expected_q;
    redirect.offset     = cut_any ? cut_uop.offset : last_uop.offset;
    redirect.kind       = cut_any ? kind[cut_slot] : kind[last_slot];
    redirect.compressed = cut_any ? cut_uop.compressed : last_uop.compressed;
    redirect.taken      = 1'b1;
    redirect.pc         = target[last_slot];
    if (empty_taken) begin
      redirect.offset = taken_slot.offset;
      redirect.kind   = KIND_NONE;
      redirect.taken  = 1'b0;
      redirect.pc     = empty_next;
    end else if (cut_any) begin
      if (jump[cut_slot]) begin
        redirect.pc = target[cut_slot];
      end else if (kind[cut_slot] == KIND_RETURN) begin
        redirect.pc = return_target;
      end else begin
        redirect.pc    = fall_through[cut_slot];
        redirect.taken = 1'b0;
      end
    end
  end

  assign fault_kept = |(fault_slot & keep);

  // --------------------------------------------------------------------------
  // Findings for training
  // --------------------------------------------------------------------------
  check_learn_t learn;

  always_comb begin
    logic [ACTUAL_COUNT_W-1:0] found;
    logic                      slot_mismatch;
    found         = '0;
    slot_mismatch = 1'b0;
    learn         = '0;
    learn.valid   = take;
    learn.pointer = expected_q;
    for (int slot = 0; slot < WIDTH; slot++) begin
      if (keep[slot] && (kind[slot] != KIND_NONE) && (found < ACTUAL_COUNT_W'(BRANCH_SLOTS))) begin
        learn.findings.found[found[ACTUAL_COUNT_W-2:0]].valid = 1'b1;
        learn.findings.found[found[ACTUAL_COUNT_W-2:0]].offset = uop[slot].offset;
        learn.findings.found[found[ACTUAL_COUNT_W-2:0]].kind = kind[slot];
        learn.findings.found[found[ACTUAL_COUNT_W-2:0]].compressed = uop[slot].compressed;
        learn.findings.found[found[ACTUAL_COUNT_W-2:0]].taken =
          matched_taken[slot] | (cut[slot] & (jump[slot] | (kind[slot] == KIND_RETURN)));
        found = found + 1'b1;
      end
    end
    // A predicted slot on an instruction of another kind, or inside one
    for (int index = 0; index < BRANCH_SLOTS; index++) begin
      for (int slot = 0; slot < WIDTH; slot++) begin
        if (entry.slot[index].valid && keep[slot]
            && (((uop[slot].offset == entry.slot[index].offset)
                 && (kind[slot] != entry.slot[index].kind))
                || (!uop[slot].compressed
                    && (uop[slot].offset + 1'b1 == entry.slot[index].offset)))) begin
          slot_mismatch = 1'b1;
        end
      end
    end
    learn.findings.found_count  = found;
    learn.findings.last         = chunk_last | cut_any;
    learn.findings.last_offset  = last_uop.offset;
    learn.findings.mispredicted = redirect.valid | slot_mismatch;
    learn.findings.truncated    = (cut_any & ~redirect.taken) | fault_kept | empty_taken;
    learn.findings.next_valid   = redirect.valid;
    learn.findings.next         = redirect.pc;
  end

  // ==========================================================================
  // Micro-ops as delivered
  // ==========================================================================
  vpc_t restart_vpc;
  logic restart_flagged;

  assign restart_vpc     = vpc_from_full(ftq_restart_pc_i);
  assign restart_flagged = restart_vpc.noncanonical;

  // A flagged PC keeps the upper bits of the restart it came from
  function automatic pc_t exact_pc(vpc_t value, vpc_t restart, logic flagged, pc_t restart_pc);
    return (flagged && (value == restart)) ? restart_pc : vpc_full(value);
  endfunction

  delivered_uop_t [WIDTH-1:0] incoming;

  always_comb begin
    for (int slot = 0; slot < WIDTH; slot++) begin
      incoming[slot] = '0;
      incoming[slot].valid = keep[slot];
      incoming[slot].pc = exact_pc(pc[slot], restart_vpc, restart_flagged, ftq_restart_pc_i);
      incoming[slot].uop = uop[slot];
      incoming[slot].ftq_pointer = expected_q;
      incoming[slot].branch = kind[slot] != KIND_NONE;

      // Exceptions
      if (uop[slot].unit == UNIT_ILLEGAL) begin
        incoming[slot].exception       = EXCEPTION_ILLEGAL;
        incoming[slot].exception_value = {{(PC_W - IMMEDIATE_W) {1'b0}}, uop[slot].immediate};
      end
      if (fault_slot[slot] && keep[slot]) begin
        incoming[slot].exception       = (decode_queue_chunk_i.fault == FAULT_PAGE) ? EXCEPTION_PAGE
                                                                                   : EXCEPTION_ACCESS;
        incoming[slot].exception_value =
          (restart_flagged && (decode_queue_chunk_i.fault_value == vpc_full(restart_vpc))) ?
          ftq_restart_pc_i : decode_queue_chunk_i.fault_value;
      end

      // Branch record
      incoming[slot].record.pc = incoming[slot].pc;
      incoming[slot].record.kind = kind[slot];
      incoming[slot].record.compressed = uop[slot].compressed;
      incoming[slot].record.folded_history = entry.record_fold;
      incoming[slot].record.frontend.history_pointer = HISTORY_POINTER_W'({
        expected_q.index, uop[slot].offset
      });
      incoming[slot].record.frontend.path_history = entry.path_history;
      incoming[slot].record.frontend.ras_pointer = entry.ras_pointer;
      incoming[slot].record.frontend.ras_top = entry.ras_top;
      for (int index = 0; index < BRANCH_SLOTS; index++) begin
        if (entry.slot[index].valid && (entry.slot[index].offset == uop[slot].offset)) begin
          incoming[slot].record.low_confidence = entry.slot[index].low_confidence;
        end
      end
      incoming[slot].record.predicted_taken  = 1'b0;
      incoming[slot].record.predicted_target = vpc_full(fall_through[slot]);
      if (cut_any && (SLOT_W'(slot) == cut_slot) && redirect.taken) begin
        incoming[slot].record.predicted_taken  = 1'b1;
        incoming[slot].record.predicted_target = vpc_full(redirect.pc);
      end else if (matched_taken[slot]) begin
        incoming[slot].record.predicted_taken = 1'b1;
        incoming[slot].record.predicted_target = direct[slot] ?
          vpc_full(target[slot]) : (vpc_full(entry.target) & ~PC_W'(1));
        incoming[slot].ras_underflow = entry.ras_underflow & (kind[slot] == KIND_RETURN);
      end
      if (!incoming[slot].branch) begin
        incoming[slot].record = '0;
      end
    end
  end

  // ==========================================================================
  // Queue and output
  // ==========================================================================
  // The output group is refilled whole from the queue and then from the
  // incoming chunk, so an empty queue passes micro-ops straight through.

  // Index values past the last entry read zero instead of running off the array
  delivered_uop_t [2**INDEX_W-1:0] entry_view;

  for (genvar position = 0; position < 2 ** INDEX_W; position++) begin : g_view
    if (position < ENTRIES) begin : g_entry
      assign entry_view[position] = entry_q[position];
    end else begin : g_pad
      assign entry_view[position] = '0;
    end
  end

  logic                          out_any;
  logic                          refill;
  logic       [SLOT_COUNT_W-1:0] write_count;
  logic       [SLOT_COUNT_W-1:0] pop;
  logic       [SLOT_COUNT_W-1:0] to_out;
  logic       [SLOT_COUNT_W-1:0] to_queue;
  index_t                        tail;
  uop_group_t                    out_d;

  always_comb begin
    out_any = 1'b0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      out_any |= out_q[slot].valid;
    end
  end

  assign refill      = ~out_any | rename_queue_ready_i;
  // The write count does not wait for the merge decision, which gates only
  // the write enables, to keep the FTQ's entry check off the select path
  assign write_count = in_count;
  assign tail        = index_add(head_q, count_q);

  always_comb begin
    pop    = '0;
    to_out = '0;
    if (refill) begin
      pop = (count_q >= count_t'(WIDTH)) ? SLOT_COUNT_W'(WIDTH) : SLOT_COUNT_W'(count_q);
      to_out = ((SLOT_COUNT_W'(WIDTH) - pop) < write_count) ? (SLOT_COUNT_W'(WIDTH) - pop)
                                                             : write_count;
    end
    to_queue = write_count - to_out;
  end

  always_comb begin
    out_d = out_q;
    if (refill) begin
      for (int slot = 0; slot < WIDTH; slot++) begin
        out_d[slot] = '0;
        if (SLOT_COUNT_W'(slot) < pop) begin
          out_d[slot] = entry_view[index_add(head_q, count_t'(slot))];
        end else if (take && (SLOT_COUNT_W'(slot) < pop + to_out)) begin
          out_d[slot] = incoming[SLOT_W'(SLOT_COUNT_W'(slot)-pop)];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Kill of a core redirect
  // --------------------------------------------------------------------------
  // Micro-ops older than the named one, and the named one unless inclusive,
  // stay in the queue and in a held output group.
  function automatic logic survives(ftq_pointer_t pointer, offset_t offset, ftq_pointer_t named,
                                    offset_t limit, logic inclusive);
    if (ftq_older(pointer, named)) begin
      return 1'b1;
    end
    if (pointer == named) begin
      return inclusive ? (offset < limit) : (offset <= limit);
    end
    return 1'b0;
  endfunction

  ftq_pointer_t named_pointer;
  offset_t      named_offset;

  assign named_pointer = core_queue_redirect_i.ftq_pointer;
  assign named_offset  = core_queue_redirect_i.frontend.history_pointer[OFFSET_W-1:0];

  count_t kept_count;

  always_comb begin
    kept_count = '0;
    for (int position = 0; position < ENTRIES; position++) begin
      delivered_uop_t item;
      item = entry_view[index_add(head_q, count_t'(position))];
      if ((count_t'(position) < count_q) && survives(
          item.ftq_pointer,
          item.uop.offset,
          named_pointer,
          named_offset,
          core_queue_redirect_i.inclusive
        )) begin
        kept_count = kept_count + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Entry writes
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    for (int position = 0; position < WIDTH; position++) begin
      if (take && (SLOT_COUNT_W'(position) < to_queue)) begin
        entry_q[index_add(tail, count_t'(position))] <=
          incoming[SLOT_W'(SLOT_COUNT_W'(position)+to_out)];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      count_q       <= '0;
      out_q         <= '0;
      expected_q    <= '0;
      cut_pending_q <= 1'b0;
      fault_stop_q  <= 1'b0;
      redirect_q    <= '0;
      learn_q       <= '0;
    end else begin
      if (kill_all) begin
        count_q <= '0;
        out_q   <= '0;
      end else if (kill_core) begin
        count_q <= kept_count;
        for (int slot = 0; slot < WIDTH; slot++) begin
          out_q[slot].valid <= out_q[slot].valid & ~rename_queue_ready_i & survives(
            out_q[slot].ftq_pointer,
            out_q[slot].uop.offset,
            named_pointer,
            named_offset,
            core_queue_redirect_i.inclusive
          );
        end
      end else begin
        head_q  <= index_add(head_q, count_t'(pop));
        count_q <= count_q - count_t'(pop) + (take ? count_t'(to_queue) : '0);
        out_q   <= out_d;
      end

      if (kill) begin
        expected_q <= ftq_restart_pointer_i;
      end else if (take && (chunk_last || cut_any)) begin
        expected_q <= ftq_next(expected_q);
      end

      if (kill) begin
        cut_pending_q <= 1'b0;
      end else if (redirect.valid) begin
        cut_pending_q <= 1'b1;
      end

      // Only a core redirect or flush ends the stop. No front-end kill can
      // come meanwhile, because a fault chunk raises no redirect and nothing
      // is written after it.
      if (kill_all || kill_core) begin
        fault_stop_q <= 1'b0;
      end else if (take && fault_kept) begin
        fault_stop_q <= 1'b1;
      end

      redirect_q       <= redirect;
      redirect_q.valid <= redirect.valid & ~kill;
      learn_q          <= learn;
      learn_q.valid    <= learn.valid & ~kill;
    end
  end

  assign queue_rename_group_o = out_q;
  assign queue_ftq_redirect_o = redirect_q;
  assign queue_ftq_learn_o    = learn_q;

  // ==========================================================================
  // Statistics
  // ==========================================================================
  always_comb begin
    queue_events_o                   = '0;
    queue_events_o.frontend_redirect = kill & (ftq_kill_i.source == KILL_FRONTEND);
    queue_events_o.stream_uops       = take_stream ? in_count : '0;
    queue_events_o.build_uops        = take_build ? in_count : '0;
    queue_events_o.queue_empty       = (count_q == '0) & ~out_any;
    queue_events_o.rename_stall      = out_any & ~rename_queue_ready_i;
  end

endmodule : efe_uop_queue
