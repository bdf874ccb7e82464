// ============================================================================
// efe_fetch.sv : window requests, fetch buffer and boundary finding
// ============================================================================

module efe_fetch
  import efe_config_pkg::*;
  import efe_pkg::*;
  import efe_fetch_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Blocks from the FTQ
  input  block_handout_t ftq_fetch_block_i,
  output logic           fetch_ftq_ready_o,
  output logic           fetch_ftq_straddle_valid_o,
  output ftq_pointer_t   fetch_ftq_straddle_pointer_o,
  input  block_end_t     ftq_fetch_end_i = '0,
  input  kill_t          ftq_kill_i,

  // Prefetch candidates
  input  prefetch_t ftq_fetch_prefetch_i,
  output logic      fetch_ftq_prefetch_ready_o,

  // Memory side
  output fetch_request_t fetch_memory_request_o,
  input  logic           memory_fetch_ready_i,
  input  fetch_answer_t  memory_fetch_answer_i,
  output fetch_cancel_t  fetch_memory_cancel_o,
  output prefetch_t      fetch_memory_prefetch_o,
  input  logic           memory_fetch_prefetch_ready_i,

  // Configuration
  input csr_config_t csr_config_i,

  // Aligned instructions to decode
  output aligned_chunk_t fetch_decode_chunk_o,
  input  logic           queue_build_hold_i
);

  if ((FETCH_BUFFER_WINDOWS < 2) ||
      ((FETCH_BUFFER_WINDOWS & (FETCH_BUFFER_WINDOWS - 1)) != 0)) begin : g_buffer_check
    $error("efe_fetch: FETCH_BUFFER_WINDOWS must be a power of two of at least 2");
  end

  typedef logic [BUFFER_INDEX_W-1:0] buffer_index_t;
  typedef logic [BUFFER_COUNT_W-1:0] buffer_count_t;

  // ==========================================================================
  // Epoch and cancel
  // ==========================================================================
  logic          kill;
  epoch_t        epoch_q;
  epoch_t        epoch_next;
  fetch_cancel_t cancel_q;

  assign kill       = ftq_kill_i.valid;
  assign epoch_next = epoch_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q  <= '0;
      cancel_q <= '0;
    end else begin
      if (kill) begin
        epoch_q        <= epoch_next;
        cancel_q.epoch <= epoch_next;
      end
      cancel_q.valid <= kill;
    end
  end

  assign fetch_memory_cancel_o = cancel_q;

  // ==========================================================================
  // Fetch buffer state
  // ==========================================================================
  window_tag_t                               tag_q               [FETCH_BUFFER_WINDOWS];
  window_t                                   data_q              [FETCH_BUFFER_WINDOWS];
  fault_e                                    fault_q             [FETCH_BUFFER_WINDOWS];
  logic           [FETCH_BUFFER_WINDOWS-1:0] answered_q;
  buffer_index_t                             allocate_q;
  buffer_index_t                             answer_q;
  buffer_index_t                             head_q;
  buffer_count_t                             count_q;
  buffer_count_t                             unanswered_q;

  // ==========================================================================
  // Window requests
  // ==========================================================================
  // The block requested last is remembered so that a block whose last
  // instruction may straddle is followed by a read of the next window: the
  // successor's own window when it is handed over in time and follows
  // sequentially, else an extra read owned by the block.
  logic                                      request_valid_q;
  fetch_request_t                            request_q;
  logic                                      stopped_q;
  logic                                      last_valid_q;
  ftq_pointer_t                              last_pointer_q;
  ftq_pointer_t                              last_pointer_next_q;
  vpc_t                                      last_window_next_q;
  logic                                      last_ends_taken_q;
  privilege_e                                last_privilege_q;
  logic                                      need_next_q;

  block_handout_t                            handout;
  vpc_t                                      handout_window;
  logic                                      handout_successor;
  logic                                      request_open;
  logic                                      extra_first;
  logic                                      issue_extra;
  logic                                      take_block;
  logic                                      request_load;
  window_tag_t                               request_tag;
  block_end_t                                block_end;
  logic                                      handout_end_now;
  logic                                      last_end_now;

  // End of a block handed over early
  // An end that comes in the cycle its block is taken is merged into the
  // request tag.
  assign block_end       = ftq_fetch_end_i;
  assign handout_end_now = block_end.valid & (block_end.pointer == ftq_fetch_block_i.pointer);
  assign last_end_now    = block_end.valid & last_valid_q & (block_end.pointer == last_pointer_q);

  always_comb begin
    handout = ftq_fetch_block_i;
    if (ftq_fetch_block_i.end_pending && handout_end_now) begin
      handout.end_pending = 1'b0;
      handout.end_offset  = block_end.end_offset;
      handout.ends_taken  = block_end.ends_taken;
    end
  end

  assign handout_window = window_of(handout.start);

  assign handout_successor = last_valid_q & ~last_ends_taken_q &
                             (handout.pointer == last_pointer_next_q) &
                             (handout.start == last_window_next_q);

  assign request_open = (~request_valid_q | memory_fetch_ready_i) &
                        (count_q < buffer_count_t'(FETCH_BUFFER_WINDOWS)) &
                        ~stopped_q & ~kill;
  assign extra_first = need_next_q & ~(handout.valid & handout_successor);
  assign issue_extra = request_open & extra_first;
  assign take_block = request_open & ~extra_first & handout.valid;
  assign request_load = issue_extra | take_block;

  assign fetch_ftq_ready_o = request_open & ~extra_first;

  always_comb begin
    request_tag       = '0;
    request_tag.epoch = epoch_q;
    if (issue_extra) begin
      request_tag.extra   = 1'b1;
      request_tag.pointer = last_pointer_q;
      request_tag.window  = last_window_next_q;
    end else begin
      request_tag.sequential   = handout_successor;
      request_tag.pointer      = handout.pointer;
      request_tag.window       = handout_window;
      request_tag.start_offset = handout.start.address[WINDOW_SHIFT-1:1];
      request_tag.end_offset   = handout.end_offset;
      request_tag.ends_taken   = handout.ends_taken & ~handout.end_pending;
      request_tag.end_known    = ~handout.end_pending;
    end
  end

  // Request flop
  // A kill withdraws a request not yet taken, because its answer would be
  // dropped by its epoch anyway.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q <= 1'b0;
    end else if (kill) begin
      request_valid_q <= 1'b0;
    end else if (request_load) begin
      request_valid_q <= 1'b1;
    end else if (memory_fetch_ready_i) begin
      request_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (request_load) begin
      request_q.valid        <= 1'b1;
      request_q.address      <= vpc_full(request_tag.window);
      request_q.noncanonical <= request_tag.window.noncanonical;
      request_q.privilege    <= issue_extra ? last_privilege_q : handout.privilege;
      request_q.epoch        <= epoch_q;
    end
  end

  always_comb begin
    fetch_memory_request_o       = request_q;
    fetch_memory_request_o.valid = request_valid_q;
  end

  // Block requested last
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      need_next_q  <= 1'b0;
    end else if (kill) begin
      last_valid_q <= 1'b0;
      need_next_q  <= 1'b0;
    end else if (take_block) begin
      last_valid_q <= 1'b1;
      need_next_q  <= handout.end_pending | (handout.end_offset == offset_t'(LAST_HALF));
    end else if (issue_extra) begin
      need_next_q <= 1'b0;
    end else if (last_end_now) begin
      need_next_q <= need_next_q & (block_end.end_offset == offset_t'(LAST_HALF));
    end
  end

  // A block handed over early counts as not taken until its end comes
  always_ff @(posedge clk_i) begin
    if (take_block) begin
      last_pointer_q      <= handout.pointer;
      last_pointer_next_q <= ftq_next(handout.pointer);
      last_window_next_q  <= next_window(handout_window);
      last_ends_taken_q   <= handout.ends_taken & ~handout.end_pending;
      last_privilege_q    <= handout.privilege;
    end else if (last_end_now) begin
      last_ends_taken_q <= block_end.ends_taken;
    end
  end

  // ==========================================================================
  // Answers
  // ==========================================================================
  // The answer comes late in its cycle, so its bytes are written on the
  // valid and a registered count alone. An answer of an old epoch only
  // writes an entry that is still waiting for its own answer.
  logic answer_pending_q;
  logic answer_write;
  logic answer_take;

  assign answer_write = memory_fetch_answer_i.valid & answer_pending_q;
  assign answer_take  = answer_write & (memory_fetch_answer_i.epoch == epoch_q) & ~kill;

  // ==========================================================================
  // F2: boundary finding
  // ==========================================================================
  buffer_index_t                    next_index;
  window_tag_t                      current_tag;
  window_tag_t                      following_tag;
  half_t          [WINDOW_HALVES:0] current_halves;
  logic           [    LAST_HALF:0] long_f2;
  logic           [    LAST_HALF:0] begin_f2;
  logic           [    LAST_HALF:0] after_f2;
  logic           [    LAST_HALF:0] start_f2;
  logic           [    LAST_HALF:0] admit_f2;
  logic           [    LAST_HALF:0] mask_f2;
  offset_t                          start_offset_f2;
  logic                             current_ready_f2;
  logic                             following_ready_f2;
  logic                             current_fault_f2;
  logic                             following_fault_f2;
  logic                             straddle_f2;
  logic                             split_f2;
  logic                             held_q;
  logic                             moved_f2;
  logic                             drop_extra_f2;
  logic                             pass_load_f2;
  logic                             align_ready_f2;
  logic                             carry_q;
  vpc_t                             window_next_f2;
  boundary_pass_t                   pass_f2;

  assign next_index         = head_q + 1'b1;
  assign current_tag        = tag_q[head_q];
  assign following_tag      = tag_q[next_index];
  assign current_ready_f2   = answered_q[head_q];
  assign following_ready_f2 = answered_q[next_index];
  assign current_fault_f2   = (fault_q[head_q] != FAULT_NONE);
  assign following_fault_f2 = (fault_q[next_index] != FAULT_NONE);
  assign window_next_f2     = next_window(current_tag.window);

  // End of the block
  // An end that comes in the cycle of the pass is taken directly.
  logic    current_end_now_f2;
  logic    current_end_known_f2;
  offset_t current_end_offset_f2;
  logic    current_ends_taken_f2;

  assign current_end_now_f2 = block_end.valid & (block_end.pointer == current_tag.pointer);
  assign current_end_known_f2 = current_tag.end_known | current_end_now_f2;
  assign current_end_offset_f2 = current_tag.end_known ? current_tag.end_offset :
                                                         block_end.end_offset;
  assign current_ends_taken_f2 = current_tag.end_known ? current_tag.ends_taken :
                                                         block_end.ends_taken;

  // Start of the block
  // A sequential block whose predecessor straddled into its window starts
  // one half-word on. A held straddling instruction is the only start left.
  assign moved_f2 = carry_q & current_tag.sequential;

  always_comb begin
    if (held_q) begin
      start_offset_f2 = offset_t'(LAST_HALF);
    end else if (moved_f2) begin
      start_offset_f2 = offset_t'(1);
    end else begin
      start_offset_f2 = current_tag.start_offset;
    end
  end

  // Halves of the window, zero when it faulted
  always_comb begin
    for (int half = 0; half < WINDOW_HALVES; half++) begin
      current_halves[half] = current_fault_f2 ? '0 : data_q[head_q][half*HALF_W+:HALF_W];
    end
    current_halves[WINDOW_HALVES] = following_fault_f2 ? '0 : data_q[next_index][HALF_W-1:0];
  end

  // Instruction starts
  // Each start after the first follows from its neighbour alone: a half is
  // a start unless the half before it starts a 32-bit instruction.
  always_comb begin
    for (int half = 0; half < WINDOW_HALVES; half++) begin
      long_f2[half]  = (current_halves[half][1:0] == 2'b11);
      begin_f2[half] = (offset_t'(half) == start_offset_f2);
      after_f2[half] = (offset_t'(half) > start_offset_f2);
      admit_f2[half] = (offset_t'(half) <= current_end_offset_f2);
    end
  end

  assign start_f2[0] = begin_f2[0];

  for (genvar half = 1; half < WINDOW_HALVES; half++) begin : g_start
    assign start_f2[half] = begin_f2[half] | (after_f2[half] & ~(start_f2[half-1] & long_f2[half-1]));
  end

  // A faulting window yields its first instruction only
  assign mask_f2 = current_fault_f2 ? (begin_f2 & admit_f2) : (start_f2 & admit_f2);
  assign straddle_f2 = ~current_fault_f2 & mask_f2[LAST_HALF] & long_f2[LAST_HALF];

  // Split before a straddling last instruction
  // While the next window is unanswered, the starts before the straddling
  // instruction pass alone and the entry stays at the head with that
  // instruction held. Such starts exist exactly when the block does not
  // start at the last half-word, which avoids a reduction over the mask.
  assign split_f2 = straddle_f2 & ~following_ready_f2 & (start_offset_f2 != offset_t'(LAST_HALF));

  // Pass
  assign drop_extra_f2 = current_ready_f2 & current_tag.extra & ~kill;

  always_comb begin
    pass_f2 = '0;
    pass_f2.valid        = current_ready_f2 & ~current_tag.extra & current_end_known_f2 &
                           (~straddle_f2 | following_ready_f2 | split_f2) & ~stopped_q & ~kill;
    pass_f2.pointer = current_tag.pointer;
    pass_f2.window = current_tag.window;
    pass_f2.window_next = window_next_f2;
    pass_f2.halves = current_halves;
    pass_f2.mask = mask_f2;
    pass_f2.mask[LAST_HALF] = mask_f2[LAST_HALF] & ~split_f2;
    pass_f2.continues = split_f2;
    pass_f2.start_offset = start_offset_f2;
    if (current_fault_f2 && (mask_f2 != '0)) begin
      pass_f2.fault = fault_q[head_q];
      pass_f2.fault_value = vpc_full(
        window_position(current_tag.window, window_next_f2, half_count_t'(start_offset_f2)));
    end else if (straddle_f2 && !split_f2 && following_fault_f2) begin
      pass_f2.fault       = fault_q[next_index];
      pass_f2.fault_value = vpc_full(window_next_f2);
    end
  end

  assign pass_load_f2 = pass_f2.valid & align_ready_f2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_q   <= 1'b0;
      held_q    <= 1'b0;
      stopped_q <= 1'b0;
    end else if (kill) begin
      carry_q   <= 1'b0;
      held_q    <= 1'b0;
      stopped_q <= 1'b0;
    end else if (pass_load_f2) begin
      carry_q   <= straddle_f2 & ~split_f2 & ~current_ends_taken_f2;
      held_q    <= split_f2;
      stopped_q <= (pass_f2.fault != FAULT_NONE);
    end
  end

  // Straddle report
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_ftq_straddle_valid_o <= 1'b0;
    end else begin
      fetch_ftq_straddle_valid_o <= pass_load_f2 & moved_f2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pass_load_f2 && moved_f2) begin
      fetch_ftq_straddle_pointer_o <= current_tag.pointer;
    end
  end

  // ==========================================================================
  // Fetch buffer update
  // ==========================================================================
  logic          pop_current;
  logic          pop_following;
  buffer_count_t pop_count;

  assign pop_current   = (pass_load_f2 & ~split_f2) | drop_extra_f2;
  assign pop_following = pass_load_f2 & straddle_f2 & ~split_f2 & following_tag.extra;

  always_comb begin
    pop_count = '0;
    if (pop_current) begin
      pop_count = pop_following ? buffer_count_t'(2) : buffer_count_t'(1);
    end
  end

  buffer_count_t unanswered_next;

  assign unanswered_next = unanswered_q + buffer_count_t'(request_load) -
                           buffer_count_t'(answer_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answered_q       <= '0;
      allocate_q       <= '0;
      answer_q         <= '0;
      head_q           <= '0;
      count_q          <= '0;
      unanswered_q     <= '0;
      answer_pending_q <= 1'b0;
    end else if (kill) begin
      answered_q       <= '0;
      allocate_q       <= '0;
      answer_q         <= '0;
      head_q           <= '0;
      count_q          <= '0;
      unanswered_q     <= '0;
      answer_pending_q <= 1'b0;
    end else begin
      if (request_load) begin
        allocate_q <= allocate_q + 1'b1;
      end
      if (answer_take) begin
        answer_q             <= answer_q + 1'b1;
        answered_q[answer_q] <= 1'b1;
      end
      if (pop_current) begin
        answered_q[head_q] <= 1'b0;
        head_q             <= head_q + buffer_index_t'(pop_count);
      end
      if (pop_following) begin
        answered_q[next_index] <= 1'b0;
      end
      count_q          <= count_q + buffer_count_t'(request_load) - pop_count;
      unanswered_q     <= unanswered_next;
      answer_pending_q <= (unanswered_next != '0);
    end
  end

  // Ends of blocks handed over early
  // The distance from the head wraps at the buffer size before it is
  // compared with the occupancy.
  logic          [FETCH_BUFFER_WINDOWS-1:0] entry_end_now;
  buffer_index_t                            entry_distance[FETCH_BUFFER_WINDOWS];

  always_comb begin
    for (int entry = 0; entry < FETCH_BUFFER_WINDOWS; entry++) begin
      entry_distance[entry] = buffer_index_t'(entry) - head_q;
      entry_end_now[entry]  = block_end.valid & ~tag_q[entry].extra & ~tag_q[entry].end_known &
                              (tag_q[entry].pointer == block_end.pointer) &
                              ({1'b0, entry_distance[entry]} < count_q);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < FETCH_BUFFER_WINDOWS; entry++) begin
      if (request_load && (allocate_q == buffer_index_t'(entry))) begin
        tag_q[entry] <= request_tag;
      end else if (entry_end_now[entry]) begin
        tag_q[entry].end_offset <= block_end.end_offset;
        tag_q[entry].ends_taken <= block_end.ends_taken;
        tag_q[entry].end_known  <= 1'b1;
      end
    end
    if (answer_write) begin
      data_q[answer_q]  <= memory_fetch_answer_i.data;
      fault_q[answer_q] <= memory_fetch_answer_i.fault;
    end
  end

  // ==========================================================================
  // F3: alignment
  // ==========================================================================
  efe_fetch_align u_align (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .fetch_align_pass_i  (pass_f2),
    .align_fetch_ready_o (align_ready_f2),
    .kill_i              (kill),
    .queue_build_hold_i  (queue_build_hold_i),
    .align_decode_chunk_o(fetch_decode_chunk_o)
  );

  // ==========================================================================
  // Prefetch hints
  // ==========================================================================
  // The valid is gated by the enable, so no hint is offered from the cycle
  // in which prefetch reads as disabled.
  logic prefetch_valid_q;
  pc_t  prefetch_address_q;
  logic prefetch_taken;

  assign prefetch_taken             = prefetch_valid_q & memory_fetch_prefetch_ready_i;
  assign fetch_ftq_prefetch_ready_o = ~prefetch_valid_q | prefetch_taken | ~csr_config_i.prefetch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefetch_valid_q <= 1'b0;
    end else begin
      prefetch_valid_q <= csr_config_i.prefetch &
                          (ftq_fetch_prefetch_i.valid | (prefetch_valid_q & ~prefetch_taken));
    end
  end

  always_ff @(posedge clk_i) begin
    if (ftq_fetch_prefetch_i.valid && fetch_ftq_prefetch_ready_o) begin
      prefetch_address_q <= {ftq_fetch_prefetch_i.address[PC_W-1:LINE_SHIFT], {LINE_SHIFT{1'b0}}};
    end
  end

  assign fetch_memory_prefetch_o.valid   = prefetch_valid_q & csr_config_i.prefetch;
  assign fetch_memory_prefetch_o.address = prefetch_address_q;

endmodule : efe_fetch
