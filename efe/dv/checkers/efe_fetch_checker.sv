// ============================================================================
// efe_fetch_checker.sv : fetch unit assertions
// ============================================================================

module efe_fetch_checker
  import efe_config_pkg::*;
  import efe_pkg::*;
  import efe_fetch_pkg::*;
(
  input logic                                      clk_i,
  input logic                                      rst_ni,
  input block_handout_t                            ftq_fetch_block_i,
  input logic                                      fetch_ftq_ready_o,
  input logic                                      fetch_ftq_straddle_valid_o,
  input kill_t                                     ftq_kill_i,
  input fetch_request_t                            fetch_memory_request_o,
  input logic                                      memory_fetch_ready_i,
  input fetch_answer_t                             memory_fetch_answer_i,
  input fetch_cancel_t                             fetch_memory_cancel_o,
  input prefetch_t                                 fetch_memory_prefetch_o,
  input logic                                      memory_fetch_prefetch_ready_i,
  input csr_config_t                               csr_config_i,
  input aligned_chunk_t                            fetch_decode_chunk_o,
  input logic                                      queue_build_hold_i,
  input epoch_t                                    epoch_q,
  input logic           [      BUFFER_COUNT_W-1:0] count_q,
  input logic           [      BUFFER_COUNT_W-1:0] unanswered_q,
  input logic                                      request_load,
  input logic                                      answer_take,
  input logic                                      stopped_q,
  input boundary_pass_t                            pass_f2,
  input logic                                      pass_load_f2,
  input logic                                      current_ready_f2,
  input logic                                      following_ready_f2,
  input logic                                      current_end_known_f2,
  input offset_t                                   current_end_offset_f2,
  input logic                                      current_ends_taken_f2,
  input offset_t                                   start_offset_f2,
  input logic                                      straddle_f2,
  input logic                                      split_f2,
  input logic                                      held_q,
  input logic                                      moved_f2,
  input logic                                      pop_following,
  input window_tag_t                               current_tag,
  input window_tag_t                               following_tag,
  input block_end_t                                ftq_fetch_end_i,
  input logic           [FETCH_BUFFER_WINDOWS-1:0] entry_end_now,
  input logic                                      handout_end_now
);

  default clocking checker_clock @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic kill;
  assign kill = ftq_kill_i.valid;

  // ==========================================================================
  // Handout port
  // ==========================================================================
  no_handout_in_kill :
  assert property (fetch_ftq_ready_o |-> !kill)
  else $error("block taken in a kill cycle");

  no_handout_when_stopped :
  assert property (stopped_q |-> !fetch_ftq_ready_o && !request_load)
  else $error("fetch goes on after a fault");

  // A start past the last admitted offset is a start moved past a taken
  // slot at offset 0, inside an instruction straddling in from the block
  // before
  handout_start_admitted :
  assert property (ftq_fetch_block_i.valid && !ftq_fetch_block_i.end_pending && fetch_ftq_ready_o &&
                   (ftq_fetch_block_i.start.address[WINDOW_SHIFT-1:1] > ftq_fetch_block_i.end_offset)
                   |-> ftq_fetch_block_i.start.address[WINDOW_SHIFT-1:1] == offset_t'(1) &&
                   ftq_fetch_block_i.end_offset == '0 && ftq_fetch_block_i.ends_taken)
  else $error("block handed over with its start past its last admitted offset");

  // Every end names a block taken early and still waiting for it
  end_lands :
  assert property (ftq_fetch_end_i.valid && !kill |->
                   (entry_end_now != '0) ||
                   (handout_end_now && ftq_fetch_block_i.valid && ftq_fetch_block_i.end_pending &&
                    fetch_ftq_ready_o))
  else $error("block end names no block waiting for it");

  end_known_at_f2 :
  assert property (pass_load_f2 |-> current_tag.end_known || (ftq_fetch_end_i.valid &&
                   ftq_fetch_end_i.pointer == current_tag.pointer))
  else $error("block passed F2 before its end was known");

  // ==========================================================================
  // Requests
  // ==========================================================================
  request_held :
  assert property (fetch_memory_request_o.valid && !memory_fetch_ready_i && !kill |=>
                   fetch_memory_request_o.valid && $stable(
    fetch_memory_request_o
  ))
  else $error("request changed before it was taken");

  request_current_epoch :
  assert property (fetch_memory_request_o.valid |-> fetch_memory_request_o.epoch == epoch_q)
  else $error("request of an old epoch offered");

  request_aligned :
  assert property (fetch_memory_request_o.valid |->
                   fetch_memory_request_o.address[WINDOW_SHIFT-1:0] == '0)
  else $error("request address not aligned to the window");

  request_has_window :
  assert property (request_load |-> count_q < BUFFER_COUNT_W'(FETCH_BUFFER_WINDOWS))
  else $error("request sent without a free fetch-buffer window");

  buffer_bounded :
  assert property (count_q <= BUFFER_COUNT_W'(FETCH_BUFFER_WINDOWS) && unanswered_q <= count_q)
  else $error("fetch-buffer occupancy out of range");

  // ==========================================================================
  // Answers, epoch and cancel
  // ==========================================================================
  answer_expected :
  assert property (memory_fetch_answer_i.valid && memory_fetch_answer_i.epoch == epoch_q &&
                   !kill |-> unanswered_q != '0)
  else $error("answer of the current epoch with no request outstanding");

  answer_epoch :
  assert property (answer_take |-> memory_fetch_answer_i.epoch == epoch_q)
  else $error("answer of an old epoch written into the fetch buffer");

  epoch_advances_on_kill :
  assert property (kill |=> epoch_q == $past(epoch_q) + 1'b1)
  else $error("epoch did not advance at a kill");

  epoch_held :
  assert property (!kill |=> $stable(epoch_q))
  else $error("epoch changed without a kill");

  cancel_after_kill :
  assert property (kill |=> fetch_memory_cancel_o.valid && fetch_memory_cancel_o.epoch == epoch_q)
  else $error("no cancel with the new epoch after a kill");

  cancel_only_after_kill :
  assert property (!kill |=> !fetch_memory_cancel_o.valid)
  else $error("cancel without a kill");

  // ==========================================================================
  // Window ownership at F2
  // ==========================================================================
  // Every window read at F2 belongs to the current epoch and to the oldest
  // block taken and not yet passed. A second window taken for a straddle is
  // the block's own extra read or the window of the block after it.
  // Blocks taken, in order, until each passes F2
  localparam int unsigned ORDER_DEPTH = FETCH_BUFFER_WINDOWS + 1;

  ftq_pointer_t taken_pointer_q[ORDER_DEPTH];
  int unsigned  taken_head_q;
  int unsigned  taken_count_q;
  logic         block_taken;
  logic         block_passed;

  assign block_taken  = ftq_fetch_block_i.valid && fetch_ftq_ready_o;
  assign block_passed = pass_load_f2 && !split_f2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_head_q  <= 0;
      taken_count_q <= 0;
    end else if (kill) begin
      taken_head_q  <= 0;
      taken_count_q <= 0;
    end else begin
      if (block_taken) begin
        taken_pointer_q[(taken_head_q+taken_count_q)%ORDER_DEPTH] <= ftq_fetch_block_i.pointer;
      end
      if (block_passed) begin
        taken_head_q <= (taken_head_q + 1) % ORDER_DEPTH;
      end
      taken_count_q <= taken_count_q + int'(block_taken) - int'(block_passed);
    end
  end

  window_epoch :
  assert property (pass_load_f2 |-> current_tag.epoch == epoch_q && !current_tag.extra)
  else $error("window of an old epoch or an extra read taken as a block at F2");

  window_pointer :
  assert property (pass_load_f2 |-> pass_f2.pointer == current_tag.pointer)
  else $error("pass pointer differs from its window's owner");

  window_order :
  assert property (pass_load_f2 |-> taken_count_q != 0 &&
                   current_tag.pointer == taken_pointer_q[taken_head_q])
  else $error("window at F2 does not belong to the oldest block taken");

  taken_bounded :
  assert property (taken_count_q <= FETCH_BUFFER_WINDOWS)
  else $error("more blocks taken than fetch-buffer windows");

  straddle_window_owner :
  assert property (pop_following |-> following_tag.pointer == current_tag.pointer &&
                   following_tag.epoch == epoch_q)
  else $error("extra read consumed by another block");

  moved_start_sequential :
  assert property (pass_load_f2 && moved_f2 |->
                   current_tag.sequential && current_tag.start_offset == '0)
  else $error("start moved on a block that does not follow its predecessor");

  straddle_report :
  assert property (pass_load_f2 && moved_f2 |=> fetch_ftq_straddle_valid_o)
  else $error("moved start not reported");

  fault_stops :
  assert property (pass_load_f2 && pass_f2.fault != FAULT_NONE |=> stopped_q)
  else $error("fetch not stopped after a fault");

  // ==========================================================================
  // Window after a block that may straddle
  // ==========================================================================
  // The block taken last owes the window after its own while it may end with
  // a straddling instruction: until its end has come, and after that when its
  // last admitted offset is the window's last half-word. That window is read
  // once, by an extra read or as the own window of a next block that follows
  // sequentially.
  logic         extra_read;
  logic         handout_end_known;
  offset_t      handout_end_offset;
  logic         handout_ends_taken;
  logic         owner_end_now;
  logic         owner_valid_q;
  ftq_pointer_t owner_pointer_q;
  vpc_t         owner_window_next_q;
  logic         owner_end_known_q;
  logic         owner_ends_taken_q;
  logic         window_owed_q;

  assign extra_read = request_load && !block_taken;

  // An end in the cycle of the take belongs to the block taken
  always_comb begin
    handout_end_known  = !ftq_fetch_block_i.end_pending;
    handout_end_offset = ftq_fetch_block_i.end_offset;
    handout_ends_taken = ftq_fetch_block_i.ends_taken;
    if (ftq_fetch_block_i.end_pending && ftq_fetch_end_i.valid &&
        ftq_fetch_end_i.pointer == ftq_fetch_block_i.pointer) begin
      handout_end_known  = 1'b1;
      handout_end_offset = ftq_fetch_end_i.end_offset;
      handout_ends_taken = ftq_fetch_end_i.ends_taken;
    end
  end

  assign owner_end_now = ftq_fetch_end_i.valid && owner_valid_q && !owner_end_known_q &&
                         (ftq_fetch_end_i.pointer == owner_pointer_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_valid_q <= 1'b0;
      window_owed_q <= 1'b0;
    end else if (kill) begin
      owner_valid_q <= 1'b0;
      window_owed_q <= 1'b0;
    end else if (block_taken) begin
      owner_valid_q       <= 1'b1;
      owner_pointer_q     <= ftq_fetch_block_i.pointer;
      owner_window_next_q <= next_window(window_of(ftq_fetch_block_i.start));
      owner_end_known_q   <= handout_end_known;
      owner_ends_taken_q  <= handout_end_known && handout_ends_taken;
      window_owed_q       <= !handout_end_known || (handout_end_offset == offset_t'(LAST_HALF));
    end else begin
      if (owner_end_now) begin
        owner_end_known_q  <= 1'b1;
        owner_ends_taken_q <= ftq_fetch_end_i.ends_taken;
      end
      window_owed_q <= window_owed_q && !extra_read &&
                       !(owner_end_now && (ftq_fetch_end_i.end_offset != offset_t'(LAST_HALF)));
    end
  end

  extra_read_owed :
  assert property (extra_read |-> window_owed_q)
  else $error("extra read after a block that cannot end with a straddling instruction");

  extra_read_window :
  assert property (extra_read |=> fetch_memory_request_o.address == vpc_full(
    owner_window_next_q
  ) && fetch_memory_request_o.noncanonical == owner_window_next_q.noncanonical)
  else $error("extra read of another window than the one after its block");

  // Until its end has come the block counts as not taken
  owed_window_next_block :
  assert property (block_taken && window_owed_q |-> ftq_fetch_block_i.pointer == ftq_next(
    owner_pointer_q
  ) && ftq_fetch_block_i.start == owner_window_next_q && !owner_ends_taken_q)
  else $error("block taken before the window owed by the block before it was read");

  // ==========================================================================
  // Straddling last instruction
  // ==========================================================================
  // Only a block whose one remaining start is a straddling instruction waits
  // for the window after it.
  no_wait_before_straddle :
  assert property (current_ready_f2 && !current_tag.extra && current_end_known_f2 && !stopped_q &&
                   !kill && !pass_f2.valid |->
                   straddle_f2 && !following_ready_f2 && start_offset_f2 == offset_t'(LAST_HALF))
  else $error("F2 waits for the next window with instructions before the straddling one");

  split_leaves_straddle :
  assert property (pass_load_f2 && pass_f2.continues |->
                   split_f2 && pass_f2.mask != '0 && !pass_f2.mask[LAST_HALF] &&
                   pass_f2.fault == FAULT_NONE)
  else $error("split pass does not end before the straddling instruction");

  split_holds_straddle :
  assert property (pass_load_f2 && split_f2 |=> held_q)
  else $error("straddling instruction not held after a split pass");

  held_pass_straddle_only :
  assert property (pass_load_f2 && held_q |->
                   pass_f2.mask == (WINDOW_HALVES'(1) << LAST_HALF) && !pass_f2.continues)
  else $error("held pass does not hold the straddling instruction alone");

  // ==========================================================================
  // Empty blocks
  // ==========================================================================
  // A pass has no start exactly when its start lies past the block's last
  // admitted offset, which only a start moved past a taken slot at offset 0
  // gives.
  empty_pass_past_end :
  assert property (pass_load_f2 |->
                   (pass_f2.mask == '0) == (start_offset_f2 > current_end_offset_f2))
  else $error("pass without a start that its block admits, or a start dropped");

  empty_pass_moved :
  assert property (pass_load_f2 && pass_f2.mask == '0 |->
                   start_offset_f2 == offset_t'(1) && current_end_offset_f2 == '0 &&
                   current_ends_taken_f2 && pass_f2.fault == FAULT_NONE)
  else $error("empty pass of a block whose start was not moved past a taken slot at offset 0");

  // ==========================================================================
  // Aligned chunks
  // ==========================================================================
  chunk_held :
  assert property (fetch_decode_chunk_o.valid && queue_build_hold_i && !kill |=>
                   fetch_decode_chunk_o.valid && $stable(
    fetch_decode_chunk_o
  ))
  else $error("aligned chunk changed under hold");

  chunk_slots_packed :
  assert property (fetch_decode_chunk_o.valid |->
                   ((fetch_decode_chunk_o.slot_valid + 1'b1) & fetch_decode_chunk_o.slot_valid) == '0)
  else $error("aligned slots not filled from slot 0");

  // A chunk before a block's last is full unless it ends before a held
  // straddling instruction, which then follows alone in the block's last
  // chunk
  chunk_full_before_last :
  assert property (fetch_decode_chunk_o.valid && !fetch_decode_chunk_o.last &&
                   !(&fetch_decode_chunk_o.slot_valid) |->
                   fetch_decode_chunk_o.end_address.address[WINDOW_SHIFT-1:1] ==
                   offset_t'(LAST_HALF))
  else $error("chunk before a block's last is not full");

  chunk_fault_last :
  assert property (fetch_decode_chunk_o.valid && fetch_decode_chunk_o.fault != FAULT_NONE |->
                   fetch_decode_chunk_o.last && fetch_decode_chunk_o.slot_valid[0])
  else $error("fault on a chunk that does not end its block");

  // A block's chunks follow each other without another block between them
  ftq_pointer_t open_pointer_q;
  logic         open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (kill) begin
      open_q <= 1'b0;
    end else if (fetch_decode_chunk_o.valid && !queue_build_hold_i) begin
      open_q         <= !fetch_decode_chunk_o.last;
      open_pointer_q <= fetch_decode_chunk_o.pointer;
    end
  end

  chunk_block_whole :
  assert property (fetch_decode_chunk_o.valid && open_q |->
                   fetch_decode_chunk_o.pointer == open_pointer_q)
  else $error("chunk of another block inside an unfinished block");

  // Chunk after one that stopped before a straddling instruction
  logic straddle_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      straddle_owed_q <= 1'b0;
    end else if (kill) begin
      straddle_owed_q <= 1'b0;
    end else if (fetch_decode_chunk_o.valid && !queue_build_hold_i) begin
      straddle_owed_q <= !fetch_decode_chunk_o.last && !(&fetch_decode_chunk_o.slot_valid);
    end
  end

  chunk_straddle_follows :
  assert property (fetch_decode_chunk_o.valid && straddle_owed_q |->
                   fetch_decode_chunk_o.slot_valid == WIDTH'(1) && fetch_decode_chunk_o.last &&
                   fetch_decode_chunk_o.offset[0] == offset_t'(LAST_HALF) &&
                   fetch_decode_chunk_o.instruction[0][1:0] == 2'b11)
  else $error("held straddling instruction does not follow alone");

  // Every empty pass leaves as one chunk with no slot and last set, which
  // ends at the block's start
  localparam int unsigned EMPTY_DEPTH = 4;

  ftq_pointer_t empty_pointer_q[EMPTY_DEPTH];
  vpc_t         empty_end_q    [EMPTY_DEPTH];
  int unsigned  empty_head_q;
  int unsigned  empty_count_q;
  logic         empty_pass;
  logic         empty_chunk;

  assign empty_pass = pass_load_f2 && (pass_f2.mask == '0);
  assign empty_chunk = fetch_decode_chunk_o.valid && !queue_build_hold_i && !kill &&
                       (fetch_decode_chunk_o.slot_valid == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_head_q  <= 0;
      empty_count_q <= 0;
    end else if (kill) begin
      empty_head_q  <= 0;
      empty_count_q <= 0;
    end else begin
      if (empty_pass) begin
        empty_pointer_q[(empty_head_q+empty_count_q)%EMPTY_DEPTH] <= pass_f2.pointer;
        empty_end_q[(empty_head_q+empty_count_q)%EMPTY_DEPTH] <= window_position(
          pass_f2.window, pass_f2.window_next, half_count_t'(pass_f2.start_offset)
        );
      end
      if (empty_chunk && empty_count_q != 0) begin
        empty_head_q <= (empty_head_q + 1) % EMPTY_DEPTH;
      end
      empty_count_q <= empty_count_q + int'(empty_pass) - int'(empty_chunk && empty_count_q != 0);
    end
  end

  empty_bounded :
  assert property (empty_count_q <= 2)
  else $error("empty passes do not leave F3");

  empty_chunk_outcome :
  assert property (empty_chunk |->
                   empty_count_q != 0 && fetch_decode_chunk_o.pointer == empty_pointer_q[empty_head_q]
                   && fetch_decode_chunk_o.last && fetch_decode_chunk_o.fault == FAULT_NONE &&
                   fetch_decode_chunk_o.end_address == empty_end_q[empty_head_q])
  else $error("empty chunk without last, at another end or of a block that is not empty");

  // ==========================================================================
  // Prefetch hints
  // ==========================================================================
  prefetch_held :
  assert property (fetch_memory_prefetch_o.valid && !memory_fetch_prefetch_ready_i &&
                   csr_config_i.prefetch |=> $stable(
    fetch_memory_prefetch_o.address
  ))
  else $error("prefetch hint changed before it was taken");

  prefetch_disabled :
  assert property (!csr_config_i.prefetch |-> !fetch_memory_prefetch_o.valid)
  else $error("prefetch hint while prefetch is disabled");

endmodule : efe_fetch_checker
