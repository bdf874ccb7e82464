// ============================================================================
// els_tb.sv : top-level testbench of the load-store unit
// ============================================================================

module els_tb;
  import els_config_pkg::*;
  import els_pkg::*;
  import els_tb_pkg::*;

  localparam int unsigned     HALF_PERIOD     = 5;
  localparam int unsigned     HARTS           = (WIDTH >= 8) ? 2 : 4;
  localparam longint unsigned WATCHDOG_CYCLES = 5000;
  localparam int unsigned     HOLD_LIMIT      = RESERVATION_HOLD_CYCLES;
  localparam int unsigned     RESET_EXIT_LIMIT = 8;

  // ==========================================================================
  // Units, one per hart
  // ==========================================================================
  logic                                             clk_i;
  logic                                             rst_n                  [HARTS];
  dispatch_group_t                                  dispatch               [HARTS];
  dispatch_status_t                                 dispatch_status        [HARTS];
  load_issue_t           [      LOAD_PIPES-1:0]     load_issue             [HARTS];
  logic                  [      LOAD_PIPES-1:0]     load_allowed           [HARTS];
  store_issue_t          [     STORE_PIPES-1:0]     store_issue            [HARTS];
  logic                  [     STORE_PIPES-1:0]     store_allowed          [HARTS];
  store_data_issue_t     [STORE_DATA_PORTS-1:0]     store_data             [HARTS];
  writeback_t            [      LOAD_PIPES-1:0]     writeback              [HARTS];
  address_completion_t   [     STORE_PIPES-1:0]     address_completion     [HARTS];
  data_completion_t      [STORE_DATA_PORTS-1:0]     data_completion        [HARTS];
  commit_t                                          commit                 [HARTS];
  commit_limit_t                                    commit_limit           [HARTS];
  logic                                             head_performing        [HARTS];
  kill_t                                            kill                   [HARTS];
  replay_t                                          replay                 [HARTS];
  load_request_t         [      LOAD_PIPES-1:0]     load_request           [HARTS];
  load_response_t        [      LOAD_PIPES-1:0]     load_response          [HARTS];
  translation_request_t  [     STORE_PIPES-1:0]     translation_request    [HARTS];
  translation_response_t [     STORE_PIPES-1:0]     translation_response   [HARTS];
  wake_t                                            wake                   [HARTS];
  line_loss_t                                       line_loss              [HARTS];
  drain_t                                           drain                  [HARTS];
  logic                                             drain_ready            [HARTS];
  nonspec_request_t                                 nonspec_request        [HARTS];
  logic                                             nonspec_ready          [HARTS];
  nonspec_response_t                                nonspec_response       [HARTS];
  reservation_hold_t                                reservation_hold       [HARTS];
  csr_request_t                                     csr_request            [HARTS];
  logic                                             csr_ready              [HARTS];
  csr_response_t                                    csr_response           [HARTS];

  for (genvar hart = 0; hart < HARTS; hart++) begin : g_hart
    els_top u_dut (
      .clk_i                            (clk_i),
      .rst_ni                           (rst_n[hart]),
      .core_els_dispatch_i              (dispatch[hart]),
      .els_core_dispatch_status_o       (dispatch_status[hart]),
      .core_els_load_issue_i            (load_issue[hart]),
      .els_core_load_issue_allowed_o    (load_allowed[hart]),
      .core_els_store_issue_i           (store_issue[hart]),
      .els_core_store_issue_allowed_o   (store_allowed[hart]),
      .core_els_store_data_i            (store_data[hart]),
      .els_core_writeback_o             (writeback[hart]),
      .els_core_address_completion_o    (address_completion[hart]),
      .els_core_data_completion_o       (data_completion[hart]),
      .core_els_commit_i                (commit[hart]),
      .els_core_commit_limit_o          (commit_limit[hart]),
      .els_core_head_performing_o       (head_performing[hart]),
      .core_els_kill_i                  (kill[hart]),
      .els_core_replay_o                (replay[hart]),
      .els_memory_load_request_o        (load_request[hart]),
      .memory_els_load_response_i       (load_response[hart]),
      .els_memory_translation_request_o (translation_request[hart]),
      .memory_els_translation_response_i(translation_response[hart]),
      .memory_els_wake_i                (wake[hart]),
      .memory_els_line_loss_i           (line_loss[hart]),
      .els_memory_drain_o               (drain[hart]),
      .memory_els_drain_ready_i         (drain_ready[hart]),
      .els_memory_nonspec_request_o     (nonspec_request[hart]),
      .memory_els_nonspec_ready_i       (nonspec_ready[hart]),
      .memory_els_nonspec_response_i    (nonspec_response[hart]),
      .els_memory_reservation_hold_o    (reservation_hold[hart]),
      .csr_els_request_i                (csr_request[hart]),
      .els_csr_ready_o                  (csr_ready[hart]),
      .els_csr_response_o               (csr_response[hart])
    );
  end

  // ==========================================================================
  // Clock
  // ==========================================================================
  initial begin
    clk_i = 1'b0;
    forever #HALF_PERIOD clk_i = ~clk_i;
  end

  // ==========================================================================
  // Test state
  // ==========================================================================
  string              test_name;
  longint unsigned    seed;
  longint unsigned    cycle_limit;
  els_knobs           knobs;
  els_random          random;
  els_random          reset_random;
  els_memory_side     memory;
  els_core            core[HARTS];
  bit                 running;
  bit                 test_ended;
  bit                 in_reset[HARTS];
  bit                 released[HARTS];
  longint unsigned    reset_release[HARTS];
  longint unsigned    reset_release_cycle[HARTS];
  int unsigned        active_harts;
  int                 trace_hart;
  els_trace_program   program_trace;
  string              program_path;

  // per-hart monitors
  longint unsigned    hold_since[HARTS];
  bit                 hold_seen[HARTS];
  bit                 csr_due[HARTS];
  bit                 csr_pending[HARTS];
  bit                 csr_first_cycle[HARTS];
  int unsigned        csr_reads[HARTS];
  int unsigned        first_cycle_issues[HARTS];
  bit                 second_cycle_due[HARTS];
  int unsigned        nonspec_accepted_count;
  logic [LOAD_PIPES-1:0]  load_allowed_seen[HARTS];
  logic [STORE_PIPES-1:0] store_allowed_seen[HARTS];
  drain_t             drain_waiting[HARTS];
  nonspec_request_t   nonspec_waiting[HARTS];
  int unsigned        drains_accepted;

  // measurement of the current directed case
  bit                 measure_replay;
  longint unsigned    replay_seen_cycle;
  longint unsigned    replay_seen_rob;

  localparam logic [63:0] CONTROL_RESET  = 64'h1003;
  localparam logic [63:0] CONTROL_FIELDS = 64'h1F03;
  localparam int unsigned COUNTERS       = 12;

  logic [63:0]     control_value[HARTS];
  longint unsigned counter_seen[HARTS][COUNTERS];
  logic [11:0]     csr_read_address[HARTS];
  logic [11:0]     csr_write_address[HARTS][$];
  logic [63:0]     csr_write_data[HARTS][$];
  logic [11:0]     csr_read_queue[$];
  logic [63:0]     csr_read_data;
  bit              csr_read_done;

  `include "els_tb_directed.svh"
  `include "els_litmus.svh"
  els_litmus_cover #(.HARTS(HARTS)) u_cover_points (.*);

  // ==========================================================================
  // Port encodings
  // ==========================================================================
  function automatic size_e size_code(int unsigned size);
    case (size)
      1:       return SIZE_BYTE;
      2:       return SIZE_HALF;
      4:       return SIZE_WORD;
      default: return SIZE_DOUBLE;
    endcase
  endfunction

  function automatic int unsigned size_bytes(size_e size);
    return 1 << int'(size);
  endfunction

  function automatic kind_e kind_code(els_kind_e kind);
    case (kind)
      OP_LOAD:  return KIND_LOAD;
      OP_STORE: return KIND_STORE;
      OP_FENCE: return KIND_FENCE;
      OP_AMO:   return KIND_AMO;
      OP_LR:    return KIND_LR;
      default:  return KIND_SC;
    endcase
  endfunction

  function automatic dispatch_slot_t slot_of(els_core model, els_op op);
    dispatch_slot_t slot = '0;
    slot.valid        = 1'b1;
    slot.kind         = kind_code(op.kind);
    slot.size         = size_code(op.size);
    slot.sign_extend  = op.is_signed;
    slot.fp_word      = op.fp_word;
    slot.rob          = rob_t'(model.rob_code(op.rob));
    slot.destination  = preg_t'(op.destination);
    slot.pc_hash      = pc_hash_t'(op.pc_hash);
    slot.predecessor  = fence_set_t'(op.predecessor);
    slot.successor    = fence_set_t'(op.successor);
    slot.amo_function = op.amo;
    slot.aq           = op.aq;
    slot.rl           = op.rl;
    return slot;
  endfunction

  // ==========================================================================
  // Cycle step at the falling edge
  // ==========================================================================
  // Outputs are sampled and inputs driven at the falling edge, so every unit
  // samples stable inputs at the rising edge. Responses of the memory side
  // that the ports present in the request's cycle are formed here too.
  always @(negedge clk_i) begin
    if (running) step();
  end

  function automatic void drive_idle(int unsigned hart);
    dispatch[hart]             = '0;
    load_issue[hart]           = '0;
    store_issue[hart]          = '0;
    store_data[hart]           = '0;
    commit[hart]               = '0;
    kill[hart]                 = '0;
    load_response[hart]        = '0;
    translation_response[hart] = '0;
    wake[hart]                 = '0;
    line_loss[hart]            = '0;
    drain_ready[hart]          = 1'b0;
    nonspec_ready[hart]        = 1'b0;
    nonspec_response[hart]     = '0;
    csr_request[hart]          = '0;
  endfunction

  // The unit is in reset until its status shows free entries again
  function automatic bit unit_ready(int unsigned hart);
    return rst_n[hart] === 1'b1 && dispatch_status[hart].block === 1'b0 &&
           dispatch_status[hart].free_loads !== '0;
  endfunction

  function automatic void check_in_reset(int unsigned hart);
    if (dispatch_status[hart].free_loads !== '0 || dispatch_status[hart].free_stores !== '0 ||
        dispatch_status[hart].block !== 1'b1 || load_allowed[hart] !== '0 ||
        store_allowed[hart] !== '0 || csr_ready[hart] !== 1'b0 || drain[hart].valid !== 1'b0 ||
        nonspec_request[hart].valid !== 1'b0 || replay[hart].valid !== 1'b0 ||
        writeback[hart][0].valid !== 1'b0 || load_request[hart][0].valid !== 1'b0) begin
      els_fail($sformatf("hart %0d in reset: free %0d/%0d block %0b allowed %0b/%0b csr ready %0b",
                         hart, dispatch_status[hart].free_loads,
                         dispatch_status[hart].free_stores, dispatch_status[hart].block,
                         load_allowed[hart], store_allowed[hart], csr_ready[hart]));
    end
  endfunction

  task automatic step();
    els_cycle++;
    memory.begin_cycle();

    for (int hart = 0; hart < HARTS; hart++) begin
      if (rst_n[hart] !== 1'b1) begin
        if (!in_reset[hart]) begin
          core[hart].reset();
          memory.reset_hart(hart);
          core[hart].resets++;
        end
        in_reset[hart]      = 1'b1;
        released[hart]      = 1'b0;
        csr_pending[hart]   = 1'b0;
        csr_reset(hart);
        reset_release[hart] = 0;
        check_in_reset(hart);
        drive_idle(hart);
        continue;
      end
      if (in_reset[hart]) begin
        if (!released[hart] && reset_release[hart] == 0) reset_release[hart] = els_cycle;
        if (!unit_ready(hart)) begin
          drive_idle(hart);
          if (els_cycle > reset_release[hart] + RESET_EXIT_LIMIT) begin
            els_fail($sformatf("hart %0d: still in reset %0d cycles after its reset ended", hart,
                               RESET_EXIT_LIMIT));
            end_test();
          end
          continue;
        end
        reset_release[hart] = 0;
        in_reset[hart]            = 1'b0;
        released[hart]            = 1'b1;
        reset_release_cycle[hart] = els_cycle;

        // The first cycle after reset takes an issue on every pipe
        load_allowed_seen[hart]  = '1;
        store_allowed_seen[hart] = '1;
        drain_waiting[hart]      = '0;
        nonspec_waiting[hart]    = '0;
        if (dispatch_status[hart].free_loads != LOAD_QUEUE_ENTRIES ||
            dispatch_status[hart].free_stores != STORE_QUEUE_ENTRIES) begin
          els_fail($sformatf("hart %0d: free %0d loads %0d stores after reset", hart,
                             dispatch_status[hart].free_loads, dispatch_status[hart].free_stores));
        end
        if (knobs.first_cycle_access && hart < int'(active_harts)) begin
          core[hart].first_cycle_due = 1'b1;
          second_cycle_due[hart]     = 1'b1;
          csr_due[hart]              = 1'b1;
          csr_first_cycle[hart]      = 1'b1;
          if (load_allowed[hart] !== '1 || store_allowed[hart] !== '1) begin
            els_fail($sformatf("hart %0d: issue not allowed in the first cycle after reset", hart));
          end
        end
      end
      take_outputs(hart);
    end

    memory_cycle();

    for (int hart = 0; hart < HARTS; hart++) begin
      if (in_reset[hart]) continue;
      if (second_cycle_due[hart] && !core[hart].first_cycle_due) begin
        core[hart].full_rate = 1'b1;
      end
      core[hart].cycle();
      if (second_cycle_due[hart] && core[hart].full_rate && !core[hart].first_cycle_due &&
          core[hart].groups > 0 && els_cycle > 0) begin
        int unsigned issued = 0;
        foreach (core[hart].load_issue[pipe]) issued += (core[hart].load_issue[pipe] != null);
        foreach (core[hart].store_issue[pipe]) issued += (core[hart].store_issue[pipe] != null);
        if (issued != 0) begin
          if (issued == LOAD_PIPES + STORE_PIPES) first_cycle_issues[hart]++;
          second_cycle_due[hart] = 1'b0;
          core[hart].full_rate   = 1'b0;
        end
      end
      drive_inputs(hart);
      csr_step(hart);
    end

    watchdog();
  endtask

  // ==========================================================================
  // Outputs of one unit into its core model
  // ==========================================================================
  function automatic void take_outputs(int unsigned hart);
    els_core model = core[hart];
    model.free_loads      = dispatch_status[hart].free_loads;
    model.free_stores     = dispatch_status[hart].free_stores;
    model.dispatch_block  = dispatch_status[hart].block;
    model.head_performing = head_performing[hart];
    model.nonspec_busy    = nonspec_request[hart].valid;
    model.check_head_performing();

    // block is high exactly in the two cycles after a kill
    if (model.last_kill_cycle != 0 && els_cycle <= model.last_kill_cycle + 3 &&
        model.last_kill_cycle >= reset_release_cycle[hart]) begin
      bit expected = els_cycle <= model.last_kill_cycle + 2;
      if (dispatch_status[hart].block !== expected) begin
        els_fail($sformatf("hart %0d: block %0b %0d cycles after a kill", hart,
                           dispatch_status[hart].block, els_cycle - model.last_kill_cycle));
      end
    end

    // The commit limit holds back commits in the cycle it is seen, the cycle
    // after the state that set it. Issue allowed acts in the cycle after.
    model.limit_valid = commit_limit[hart].valid;
    model.limit       = els_core::decode(commit_limit[hart].rob, ROB_ENTRIES, model.rob_head);
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      model.load_allowed[pipe] = load_allowed_seen[hart][pipe];
    end
    for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
      model.store_allowed[pipe] = store_allowed_seen[hart][pipe];
    end
    load_allowed_seen[hart]  = load_allowed[hart];
    store_allowed_seen[hart] = store_allowed[hart];
    for (int pipe = 0; pipe + 1 < LOAD_PIPES; pipe++) begin
      if (load_allowed[hart][pipe] !== 1'b1) begin
        els_fail($sformatf("hart %0d: load pipe %0d not allowed, only the last pipe may drop",
                           hart, pipe));
      end
    end
    for (int pipe = 0; pipe + 1 < STORE_PIPES; pipe++) begin
      if (store_allowed[hart][pipe] !== 1'b1) begin
        els_fail($sformatf("hart %0d: store pipe %0d not allowed, only the last pipe may drop",
                           hart, pipe));
      end
    end

    // requests stay unchanged until accepted
    if (drain_waiting[hart].valid && drain[hart] !== drain_waiting[hart]) begin
      els_fail($sformatf("hart %0d: drain request changed before it was accepted", hart));
    end
    // a kill or flush may withdraw the request of an operation it cancels
    if (nonspec_waiting[hart].valid && nonspec_request[hart] !== nonspec_waiting[hart] &&
        model.last_kill_cycle + 1 != els_cycle) begin
      els_fail($sformatf("hart %0d: non-speculative request changed before it was accepted",
                         hart));
    end

    // queue tails and credits
    if (!dispatch_status[hart].block && model.last_kill_cycle + 1 < els_cycle) begin
      void'(model.adopt_store_tail(dispatch_status[hart].store_tail));
      model.released_maybe = 1'b0;
      if (dispatch_status[hart].load_tail != model.load_code(model.load_tail) ||
          dispatch_status[hart].store_tail != model.store_code(model.store_tail)) begin
        els_fail($sformatf("hart %0d: tails %0h/%0h, expected %0h/%0h", hart,
                           dispatch_status[hart].load_tail, dispatch_status[hart].store_tail,
                           model.load_code(model.load_tail), model.store_code(model.store_tail)));
      end
    end
    // A failing SC frees its entry before its writeback shows the failure
    if (dispatch_status[hart].free_loads > LOAD_QUEUE_ENTRIES - (model.load_tail - model.load_head) ||
        dispatch_status[hart].free_stores > STORE_QUEUE_ENTRIES - (model.store_tail - model.store_head) +
                                            (model.sc_at_head() ? 1 : 0)) begin
      els_fail($sformatf("hart %0d: free %0d loads %0d stores, the model holds %0d and %0d", hart,
                         dispatch_status[hart].free_loads, dispatch_status[hart].free_stores,
                         model.load_tail - model.load_head, model.store_tail - model.store_head));
    end

    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      writeback_t result = writeback[hart][pipe];
      if (result.valid) begin
        model.writeback(result.rob, result.destination, result.data, result.exception,
                        result.address, pipe);
      end
    end
    for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
      address_completion_t done = address_completion[hart][pipe];
      if (done.valid) model.address_completion(done.rob, done.exception, done.address, pipe);
    end
    for (int port = 0; port < STORE_DATA_PORTS; port++) begin
      if (data_completion[hart][port].valid) begin
        model.data_completion(data_completion[hart][port].rob, port);
      end
    end
    if (replay[hart].valid) begin
      if (measure_replay && hart == 0) begin
        replay_seen_cycle = els_cycle;
        replay_seen_rob   = replay[hart].rob;
      end
      model.replay(replay[hart].rob, replay[hart].cause);
    end

    // reservation hold
    if (reservation_hold[hart].valid) begin
      longint unsigned line = longint'(reservation_hold[hart].line) << 6;
      if (!hold_seen[hart] && memory.side[hart].hold_line != line) begin
        hold_since[hart]              = els_cycle;
        memory.side[hart].hold_start  = els_cycle;
        memory.side[hart].hold_line   = line;
      end
      hold_seen[hart]               = 1'b1;
      memory.side[hart].hold_valid  = 1'b1;
      if (els_cycle > hold_since[hart] + HOLD_LIMIT + 1) begin
        els_fail($sformatf("hart %0d: reservation hold on line %0h for %0d cycles", hart, line,
                           els_cycle - hold_since[hart]));
        hold_since[hart] = els_cycle;
      end
    end else begin
      hold_seen[hart]              = 1'b0;
      memory.side[hart].hold_valid = 1'b0;
    end
  endfunction

  // ==========================================================================
  // Memory side
  // ==========================================================================
  function automatic void memory_cycle();
    // writes first: drains and non-speculative writes, then other agents
    for (int hart = 0; hart < HARTS; hart++) begin
      drain_ready[hart]   = 1'b0;
      nonspec_ready[hart] = 1'b0;
      if (in_reset[hart]) continue;
      drain_waiting[hart]   = drain[hart];
      nonspec_waiting[hart] = nonspec_request[hart];
      if (drain[hart].valid) begin
        longint unsigned order;
        if (memory.drain(hart, 1'b1, drain[hart].address, drain[hart].data, drain[hart].mask,
                         order)) begin
          drain_waiting[hart] = '0;
          drain_ready[hart] = 1'b1;
          drains_accepted++;
          core[hart].drained(drain[hart].address, drain[hart].data, drain[hart].mask,
                             drain[hart].io, order);
        end
      end else begin
        drain_ready[hart] = memory.random.chance(knobs.drain_ready_permille);
      end
      if (nonspec_request[hart].valid) begin
        els_nonspec request = new();
        request.kind    = nonspec_request[hart].kind;
        request.address = nonspec_request[hart].address;
        request.size    = size_bytes(nonspec_request[hart].size);
        request.data    = nonspec_request[hart].data;
        if (memory.nonspec_accept(hart, request)) begin
          nonspec_ready[hart]   = 1'b1;
          nonspec_waiting[hart] = '0;

          // Each LR read starts a new hold window
          if (request.kind == NONSPEC_LR_READ) begin
            hold_since[hart]             = els_cycle + 1;
            memory.side[hart].hold_start = els_cycle + 1;
            memory.side[hart].hold_line  = els_line(request.address);
          end
          nonspec_accepted_count++;
          core[hart].nonspec_accepted(request);
        end
      end
    end
    memory.other_agents();
    memory.evictions();
    memory.drop_pages();

    // answers in the request's cycle, after every loss of the cycle
    for (int hart = 0; hart < HARTS; hart++) begin
      load_response[hart]        = '0;
      translation_response[hart] = '0;
      nonspec_response[hart]     = '0;
      if (in_reset[hart]) continue;
      for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
        if (load_request[hart][pipe].valid) begin
          els_answer answer = memory.load(hart, load_request[hart][pipe].address);
          load_response[hart][pipe].valid   = 1'b1;
          load_response[hart][pipe].result  = answer_code(answer.result);
          load_response[hart][pipe].handle  = handle_t'(answer.handle);
          load_response[hart][pipe].address = paddr_t'(answer.physical);
          load_response[hart][pipe].io      = answer.io;
          load_response[hart][pipe].data    = answer.data;
        end
      end
      for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
        if (translation_request[hart][pipe].valid) begin
          longint unsigned address = translation_request[hart][pipe].address;
          els_answer_e     result  = memory.translate(hart, address);
          translation_response[hart][pipe].valid   = 1'b1;
          translation_response[hart][pipe].result  =
            (result == ANSWER_HIT) ? TRANSLATION_HIT :
            (result == ANSWER_TLB_MISS) ? TRANSLATION_MISS :
            (result == ANSWER_ACCESS_FAULT) ? TRANSLATION_ACCESS_FAULT : TRANSLATION_PAGE_FAULT;
          translation_response[hart][pipe].address = paddr_t'(address);
          translation_response[hart][pipe].io      = els_is_io(address);
        end
      end
      begin
        els_nonspec done = memory.nonspec_response(hart);
        if (done != null) begin
          nonspec_response[hart].valid   = 1'b1;
          nonspec_response[hart].data    = done.read_data;
          nonspec_response[hart].success = done.success;
          nonspec_response[hart].fault   = done.fault;
        end
      end
    end

    memory.wakes();
    for (int hart = 0; hart < HARTS; hart++) begin
      wake[hart]      = '0;
      line_loss[hart] = '0;
      if (in_reset[hart]) continue;
      wake[hart].fill        = MISS_HANDLES'(memory.side[hart].fill_mask);
      wake[hart].refill      = memory.side[hart].refill_valid;
      line_loss[hart].valid  = memory.side[hart].loss_valid;
      line_loss[hart].line   = line_t'(memory.side[hart].loss_line >> 6);
    end
  endfunction

  function automatic load_result_e answer_code(els_answer_e result);
    case (result)
      ANSWER_HIT:      return RESULT_HIT;
      ANSWER_MISS:     return RESULT_MISS;
      ANSWER_TLB_MISS: return RESULT_TLB_MISS;
      ANSWER_RETRY:    return RESULT_RETRY;
      ANSWER_FAULT:    return RESULT_PAGE_FAULT;
      default:         return RESULT_ACCESS_FAULT;
    endcase
  endfunction

  // ==========================================================================
  // Inputs of one unit from its core model
  // ==========================================================================
  function automatic void drive_inputs(int unsigned hart);
    els_core         model = core[hart];
    dispatch_group_t group = '0;
    commit_t         retire = '0;
    kill_t           squash = '0;

    foreach (model.slot[i]) begin
      if (model.slot[i] != null) group.slot[i] = slot_of(model, model.slot[i]);
    end
    dispatch[hart] = group;

    load_issue[hart] = '0;
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      els_op op = model.load_issue[pipe];
      if (op == null) continue;
      load_issue[hart][pipe].valid     = 1'b1;
      load_issue[hart][pipe].index     = lq_t'(model.load_code(op.load_index));
      load_issue[hart][pipe].base      = op.base;
      load_issue[hart][pipe].immediate = IMMEDIATE_W'(op.immediate);
    end
    store_issue[hart] = '0;
    for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
      els_op op = model.store_issue[pipe];
      if (op == null) continue;
      store_issue[hart][pipe].valid     = 1'b1;
      store_issue[hart][pipe].index     = sq_t'(model.store_code(op.store_index));
      store_issue[hart][pipe].base      = op.base;
      store_issue[hart][pipe].immediate = IMMEDIATE_W'(op.immediate);
    end
    store_data[hart] = '0;
    for (int port = 0; port < STORE_DATA_PORTS; port++) begin
      els_op op = model.data_issue[port];
      if (op == null) continue;
      store_data[hart][port].valid = 1'b1;
      store_data[hart][port].index = sq_t'(model.store_code(op.store_index));
      store_data[hart][port].data  = op.data;
    end

    retire.loads  = SLOT_COUNT_W'(model.commit_loads);
    retire.stores = SLOT_COUNT_W'(model.commit_stores);
    retire.head   = rob_t'(model.rob_code(model.rob_head));
    commit[hart]  = retire;

    squash.valid     = model.kill_valid;
    squash.flush     = model.kill_flush;
    squash.inclusive = model.kill_inclusive;
    squash.rob       = rob_t'(model.rob_code(model.kill_rob));
    kill[hart]       = squash;
  endfunction

  // ==========================================================================
  // Register port
  // ==========================================================================
  // A read of CONTROL in the first cycle after reset, writes a test asks for,
  // and random reads of the map. A read answers in the next cycle; CONTROL
  // holds what was written and every counter only grows between writes.
  function automatic void csr_reset(int unsigned hart);
    control_value[hart] = CONTROL_RESET;
    for (int i = 0; i < COUNTERS; i++) counter_seen[hart][i] = 0;
  endfunction

  function automatic void csr_check(int unsigned hart, logic [63:0] data);
    int unsigned address = csr_read_address[hart];
    if (address == 0) begin
      if ((data & CONTROL_FIELDS) !== control_value[hart]) begin
        els_fail($sformatf("hart %0d: CONTROL reads %0h, expected %0h", hart, data,
                           control_value[hart]));
      end
    end else if (address >= 'h100 && address < 'h100 + 8 * COUNTERS) begin
      int unsigned counter = (address - 'h100) / 8;
      if (data < counter_seen[hart][counter]) begin
        els_fail($sformatf("hart %0d: counter %0h fell from %0d to %0d", hart, address,
                           counter_seen[hart][counter], data));
      end
      counter_seen[hart][counter] = data;
    end else if (data !== '0) begin
      els_fail($sformatf("hart %0d: unmapped register %0h reads %0h", hart, address, data));
    end
  endfunction

  function automatic void csr_step(int unsigned hart);
    csr_request_t request = '0;
    if (csr_pending[hart]) begin
      if (csr_response[hart].valid !== 1'b1) begin
        els_fail($sformatf("hart %0d: no register response in the cycle after the request", hart));
      end else begin
        csr_check(hart, csr_response[hart].data);
        if (hart == 0) begin
          csr_read_data = csr_response[hart].data;
          csr_read_done = 1'b1;
        end
      end
      csr_pending[hart] = 1'b0;
    end else if (csr_response[hart].valid === 1'b1) begin
      els_fail($sformatf("hart %0d: register response with no request", hart));
    end
    if (csr_due[hart]) begin
      if (csr_ready[hart] !== 1'b1) begin
        els_fail($sformatf("hart %0d: register port not ready in the first cycle after reset", hart));
      end
      request.valid   = 1'b1;
      request.address = '0;
      csr_due[hart]   = 1'b0;
    end else if (hart == 0 && csr_read_queue.size() != 0) begin
      request.valid   = 1'b1;
      request.address = csr_read_queue[0];
    end else if (csr_write_address[hart].size() != 0) begin
      request.valid      = 1'b1;
      request.write      = 1'b1;
      request.address    = csr_write_address[hart][0];
      request.write_data = csr_write_data[hart][0];
    end else if (random.chance(knobs.csr_permille)) begin
      request.valid   = 1'b1;
      request.address = CSR_ADDRESS_W'(8 * random.below(24)) | (random.chance(500) ? 12'h100 : 12'h0);
    end
    if (request.valid && csr_ready[hart] === 1'b1) begin
      if (request.write) begin
        void'(csr_write_address[hart].pop_front());
        void'(csr_write_data[hart].pop_front());
        if (request.address == 0) control_value[hart] = request.write_data & CONTROL_FIELDS;
        if (request.address >= 'h100 && request.address < 'h100 + 8 * COUNTERS) begin
          counter_seen[hart][(request.address - 'h100) / 8] = request.write_data;
        end
      end else begin
        if (hart == 0 && csr_read_queue.size() != 0 && request.address == csr_read_queue[0]) begin
          void'(csr_read_queue.pop_front());
          csr_read_done = 1'b0;
        end
        csr_pending[hart]      = 1'b1;
        csr_read_address[hart] = request.address;
        csr_reads[hart]++;
      end
    end
    csr_request[hart] = request;
  endfunction

  // ==========================================================================
  // Watchdog and end of test
  // ==========================================================================
  task automatic watchdog();
    for (int hart = 0; hart < HARTS; hart++) begin
      if (in_reset[hart] || core[hart].idle() || core[hart].commit_hold) begin
        core[hart].last_commit_cycle = els_cycle;
        continue;
      end
      if (els_cycle > core[hart].last_commit_cycle + WATCHDOG_CYCLES) begin
        els_op head = core[hart].head_op();
        els_fail($sformatf("hart %0d: no commit for %0d cycles, head %s, %0d stores to drain",
                           hart, WATCHDOG_CYCLES, head == null ? "none" : head.describe(),
                           core[hart].drain_pending.size()));
        end_test();
      end
    end
  endtask

  task automatic end_test();
    if (test_ended) return;
    test_ended = 1'b1;
    running    = 1'b0;
    for (int hart = 0; hart < HARTS; hart++) if (hart < int'(active_harts)) core[hart].report();
    $display("memory side: %0d drains, %0d non-speculative requests, %0d other-agent writes",
             drains_accepted, nonspec_accepted_count, memory.other_writes);
    if (els_failures == 0) begin
      $display("TEST %s PASSED", test_name);
    end else begin
      $display("  testbench failures %0d", els_failures);
      $display("TEST %s FAILED", test_name);
      $fatal(1, "test %s failed", test_name);
    end
    $finish;
  endtask

  function automatic void require(bit condition, string message);
    if (!condition) els_fail(message);
  endfunction

  task automatic run_cycles(longint unsigned count);
    for (longint unsigned i = 0; i < count; i++) begin
      @(posedge clk_i);
      if (test_ended) return;
    end
  endtask

  // Waits until every active hart has committed and drained everything
  task automatic quiesce(int unsigned limit);
    int unsigned waited = 0;
    bit          busy = 1'b1;
    while (busy) begin
      busy = 1'b0;
      for (int hart = 0; hart < int'(active_harts); hart++) begin
        if (!core[hart].idle()) busy = 1'b1;
      end
      if (!busy) break;
      @(posedge clk_i);
      if (++waited > limit) begin
        els_fail($sformatf("the harts did not drain within %0d cycles", limit));
        end_test();
      end
    end
  endtask

  // ==========================================================================
  // Reset in mid-traffic
  // ==========================================================================
  // Edges of a reset avoid both clock edges, so the models see each reset in
  // a known cycle.
  function automatic int unsigned reset_offset();
    int unsigned offset = reset_random.range(1, 2 * HALF_PERIOD - 2);
    return (offset >= HALF_PERIOD) ? offset + 1 : offset;
  endfunction

  // Resets every active hart, on one pair of edges or each in its own
  // window. Every window starts before the first one ends, so they overlap.
  // The draws are made before the fork to keep both simulators alike.
  task automatic reset_harts(bit together);
    int unsigned start[HARTS];
    int unsigned fall[HARTS];
    int unsigned length[HARTS];
    int unsigned rise[HARTS];
    for (int hart = 0; hart < int'(active_harts); hart++) begin
      start[hart]  = (together || hart == 0) ? 0 : reset_random.range(0, 2);
      fall[hart]   = (together && hart != 0) ? fall[0] : reset_offset();
      length[hart] = (together && hart != 0) ? length[0] : reset_random.range(3, 6);
      rise[hart]   = (together && hart != 0) ? rise[0] : reset_offset();
    end
    for (int hart = 0; hart < int'(active_harts); hart++) begin
      automatic int unsigned index = hart;
      fork
        begin
          repeat (start[index]) @(posedge clk_i);
          repeat (fall[index]) #1;
          rst_n[index] = 1'b0;
          @(negedge clk_i);
          repeat (length[index]) @(posedge clk_i);
          repeat (rise[index]) #1;
          rst_n[index] = 1'b1;
        end
      join_none
    end
    wait fork;
  endtask

  // Each reset takes the next hart in turn, alone, or with the given chance
  // every hart together or in overlapping windows
  task automatic reset_storm(int unsigned gap_min, int unsigned gap_max,
                             int unsigned all_permille = 0);
    int unsigned count = 0;
    forever begin
      int unsigned hart;
      repeat (reset_random.range(gap_min, gap_max)) @(posedge clk_i);
      if (all_permille != 0 && reset_random.chance(all_permille)) begin
        reset_harts(reset_random.chance(500));
        continue;
      end
      hart = count++ % active_harts;
      repeat (reset_offset()) #1;
      rst_n[hart] = 1'b0;
      @(negedge clk_i);
      repeat (reset_random.range(1, 4)) @(posedge clk_i);
      repeat (reset_offset()) #1;
      rst_n[hart] = 1'b1;
    end
  endtask

  // ==========================================================================
  // Test selection
  // ==========================================================================
  function automatic void configure(string name);
    active_harts = HARTS;
    case (name)
      "random": begin
        knobs.other_write_permille = 20;
        knobs.csr_permille         = 10;
      end
      "random_reset": begin
        knobs.first_cycle_access   = 1'b1;
        knobs.csr_permille         = 20;
        knobs.other_write_permille = 20;
      end
      "random_private": begin
        active_harts        = 1;
        knobs.shared_permille = 0;
      end
      "program": begin
        active_harts           = 1;
        knobs.sc_fail_permille = 0;
      end
      `ELS_LITMUS_TESTS: litmus_knobs(name);
      default: begin
        if (!directed_test(name)) els_fail($sformatf("unknown test %s", name));
        directed_knobs(name);
        if (reset_case(name)) reset_case_knobs(name);
        if (coverage_case(name)) coverage_case_knobs(name);
        if (corner_case(name)) corner_case_knobs(name);
        if (proof_case(name)) proof_case_knobs(name);
      end
    endcase
  endfunction

  initial begin
    running    = 1'b0;
    test_ended = 1'b0;
    for (int hart = 0; hart < HARTS; hart++) begin
      rst_n[hart]    = 1'b1;
      in_reset[hart] = 1'b1;
      drive_idle(hart);
    end

    // Reset falls just after time zero, because a two-state start at zero
    // has no falling edge to trigger the asynchronous reset.
    #1;
    for (int hart = 0; hart < HARTS; hart++) rst_n[hart] = 1'b0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 20000;

    knobs        = new();
    random       = new(seed);
    reset_random = new(seed ^ 64'h5EED);
    configure(test_name);
    memory = new(knobs, seed, HARTS, MISS_HANDLES);
    for (int hart = 0; hart < HARTS; hart++) begin
      core[hart] = new(hart, knobs, seed, memory.memory);
      core[hart].trace = $test$plusargs("trace");
      if ($value$plusargs("trace_hart=%d", trace_hart)) core[hart].trace &= (hart == trace_hart);
      if (hart >= int'(active_harts)) core[hart].source.idle = 1'b1;
    end
    configure_cores(test_name);

    // A program replays one hart's trace from the reference simulator
    if (test_name == "program") begin
      if (!$value$plusargs("program=%s", program_path)) program_path = "";
      program_trace = new(program_path);
      core[0].source.scripted = 1'b1;
      if (program_trace.read()) begin
        program_trace.preload(memory.memory);
        program_trace.feed(core[0].source);
      end
    end

    $display("TEST %s seed %0d cycles %0d: width %0d, ROB %0d, queues %0d/%0d, pipes %0d/%0d/%0d, harts %0d",
             test_name, seed, cycle_limit, WIDTH, ROB_ENTRIES, LOAD_QUEUE_ENTRIES,
             STORE_QUEUE_ENTRIES, LOAD_PIPES, STORE_PIPES, STORE_DATA_PORTS, active_harts);

    running = 1'b1;
    repeat (3) @(posedge clk_i);
    #2;
    for (int hart = 0; hart < HARTS; hart++) rst_n[hart] = 1'b1;

    // Each test runs in a fork of its own, so Verilator builds it as a
    // function of its own.
    case (test_name)
      "random", "random_private": begin
        run_cycles(cycle_limit);
      end
      "random_reset": begin
        fork
          reset_storm(400, 1200);
        join_none
        run_cycles(cycle_limit);
        disable fork;
        for (int hart = 0; hart < HARTS; hart++) begin
          if (!rst_n[hart]) begin
            repeat (reset_offset()) #1;
            rst_n[hart] = 1'b1;
          end
        end
        run_cycles(50);
        for (int hart = 0; hart < int'(active_harts); hart++) begin
          require(core[hart].resets >= 2,
                  $sformatf("hart %0d: only %0d resets", hart, core[hart].resets));
          require(core[hart].first_cycle_groups >= core[hart].resets,
                  $sformatf("hart %0d: %0d full first groups after %0d resets", hart,
                            core[hart].first_cycle_groups, core[hart].resets));
          require(csr_reads[hart] >= core[hart].resets,
                  $sformatf("hart %0d: %0d register reads after %0d resets", hart,
                            csr_reads[hart], core[hart].resets));
        end
      end
      "program": begin
        quiesce(int'(cycle_limit));
        program_trace.check(core[0], memory.memory);
      end
      `ELS_LITMUS_TESTS: begin
        fork
          run_litmus(test_name);
        join
      end
      default: begin
        run_directed(test_name);
      end
    endcase

    // coverage goals of the random tests
    if (test_name inside {"random", "random_private"}) begin
      for (int hart = 0; hart < int'(active_harts); hart++) begin
        require(core[hart].commits > 1000,
                $sformatf("hart %0d: only %0d commits", hart, core[hart].commits));
        require(core[hart].load_wraps >= 2,
                $sformatf("hart %0d: only %0d load-queue wraps", hart, core[hart].load_wraps));
        require(core[hart].mispredicts > 0 && core[hart].inclusive_kills > 0 &&
                core[hart].flushes > 0, $sformatf("hart %0d: too few kills", hart));
      end
    end
    for (int hart = 0; hart < int'(active_harts); hart++) begin
      require(core[hart].commits > 0, $sformatf("hart %0d: nothing committed", hart));
    end
    end_test();
  end

endmodule : els_tb
