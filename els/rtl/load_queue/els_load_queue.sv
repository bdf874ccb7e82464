// ============================================================================
// els_load_queue.sv : load entries, parking, violation search, commit limit
// ============================================================================

module els_load_queue
  import els_config_pkg::*;
  import els_pkg::*;
  import els_load_queue_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Allocation
  input  allocation_t [WIDTH-1:0] dispatch_allocation_a,
  input  logic        [WIDTH-1:0] order_load_queue_wait_a,
  output lq_t                     load_queue_head_q,
  output lq_restore_t             load_queue_restore_q,

  // Commit, kill and flush
  input commit_t      core_commit,
  input kill_t        core_kill,
  input irrevocable_t atomic_irrevocable_q,

  // First acceptance of a sequencer operation
  input nonspec_request_t atomic_nonspec_request_q,
  input logic             memory_nonspec_ready,

  // Entry read in L1
  input  lq_t          [LOAD_PIPES-1:0] load_pipe_load_queue_index_l1,
  output load_static_t [LOAD_PIPES-1:0] load_queue_load_pipe_static_l1,

  // Replay and sequencer slot of the last load pipe
  output load_slot_t     load_queue_load_pipe_slot_l1,
  output logic           load_queue_issue_allowed_q,
  input  atomic_result_t atomic_load_queue_result_q,
  output logic           load_queue_atomic_taken_l1,

  // Entry write in L3
  input lq_write_t [LOAD_PIPES-1:0] load_pipe_load_queue_write_l3,

  // Wake events and store queue state
  input wake_t       memory_wake,
  input sq_t         store_queue_head_q,
  input sq_mask_t    store_queue_data_valid_q,
  input sq_pointer_t store_queue_oldest_unknown_q,

  // Store-load violation search
  input  violation_search_t [STORE_PIPES-1:0] store_pipe_load_queue_search_s3,
  output lq_mask_t          [STORE_PIPES-1:0] load_queue_order_violation_s4,

  // Line loss
  input  line_loss_t     memory_line_loss,
  output loss_snapshot_t load_queue_order_loss_c1,

  // Entry fields for the replay pick
  output rob_t     [LOAD_QUEUE_ENTRIES-1:0] load_queue_rob_q,
  output pc_hash_t [LOAD_QUEUE_ENTRIES-1:0] load_queue_pc_hash_q,

  // Commit limit
  input  lq_mask_t      order_load_queue_hold_q,
  output commit_limit_t load_queue_commit_limit_q,

  // Atomic sequencer
  output lq_head_t load_queue_atomic_head_q
);

  // ==========================================================================
  // Head and commit
  // ==========================================================================
  lq_t      head_q;
  lq_t      head_d;
  lq_mask_t entry_commit;
  lq_t      commit_position[WIDTH];

  assign load_queue_head_q = head_q;

  always_comb begin
    entry_commit = '0;
    for (int rank = 0; rank < WIDTH; rank++) begin
      commit_position[rank] = lq_add(head_q, LOAD_COUNT_W'(rank));
      if (SLOT_COUNT_W'(rank) < core_commit.loads) begin
        entry_commit[commit_position[rank].index] = 1'b1;
      end
    end
  end

  assign head_d = lq_add(head_q, LOAD_COUNT_W'(core_commit.loads));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
    end else if (|core_commit.loads) begin
      head_q <= head_d;
    end
  end

  // ==========================================================================
  // Entry array
  // ==========================================================================
  lq_mask_t                            entry_allocate_a;
  lq_mask_t   [        LOAD_PIPES-1:0] entry_write_l3;
  lq_mask_t                            entry_squash;
  lq_mask_t                            entry_perform;
  lq_mask_t                            entry_fence_perform;
  lq_mask_t                            entry_sequencer_perform;
  lq_mask_t                            valid_q;
  lq_mask_t                            performed_q;
  lq_mask_t                            address_valid_q;
  lq_static_t [LOAD_QUEUE_ENTRIES-1:0] static_q;
  lq_access_t [LOAD_QUEUE_ENTRIES-1:0] access_q;
  park_e      [LOAD_QUEUE_ENTRIES-1:0] park_q;

  assign entry_perform = entry_fence_perform | entry_sequencer_perform;

  els_load_queue_entries u_entries (
    .clk_i                        (clk_i),
    .rst_ni                       (rst_ni),
    .dispatch_allocation_a        (dispatch_allocation_a),
    .order_load_queue_wait_a      (order_load_queue_wait_a),
    .load_pipe_load_queue_write_l3(load_pipe_load_queue_write_l3),
    .entry_commit                 (entry_commit),
    .entry_squash                 (entry_squash),
    .entry_perform                (entry_perform),
    .entry_allocate_a             (entry_allocate_a),
    .entry_write_l3               (entry_write_l3),
    .valid_q                      (valid_q),
    .performed_q                  (performed_q),
    .address_valid_q              (address_valid_q),
    .static_q                     (static_q),
    .access_q                     (access_q)
  );

  // ==========================================================================
  // Kill and flush
  // ==========================================================================
  // Every entry compares its ROB index with the kill. The sequencer's
  // irrevocable operation is left in place, and so is an entry that
  // commits in the cycle of a flush. The irrevocable flop rises only after
  // the first acceptance, so an acceptance in the kill cycle keeps the head
  // entry too. The operation is the oldest entry from its start until it
  // retires.
  logic     accepting;
  lq_mask_t entry_irrevocable;

  assign accepting = atomic_nonspec_request_q.valid && memory_nonspec_ready;

  always_comb begin
    for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
      entry_irrevocable[entry] =
        (atomic_irrevocable_q.valid &&
         (atomic_irrevocable_q.load.index == LOAD_INDEX_W'(entry))) ||
        (accepting && (head_q.index == LOAD_INDEX_W'(entry)));
      entry_squash[entry] = valid_q[entry] && !entry_commit[entry] &&
        !entry_irrevocable[entry] && rob_killed(static_q[entry].rob, core_kill);
    end
  end

  // Tail restore
  // The squashed entries are registered at the end of the kill cycle, and
  // the oldest of them is registered in the next as the new tail.
  lq_mask_t squashed_q;
  lq_mask_t squashed_oldest;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      squashed_q <= '0;
    end else begin
      squashed_q <= entry_squash;
    end
  end

  assign squashed_oldest = lq_oldest(squashed_q, head_q.index);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_queue_restore_q <= '0;
    end else begin
      load_queue_restore_q.valid <= |squashed_q;
      load_queue_restore_q.tail  <= lq_position(squashed_oldest, head_q);
    end
  end

  // ==========================================================================
  // Entry read in L1
  // ==========================================================================
  // An index past the last entry reads entry 0, so that simulation and the
  // netlist agree when the queue size is not a power of two.
  function automatic logic [LOAD_INDEX_W-1:0] read_entry(input logic [LOAD_INDEX_W-1:0] index);
    return (32'(index) < LOAD_QUEUE_ENTRIES) ? index : '0;
  endfunction

  always_comb begin
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      lq_static_t read;
      read = static_q[read_entry(load_pipe_load_queue_index_l1[pipe].index)];
      load_queue_load_pipe_static_l1[pipe].kind = read.kind;
      load_queue_load_pipe_static_l1[pipe].size = read.size;
      load_queue_load_pipe_static_l1[pipe].sign_extend = read.sign_extend;
      load_queue_load_pipe_static_l1[pipe].fp_word = read.fp_word;
      load_queue_load_pipe_static_l1[pipe].rob = read.rob;
      load_queue_load_pipe_static_l1[pipe].destination = read.destination;
      load_queue_load_pipe_static_l1[pipe].store_boundary = read.store_boundary;
      load_queue_load_pipe_static_l1[pipe].wait_bit = read.wait_bit;
    end
  end

  // Fields for the replay pick
  always_comb begin
    for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
      load_queue_rob_q[entry]     = static_q[entry].rob;
      load_queue_pc_hash_q[entry] = static_q[entry].pc_hash;
    end
  end

  // ==========================================================================
  // Park, wake and replay
  // ==========================================================================
  els_load_queue_park u_park (
    .clk_i                        (clk_i),
    .rst_ni                       (rst_ni),
    .load_queue_head_q            (head_q),
    .valid_q                      (valid_q),
    .performed_q                  (performed_q),
    .static_q                     (static_q),
    .access_q                     (access_q),
    .entry_allocate_a             (entry_allocate_a),
    .entry_squash                 (entry_squash),
    .load_pipe_load_queue_write_l3(load_pipe_load_queue_write_l3),
    .entry_write_l3               (entry_write_l3),
    .memory_wake                  (memory_wake),
    .store_queue_head_q           (store_queue_head_q),
    .store_queue_data_valid_q     (store_queue_data_valid_q),
    .store_queue_oldest_unknown_q (store_queue_oldest_unknown_q),
    .atomic_load_queue_result_q   (atomic_load_queue_result_q),
    .atomic_irrevocable_q         (atomic_irrevocable_q),
    .load_queue_atomic_taken_l1   (load_queue_atomic_taken_l1),
    .load_queue_load_pipe_slot_l1 (load_queue_load_pipe_slot_l1),
    .load_queue_issue_allowed_q   (load_queue_issue_allowed_q),
    .park_q                       (park_q),
    .entry_sequencer_perform      (entry_sequencer_perform)
  );

  // ==========================================================================
  // Violation and line-loss search
  // ==========================================================================
  els_load_queue_search u_search (
    .clk_i                          (clk_i),
    .rst_ni                         (rst_ni),
    .valid_q                        (valid_q),
    .performed_q                    (performed_q),
    .address_valid_q                (address_valid_q),
    .static_q                       (static_q),
    .access_q                       (access_q),
    .entry_commit                   (entry_commit),
    .entry_squash                   (entry_squash),
    .load_pipe_load_queue_write_l3  (load_pipe_load_queue_write_l3),
    .entry_write_l3                 (entry_write_l3),
    .store_pipe_load_queue_search_s3(store_pipe_load_queue_search_s3),
    .load_queue_order_violation_s4  (load_queue_order_violation_s4),
    .memory_line_loss               (memory_line_loss),
    .load_queue_order_loss_c1       (load_queue_order_loss_c1)
  );

  // ==========================================================================
  // Fences and commit limit
  // ==========================================================================
  els_load_queue_limit u_limit (
    .clk_i                        (clk_i),
    .rst_ni                       (rst_ni),
    .load_queue_head_q            (head_q),
    .valid_q                      (valid_q),
    .performed_q                  (performed_q),
    .static_q                     (static_q),
    .entry_squash                 (entry_squash),
    .store_queue_head_q           (store_queue_head_q),
    .dispatch_allocation_a        (dispatch_allocation_a),
    .load_queue_order_violation_s4(load_queue_order_violation_s4),
    .load_queue_order_loss_c1     (load_queue_order_loss_c1),
    .order_load_queue_hold_q      (order_load_queue_hold_q),
    .entry_fence_perform          (entry_fence_perform),
    .load_queue_commit_limit_q    (load_queue_commit_limit_q)
  );

  // ==========================================================================
  // Head view for the sequencer
  // ==========================================================================
  // The view follows the head after this cycle's commits. An entry that a
  // kill squashes in this cycle shows as empty.
  lq_static_t view_static;
  lq_access_t view_access;
  logic       view_valid;
  logic       view_parked;
  logic       view_performed;
  logic       view_waits;

  assign view_static = static_q[read_entry(head_d.index)];
  assign view_access = access_q[read_entry(head_d.index)];
  assign view_valid = valid_q[read_entry(head_d.index)] & ~entry_squash[read_entry(head_d.index)];
  assign view_parked = park_q[read_entry(head_d.index)] == PARK_SEQUENCER;
  assign view_performed = performed_q[read_entry(head_d.index)];
  assign view_waits     = (view_static.kind == KIND_AMO) || (view_static.kind == KIND_SC) ||
                          view_parked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_queue_atomic_head_q <= '0;
    end else begin
      load_queue_atomic_head_q.valid           <= view_valid;
      load_queue_atomic_head_q.index           <= head_d;
      load_queue_atomic_head_q.kind            <= view_static.kind;
      load_queue_atomic_head_q.size            <= view_static.size;
      load_queue_atomic_head_q.sign_extend     <= view_static.sign_extend;
      load_queue_atomic_head_q.rob             <= view_static.rob;
      load_queue_atomic_head_q.amo_function    <= view_static.amo_function;
      load_queue_atomic_head_q.aq              <= view_static.aq;
      load_queue_atomic_head_q.rl              <= view_static.rl;
      load_queue_atomic_head_q.sequencer_wait  <= view_waits;
      load_queue_atomic_head_q.performed       <= view_performed;
      load_queue_atomic_head_q.physical        <= view_access.physical;
      load_queue_atomic_head_q.virtual_address <= view_access.virtual_address;
      load_queue_atomic_head_q.store_boundary  <= view_static.store_boundary;
    end
  end

endmodule : els_load_queue
