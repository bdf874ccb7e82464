// ============================================================================
// els_formal_tb.sv : proof harness, environment and queue shadow
// ============================================================================

module els_formal_tb
  import els_config_pkg::*;
  import els_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Dispatch choices
  input logic [SLOT_COUNT_W-1:0]            choice_group_size_i,
  input logic [       WIDTH-1:0][      1:0] choice_kind_i,
  input logic [       WIDTH-1:0][      1:0] choice_size_i,
  input logic [       WIDTH-1:0]            choice_sign_extend_i,
  input logic [       WIDTH-1:0]            choice_fp_word_i,
  input logic [       WIDTH-1:0][      2:0] choice_pc_hash_i,
  input logic [       WIDTH-1:0][      3:0] choice_predecessor_i,
  input logic [       WIDTH-1:0][      3:0] choice_successor_i,
  input preg_t [      WIDTH-1:0]            choice_destination_i,

  // Issue choices
  input logic [     LOAD_PIPES-1:0]                    choice_load_issue_i,
  input logic [     LOAD_PIPES-1:0][LOAD_INDEX_W-1:0]  choice_load_entry_i,
  input logic [     LOAD_PIPES-1:0][     PADDR_W-1:0]  choice_load_address_i,
  input logic [    STORE_PIPES-1:0]                    choice_store_issue_i,
  input logic [    STORE_PIPES-1:0][STORE_INDEX_W-1:0] choice_store_entry_i,
  input logic [    STORE_PIPES-1:0][     PADDR_W-1:0]  choice_store_address_i,
  input logic [STORE_DATA_PORTS-1:0]                   choice_data_i,
  input logic [STORE_DATA_PORTS-1:0][STORE_INDEX_W-1:0] choice_data_entry_i,
  input data_t [STORE_DATA_PORTS-1:0]                  choice_data_value_i,

  // Commit, kill and replay choices
  input logic [SLOT_COUNT_W-1:0] choice_commit_count_i,
  input logic                    choice_kill_i,
  input logic [ ROB_INDEX_W-1:0] choice_kill_offset_i,
  input logic                    choice_kill_inclusive_i,
  input logic                    choice_flush_i,
  input logic                    choice_replay_answer_i,

  // Memory-side choices
  input logic [ LOAD_PIPES-1:0][2:0] choice_load_result_i,
  input handle_t [LOAD_PIPES-1:0]    choice_load_handle_i,
  input data_t [  LOAD_PIPES-1:0]    choice_load_data_i,
  input logic [STORE_PIPES-1:0][1:0] choice_translation_result_i,
  input logic [MISS_HANDLES-1:0]     choice_fill_i,
  input logic                        choice_refill_i,
  input logic                        choice_loss_i,
  input line_t                       choice_loss_line_i,
  input logic                        choice_drain_ready_i,
  input logic                        choice_nonspec_ready_i,

  // Choices of the wider environment
  input logic [      WIDTH-1:0][1:0]                    choice_atomic_i,
  input amo_function_e [WIDTH-1:0]                      choice_amo_function_i,
  input logic [      WIDTH-1:0][1:0]                    choice_order_bits_i,
  input logic [ LOAD_PIPES-1:0][VADDR_W-PADDR_W-1:0]    choice_load_upper_i,
  input logic [ LOAD_PIPES-1:0][IMMEDIATE_W-1:0]        choice_load_immediate_i,
  input logic [STORE_PIPES-1:0][VADDR_W-PADDR_W-1:0]    choice_store_upper_i,
  input logic [STORE_PIPES-1:0][IMMEDIATE_W-1:0]        choice_store_immediate_i,
  input logic [ LOAD_PIPES-1:0]                         choice_load_io_i,
  input logic [STORE_PIPES-1:0]                         choice_translation_io_i,
  input logic                                           choice_nonspec_response_i,
  input data_t                                          choice_nonspec_data_i,
  input logic                                           choice_nonspec_success_i,
  input csr_request_t                                   choice_csr_i
);

  localparam int unsigned ROB_COUNT_W = ROB_INDEX_W + 1;
  localparam int unsigned SQ_ENTRIES = STORE_QUEUE_ENTRIES;
  localparam int unsigned LQ_ENTRIES = LOAD_QUEUE_ENTRIES;

  // Kind 3 (AMO or SC) is dispatched only in the wider environment. Without
  // it the shadow treats the kind as before, so that the store-side
  // invariants need not rule it out.
`ifdef ELS_ATOMICS
  localparam logic ATOMICS = 1'b1;
`else
  localparam logic ATOMICS = 1'b0;
`endif

  // ==========================================================================
  // Reset release
  // ==========================================================================
  // The block ignores its inputs for two edges after rst_ni rises, so the
  // environment and the checks start in the cycle after those.
  logic [1:0] release_q;
  logic       active;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= '0;
    end else begin
      release_q <= {release_q[0], 1'b1};
    end
  end

  assign active = release_q[1];

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end
`endif

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic rob_t rob_step(input rob_t position, input logic [ROB_COUNT_W-1:0] step);
    logic [ROB_INDEX_W:0] sum;
    rob_t                 result;
    sum = {1'b0, position.index} + (ROB_INDEX_W + 1)'(step);
    result.index = ROB_INDEX_W'(sum);
    result.wrap  = position.wrap ^ sum[ROB_INDEX_W];
    return result;
  endfunction

  function automatic logic [ROB_COUNT_W-1:0] rob_span(input rob_t first, input rob_t last);
    return (first.wrap == last.wrap) ? ROB_COUNT_W'(last.index - first.index)
                                     : ROB_COUNT_W'(ROB_ENTRIES) + ROB_COUNT_W'(last.index)
                                       - ROB_COUNT_W'(first.index);
  endfunction

  function automatic data_t load_result(input data_t raw, input logic [2:0] offset,
                                        input size_e size, input logic sign_extend,
                                        input logic fp_word);
    data_t aligned;
    data_t result;
    aligned = raw >> {offset, 3'b000};
    case (size)
      SIZE_BYTE: result = sign_extend ? DATA_W'($signed(aligned[7:0])) : DATA_W'(aligned[7:0]);
      SIZE_HALF: result = sign_extend ? DATA_W'($signed(aligned[15:0])) : DATA_W'(aligned[15:0]);
      SIZE_WORD: result = sign_extend ? DATA_W'($signed(aligned[31:0])) : DATA_W'(aligned[31:0]);
      default:   result = aligned;
    endcase
    if (fp_word) begin
      result[DATA_W-1:32] = '1;
    end
    return result;
  endfunction

  function automatic paddr_t effective_address(input vaddr_t base,
                                               input logic [IMMEDIATE_W-1:0] immediate);
    return PADDR_W'(base + VADDR_W'($signed(immediate)));
  endfunction

  function automatic logic bytes_equal(input data_t a, input data_t b, input byte_mask_t mask);
    logic equal;
    equal = 1'b1;
    for (int lane = 0; lane < BYTES; lane++) begin
      if (mask[lane] && a[8*lane+:8] != b[8*lane+:8]) begin
        equal = 1'b0;
      end
    end
    return equal;
  endfunction

  // ==========================================================================
  // Design under test
  // ==========================================================================
  dispatch_group_t                                         dispatch;
  dispatch_status_t                                        status;
  load_issue_t           [      LOAD_PIPES-1:0]            load_issue;
  logic                  [      LOAD_PIPES-1:0]            load_allowed;
  store_issue_t          [     STORE_PIPES-1:0]            store_issue;
  logic                  [     STORE_PIPES-1:0]            store_allowed;
  store_data_issue_t     [STORE_DATA_PORTS-1:0]            store_data;
  writeback_t            [      LOAD_PIPES-1:0]            writeback;
  address_completion_t   [     STORE_PIPES-1:0]            address_completion;
  data_completion_t      [STORE_DATA_PORTS-1:0]            data_completion;
  commit_t                                                 commit;
  commit_limit_t                                           commit_limit;
  logic                                                    head_performing;
  kill_t                                                   kill;
  replay_t                                                 replay;
  load_request_t         [      LOAD_PIPES-1:0]            load_request;
  load_response_t        [      LOAD_PIPES-1:0]            load_response;
  translation_request_t  [     STORE_PIPES-1:0]            translation_request;
  translation_response_t [     STORE_PIPES-1:0]            translation_response;
  wake_t                                                   wake;
  line_loss_t                                              line_loss;
  drain_t                                                  drain;
  logic                                                    drain_ready;
  nonspec_request_t                                        nonspec_request;
  logic                                                    nonspec_ready;
  nonspec_response_t                                       nonspec_response;
  reservation_hold_t                                       reservation_hold;
  logic                                                    csr_ready;
  csr_response_t                                           csr_response;
  csr_request_t                                            csr_request;

  // Register port, idle unless ELS_REGISTERS is defined
  always_comb begin
    csr_request = '0;
`ifdef ELS_REGISTERS
    if (active) begin
      csr_request = choice_csr_i;
    end
`endif
  end

  els_top u_dut (
    .clk_i                            (clk_i),
    .rst_ni                           (rst_ni),
    .core_els_dispatch_i              (dispatch),
    .els_core_dispatch_status_o       (status),
    .core_els_load_issue_i            (load_issue),
    .els_core_load_issue_allowed_o    (load_allowed),
    .core_els_store_issue_i           (store_issue),
    .els_core_store_issue_allowed_o   (store_allowed),
    .core_els_store_data_i            (store_data),
    .els_core_writeback_o             (writeback),
    .els_core_address_completion_o    (address_completion),
    .els_core_data_completion_o       (data_completion),
    .core_els_commit_i                (commit),
    .els_core_commit_limit_o          (commit_limit),
    .els_core_head_performing_o       (head_performing),
    .core_els_kill_i                  (kill),
    .els_core_replay_o                (replay),
    .els_memory_load_request_o        (load_request),
    .memory_els_load_response_i       (load_response),
    .els_memory_translation_request_o (translation_request),
    .memory_els_translation_response_i(translation_response),
    .memory_els_wake_i                (wake),
    .memory_els_line_loss_i           (line_loss),
    .els_memory_drain_o               (drain),
    .memory_els_drain_ready_i         (drain_ready),
    .els_memory_nonspec_request_o     (nonspec_request),
    .memory_els_nonspec_ready_i       (nonspec_ready),
    .memory_els_nonspec_response_i    (nonspec_response),
    .els_memory_reservation_hold_o    (reservation_hold),
    .csr_els_request_i                (csr_request),
    .els_csr_ready_o                  (csr_ready),
    .els_csr_response_o               (csr_response)
  );

  // ==========================================================================
  // Core model state
  // ==========================================================================
  // ROB of memory operations only
  rob_t                                   rob_head_q;
  rob_t                                   rob_tail_q;
  logic [ROB_ENTRIES-1:0][1:0]            rob_kind_q;
  logic [ROB_ENTRIES-1:0]                 rob_done_q;
  logic [ROB_ENTRIES-1:0]                 rob_address_done_q;
  logic [ROB_ENTRIES-1:0]                 rob_data_done_q;
  logic [ROB_ENTRIES-1:0]                 rob_exception_q;
  lq_t  [ROB_ENTRIES-1:0]                 rob_load_position_q;
  sq_t  [ROB_ENTRIES-1:0]                 rob_store_position_q;

  // Load-queue entries as the core sees them
  logic  [LQ_ENTRIES-1:0]                 load_live_q;
  logic  [LQ_ENTRIES-1:0]                 load_kind_q;
  logic  [LQ_ENTRIES-1:0]                 load_issued_q;
  rob_t  [LQ_ENTRIES-1:0]                 load_rob_q;
  size_e [LQ_ENTRIES-1:0]                 load_size_q;
  logic  [LQ_ENTRIES-1:0]                 load_sign_q;
  logic  [LQ_ENTRIES-1:0]                 load_fp_q;
  sq_t   [LQ_ENTRIES-1:0]                 load_boundary_q;
  paddr_t [LQ_ENTRIES-1:0]                load_address_q;
  lq_t    [LQ_ENTRIES-1:0]                load_position_q;

  // Store-queue shadow
  sq_t                                    store_head_q;
  sq_t                                    store_tail_q;
  logic       [SQ_ENTRIES-1:0]            store_live_q;
  logic       [SQ_ENTRIES-1:0]            store_committed_q;
  logic       [SQ_ENTRIES-1:0]            store_issued_q;
  logic       [SQ_ENTRIES-1:0]            store_data_sent_q;
  logic       [SQ_ENTRIES-1:0]            store_known_q;
  logic       [SQ_ENTRIES-1:0]            store_fault_q;
  logic       [SQ_ENTRIES-1:0]            store_data_valid_q;
  rob_t       [SQ_ENTRIES-1:0]            store_rob_q;
  size_e      [SQ_ENTRIES-1:0]            store_size_q;
  paddr_t     [SQ_ENTRIES-1:0]            store_address_q;
  byte_mask_t [SQ_ENTRIES-1:0]            store_mask_q;
  data_t      [SQ_ENTRIES-1:0]            store_data_q;
  sq_t        [SQ_ENTRIES-1:0]            store_position_q;

  // Non-speculative port and the irrevocable operation at the ROB head
  logic                                   nonspec_outstanding_q;
  logic                                   irrevocable_q;
  rob_t                                   irrevocable_rob_q;
  logic                                   nonspec_first_accept;
  logic                                   irrevocable;
  rob_t                                   irrevocable_rob;

  // Memory side and replay
  logic [MISS_HANDLES-1:0]                handle_busy_q;
  logic [LOAD_PIPES-1:0]                  load_allowed_q;
  logic [STORE_PIPES-1:0]                 store_allowed_q;
  logic                                   replay_pending_q;
  rob_t                                   replay_rob_q;

  // ==========================================================================
  // Irrevocable operation
  // ==========================================================================
  // The first request of an operation goes out only while it is at the ROB
  // head, which stays put until it retires. From the cycle of its acceptance
  // no kill or flush squashes it.
  always_comb begin
    nonspec_first_accept = 1'b0;
    irrevocable          = 1'b0;
    irrevocable_rob      = rob_head_q;
`ifdef ELS_ATOMICS
    nonspec_first_accept = nonspec_request.valid && nonspec_ready &&
                           nonspec_request.kind != NONSPEC_UNLOCKING_WRITE;
    irrevocable          = irrevocable_q || nonspec_first_accept;
    irrevocable_rob      = irrevocable_q ? irrevocable_rob_q : rob_head_q;
`endif
  end

  // ==========================================================================
  // Kill, flush and replay answer
  // ==========================================================================
  logic [ROB_COUNT_W-1:0] rob_used;
  logic [SLOT_COUNT_W-1:0] commit_count;
  logic                   kill_any;
  rob_t                   kill_rob;
  logic                   replay_in_window;

  assign rob_used = rob_span(rob_head_q, rob_tail_q);

  // A kill names an operation that does not retire in its cycle. The answer
  // to a replay is an inclusive kill at the replayed load.
  always_comb begin
    kill          = '0;
    kill_rob      = rob_step(rob_head_q, ROB_COUNT_W'(choice_kill_offset_i));
    replay_in_window = replay_pending_q &&
                       rob_span(rob_head_q, replay_rob_q) < rob_used &&
                       rob_span(rob_head_q, replay_rob_q) >= ROB_COUNT_W'(commit_count);
    if (active) begin
      if (choice_replay_answer_i && replay_in_window) begin
        kill.valid     = 1'b1;
        kill.rob       = replay_rob_q;
        kill.inclusive = 1'b1;
      end else if (choice_kill_i && ROB_COUNT_W'(choice_kill_offset_i) < rob_used &&
                   ROB_COUNT_W'(choice_kill_offset_i) >= ROB_COUNT_W'(commit_count)) begin
        kill.valid     = 1'b1;
        kill.rob       = kill_rob;
        kill.inclusive = choice_kill_inclusive_i;
      end
      kill.flush = choice_flush_i;
    end
    kill_any = kill.valid | kill.flush;
  end

  // ==========================================================================
  // Commit
  // ==========================================================================
  // Operations retire in order once complete, without an exception and
  // older than the commit limit seen in the same cycle
  logic [SLOT_COUNT_W-1:0] commit_ready;
  logic [SLOT_COUNT_W-1:0] commit_loads;
  logic [SLOT_COUNT_W-1:0] commit_stores;
  logic [ROB_ENTRIES-1:0]  retiring;

  always_comb begin
    logic open;
    open         = active;
    commit_ready = '0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      rob_t entry;
      entry = rob_step(rob_head_q, ROB_COUNT_W'(slot));
      if (ROB_COUNT_W'(slot) >= rob_used || !rob_done_q[entry.index] ||
          rob_exception_q[entry.index] ||
          (commit_limit.valid && !rob_older(entry, commit_limit.rob))) begin
        open = 1'b0;
      end
      if (open) begin
        commit_ready = SLOT_COUNT_W'(slot + 1);
      end
    end
    commit_count = (choice_commit_count_i > commit_ready) ? commit_ready : choice_commit_count_i;

    commit_loads  = '0;
    commit_stores = '0;
    retiring      = '0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      rob_t entry;
      entry = rob_step(rob_head_q, ROB_COUNT_W'(slot));
      if (SLOT_COUNT_W'(slot) < commit_count) begin
        retiring[entry.index] = 1'b1;
        if (rob_kind_q[entry.index] == 2'd1) begin
          commit_stores = commit_stores + 1'b1;
        end else begin
          commit_loads = commit_loads + 1'b1;
        end
      end
    end
    commit.loads  = commit_loads;
    commit.stores = commit_stores;
    commit.head   = rob_step(rob_head_q, ROB_COUNT_W'(commit_count));
  end

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  // Kinds: 0 load, 1 store, 2 fence, 3 AMO or SC, which take an entry of
  // both queues. Choice 3 is a load unless ELS_ATOMICS is defined, and there
  // it gives an AMO, LR, SC or load. Slot indices come from the registered
  // tails, as the core takes them.
  logic [SLOT_COUNT_W-1:0] group_size;
  logic [SLOT_COUNT_W-1:0] group_loads;
  logic [SLOT_COUNT_W-1:0] group_stores;
  logic                    group_accepted;
  lq_t  [WIDTH-1:0]        slot_load_index;
  sq_t  [WIDTH-1:0]        slot_store_index;
  logic [WIDTH-1:0][1:0]   slot_kind;
  logic [WIDTH-1:0]        slot_lr;

  always_comb begin
    group_size = (choice_group_size_i > SLOT_COUNT_W'(WIDTH)) ? SLOT_COUNT_W'(WIDTH)
                                                              : choice_group_size_i;
    if (!active || status.block ||
        rob_used + ROB_COUNT_W'(group_size) > ROB_COUNT_W'(ROB_ENTRIES)) begin
      group_size = '0;
    end

    group_loads  = '0;
    group_stores = '0;
    dispatch     = '0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      slot_kind[slot]        = (choice_kind_i[slot] == 2'd3) ? 2'd0 : choice_kind_i[slot];
      slot_lr[slot]          = 1'b0;
`ifdef ELS_ATOMICS
      if (choice_kind_i[slot] == 2'd3) begin
        slot_kind[slot] = (choice_atomic_i[slot] == 2'd0 || choice_atomic_i[slot] == 2'd2) ? 2'd3
                                                                                          : 2'd0;
        slot_lr[slot]   = choice_atomic_i[slot] == 2'd1;
      end
`endif
      slot_load_index[slot]  = lq_add(status.load_tail, LOAD_COUNT_W'(group_loads));
      slot_store_index[slot] = sq_add(status.store_tail, STORE_COUNT_W'(group_stores));
      if (SLOT_COUNT_W'(slot) < group_size) begin
        if (slot_kind[slot] == 2'd1 || slot_kind[slot] == 2'd3) begin
          group_stores = group_stores + 1'b1;
        end
        if (slot_kind[slot] != 2'd1) begin
          group_loads = group_loads + 1'b1;
        end
      end

      dispatch.slot[slot].valid       = SLOT_COUNT_W'(slot) < group_size;
      dispatch.slot[slot].kind        = (slot_kind[slot] == 2'd1) ? KIND_STORE :
                                        (slot_kind[slot] == 2'd2) ? KIND_FENCE :
                                        (slot_kind[slot] == 2'd3) ?
                                          ((choice_atomic_i[slot] == 2'd2) ? KIND_SC : KIND_AMO) :
                                        slot_lr[slot] ? KIND_LR : KIND_LOAD;
      dispatch.slot[slot].size        = size_e'(choice_size_i[slot]);
      if (slot_kind[slot] == 2'd3 || slot_lr[slot]) begin
        dispatch.slot[slot].size         = choice_size_i[slot][0] ? SIZE_DOUBLE : SIZE_WORD;
        dispatch.slot[slot].amo_function = amo_function_e'(
          (choice_amo_function_i[slot] > AMO_MAXU) ? AMO_SWAP : choice_amo_function_i[slot]);
        dispatch.slot[slot].aq           = choice_order_bits_i[slot][1];
        dispatch.slot[slot].rl           = choice_order_bits_i[slot][0];
      end
      dispatch.slot[slot].sign_extend = choice_sign_extend_i[slot] ||
                                        slot_kind[slot] == 2'd3 || slot_lr[slot];
      dispatch.slot[slot].fp_word     = choice_fp_word_i[slot] &&
                                        choice_size_i[slot] == SIZE_WORD &&
                                        slot_kind[slot] != 2'd3 && !slot_lr[slot];
      dispatch.slot[slot].rob         = rob_step(rob_tail_q, ROB_COUNT_W'(slot));
      dispatch.slot[slot].destination = choice_destination_i[slot];
      dispatch.slot[slot].pc_hash     = PC_HASH_W'(choice_pc_hash_i[slot]);
      if (slot_kind[slot] == 2'd2) begin
        dispatch.slot[slot].predecessor = choice_predecessor_i[slot];
        dispatch.slot[slot].successor   = choice_successor_i[slot];
      end
    end

    // Credits
    if (LOAD_COUNT_W'(group_loads) > status.free_loads ||
        STORE_COUNT_W'(group_stores) > status.free_stores) begin
      group_size = '0;
      for (int slot = 0; slot < WIDTH; slot++) begin
        dispatch.slot[slot].valid = 1'b0;
      end
    end
    group_accepted = (group_size != '0) && !kill_any;
  end

  // ==========================================================================
  // Issue and store data
  // ==========================================================================
  // Each dispatched load and store address issues once, on a pipe whose
  // issue allowed was high in the cycle before
  always_comb begin
    logic [LQ_ENTRIES-1:0] taken;
    taken = '0;
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      logic [LOAD_INDEX_W-1:0] entry;
      entry = choice_load_entry_i[pipe];
      load_issue[pipe] = '0;
      if (active && choice_load_issue_i[pipe] && load_allowed_q[pipe] &&
          32'(entry) < LQ_ENTRIES && load_live_q[entry] && load_kind_q[entry] &&
          !load_issued_q[entry] && !taken[entry]) begin
        taken[entry]              = 1'b1;
        load_issue[pipe].valid    = 1'b1;
        load_issue[pipe].index    = load_position_q[entry];
        load_issue[pipe].base     = VADDR_W'(choice_load_address_i[pipe]);
`ifdef ELS_IMMEDIATE
        load_issue[pipe].base      = {choice_load_upper_i[pipe], choice_load_address_i[pipe]};
        load_issue[pipe].immediate = choice_load_immediate_i[pipe];
`endif
      end
    end
  end

  always_comb begin
    for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
      logic [STORE_INDEX_W-1:0] entry;
      entry = choice_store_entry_i[pipe];
      store_issue[pipe] = '0;
      if (active && choice_store_issue_i[pipe] && store_allowed_q[pipe] &&
          32'(entry) < SQ_ENTRIES && store_live_q[entry] && !store_issued_q[entry]) begin
        store_issue[pipe].valid = 1'b1;
        store_issue[pipe].index = store_position_q[entry];
        store_issue[pipe].base  = VADDR_W'(choice_store_address_i[pipe]);
`ifdef ELS_IMMEDIATE
        store_issue[pipe].base      = {choice_store_upper_i[pipe], choice_store_address_i[pipe]};
        store_issue[pipe].immediate = choice_store_immediate_i[pipe];
`endif
      end
    end
  end

  always_comb begin
    for (int port = 0; port < STORE_DATA_PORTS; port++) begin
      logic [STORE_INDEX_W-1:0] entry;
      entry = choice_data_entry_i[port];
      store_data[port] = '0;
      if (active && choice_data_i[port] && 32'(entry) < SQ_ENTRIES && store_live_q[entry] &&
          !store_data_sent_q[entry]) begin
        store_data[port].valid = 1'b1;
        store_data[port].index = store_position_q[entry];
        store_data[port].data  = choice_data_value_i[port];
      end
    end
  end

  // ==========================================================================
  // Memory side
  // ==========================================================================
  // Translation keeps the low PADDR_W bits of the virtual address. Every
  // request is answered in its cycle. I/O regions are left out, and store
  // translation misses are left out unless ELS_STORE_MISS is defined.
  always_comb begin
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      load_response[pipe]         = '0;
      load_response[pipe].valid   = load_request[pipe].valid;
      load_response[pipe].result  = (choice_load_result_i[pipe] > 3'd5) ? RESULT_HIT
                                  : load_result_e'(choice_load_result_i[pipe]);
      load_response[pipe].handle  = choice_load_handle_i[pipe];
      load_response[pipe].address = load_request[pipe].address[PADDR_W-1:0];
      load_response[pipe].data    = choice_load_data_i[pipe];
`ifdef ELS_ATOMICS
      // An I/O answer is never a fault
      load_response[pipe].io = choice_load_io_i[pipe] &&
                               load_response[pipe].result != RESULT_PAGE_FAULT &&
                               load_response[pipe].result != RESULT_ACCESS_FAULT;
`endif
    end
    for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
      translation_response[pipe]         = '0;
      translation_response[pipe].valid   = translation_request[pipe].valid;
`ifdef ELS_STORE_MISS
      translation_response[pipe].result  = translation_result_e'(choice_translation_result_i[pipe]);
`else
      translation_response[pipe].result  = (choice_translation_result_i[pipe] == 2'd1)
                                         ? TRANSLATION_HIT
                                         : translation_result_e'(choice_translation_result_i[pipe]);
`endif
      translation_response[pipe].address = translation_request[pipe].address[PADDR_W-1:0];
`ifdef ELS_ATOMICS
      translation_response[pipe].io      = choice_translation_io_i[pipe];
`endif
    end
    wake.fill          = active ? (choice_fill_i & handle_busy_q) : '0;
    wake.refill        = active & choice_refill_i;
    line_loss.valid    = active & choice_loss_i;
    line_loss.line     = choice_loss_line_i;
    drain_ready        = choice_drain_ready_i;
    nonspec_ready      = choice_nonspec_ready_i;
    nonspec_response   = '0;
`ifdef ELS_ATOMICS
    nonspec_response.valid   = active && nonspec_outstanding_q && choice_nonspec_response_i;
    nonspec_response.data    = choice_nonspec_data_i;
    nonspec_response.success = choice_nonspec_success_i;
`endif
  end

  // ==========================================================================
  // Store pipe shadow
  // ==========================================================================
  // A store address is known from its S3 cycle on. A store that misses in
  // translation parks there and stays unknown until its replay from the
  // queue's slot passes S3.
  store_slot_t                store_slot_s1;
  logic                 [2:1] store_stage_valid_q;
  logic [STORE_INDEX_W-1:0]   store_stage_entry_q [3];
  rob_t                       store_stage_rob_q   [3];
  paddr_t                     store_stage_address_q[3];
  logic                       store_stage_fault_q;
  logic                       store_stage_miss_q;
  logic                       store_write_s3;
  logic                       store_write_known_s3;
  logic [STORE_INDEX_W-1:0]   store_write_entry_s3;
  logic                       store_write_fault_s3;
  byte_mask_t                 store_write_mask_s3;

  assign store_slot_s1 = u_dut.store_queue_store_pipe_slot_s1;

  always_comb begin
    store_write_entry_s3 = store_stage_entry_q[2];
    store_write_s3       = store_stage_valid_q[2] &&
                           store_live_q[store_write_entry_s3] &&
                           store_rob_q[store_write_entry_s3] == store_stage_rob_q[2];
    store_write_known_s3 = store_write_s3 && !store_stage_miss_q;
    store_write_mask_s3  = size_mask(store_size_q[store_write_entry_s3],
                                     store_stage_address_q[2][2:0]);
    store_write_fault_s3 = store_stage_fault_q ||
                           misaligned(store_size_q[store_write_entry_s3],
                                      store_stage_address_q[2][2:0]);
  end

  // ==========================================================================
  // Forward expectation
  // ==========================================================================
  // For every load-queue entry, the youngest store older than its boundary
  // whose address is known, without fault, on the same word and with a
  // byte in common, as the L2 search of this cycle must see it
  logic [LQ_ENTRIES-1:0]                    expect_found;
  logic [LQ_ENTRIES-1:0][STORE_INDEX_W-1:0] expect_store;
  logic [SQ_ENTRIES-1:0]                    store_known_now;
  logic [SQ_ENTRIES-1:0]                    store_fault_now;
  paddr_t [SQ_ENTRIES-1:0]                  store_address_now;
  byte_mask_t [SQ_ENTRIES-1:0]              store_mask_now;

  always_comb begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      store_known_now[entry]   = store_known_q[entry];
      store_fault_now[entry]   = store_fault_q[entry];
      store_address_now[entry] = store_address_q[entry];
      store_mask_now[entry]    = store_mask_q[entry];
      if (store_write_known_s3 && store_write_entry_s3 == STORE_INDEX_W'(entry)) begin
        store_known_now[entry]   = 1'b1;
        store_fault_now[entry]   = store_write_fault_s3;
        store_address_now[entry] = store_stage_address_q[2];
        store_mask_now[entry]    = store_write_mask_s3;
      end
    end

    for (int load = 0; load < LQ_ENTRIES; load++) begin
      sq_t        walk;
      byte_mask_t mask;
      walk                = load_boundary_q[load];
      mask                = size_mask(load_size_q[load], load_address_q[load][2:0]);
      expect_found[load]  = 1'b0;
      expect_store[load]  = '0;
      for (int step = 0; step < SQ_ENTRIES; step++) begin
        if (walk != store_head_q) begin
          walk = (walk.index == '0) ? '{wrap: ~walk.wrap, index: STORE_INDEX_W'(SQ_ENTRIES - 1)}
                                    : '{wrap: walk.wrap, index: walk.index - 1'b1};
          if (!expect_found[load] && store_live_q[walk.index] && store_known_now[walk.index] &&
              !store_fault_now[walk.index] &&
              store_address_now[walk.index][PADDR_W-1:3] == load_address_q[load][PADDR_W-1:3] &&
              (store_mask_now[walk.index] & mask) != '0) begin
            expect_found[load] = 1'b1;
            expect_store[load] = walk.index;
          end
        end
      end
    end
  end

  // L2 pick carried into L3, then the store's state in L3 carried to the
  // writeback cycle, per load-queue entry and per pipe for the response
  logic [LQ_ENTRIES-1:0]                    pick_found_l3_q;
  logic [LQ_ENTRIES-1:0][STORE_INDEX_W-1:0] pick_store_l3_q;
  logic [LQ_ENTRIES-1:0]                    pick_found_wb_q;
  logic [LQ_ENTRIES-1:0]                    pick_usable_wb_q;
  data_t [LQ_ENTRIES-1:0]                   pick_data_wb_q;
  load_response_t [LOAD_PIPES-1:0]          response_l3_q;
  load_response_t [LOAD_PIPES-1:0]          response_wb_q;

  always_ff @(posedge clk_i) begin
    for (int load = 0; load < LQ_ENTRIES; load++) begin
      logic [STORE_INDEX_W-1:0] store;
      byte_mask_t               mask;
      store = pick_store_l3_q[load];
      mask  = size_mask(load_size_q[load], load_address_q[load][2:0]);
      pick_found_l3_q[load]  <= expect_found[load];
      pick_store_l3_q[load]  <= expect_store[load];
      pick_found_wb_q[load]  <= pick_found_l3_q[load];
      pick_usable_wb_q[load] <= store_data_valid_q[store] &&
                                (store_mask_q[store] & mask) == mask;
      pick_data_wb_q[load]   <= store_data_q[store] << {store_address_q[store][2:0], 3'b000};
    end
    response_l3_q <= load_response;
    response_wb_q <= response_l3_q;
  end

  // ==========================================================================
  // Model update
  // ==========================================================================
  logic [ROB_ENTRIES-1:0] squashed;
  logic                   drain_accept;
  logic                   store_release;

  assign drain_accept = drain.valid & drain_ready;

`ifdef ELS_ATOMICS
  assign store_release = u_dut.u_store_queue.release_head;
`else
  assign store_release = 1'b0;
`endif

  always_comb begin
    rob_t first;
    first = commit.head;
    squashed = '0;
    for (int slot = 0; slot < ROB_ENTRIES; slot++) begin
      rob_t entry;
      entry = rob_step(first, ROB_COUNT_W'(slot));
      if (ROB_COUNT_W'(slot) + ROB_COUNT_W'(commit_count) < rob_used &&
          rob_killed(entry, kill) && !(irrevocable && entry == irrevocable_rob)) begin
        squashed[entry.index] = 1'b1;
      end
    end
  end

  // Oldest squashed operation, which sets the new ROB and queue tails
  logic                    any_squashed;
  rob_t                    first_squashed;

  always_comb begin
    any_squashed   = 1'b0;
    first_squashed = rob_tail_q;
    for (int slot = ROB_ENTRIES - 1; slot >= 0; slot--) begin
      rob_t entry;
      entry = rob_step(commit.head, ROB_COUNT_W'(slot));
      if (squashed[entry.index]) begin
        any_squashed   = 1'b1;
        first_squashed = entry;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rob_head_q           <= '0;
      rob_tail_q           <= '0;
      rob_kind_q           <= '0;
      rob_done_q           <= '0;
      rob_address_done_q   <= '0;
      rob_data_done_q      <= '0;
      rob_exception_q      <= '0;
      rob_load_position_q  <= '0;
      rob_store_position_q <= '0;
      load_live_q          <= '0;
      load_kind_q          <= '0;
      load_issued_q        <= '0;
      load_rob_q           <= '0;
      load_size_q          <= '{default: SIZE_BYTE};
      load_sign_q          <= '0;
      load_fp_q            <= '0;
      load_boundary_q      <= '0;
      load_address_q       <= '0;
      load_position_q      <= '0;
      store_head_q         <= '0;
      store_tail_q         <= '0;
      store_live_q         <= '0;
      store_committed_q    <= '0;
      store_issued_q       <= '0;
      store_data_sent_q    <= '0;
      store_known_q        <= '0;
      store_fault_q        <= '0;
      store_data_valid_q   <= '0;
      store_rob_q          <= '0;
      store_size_q         <= '{default: SIZE_BYTE};
      store_address_q      <= '0;
      store_mask_q         <= '0;
      store_data_q         <= '0;
      store_position_q     <= '0;
      handle_busy_q        <= '0;
      nonspec_outstanding_q <= 1'b0;
      irrevocable_q        <= 1'b0;
      irrevocable_rob_q    <= '0;
      load_allowed_q       <= '0;
      store_allowed_q      <= '0;
      replay_pending_q     <= 1'b0;
      replay_rob_q         <= '0;
      store_stage_valid_q  <= '0;
      store_stage_fault_q  <= 1'b0;
      store_stage_miss_q   <= 1'b0;
    end else begin
      load_allowed_q  <= load_allowed;
      store_allowed_q <= store_allowed;

      // Completions. A writeback that names a plain store is not taken,
      // because a store completes only through its two completions.
      for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
        if (writeback[pipe].valid && rob_kind_q[writeback[pipe].rob.index] != 2'd1) begin
          rob_done_q[writeback[pipe].rob.index]      <= 1'b1;
          rob_exception_q[writeback[pipe].rob.index] <=
            writeback[pipe].exception != EXCEPTION_NONE;
        end
      end
      for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
        if (address_completion[pipe].valid) begin
          rob_address_done_q[address_completion[pipe].rob.index] <= 1'b1;
          rob_exception_q[address_completion[pipe].rob.index] <=
            address_completion[pipe].exception != EXCEPTION_NONE;
          if (rob_data_done_q[address_completion[pipe].rob.index] &&
              !(ATOMICS && rob_kind_q[address_completion[pipe].rob.index] == 2'd3)) begin
            rob_done_q[address_completion[pipe].rob.index] <= 1'b1;
          end
        end
      end
      for (int port = 0; port < STORE_DATA_PORTS; port++) begin
        if (data_completion[port].valid) begin
          rob_data_done_q[data_completion[port].rob.index] <= 1'b1;
          if (!(ATOMICS && rob_kind_q[data_completion[port].rob.index] == 2'd3) &&
              (rob_address_done_q[data_completion[port].rob.index] ||
               (address_completion[0].valid &&
                address_completion[0].rob == data_completion[port].rob))) begin
            rob_done_q[data_completion[port].rob.index] <= 1'b1;
          end
        end
      end

      // Retire
      for (int slot = 0; slot < WIDTH; slot++) begin
        rob_t entry;
        entry = rob_step(rob_head_q, ROB_COUNT_W'(slot));
        if (retiring[entry.index]) begin
          if (rob_kind_q[entry.index] == 2'd1) begin
            store_committed_q[rob_store_position_q[entry.index].index] <= 1'b1;
          end else begin
            load_live_q[rob_load_position_q[entry.index].index] <= 1'b0;
          end
        end
      end
      rob_head_q <= commit.head;

      // Squash
      for (int slot = 0; slot < ROB_ENTRIES; slot++) begin
        if (squashed[slot]) begin
          if (rob_kind_q[slot] == 2'd1 || (ATOMICS && rob_kind_q[slot] == 2'd3)) begin
            store_live_q[rob_store_position_q[slot].index] <= 1'b0;
          end
          if (rob_kind_q[slot] != 2'd1) begin
            load_live_q[rob_load_position_q[slot].index] <= 1'b0;
          end
        end
      end
      if (any_squashed) begin
        rob_tail_q   <= first_squashed;
        store_tail_q <= rob_store_position_q[first_squashed.index];
      end

      // Dispatch
      if (group_accepted) begin
        rob_tail_q   <= rob_step(rob_tail_q, ROB_COUNT_W'(group_size));
        store_tail_q <= sq_add(store_tail_q, STORE_COUNT_W'(group_stores));
        for (int slot = 0; slot < WIDTH; slot++) begin
          if (dispatch.slot[slot].valid) begin
            logic [ROB_INDEX_W-1:0] entry;
            entry = dispatch.slot[slot].rob.index;
            rob_kind_q[entry]           <= slot_kind[slot];
            rob_done_q[entry]           <= slot_kind[slot] == 2'd2;
            rob_address_done_q[entry]   <= 1'b0;
            rob_data_done_q[entry]      <= 1'b0;
            rob_exception_q[entry]      <= 1'b0;
            rob_load_position_q[entry]  <= slot_load_index[slot];
            rob_store_position_q[entry] <= slot_store_index[slot];
            if (slot_kind[slot] == 2'd1 || slot_kind[slot] == 2'd3) begin
              store_live_q[slot_store_index[slot].index]       <= 1'b1;
              store_committed_q[slot_store_index[slot].index]  <= 1'b0;
              store_issued_q[slot_store_index[slot].index]     <= 1'b0;
              store_data_sent_q[slot_store_index[slot].index]  <= 1'b0;
              store_known_q[slot_store_index[slot].index]      <= 1'b0;
              store_data_valid_q[slot_store_index[slot].index] <= 1'b0;
              store_rob_q[slot_store_index[slot].index]        <= dispatch.slot[slot].rob;
              store_size_q[slot_store_index[slot].index]       <= dispatch.slot[slot].size;
              store_position_q[slot_store_index[slot].index]   <= slot_store_index[slot];
            end
            if (slot_kind[slot] != 2'd1) begin
              load_live_q[slot_load_index[slot].index]     <= 1'b1;
              load_kind_q[slot_load_index[slot].index]     <= slot_kind[slot] == 2'd0;
              load_issued_q[slot_load_index[slot].index]   <= 1'b0;
              load_rob_q[slot_load_index[slot].index]      <= dispatch.slot[slot].rob;
              load_size_q[slot_load_index[slot].index]     <= dispatch.slot[slot].size;
              load_sign_q[slot_load_index[slot].index]     <= dispatch.slot[slot].sign_extend;
              load_fp_q[slot_load_index[slot].index]       <= dispatch.slot[slot].fp_word;
              load_boundary_q[slot_load_index[slot].index] <= slot_store_index[slot];
              load_position_q[slot_load_index[slot].index] <= slot_load_index[slot];
            end
          end
        end
      end

      // Issue
      for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
        if (load_issue[pipe].valid) begin
          load_issued_q[load_issue[pipe].index.index]  <= 1'b1;
          load_address_q[load_issue[pipe].index.index] <=
            effective_address(load_issue[pipe].base, load_issue[pipe].immediate);
        end
      end
      store_stage_valid_q[1]   <= store_issue[0].valid &&
                                  !rob_killed(store_rob_q[store_issue[0].index.index], kill);
      store_stage_entry_q[1]   <= store_issue[0].index.index;
      store_stage_rob_q[1]     <= store_rob_q[store_issue[0].index.index];
      store_stage_address_q[1] <= effective_address(store_issue[0].base, store_issue[0].immediate);
      if (store_slot_s1.valid) begin
        store_stage_valid_q[1]   <= !rob_killed(store_rob_q[store_slot_s1.index.index], kill);
        store_stage_entry_q[1]   <= store_slot_s1.index.index;
        store_stage_rob_q[1]     <= store_rob_q[store_slot_s1.index.index];
        store_stage_address_q[1] <= PADDR_W'(store_slot_s1.address);
      end
      store_stage_valid_q[2]   <= store_stage_valid_q[1] && !rob_killed(store_stage_rob_q[1], kill);
      store_stage_entry_q[2]   <= store_stage_entry_q[1];
      store_stage_rob_q[2]     <= store_stage_rob_q[1];
      store_stage_address_q[2] <= store_stage_address_q[1];
      store_stage_fault_q      <= translation_response[0].valid &&
                                  translation_response[0].result != TRANSLATION_HIT &&
                                  translation_response[0].result != TRANSLATION_MISS;
      store_stage_miss_q       <= translation_response[0].valid &&
                                  translation_response[0].result == TRANSLATION_MISS;
      if (store_issue[0].valid) begin
        store_issued_q[store_issue[0].index.index] <= 1'b1;
      end
      if (store_write_known_s3) begin
        store_known_q[store_write_entry_s3]   <= 1'b1;
        store_fault_q[store_write_entry_s3]   <= store_write_fault_s3;
        store_address_q[store_write_entry_s3] <= store_stage_address_q[2];
        store_mask_q[store_write_entry_s3]    <= store_write_mask_s3;
      end
      for (int port = 0; port < STORE_DATA_PORTS; port++) begin
        if (store_data[port].valid) begin
          store_data_sent_q[store_data[port].index.index]  <= 1'b1;
          store_data_valid_q[store_data[port].index.index] <= 1'b1;
          store_data_q[store_data[port].index.index]       <= store_data[port].data;
        end
      end

      // Drain, or the release of an AMO or SC entry
      if (drain_accept || store_release) begin
        store_live_q[store_head_q.index] <= 1'b0;
        store_head_q                     <= sq_increment(store_head_q);
      end

      // Miss handles
      for (int handle = 0; handle < MISS_HANDLES; handle++) begin
        if (wake.fill[handle]) begin
          handle_busy_q[handle] <= 1'b0;
        end
      end
      for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
        if (load_response[pipe].valid && load_response[pipe].result == RESULT_MISS) begin
          handle_busy_q[load_response[pipe].handle] <= 1'b1;
        end
      end

      // Non-speculative port
      if (nonspec_request.valid && nonspec_ready) begin
        nonspec_outstanding_q <= 1'b1;
      end else if (nonspec_response.valid) begin
        nonspec_outstanding_q <= 1'b0;
      end
      if (irrevocable && retiring[irrevocable_rob.index]) begin
        irrevocable_q <= 1'b0;
      end else if (nonspec_first_accept) begin
        irrevocable_q     <= 1'b1;
        irrevocable_rob_q <= rob_head_q;
      end

      // Replay, until a kill or flush squashes its load
      if (replay.valid) begin
        replay_pending_q <= 1'b1;
        replay_rob_q     <= replay.rob;
      end else if (replay_pending_q && (kill.flush || squashed[replay_rob_q.index] ||
                                         retiring[replay_rob_q.index])) begin
        replay_pending_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Shadow views
  // ==========================================================================
  logic [STORE_COUNT_W-1:0] store_used;
  logic [SQ_ENTRIES-1:0]    store_valid_dut;
  logic                     drain_expected;
  logic                     drain_matches;
  logic [1:0]               drain_wait_q;

  assign store_used      = sq_distance(store_head_q, store_tail_q);
  assign store_valid_dut = u_dut.u_store_queue.valid_q;
  assign drain_expected  = store_live_q[store_head_q.index] &&
                           store_committed_q[store_head_q.index];
  assign drain_matches   = drain.address == store_address_q[store_head_q.index] &&
                           drain.mask == store_mask_q[store_head_q.index] && !drain.io &&
                           bytes_equal(drain.data,
                                       store_data_q[store_head_q.index] <<
                                         {store_address_q[store_head_q.index][2:0], 3'b000},
                                       drain.mask);

  // Cycles in which a committed store waits at the head with drain ready
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_wait_q <= '0;
    end else if (drain_accept || !drain_expected || !drain_ready) begin
      drain_wait_q <= '0;
    end else if (drain_wait_q != '1) begin
      drain_wait_q <= drain_wait_q + 2'd1;
    end
  end

  // Store entries that the shadow and the design both hold
  logic [SQ_ENTRIES-1:0] store_rob_matches;

  always_comb begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      store_rob_matches[entry] = u_dut.u_store_queue.static_q[entry].rob == store_rob_q[entry];
    end
  end

  // Expected writeback data per pipe
  logic [LOAD_PIPES-1:0] writeback_checked;
  logic [LOAD_PIPES-1:0] writeback_forward_ok;
  logic [LOAD_PIPES-1:0] writeback_cache_ok;

  always_comb begin
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      logic [LOAD_INDEX_W-1:0] load;
      load = rob_load_position_q[writeback[pipe].rob.index].index;
      writeback_checked[pipe] = writeback[pipe].valid &&
                                writeback[pipe].exception == EXCEPTION_NONE;
      writeback_forward_ok[pipe] = pick_usable_wb_q[load] &&
        writeback[pipe].data == load_result(pick_data_wb_q[load], load_address_q[load][2:0],
                                            load_size_q[load], load_sign_q[load], load_fp_q[load]);
      writeback_cache_ok[pipe] = response_wb_q[pipe].result == RESULT_HIT &&
        writeback[pipe].data == load_result(response_wb_q[pipe].data, load_address_q[load][2:0],
                                            load_size_q[load], load_sign_q[load], load_fp_q[load]);
    end
  end

  logic [LOAD_PIPES-1:0] forward_property;

  always_comb begin
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      logic [LOAD_INDEX_W-1:0] load;
      load = rob_load_position_q[writeback[pipe].rob.index].index;
      forward_property[pipe] = !writeback_checked[pipe] ||
                               (pick_found_wb_q[load] ? writeback_forward_ok[pipe]
                                                      : writeback_cache_ok[pipe]);
    end
  end

  // ==========================================================================
  // Store properties
  // ==========================================================================
  logic store_allocate_free;
  logic store_entries_kept;
  logic store_tail_kept;
  logic store_credit_kept;
  logic drain_ordered;
  logic drain_progress;

  always_comb begin
    store_allocate_free = 1'b1;
    for (int slot = 0; slot < WIDTH; slot++) begin
      if (group_accepted && dispatch.slot[slot].valid && slot_kind[slot] == 2'd1 &&
          store_live_q[slot_store_index[slot].index]) begin
        store_allocate_free = 1'b0;
      end
    end
    store_entries_kept = store_valid_dut == store_live_q &&
                         (store_rob_matches | ~store_live_q) == '1;
    store_tail_kept    = status.block || status.store_tail == store_tail_q;
    store_credit_kept  = 32'(status.free_stores) <= SQ_ENTRIES - 32'(store_used);
    drain_ordered      = !drain.valid || (drain_expected && drain_matches);
    drain_progress     = drain_wait_q < 2'd2;
  end

  // ==========================================================================
  // Store-side invariants
  // ==========================================================================
  // Each holds in every reachable state, and all of them held in one cycle
  // carry the store-entry and drain-progress obligations into the next.
  // They read registers inside the block by name, so a renamed register
  // breaks these proofs and not the design.
  localparam int unsigned STORE_INVARIANTS = 14;

  function automatic logic sq_within(input sq_t first, input sq_t last);
    return 32'(first.index) < SQ_ENTRIES && 32'(last.index) < SQ_ENTRIES &&
           ((first.wrap == last.wrap) ? last.index >= first.index : last.index <= first.index);
  endfunction

  function automatic sq_t sq_position(input int unsigned entry, input sq_t head);
    sq_t position;
    position.index = STORE_INDEX_W'(entry);
    position.wrap  = (position.index >= head.index) ? head.wrap : ~head.wrap;
    return position;
  endfunction

  sq_t                      dut_store_tail;
  sq_t                      dut_store_head;
  sq_t                      dut_tail_pending;
  logic [STORE_COUNT_W-1:0] store_committed_count;
  sq_t                      store_commit_point;
  logic [SQ_ENTRIES-1:0]    store_in_range;
  logic [SQ_ENTRIES-1:0]    store_prefix;
  logic                     rob_window_kept;
  logic                     rob_ordered;

  assign dut_store_tail = u_dut.u_dispatch.store_tail_q;
  assign dut_store_head = u_dut.u_store_queue.head_q;

  // Tail that dispatch holds once the restores under way have landed
  always_comb begin
    dut_tail_pending = dut_store_tail;
    if (u_dut.u_store_queue.restore_d.valid) begin
      dut_tail_pending = u_dut.u_store_queue.restore_d.tail;
    end else if (u_dut.u_store_queue.restore_q.valid) begin
      dut_tail_pending = u_dut.u_store_queue.restore_q.tail;
    end
  end

  // Live range and committed prefix
  always_comb begin
    store_committed_count = STORE_COUNT_W'($countones(store_live_q & store_committed_q));
    store_commit_point    = sq_add(store_head_q, store_committed_count);
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      logic [STORE_COUNT_W-1:0] rank;
      rank                  = sq_distance(store_head_q, sq_position(entry, store_head_q));
      store_in_range[entry] = rank < store_used;
      store_prefix[entry]   = rank < store_committed_count;
    end
  end

  // Every operation in the ROB window holds the store position that follows
  // the stores before it, and each store's entry holds its ROB index
  always_comb begin
    sq_t expected;
    expected        = store_commit_point;
    rob_window_kept = 1'b1;
    for (int slot = 0; slot < ROB_ENTRIES; slot++) begin
      rob_t entry;
      entry = rob_step(rob_head_q, ROB_COUNT_W'(slot));
      if (ROB_COUNT_W'(slot) < rob_used) begin
        if (rob_store_position_q[entry.index] != expected) begin
          rob_window_kept = 1'b0;
        end
        if (rob_kind_q[entry.index] == 2'd1) begin
          if (store_rob_q[expected.index] != entry) begin
            rob_window_kept = 1'b0;
          end
          expected = sq_increment(expected);
        end
      end
    end
    if (expected != store_tail_q) begin
      rob_window_kept = 1'b0;
    end
    rob_ordered = (rob_head_q.wrap == rob_tail_q.wrap) ? rob_tail_q.index >= rob_head_q.index
                                                        : rob_tail_q.index <= rob_head_q.index;
  end

  // A live shadow entry holding the given ROB index
  function automatic logic store_holds(input logic [STORE_INDEX_W-1:0] entry, input rob_t rob);
    return 32'(entry) < SQ_ENTRIES && store_live_q[entry] && store_rob_q[entry] == rob;
  endfunction

  // Payload of each live entry, with the pipe stages, replay flops and
  // completions that write it or report it
  logic       payload_kept;
  logic       stages_kept;
  logic       drain_register_kept;
  logic [4:0] payload_failed;
  logic [12:0] stages_failed;

  assign payload_kept = payload_failed == '0;
  assign stages_kept  = stages_failed == '0;

  always_comb begin
    logic [STORE_INDEX_W-1:0] head;

    // Entries
    payload_failed = '0;
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      rob_t rob;
      rob = store_rob_q[entry];
      if (store_live_q[entry]) begin
        if (u_dut.u_store_queue.static_q[entry].size != store_size_q[entry] ||
            u_dut.u_store_queue.address_valid_q[entry] != store_known_q[entry] ||
            u_dut.u_store_queue.data_valid_q[entry] != store_data_valid_q[entry] ||
            (store_known_q[entry] && !store_issued_q[entry]) ||
            (store_data_valid_q[entry] && !store_data_sent_q[entry]) ||
            (u_dut.u_store_queue.parked_q[entry] &&
             (store_known_q[entry] || !store_issued_q[entry])) ||
            (store_committed_q[entry] &&
             (!store_known_q[entry] || store_fault_q[entry] || !store_data_valid_q[entry]))) begin
          payload_failed[0] = 1'b1;
        end
        if (store_known_q[entry] &&
            ((u_dut.u_store_queue.address_q[entry].exception != EXCEPTION_NONE) !=
             store_fault_q[entry])) begin
          payload_failed[1] = 1'b1;
        end
        if (store_known_q[entry] && !store_fault_q[entry] &&
            (u_dut.u_store_queue.address_q[entry].physical != store_address_q[entry] ||
             u_dut.u_store_queue.address_q[entry].mask != store_mask_q[entry] ||
             u_dut.u_store_queue.address_q[entry].io)) begin
          payload_failed[2] = 1'b1;
        end
        if (store_data_valid_q[entry] && u_dut.u_store_queue.data_q[entry] != store_data_q[entry]) begin
          payload_failed[3] = 1'b1;
        end

        // ROB flags of a store not yet committed
        if (!store_committed_q[entry] &&
            ((rob_address_done_q[rob.index] &&
              (!store_known_q[entry] || rob_exception_q[rob.index] != store_fault_q[entry])) ||
             (rob_data_done_q[rob.index] && !store_data_valid_q[entry]) ||
             (rob_done_q[rob.index] &&
              !(rob_address_done_q[rob.index] && rob_data_done_q[rob.index])))) begin
          payload_failed[4] = 1'b1;
        end
      end
    end

    // Store pipe stages against the shadow's
    stages_failed = '0;
    if (u_dut.g_store_pipe[0].u_store_pipe.valid_s2_q &&
        (!store_stage_valid_q[1] ||
         u_dut.g_store_pipe[0].u_store_pipe.index_s2_q.index != store_stage_entry_q[1] ||
         u_dut.g_store_pipe[0].u_store_pipe.static_s2_q.rob != store_stage_rob_q[1] ||
         PADDR_W'(u_dut.g_store_pipe[0].u_store_pipe.address_s2_q) != store_stage_address_q[1] ||
         !store_holds(store_stage_entry_q[1], store_stage_rob_q[1]) ||
         store_known_q[store_stage_entry_q[1]] || !store_issued_q[store_stage_entry_q[1]] ||
         u_dut.g_store_pipe[0].u_store_pipe.static_s2_q.size != store_size_q[store_stage_entry_q[1]] ||
         u_dut.g_store_pipe[0].u_store_pipe.misaligned_s2_q !=
           misaligned(store_size_q[store_stage_entry_q[1]], store_stage_address_q[1][2:0]) ||
         u_dut.g_store_pipe[0].u_store_pipe.request_valid_q ==
           u_dut.g_store_pipe[0].u_store_pipe.misaligned_s2_q ||
         PADDR_W'(u_dut.g_store_pipe[0].u_store_pipe.request_address_q) != store_stage_address_q[1])) begin
      stages_failed[0] = 1'b1;
    end
    if (!u_dut.g_store_pipe[0].u_store_pipe.valid_s2_q &&
        (u_dut.g_store_pipe[0].u_store_pipe.request_valid_q || store_stage_valid_q[1])) begin
      stages_failed[1] = 1'b1;
    end
    if (u_dut.g_store_pipe[0].u_store_pipe.valid_s3_q &&
        (!store_stage_valid_q[2] ||
         u_dut.g_store_pipe[0].u_store_pipe.index_s3_q.index != store_stage_entry_q[2] ||
         u_dut.g_store_pipe[0].u_store_pipe.static_s3_q.rob != store_stage_rob_q[2] ||
         PADDR_W'(u_dut.g_store_pipe[0].u_store_pipe.address_s3_q) != store_stage_address_q[2] ||
         !store_holds(store_stage_entry_q[2], store_stage_rob_q[2]) ||
         store_known_q[store_stage_entry_q[2]] || !store_issued_q[store_stage_entry_q[2]] ||
         u_dut.g_store_pipe[0].u_store_pipe.static_s3_q.size != store_size_q[store_stage_entry_q[2]] ||
         u_dut.g_store_pipe[0].u_store_pipe.misaligned_s3_q !=
           misaligned(store_size_q[store_stage_entry_q[2]], store_stage_address_q[2][2:0]) ||
         u_dut.g_store_pipe[0].u_store_pipe.answered_s3_q ==
           u_dut.g_store_pipe[0].u_store_pipe.misaligned_s3_q ||
         u_dut.g_store_pipe[0].u_store_pipe.io_s3_q)) begin
      stages_failed[2] = 1'b1;
    end
    if (u_dut.g_store_pipe[0].u_store_pipe.valid_s3_q &&
        u_dut.g_store_pipe[0].u_store_pipe.answered_s3_q &&
        (u_dut.g_store_pipe[0].u_store_pipe.physical_s3_q != store_stage_address_q[2] ||
         (u_dut.g_store_pipe[0].u_store_pipe.result_s3_q == TRANSLATION_MISS) != store_stage_miss_q ||
         (u_dut.g_store_pipe[0].u_store_pipe.result_s3_q == TRANSLATION_PAGE_FAULT ||
          u_dut.g_store_pipe[0].u_store_pipe.result_s3_q == TRANSLATION_ACCESS_FAULT) !=
           store_stage_fault_q)) begin
      stages_failed[3] = 1'b1;
    end
    if (u_dut.g_store_pipe[0].u_store_pipe.valid_s3_q &&
        !u_dut.g_store_pipe[0].u_store_pipe.answered_s3_q &&
        (store_stage_miss_q || store_stage_fault_q)) begin
      stages_failed[4] = 1'b1;
    end
    if (!u_dut.g_store_pipe[0].u_store_pipe.valid_s3_q && store_stage_valid_q[2]) begin
      stages_failed[5] = 1'b1;
    end

    // S4 and the two completions name a live store not yet committed, found
    // through the shadow's store position of their ROB slot, and report its
    // address or data known
    begin
      rob_t                     rob;
      logic [STORE_INDEX_W-1:0] entry;

      rob   = u_dut.g_store_pipe[0].u_store_pipe.rob_s4_q;
      entry = rob_store_position_q[rob.index].index;
      if (u_dut.g_store_pipe[0].u_store_pipe.valid_s4_q &&
          (!store_holds(entry, rob) || store_committed_q[entry] || !store_known_q[entry] ||
           rob_address_done_q[rob.index] ||
           (u_dut.g_store_pipe[0].u_store_pipe.exception_s4_q != EXCEPTION_NONE) !=
             store_fault_q[entry])) begin
        stages_failed[6] = 1'b1;
      end

      rob   = address_completion[0].rob;
      entry = rob_store_position_q[rob.index].index;
      if (address_completion[0].valid &&
          (!store_holds(entry, rob) || store_committed_q[entry] || !store_known_q[entry] ||
           rob_address_done_q[rob.index] ||
           (address_completion[0].exception != EXCEPTION_NONE) != store_fault_q[entry])) begin
        stages_failed[7] = 1'b1;
      end

      rob   = data_completion[0].rob;
      entry = rob_store_position_q[rob.index].index;
      if (data_completion[0].valid &&
          (!store_holds(entry, rob) || store_committed_q[entry] || !store_data_valid_q[entry])) begin
        stages_failed[9] = 1'b1;
      end
    end
    if (u_dut.g_store_pipe[0].u_store_pipe.valid_s4_q && address_completion[0].valid &&
        u_dut.g_store_pipe[0].u_store_pipe.rob_s4_q == address_completion[0].rob) begin
      stages_failed[8] = 1'b1;
    end

    // Store replay flops
    if (u_dut.u_store_queue.replay_pending_q &&
        (!store_holds(u_dut.u_store_queue.replay_index_q.index, u_dut.u_store_queue.replay_rob_q) ||
         store_known_q[u_dut.u_store_queue.replay_index_q.index] ||
         !store_issued_q[u_dut.u_store_queue.replay_index_q.index])) begin
      stages_failed[10] = 1'b1;
    end
    if (u_dut.u_store_queue.replay_slot_q.valid &&
        (!store_holds(u_dut.u_store_queue.replay_slot_q.index.index,
                      store_rob_q[u_dut.u_store_queue.replay_slot_q.index.index]) ||
         store_known_q[u_dut.u_store_queue.replay_slot_q.index.index] ||
         !store_issued_q[u_dut.u_store_queue.replay_slot_q.index.index])) begin
      stages_failed[11] = 1'b1;
    end

    // One copy of a store in flight at most: parked, in the replay flops,
    // or in S2 or S3
    begin
      logic [SQ_ENTRIES-1:0] in_flight;
      logic                  doubled;
      in_flight = u_dut.u_store_queue.parked_q;
      doubled   = 1'b0;
      if (u_dut.u_store_queue.replay_pending_q) begin
        doubled   = doubled | in_flight[u_dut.u_store_queue.replay_index_q.index];
        in_flight[u_dut.u_store_queue.replay_index_q.index] = 1'b1;
      end
      if (u_dut.u_store_queue.replay_slot_q.valid) begin
        doubled   = doubled | in_flight[u_dut.u_store_queue.replay_slot_q.index.index];
        in_flight[u_dut.u_store_queue.replay_slot_q.index.index] = 1'b1;
      end
      if (u_dut.g_store_pipe[0].u_store_pipe.valid_s2_q) begin
        doubled   = doubled | in_flight[u_dut.g_store_pipe[0].u_store_pipe.index_s2_q.index];
        in_flight[u_dut.g_store_pipe[0].u_store_pipe.index_s2_q.index] = 1'b1;
      end
      if (u_dut.g_store_pipe[0].u_store_pipe.valid_s3_q) begin
        doubled   = doubled | in_flight[u_dut.g_store_pipe[0].u_store_pipe.index_s3_q.index];
      end
      if (doubled) begin
        stages_failed[12] = 1'b1;
      end
    end

    // The drain register holds the head entry's payload
    head = dut_store_head.index;
    drain_register_kept = !drain.valid ||
      (drain.address == u_dut.u_store_queue.address_q[head].physical &&
       drain.mask == u_dut.u_store_queue.address_q[head].mask &&
       drain.io == u_dut.u_store_queue.address_q[head].io &&
       drain.data == (u_dut.u_store_queue.data_q[head] <<
                      {u_dut.u_store_queue.address_q[head].physical[2:0], 3'b000}));
  end

  logic [STORE_INVARIANTS-1:0] store_invariant;
  logic [STORE_INVARIANTS-1:0] store_invariant_held_q;

  always_comb begin
    store_invariant = '1;

    // Reset release and an empty shadow before it
    store_invariant[0] = u_dut.u_reset_sync.sync_q == release_q && release_q != 2'b10 &&
                         (active || (rob_used == '0 && store_live_q == '0 &&
                                     store_head_q == '0 && store_tail_q == '0 &&
                                     drain_wait_q == '0 && store_stage_valid_q == '0));

    if (active) begin
      // Pointers
      store_invariant[1] = sq_within(store_head_q, store_tail_q) &&
                           sq_within(store_head_q, dut_store_tail) &&
                           dut_store_head == store_head_q && rob_ordered &&
                           sq_distance(store_head_q, store_tail_q) <=
                             sq_distance(store_head_q, dut_store_tail) &&
                           32'(u_dut.u_dispatch.free_stores_q) +
                             32'(sq_distance(store_head_q, dut_store_tail)) <= SQ_ENTRIES;

      // Live entries run from head to tail
      store_invariant[2] = store_live_q == store_in_range;
      for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
        if (store_live_q[entry] &&
            store_position_q[entry] != sq_position(entry, store_head_q)) begin
          store_invariant[2] = 1'b0;
        end
      end

      // Block's entries match the shadow
      store_invariant[3] = store_valid_dut == store_live_q &&
                           ((u_dut.u_store_queue.atomic_q & store_live_q) == '0);
      for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
        if (store_live_q[entry] &&
            (!store_rob_matches[entry] ||
             u_dut.u_store_queue.committed_q[entry] != store_committed_q[entry])) begin
          store_invariant[3] = 1'b0;
        end
      end

      // Committed stores lead from the head, and the commit pointer follows
      store_invariant[4] = ((store_committed_q ^ store_prefix) & store_live_q) == '0 &&
                           u_dut.u_store_queue.commit_q == store_commit_point;

      // ROB window against the queue
      store_invariant[5] = rob_window_kept;

      // Kill, restore and block
      store_invariant[6] =
        (!u_dut.u_dispatch.kill_seen_q || u_dut.u_dispatch.block_q) &&
        (u_dut.u_store_queue.squash_q == '0 || u_dut.u_dispatch.kill_seen_q) &&
        (!u_dut.u_store_queue.restore_q.valid || u_dut.u_dispatch.block_q) &&
        dut_tail_pending == store_tail_q &&
        (!u_dut.u_store_queue.restore_q.valid ||
         (sq_within(store_head_q, u_dut.u_store_queue.restore_q.tail) &&
          sq_distance(store_head_q, store_tail_q) <=
            sq_distance(store_head_q, u_dut.u_store_queue.restore_q.tail) &&
          sq_distance(store_head_q, u_dut.u_store_queue.restore_q.tail) <=
            sq_distance(store_head_q, dut_store_tail)));

      // Drain port
      store_invariant[7] =
        (!drain.valid || drain_expected) &&
        (drain_wait_q == '0 || (drain_wait_q == 2'd1 && drain.valid));

      // No AMO or SC anywhere, so the sequencer never shields a store entry
      store_invariant[8] =
        !u_dut.u_atomic.irrevocable_store_q &&
        (u_dut.u_atomic.state_q == '0 ||
         (u_dut.u_atomic.operation_q.operation != 2'd0 &&
          u_dut.u_atomic.operation_q.operation != 2'd2)) &&
        (!u_dut.u_atomic.request_valid_q ||
         (u_dut.u_atomic.request_kind_q != NONSPEC_LOCKED_READ &&
          u_dut.u_atomic.request_kind_q != NONSPEC_CONDITIONAL_WRITE)) &&
        (!u_dut.u_atomic.load_queue_atomic_head_q.valid ||
         (u_dut.u_atomic.load_queue_atomic_head_q.kind != KIND_AMO &&
          u_dut.u_atomic.load_queue_atomic_head_q.kind != KIND_SC));
      for (int entry = 0; entry < LQ_ENTRIES; entry++) begin
        if (u_dut.u_load_queue.valid_q[entry] &&
            (u_dut.u_load_queue.static_q[entry].kind == KIND_AMO ||
             u_dut.u_load_queue.static_q[entry].kind == KIND_SC)) begin
          store_invariant[8] = 1'b0;
        end
      end

      // Payload, pipe stages and drain register
      store_invariant[9]  = payload_kept;
      store_invariant[10] = stages_failed[5:0] == '0;
      store_invariant[11] = stages_failed[9:6] == '0;
      store_invariant[12] = stages_failed[12:10] == '0;
      store_invariant[13] = drain_register_kept;
    end
  end

  always_ff @(posedge clk_i) begin
    store_invariant_held_q <= store_invariant | {STORE_INVARIANTS{!rst_ni}};
  end

  // ==========================================================================
  // Environment reach
  // ==========================================================================
  logic [LOAD_PIPES-1:0] forwarded;
  logic [7:0]            parked;
  logic                  queues_full;

  always_comb begin
    parked = '0;
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      forwarded[pipe] = u_dut.load_pipe_load_queue_write_l3[pipe].valid &&
                        u_dut.load_pipe_load_queue_write_l3[pipe].forwarded;
      if (u_dut.load_pipe_load_queue_write_l3[pipe].valid) begin
        parked[u_dut.load_pipe_load_queue_write_l3[pipe].park] = 1'b1;
      end
    end
    queues_full = load_live_q == '1 && store_live_q == '1;
  end

  // Accepted non-speculative requests by kind
  logic [7:0] nonspec_accepted;

  always_comb begin
    nonspec_accepted = '0;
    if (nonspec_request.valid && nonspec_ready) begin
      nonspec_accepted[nonspec_request.kind] = 1'b1;
    end
  end

  // Both queues have handed out an index of their second lap
  logic load_wrapped_q;
  logic store_wrapped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_wrapped_q  <= 1'b0;
      store_wrapped_q <= 1'b0;
    end else if (group_accepted) begin
      for (int slot = 0; slot < WIDTH; slot++) begin
        if (dispatch.slot[slot].valid && slot_kind[slot] == 2'd1 && slot_store_index[slot].wrap) begin
          store_wrapped_q <= 1'b1;
        end
        if (dispatch.slot[slot].valid && slot_kind[slot] != 2'd1 && slot_load_index[slot].wrap) begin
          load_wrapped_q <= 1'b1;
        end
      end
    end
  end

`ifndef ELS_FORMAL_SIM
  // ==========================================================================
  // Proof obligations
  // ==========================================================================
`ifdef ELS_STORE_INVARIANTS
  always_comb begin
    assume (store_invariant_held_q == '1);
`ifdef ELS_STORE_INVARIANT_SELECT
    if (rst_ni) begin
      assert (store_invariant[`ELS_STORE_INVARIANT_SELECT]);
    end
`endif
  end
`endif

  always_comb begin
    if (active) begin
`ifdef ELS_PROPERTY_FORWARD
      assert (forward_property == '1);
`endif
`ifdef ELS_PROPERTY_STORE_ENTRIES
      assert (store_allocate_free);
      assert (store_entries_kept);
      assert (store_tail_kept);
      assert (store_credit_kept);
`endif
`ifdef ELS_PROPERTY_DRAIN
      assert (drain_ordered);
`endif
`ifdef ELS_PROPERTY_DRAIN_PROGRESS
      assert (drain_progress);
`endif
`ifdef ELS_ENVIRONMENT
      assert (!nonspec_request.valid);
`endif
`ifdef ELS_WAKE_TIGHT
      // A wait that reaches the full wake bound, asserted absent so that a
      // failure is its witness
      for (int entry = 0; entry < LQ_ENTRIES; entry++) begin
        assert (!(u_dut.u_load_queue.u_checker.waiting_q[entry] &&
                  32'(u_dut.u_load_queue.u_checker.wait_age_q[entry]) == LQ_ENTRIES + 3));
      end
`endif
`ifdef ELS_COVER_ENVIRONMENT
      cover (forwarded != '0);
      cover (parked[PARK_FILL]);
      cover (parked[PARK_REFILL]);
      cover (parked[PARK_RETRY]);
      cover (parked[PARK_STORE_DRAIN]);
      cover (parked[PARK_STORE_DATA]);
      cover (parked[PARK_ADDRESSES]);
      cover (drain_accept);
      cover (kill.valid && any_squashed);
      cover (replay.valid);
      cover (queues_full);
      cover (load_wrapped_q && store_wrapped_q);
      cover (store_wrapped_q);
      cover (store_head_q.wrap);
`ifdef ELS_STORE_MISS
      cover ((u_dut.u_store_queue.parked_q & store_valid_dut) != '0);
      cover (store_slot_s1.valid);
`endif
`ifdef ELS_ATOMICS
      cover (nonspec_accepted[NONSPEC_LR_READ]);
      cover (nonspec_accepted[NONSPEC_IO_READ]);
      cover (nonspec_accepted[NONSPEC_UNLOCKING_WRITE]);
      cover (u_dut.load_queue_atomic_taken_l1);
      cover (store_release);
      cover (irrevocable_q && (kill.flush || kill.valid));
      cover (drain_accept && drain.io);
`endif
`ifdef ELS_REGISTERS
      cover (csr_request.valid && csr_request.write && csr_request.address == '0 &&
             !csr_request.write_data[0] && !csr_request.write_data[1]);
`endif
`ifdef ELS_IMMEDIATE
      cover (load_issue[0].valid && load_issue[0].immediate[IMMEDIATE_W-1]);
`endif
`endif
    end
  end

`else
  // ==========================================================================
  // Properties in simulation
  // ==========================================================================
  p_forward :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !active || forward_property == '1);

  p_store_allocate_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !active || store_allocate_free);

  p_store_entries_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !active || store_entries_kept);

  p_store_tail_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !active || store_tail_kept);

  p_store_credit_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !active || store_credit_kept);

  p_drain_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !active || drain_ordered);

  p_drain_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !active || drain_progress);

  p_store_invariants :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_invariant == '1);

  c_forward :
  cover property (@(posedge clk_i) disable iff (!rst_ni) forwarded != '0);

  c_park_fill :
  cover property (@(posedge clk_i) disable iff (!rst_ni) parked[PARK_FILL]);

  c_park_refill :
  cover property (@(posedge clk_i) disable iff (!rst_ni) parked[PARK_REFILL]);

  c_park_retry :
  cover property (@(posedge clk_i) disable iff (!rst_ni) parked[PARK_RETRY]);

  c_park_store_drain :
  cover property (@(posedge clk_i) disable iff (!rst_ni) parked[PARK_STORE_DRAIN]);

  c_park_store_data :
  cover property (@(posedge clk_i) disable iff (!rst_ni) parked[PARK_STORE_DATA]);

  c_park_addresses :
  cover property (@(posedge clk_i) disable iff (!rst_ni) parked[PARK_ADDRESSES]);

  c_store_parked :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (u_dut.u_store_queue.parked_q & store_valid_dut) != '0);

  c_store_replay :
  cover property (@(posedge clk_i) disable iff (!rst_ni) store_slot_s1.valid);

  c_queues_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) queues_full);

  c_queues_wrapped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) load_wrapped_q && store_wrapped_q);

  p_no_nonspec :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !active || !nonspec_request.valid);
`endif

endmodule : els_formal_tb
