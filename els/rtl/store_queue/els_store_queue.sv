// ============================================================================
// els_store_queue.sv : store entries, forward search and in-order drain
// ============================================================================

module els_store_queue
  import els_config_pkg::*;
  import els_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Allocation
  input  allocation_t [WIDTH-1:0] dispatch_allocation_a,
  output sq_t                     store_queue_head_q,
  output sq_restore_t             store_queue_restore_q,

  // Commit, kill and flush
  input commit_t      core_commit,
  input kill_t        core_kill,
  input irrevocable_t atomic_irrevocable_q,

  // First acceptance of a sequencer operation
  input nonspec_request_t atomic_nonspec_request_q,
  input logic             memory_nonspec_ready,

  // Entry read in S1
  input  sq_t           [STORE_PIPES-1:0] store_pipe_store_queue_index_s1,
  output store_static_t [STORE_PIPES-1:0] store_queue_store_pipe_static_s1,

  // Store replay slot of the last store pipe
  output store_slot_t store_queue_store_pipe_slot_s1,
  output logic        store_queue_issue_allowed_q,
  input  wake_t       memory_wake,

  // Address write in S3
  input sq_write_t [STORE_PIPES-1:0] store_pipe_store_queue_write_s3,

  // Store data
  input  store_data_issue_t [STORE_DATA_PORTS-1:0] core_store_data,
  output data_completion_t  [STORE_DATA_PORTS-1:0] store_queue_data_completion_q,

  // Forward search in L2, entry read in L3
  input  sq_search_t        [LOAD_PIPES-1:0] load_pipe_store_queue_search_l2,
  output sq_search_result_t [LOAD_PIPES-1:0] store_queue_load_pipe_search_l2,
  input  sq_t               [LOAD_PIPES-1:0] load_pipe_store_queue_pick_l3,
  output sq_entry_read_t    [LOAD_PIPES-1:0] store_queue_load_pipe_entry_l3,

  // State for parked loads and fences
  output sq_mask_t    store_queue_data_valid_q,
  output sq_pointer_t store_queue_oldest_unknown_q,

  // Drain
  output drain_t store_queue_drain_q,
  input  logic   memory_drain_ready,

  // Atomic sequencer
  output sq_head_t store_queue_atomic_head_q,
  input  logic     atomic_store_queue_release_q,

  // Statistics
  output logic store_queue_csr_drain_q
);

  localparam int unsigned ENTRIES = STORE_QUEUE_ENTRIES;

  typedef logic [STORE_INDEX_W-1:0] entry_index_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // An index past the last entry reads entry 0, so that simulation and the
  // netlist agree when the queue size is not a power of two
  function automatic entry_index_t read_entry(input entry_index_t index);
    return (32'(index) < ENTRIES) ? index : '0;
  endfunction

  // Lowest set bit, with the prefix OR in log steps
  function automatic sq_mask_t lowest_one(input sq_mask_t bits);
    sq_mask_t spread;
    spread = bits;
    for (int shift = 1; shift < ENTRIES; shift = shift * 2) begin
      spread = spread | (spread << shift);
    end
    return bits & ~(spread << 1);
  endfunction

  // Oldest set entry, reading from the head index round the end
  function automatic sq_mask_t oldest_one(input sq_mask_t bits, input sq_mask_t upper);
    return (|(bits & upper)) ? lowest_one(bits & upper) : lowest_one(bits);
  endfunction

  function automatic entry_index_t encode(input sq_mask_t onehot);
    entry_index_t index;
    index = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (onehot[entry]) begin
        index = index | STORE_INDEX_W'(entry);
      end
    end
    return index;
  endfunction

  // Store data arrives in the low bytes and moves to its byte lanes on read
  function automatic data_t byte_lanes(input data_t data, input logic [2:0] offset);
    return data << {offset, 3'b000};
  endfunction

  // ==========================================================================
  // Storage
  // ==========================================================================
  // Control bits are reset. The payload is written with enables and read
  // only under its valid bit.
  typedef struct packed {
    kind_e kind;
    size_e size;
    rob_t  rob;
    lq_t   load_boundary;
  } entry_static_t;

  typedef struct packed {
    paddr_t     physical;
    vaddr_t     virtual_address;
    byte_mask_t mask;
    logic       io;
    exception_e exception;
  } entry_address_t;

  entry_static_t  static_q        [ENTRIES];
  entry_address_t address_q       [ENTRIES];
  data_t          data_q          [ENTRIES];

  sq_mask_t       valid_q;
  sq_mask_t       atomic_q;
  sq_mask_t       committed_q;
  sq_mask_t       address_valid_q;
  sq_mask_t       data_valid_q;
  sq_mask_t       parked_q;
  sq_mask_t       woken_q;

  sq_t            head_q;
  sq_t            commit_q;

  assign store_queue_head_q       = head_q;
  assign store_queue_data_valid_q = data_valid_q;

  // Entries at or above the head index belong to the head's lap
  sq_mask_t entry_upper;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      entry_upper[entry] = STORE_INDEX_W'(entry) >= head_q.index;
    end
  end

  function automatic sq_t entry_position(input sq_mask_t onehot, input sq_mask_t upper,
                                         input logic head_wrap);
    sq_t position;
    position.index = encode(onehot);
    position.wrap  = (|(onehot & upper)) ? head_wrap : ~head_wrap;
    return position;
  endfunction

  // ==========================================================================
  // Allocation
  // ==========================================================================
  sq_mask_t      entry_allocate_a;
  entry_static_t entry_static_a   [ENTRIES];

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      entry_allocate_a[entry] = 1'b0;
      entry_static_a[entry]   = '0;
      for (int slot = 0; slot < WIDTH; slot++) begin
        if (dispatch_allocation_a[slot].store_valid &&
            dispatch_allocation_a[slot].store_index.index == STORE_INDEX_W'(entry)) begin
          entry_allocate_a[entry]             = 1'b1;
          entry_static_a[entry].kind          = dispatch_allocation_a[slot].slot.kind;
          entry_static_a[entry].size          = dispatch_allocation_a[slot].slot.size;
          entry_static_a[entry].rob           = dispatch_allocation_a[slot].slot.rob;
          entry_static_a[entry].load_boundary = dispatch_allocation_a[slot].load_index;
        end
      end
    end
  end

  // ==========================================================================
  // Commit marking
  // ==========================================================================
  // The commit pointer names the oldest store not yet marked. AMO and SC
  // entries are not counted by the commit port, so one at the pointer is
  // stepped over and marked once a younger store or the ROB head passes it.
  // Only one can sit there, because the next AMO or SC cannot start before
  // that entry has been released.
  sq_t      [WIDTH+1:0] commit_step;
  logic                 commit_skip;
  logic                 atomic_retired;
  logic                 commit_any;
  sq_mask_t             entry_commit;

  always_comb begin
    for (int step = 0; step <= WIDTH + 1; step++) begin
      commit_step[step] = sq_add(commit_q, STORE_COUNT_W'(step));
    end
  end

  assign commit_skip = valid_q[read_entry(commit_q.index)] & atomic_q[read_entry(commit_q.index)];
  assign atomic_retired = commit_skip & rob_older(
    static_q[read_entry(commit_q.index)].rob, core_commit.head
  );
  assign commit_any = |core_commit.stores;

  always_comb begin
    entry_commit = '0;
    for (int rank = 0; rank < WIDTH; rank++) begin
      if (SLOT_COUNT_W'(rank) < core_commit.stores) begin
        if (commit_skip) begin
          entry_commit[read_entry(commit_step[rank+1].index)] = 1'b1;
        end else begin
          entry_commit[read_entry(commit_step[rank].index)] = 1'b1;
        end
      end
    end
    if (commit_skip && (commit_any || atomic_retired)) begin
      entry_commit[read_entry(commit_q.index)] = 1'b1;
    end
  end

  // ==========================================================================
  // Kill and flush
  // ==========================================================================
  // Committed stores, stores marked in this cycle and the sequencer's
  // irrevocable entry stay. The irrevocable flop rises only after the first
  // acceptance, so a locked read or conditional write accepted in the kill
  // cycle keeps the head entry too, which is then the AMO or SC itself.
  sq_mask_t entry_squash;
  sq_mask_t entry_irrevocable;
  logic     accepting_store_entry;

  assign accepting_store_entry = atomic_nonspec_request_q.valid && memory_nonspec_ready &&
    ((atomic_nonspec_request_q.kind == NONSPEC_LOCKED_READ) ||
     (atomic_nonspec_request_q.kind == NONSPEC_CONDITIONAL_WRITE));

  always_comb begin
    entry_irrevocable = '0;
    if (atomic_irrevocable_q.valid && atomic_irrevocable_q.store_valid) begin
      entry_irrevocable[read_entry(atomic_irrevocable_q.store.index)] = 1'b1;
    end
    if (accepting_store_entry) begin
      entry_irrevocable[read_entry(head_q.index)] = 1'b1;
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      entry_squash[entry] = valid_q[entry] & ~committed_q[entry] & ~entry_commit[entry] &
                            ~entry_irrevocable[entry] & rob_killed(static_q[entry].rob, core_kill);
    end
  end

  // Oldest squashed entry, found in the next cycle and handed to dispatch
  sq_mask_t    squash_q;
  sq_mask_t    restore_onehot;
  sq_restore_t restore_d;
  sq_restore_t restore_q;

  assign restore_onehot        = oldest_one(squash_q, entry_upper);
  assign restore_d.valid       = |squash_q;
  assign restore_d.tail        = entry_position(restore_onehot, entry_upper, head_q.wrap);

  assign store_queue_restore_q = restore_q;

  // ==========================================================================
  // Drain and release
  // ==========================================================================
  drain_t   drain_q;
  logic     drain_accept;
  logic     release_head;
  logic     head_advance;
  sq_t      head_d;
  sq_mask_t entry_free;
  logic     drain_load;
  drain_t   drain_d;

  assign store_queue_drain_q = drain_q;

  // The sequencer releases only an AMO or SC entry at the head. A failed
  // SC that sent no request is not yet irrevocable, so a kill in its release
  // cycle squashes the entry and the release is dropped, which keeps the
  // restored tail behind the head.
  assign drain_accept = drain_q.valid & memory_drain_ready;
  assign release_head = atomic_store_queue_release_q & valid_q[read_entry(
    head_q.index
  )] & atomic_q[read_entry(
    head_q.index
  )] & ~entry_squash[read_entry(
    head_q.index
  )];
  assign head_advance = drain_accept | release_head;
  assign head_d = head_advance ? sq_increment(head_q) : head_q;

  always_comb begin
    entry_free = '0;
    if (head_advance) begin
      entry_free[read_entry(head_q.index)] = 1'b1;
    end
  end

  // The next store is loaded as soon as the port is free, so one store
  // leaves per cycle
  assign drain_load = ~drain_q.valid | memory_drain_ready;

  always_comb begin
    drain_d.valid = valid_q[read_entry(head_d.index)] &
      committed_q[read_entry(head_d.index)] & ~atomic_q[read_entry(head_d.index)];
    drain_d.address = address_q[read_entry(head_d.index)].physical;
    drain_d.data = byte_lanes(data_q[read_entry(head_d.index)],
                              address_q[read_entry(head_d.index)].physical[2:0]);
    drain_d.mask = address_q[read_entry(head_d.index)].mask;
    drain_d.io = address_q[read_entry(head_d.index)].io;
  end

  // ==========================================================================
  // Commit pointer
  // ==========================================================================
  sq_t  commit_d;
  logic commit_enable;

  always_comb begin
    commit_d = commit_q;
    if (commit_any) begin
      for (int step = 1; step <= WIDTH; step++) begin
        if (core_commit.stores == SLOT_COUNT_W'(step)) begin
          commit_d = commit_skip ? commit_step[step+1] : commit_step[step];
        end
      end
    end else if (atomic_retired || (release_head && (commit_q == head_q))) begin
      commit_d = commit_step[1];
    end
  end

  assign commit_enable = commit_any | atomic_retired | release_head;

  // ==========================================================================
  // Address writes from S3
  // ==========================================================================
  // The search of this cycle sees the addresses that S3 writes at its end
  sq_mask_t                          entry_known_l2;
  sq_mask_t                          entry_searchable_l2;
  sq_mask_t                          entry_unknown_l2;
  search_address_t [    ENTRIES-1:0] entry_word_l2;
  byte_mask_t      [    ENTRIES-1:0] entry_mask_l2;
  logic            [STORE_PIPES-1:0] write_pipe_s3       [ENTRIES];

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      entry_known_l2[entry] = address_valid_q[entry];
      entry_searchable_l2[entry] = address_valid_q[entry] &
                                   (address_q[entry].exception == EXCEPTION_NONE);
      entry_word_l2[entry] = address_q[entry].physical[SEARCH_MSB:3];
      entry_mask_l2[entry] = address_q[entry].mask;
      for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
        write_pipe_s3[entry][pipe] = store_pipe_store_queue_write_s3[pipe].valid &
          (store_pipe_store_queue_write_s3[pipe].index.index == STORE_INDEX_W'(entry));
        if (write_pipe_s3[entry][pipe] && store_pipe_store_queue_write_s3[pipe].address_valid) begin
          entry_known_l2[entry] = 1'b1;
          entry_searchable_l2[entry] =
            store_pipe_store_queue_write_s3[pipe].exception == EXCEPTION_NONE;
          entry_word_l2[entry] = store_pipe_store_queue_write_s3[pipe].physical[SEARCH_MSB:3];
          entry_mask_l2[entry] = store_pipe_store_queue_write_s3[pipe].mask;
        end
      end
      entry_searchable_l2[entry] = entry_searchable_l2[entry] & valid_q[entry];
      entry_unknown_l2[entry]    = valid_q[entry] & ~entry_known_l2[entry];
    end
  end

  // ==========================================================================
  // Store data
  // ==========================================================================
  sq_mask_t                                entry_data_write;
  data_t                                   entry_data_d      [ENTRIES];
  data_completion_t [STORE_DATA_PORTS-1:0] data_completion_d;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      entry_data_write[entry] = 1'b0;
      entry_data_d[entry]     = core_store_data[0].data;
      for (int port = 0; port < STORE_DATA_PORTS; port++) begin
        if (core_store_data[port].valid &&
            core_store_data[port].index.index == STORE_INDEX_W'(entry)) begin
          entry_data_write[entry] = 1'b1;
          entry_data_d[entry]     = core_store_data[port].data;
        end
      end
    end
  end

  // The data half completes in the next cycle unless this cycle's kill
  // squashed the store
  always_comb begin
    for (int port = 0; port < STORE_DATA_PORTS; port++) begin
      data_completion_d[port].valid = core_store_data[port].valid &
        valid_q[read_entry(core_store_data[port].index.index)] & ~entry_squash[
        read_entry(core_store_data[port].index.index)];
      data_completion_d[port].rob = static_q[read_entry(core_store_data[port].index.index)].rob;
    end
  end

  // ==========================================================================
  // Store replay
  // ==========================================================================
  // The pick of cycle t lowers issue allowed for t+1 and enters the last
  // pipe's S1 in t+2, so the core never issues into the slot
  sq_mask_t    replay_ready;
  sq_mask_t    replay_onehot;
  logic        replay_pick;
  sq_t         replay_position;

  logic        replay_pending_q;
  sq_t         replay_index_q;
  vaddr_t      replay_address_q;
  rob_t        replay_rob_q;
  store_slot_t replay_slot_q;
  logic        issue_allowed_q;

  assign replay_ready                   = valid_q & parked_q & woken_q & ~entry_squash;
  assign replay_onehot                  = oldest_one(replay_ready, entry_upper);
  assign replay_pick                    = |replay_ready;
  assign replay_position                = entry_position(replay_onehot, entry_upper, head_q.wrap);

  assign store_queue_store_pipe_slot_s1 = replay_slot_q;
  assign store_queue_issue_allowed_q    = issue_allowed_q;

  // ==========================================================================
  // Entry control
  // ==========================================================================
  sq_mask_t valid_d;
  sq_mask_t committed_d;
  sq_mask_t address_valid_d;
  sq_mask_t data_valid_d;
  sq_mask_t parked_d;
  sq_mask_t woken_d;
  sq_mask_t atomic_d;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      valid_d[entry] = valid_q[entry] & ~entry_squash[entry] & ~entry_free[entry];
      committed_d[entry] = committed_q[entry] | entry_commit[entry];
      address_valid_d[entry] = address_valid_q[entry];
      data_valid_d[entry] = data_valid_q[entry] | entry_data_write[entry];
      parked_d[entry] = parked_q[entry] & ~replay_onehot[entry];
      woken_d[entry]         = (woken_q[entry] | (parked_q[entry] & memory_wake.refill)) &
                               ~replay_onehot[entry];
      atomic_d[entry] = atomic_q[entry];
      for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
        if (write_pipe_s3[entry][pipe]) begin
          address_valid_d[entry] = store_pipe_store_queue_write_s3[pipe].address_valid;
          parked_d[entry]        = store_pipe_store_queue_write_s3[pipe].parked;
          woken_d[entry]         = store_pipe_store_queue_write_s3[pipe].woken;
        end
      end
      if (entry_allocate_a[entry]) begin
        valid_d[entry] = 1'b1;
        committed_d[entry] = 1'b0;
        address_valid_d[entry] = 1'b0;
        data_valid_d[entry] = 1'b0;
        parked_d[entry] = 1'b0;
        woken_d[entry] = 1'b0;
        atomic_d[entry]        = (entry_static_a[entry].kind == KIND_AMO) |
                                 (entry_static_a[entry].kind == KIND_SC);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q         <= '0;
      atomic_q        <= '0;
      committed_q     <= '0;
      address_valid_q <= '0;
      data_valid_q    <= '0;
      parked_q        <= '0;
      woken_q         <= '0;
      head_q          <= '0;
      commit_q        <= '0;
      squash_q        <= '0;
      restore_q       <= '0;
    end else begin
      valid_q         <= valid_d;
      atomic_q        <= atomic_d;
      committed_q     <= committed_d;
      address_valid_q <= address_valid_d;
      data_valid_q    <= data_valid_d;
      parked_q        <= parked_d;
      woken_q         <= woken_d;
      squash_q        <= entry_squash;
      restore_q       <= restore_d;
      if (head_advance) begin
        head_q <= head_d;
      end
      if (commit_enable) begin
        commit_q <= commit_d;
      end
    end
  end

  // ==========================================================================
  // Entry payload
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (entry_allocate_a[entry]) begin
        static_q[entry] <= entry_static_a[entry];
      end
      for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
        if (write_pipe_s3[entry][pipe]) begin
          address_q[entry].physical <= store_pipe_store_queue_write_s3[pipe].physical;
          address_q[entry].virtual_address <= store_pipe_store_queue_write_s3[pipe].virtual_address;
          address_q[entry].mask <= store_pipe_store_queue_write_s3[pipe].mask;
          address_q[entry].io <= store_pipe_store_queue_write_s3[pipe].io;
          address_q[entry].exception <= store_pipe_store_queue_write_s3[pipe].exception;
        end
      end
      if (entry_data_write[entry]) begin
        data_q[entry] <= entry_data_d[entry];
      end
    end
  end

  // ==========================================================================
  // Drain port
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q                 <= '0;
      store_queue_csr_drain_q <= 1'b0;
    end else begin
      if (drain_load) begin
        drain_q.valid <= drain_d.valid;
      end
      if (drain_load && drain_d.valid) begin
        drain_q.address <= drain_d.address;
        drain_q.data    <= drain_d.data;
        drain_q.mask    <= drain_d.mask;
        drain_q.io      <= drain_d.io;
      end
      store_queue_csr_drain_q <= drain_accept;
    end
  end

  // ==========================================================================
  // Data completion
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_queue_data_completion_q <= '0;
    end else begin
      for (int port = 0; port < STORE_DATA_PORTS; port++) begin
        store_queue_data_completion_q[port].valid <= data_completion_d[port].valid;
        if (data_completion_d[port].valid) begin
          store_queue_data_completion_q[port].rob <= data_completion_d[port].rob;
        end
      end
    end
  end

  // ==========================================================================
  // Store replay flops
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_pending_q <= 1'b0;
      replay_index_q   <= '0;
      replay_address_q <= '0;
      replay_rob_q     <= '0;
      replay_slot_q    <= '0;
      issue_allowed_q  <= 1'b1;
    end else begin
      replay_pending_q    <= replay_pick;
      issue_allowed_q     <= ~replay_pick;
      replay_slot_q.valid <= replay_pending_q & ~rob_killed(replay_rob_q, core_kill);
      if (replay_pick) begin
        replay_index_q   <= replay_position;
        replay_address_q <= address_q[read_entry(encode(replay_onehot))].virtual_address;
        replay_rob_q     <= static_q[read_entry(encode(replay_onehot))].rob;
      end
      if (replay_pending_q) begin
        replay_slot_q.index   <= replay_index_q;
        replay_slot_q.address <= replay_address_q;
      end
    end
  end

  // ==========================================================================
  // Entry reads
  // ==========================================================================
  // Static fields for S1
  always_comb begin
    for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
      store_queue_store_pipe_static_s1[pipe].kind =
        static_q[read_entry(store_pipe_store_queue_index_s1[pipe].index)].kind;
      store_queue_store_pipe_static_s1[pipe].size =
        static_q[read_entry(store_pipe_store_queue_index_s1[pipe].index)].size;
      store_queue_store_pipe_static_s1[pipe].rob =
        static_q[read_entry(store_pipe_store_queue_index_s1[pipe].index)].rob;
      store_queue_store_pipe_static_s1[pipe].load_boundary =
        static_q[read_entry(store_pipe_store_queue_index_s1[pipe].index)].load_boundary;
    end
  end

  // Picked store for the full-address confirm in L3
  always_comb begin
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      store_queue_load_pipe_entry_l3[pipe].word =
        address_q[read_entry(load_pipe_store_queue_pick_l3[pipe].index)].physical[PADDR_W-1:3];
      store_queue_load_pipe_entry_l3[pipe].data = byte_lanes(
        data_q[read_entry(
          load_pipe_store_queue_pick_l3[pipe].index
        )],
        address_q[read_entry(
          load_pipe_store_queue_pick_l3[pipe].index)].physical[2:0]
      );
      store_queue_load_pipe_entry_l3[pipe].mask =
        address_q[read_entry(load_pipe_store_queue_pick_l3[pipe].index)].mask;
      store_queue_load_pipe_entry_l3[pipe].data_valid =
        data_valid_q[read_entry(load_pipe_store_queue_pick_l3[pipe].index)];
    end
  end

  // ==========================================================================
  // Forward search
  // ==========================================================================
  for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_search
    els_store_search u_search (
      .search_l2          (load_pipe_store_queue_search_l2[pipe]),
      .head_q             (head_q),
      .entry_upper        (entry_upper),
      .entry_searchable_l2(entry_searchable_l2),
      .entry_unknown_l2   (entry_unknown_l2),
      .entry_word_l2      (entry_word_l2),
      .entry_mask_l2      (entry_mask_l2),
      .entry_atomic_q     (atomic_q),
      .entry_data_valid_q (data_valid_q),
      .result_l2          (store_queue_load_pipe_search_l2[pipe])
    );
  end

  // ==========================================================================
  // Oldest unknown store address
  // ==========================================================================
  sq_mask_t    unknown_onehot;
  sq_pointer_t oldest_unknown_q;

  assign unknown_onehot               = oldest_one(entry_unknown_l2, entry_upper);
  assign store_queue_oldest_unknown_q = oldest_unknown_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_unknown_q <= '0;
    end else begin
      oldest_unknown_q.valid <= |entry_unknown_l2;
      oldest_unknown_q.store <= entry_position(unknown_onehot, entry_upper, head_q.wrap);
    end
  end

  // ==========================================================================
  // Head view for the sequencer
  // ==========================================================================
  // Taken from the head after this cycle's drain or release, so the view
  // never shows an entry that has just left
  sq_head_t atomic_head_d;
  sq_head_t atomic_head_q;

  assign store_queue_atomic_head_q = atomic_head_q;

  always_comb begin
    atomic_head_d.valid =
      valid_q[read_entry(head_d.index)] & ~entry_squash[read_entry(head_d.index)];
    atomic_head_d.index = head_d;
    atomic_head_d.kind = static_q[read_entry(head_d.index)].kind;
    atomic_head_d.address_valid = address_valid_q[read_entry(head_d.index)];
    atomic_head_d.data_valid = data_valid_q[read_entry(head_d.index)];
    atomic_head_d.physical = address_q[read_entry(head_d.index)].physical;
    atomic_head_d.virtual_address = address_q[read_entry(head_d.index)].virtual_address;
    atomic_head_d.data = byte_lanes(data_q[read_entry(head_d.index)],
                                    address_q[read_entry(head_d.index)].physical[2:0]);
    atomic_head_d.mask = address_q[read_entry(head_d.index)].mask;
    atomic_head_d.io = address_q[read_entry(head_d.index)].io;
    atomic_head_d.exception = address_q[read_entry(head_d.index)].exception;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      atomic_head_q <= '0;
    end else begin
      atomic_head_q.valid <= atomic_head_d.valid;
      atomic_head_q.index <= atomic_head_d.index;
      if (atomic_head_d.valid) begin
        atomic_head_q.kind            <= atomic_head_d.kind;
        atomic_head_q.address_valid   <= atomic_head_d.address_valid;
        atomic_head_q.data_valid      <= atomic_head_d.data_valid;
        atomic_head_q.physical        <= atomic_head_d.physical;
        atomic_head_q.virtual_address <= atomic_head_d.virtual_address;
        atomic_head_q.data            <= atomic_head_d.data;
        atomic_head_q.mask            <= atomic_head_d.mask;
        atomic_head_q.io              <= atomic_head_d.io;
        atomic_head_q.exception       <= atomic_head_d.exception;
      end
    end
  end

endmodule : els_store_queue
