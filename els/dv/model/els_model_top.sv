// ============================================================================
// els_model_top.sv : behavioral load-store unit for testbench self-checks
// ============================================================================

// Written from the interface specification alone, with the ports of
// els_top. It stands in for the design when the testbench is built with
// ELS_MODEL_DUT, so the models and checks can be exercised on their own.
// It speculates past unknown store addresses and has no load-wait table.
module els_model_top
  import els_config_pkg::*;
  import els_pkg::*;
(
  input  logic                                          clk_i,
  input  logic                                          rst_ni,
  input  dispatch_group_t                               core_els_dispatch_i,
  output dispatch_status_t                              els_core_dispatch_status_o,
  input  load_issue_t           [      LOAD_PIPES-1:0]  core_els_load_issue_i,
  output logic                  [      LOAD_PIPES-1:0]  els_core_load_issue_allowed_o,
  input  store_issue_t          [     STORE_PIPES-1:0]  core_els_store_issue_i,
  output logic                  [     STORE_PIPES-1:0]  els_core_store_issue_allowed_o,
  input  store_data_issue_t     [STORE_DATA_PORTS-1:0]  core_els_store_data_i,
  output writeback_t            [      LOAD_PIPES-1:0]  els_core_writeback_o,
  output address_completion_t   [     STORE_PIPES-1:0]  els_core_address_completion_o,
  output data_completion_t      [STORE_DATA_PORTS-1:0]  els_core_data_completion_o,
  input  commit_t                                       core_els_commit_i,
  output commit_limit_t                                 els_core_commit_limit_o,
  output logic                                          els_core_head_performing_o,
  input  kill_t                                         core_els_kill_i,
  output replay_t                                       els_core_replay_o,
  output load_request_t         [      LOAD_PIPES-1:0]  els_memory_load_request_o,
  input  load_response_t        [      LOAD_PIPES-1:0]  memory_els_load_response_i,
  output translation_request_t  [     STORE_PIPES-1:0]  els_memory_translation_request_o,
  input  translation_response_t [     STORE_PIPES-1:0]  memory_els_translation_response_i,
  input  wake_t                                         memory_els_wake_i,
  input  line_loss_t                                    memory_els_line_loss_i,
  output drain_t                                        els_memory_drain_o,
  input  logic                                          memory_els_drain_ready_i,
  output nonspec_request_t                              els_memory_nonspec_request_o,
  input  logic                                          memory_els_nonspec_ready_i,
  input  nonspec_response_t                             memory_els_nonspec_response_i,
  output reservation_hold_t                             els_memory_reservation_hold_o,
  input  csr_request_t                                  csr_els_request_i,
  output logic                                          els_csr_ready_o,
  output csr_response_t                                 els_csr_response_o
);

  localparam int LQ  = LOAD_QUEUE_ENTRIES;
  localparam int SQ  = STORE_QUEUE_ENTRIES;
  localparam int ROB = ROB_ENTRIES;

  // ==========================================================================
  // Entries, with serial positions that only grow
  // ==========================================================================
  typedef struct {
    bit              valid;
    kind_e           kind;
    size_e           size;
    bit              sign_extend;
    bit              fp_word;
    int              rob;
    int              destination;
    bit [3:0]        predecessor;
    bit [3:0]        successor;
    amo_function_e   amo;
    int              store_boundary;
    bit              address_known;
    longint unsigned address;
    bit              performed;
    int              forward_source;
    park_e           park;
    int              park_handle;
    int              park_store;
    int              park_since;
    bit              woken;
    bit              replay_pending;
    bit              hold;
    bit              io;
    bit              in_flight;
  } load_entry_t;

  typedef struct {
    bit              valid;
    kind_e           kind;
    size_e           size;
    int              rob;
    int              load_boundary;
    bit              address_known;
    longint unsigned address;
    bit              io;
    bit              exception;
    bit              data_valid;
    longint unsigned data;
    bit              committed;
    bit              parked;
    bit              woken;
    bit              in_flight;
  } store_entry_t;

  typedef struct {
    bit              valid;
    int              serial;
    bit              sequencer;
    longint unsigned address;
    exception_e      exception;
    longint unsigned data;
    load_response_t  response;
    bit [31:0]       fills;
    bit              refill;
  } load_stage_t;

  typedef struct {
    bit              valid;
    int              serial;
    longint unsigned address;
    exception_e      exception;
    translation_response_t response;
    int              victim;
  } store_stage_t;

  load_entry_t  lq[LQ];
  store_entry_t sq[SQ];
  int           lq_head, lq_tail, sq_head, sq_tail, sq_commit;
  int           rob_head;
  load_stage_t  l2[LOAD_PIPES], l3[LOAD_PIPES];
  store_stage_t s2[STORE_PIPES], s3[STORE_PIPES], s4[STORE_PIPES];
  int           loss_pick[3];
  int           block_count;
  bit           reset_sync_1, reset_sync_2;
  int           cycle;
  writeback_t   [LOAD_PIPES-1:0] writeback_next;

  // sequencer
  typedef enum int {SEQ_IDLE, SEQ_WAIT, SEQ_GAP, SEQ_RESULT, SEQ_DONE} seq_state_e;
  seq_state_e      seq_state;
  int              seq_serial;
  int              seq_gap;
  longint unsigned seq_data;
  exception_e      seq_exception;
  nonspec_request_t seq_request;
  bit              irrevocable;
  int              irrevocable_rob;
  bit              reservation_valid;
  longint unsigned reservation_line;
  int              reservation_age;
  int              slot_load, slot_store;
  bit              slot_sequencer;
  int              pending_load, pending_store;
  bit              pending_sequencer;
  int              replay_outstanding;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic int rob_serial(rob_t value);
    int index = int'(value.index);
    int lap   = 2 * ROB;
    int base  = rob_head - (rob_head % lap);
    int result = base + (value.wrap ? ROB : 0) + index;
    if (result + ROB <= rob_head) result += lap;
    else if (result >= rob_head + ROB && result >= lap) result -= lap;
    return result;
  endfunction

  function automatic rob_t rob_code(int serial);
    rob_t value;
    value.index = ROB_INDEX_W'(serial % ROB);
    value.wrap  = ((serial / ROB) % 2) != 0;
    return value;
  endfunction

  function automatic int lq_serial(lq_t value);
    int lap = 2 * LQ;
    int base = lq_head - (lq_head % lap);
    int result = base + (value.wrap ? LQ : 0) + int'(value.index);
    if (result + LQ <= lq_head) result += lap;
    else if (result >= lq_head + LQ && result >= lap) result -= lap;
    return result;
  endfunction

  function automatic int sq_serial(sq_t value);
    int lap = 2 * SQ;
    int base = sq_head - (sq_head % lap);
    int result = base + (value.wrap ? SQ : 0) + int'(value.index);
    if (result + SQ <= sq_head) result += lap;
    else if (result >= sq_head + SQ && result >= lap) result -= lap;
    return result;
  endfunction

  function automatic lq_t lq_code(int serial);
    lq_t value;
    value.index = LOAD_INDEX_W'(serial % LQ);
    value.wrap  = ((serial / LQ) % 2) != 0;
    return value;
  endfunction

  function automatic sq_t sq_code(int serial);
    sq_t value;
    value.index = STORE_INDEX_W'(serial % SQ);
    value.wrap  = ((serial / SQ) % 2) != 0;
    return value;
  endfunction

  function automatic int bytes_of(size_e size);
    return 1 << int'(size);
  endfunction

  function automatic bit [7:0] mask_of(longint unsigned address, size_e size);
    return 8'(((16'd1 << bytes_of(size)) - 1) << (address & 7));
  endfunction

  function automatic bit is_barrier(load_entry_t entry);
    if (entry.kind inside {KIND_AMO, KIND_LR, KIND_SC}) return 1'b1;
    return entry.kind == KIND_FENCE && (entry.successor[1] || entry.successor[3]);
  endfunction

  function automatic longint unsigned extend(longint unsigned word, longint unsigned address,
                                             size_e size, bit sign_extend, bit fp_word);
    longint unsigned raw = word >> (8 * (address & 7));
    int              count = bytes_of(size);
    longint unsigned mask;
    if (count == 8) return raw;
    mask = (64'd1 << (8 * count)) - 1;
    raw &= mask;
    if (fp_word) return raw | 64'hFFFF_FFFF_0000_0000;
    if (sign_extend && raw[8*count-1]) return raw | ~mask;
    return raw;
  endfunction

  function automatic longint unsigned amo_compute(amo_function_e amo, longint unsigned old,
                                                  longint unsigned operand, size_e size);
    longint signed a, b;
    longint unsigned ua, ub, result;
    if (size == SIZE_WORD) begin
      a = longint'(int'(old[31:0])); b = longint'(int'(operand[31:0]));
      ua = 64'(old[31:0]); ub = 64'(operand[31:0]);
    end else begin
      a = old; b = operand; ua = old; ub = operand;
    end
    case (amo)
      AMO_SWAP: result = operand;
      AMO_ADD:  result = old + operand;
      AMO_XOR:  result = old ^ operand;
      AMO_AND:  result = old & operand;
      AMO_OR:   result = old | operand;
      AMO_MIN:  result = (b < a) ? operand : old;
      AMO_MAX:  result = (b > a) ? operand : old;
      AMO_MINU: result = (ub < ua) ? operand : old;
      default:  result = (ub > ua) ? operand : old;
    endcase
    return result;
  endfunction

  function automatic bit killed(int rob, kill_t kill);
    int point;
    if (kill.flush) return !(irrevocable && rob == irrevocable_rob);
    if (!kill.valid) return 1'b0;
    point = rob_serial(kill.rob);
    if (irrevocable && rob == irrevocable_rob) return 1'b0;
    return kill.inclusive ? rob >= point : rob > point;
  endfunction

  // ==========================================================================
  // Reset
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_sync_1 <= 1'b0;
      reset_sync_2 <= 1'b0;
    end else begin
      reset_sync_1 <= 1'b1;
      reset_sync_2 <= reset_sync_1;
    end
  end

  wire running = reset_sync_2 && rst_ni;

  // ==========================================================================
  // Registered outputs
  // ==========================================================================
  dispatch_status_t                          status_q;
  writeback_t          [LOAD_PIPES-1:0]      writeback_q;
  address_completion_t [STORE_PIPES-1:0]     address_done_q;
  data_completion_t    [STORE_DATA_PORTS-1:0] data_done_q;
  commit_limit_t                             limit_q;
  logic                                      head_performing_q;
  replay_t                                   replay_q;
  load_request_t       [LOAD_PIPES-1:0]      load_request_q;
  translation_request_t [STORE_PIPES-1:0]    translation_request_q;
  drain_t                                    drain_q;
  nonspec_request_t                          nonspec_q;
  reservation_hold_t                         hold_q;
  csr_response_t                             csr_q;
  logic [LOAD_PIPES-1:0]                     load_allowed_q;
  logic [STORE_PIPES-1:0]                    store_allowed_q;

  always_comb begin
    els_core_dispatch_status_o        = status_q;
    els_core_load_issue_allowed_o     = load_allowed_q;
    els_core_store_issue_allowed_o    = store_allowed_q;
    els_core_writeback_o              = writeback_q;
    els_core_address_completion_o     = address_done_q;
    els_core_data_completion_o        = data_done_q;
    els_core_commit_limit_o           = limit_q;
    els_core_head_performing_o        = head_performing_q;
    els_core_replay_o                 = replay_q;
    els_memory_load_request_o         = load_request_q;
    els_memory_translation_request_o  = translation_request_q;
    els_memory_drain_o                = drain_q;
    els_memory_nonspec_request_o      = nonspec_q;
    els_memory_reservation_hold_o     = hold_q;
    els_csr_ready_o                   = 1'b1;
    els_csr_response_o                = csr_q;
    if (!running) begin
      els_core_dispatch_status_o.free_loads  = '0;
      els_core_dispatch_status_o.free_stores = '0;
      els_core_dispatch_status_o.block       = 1'b1;
      els_core_load_issue_allowed_o          = '0;
      els_core_store_issue_allowed_o         = '0;
      els_csr_ready_o                        = 1'b0;
      els_core_writeback_o                   = '0;
      els_core_address_completion_o          = '0;
      els_core_data_completion_o             = '0;
      els_core_replay_o                      = '0;
      els_memory_load_request_o              = '0;
      els_memory_translation_request_o       = '0;
      els_memory_drain_o                     = '0;
      els_memory_nonspec_request_o           = '0;
      els_core_commit_limit_o                = '0;
      els_core_head_performing_o             = 1'b0;
      els_memory_reservation_hold_o          = '0;
      els_csr_response_o                     = '0;
    end
  end

  task automatic clear_all();
    foreach (lq[i]) lq[i] = '{default: 0, kind: KIND_LOAD, size: SIZE_BYTE, amo: AMO_SWAP, park: PARK_NONE};
    foreach (sq[i]) sq[i] = '{default: 0, kind: KIND_STORE, size: SIZE_BYTE};
    foreach (l2[i]) begin l2[i] = '{default: 0, exception: EXCEPTION_NONE, response: '0}; l3[i] = l2[i]; end
    foreach (s2[i]) begin s2[i] = '{default: 0, exception: EXCEPTION_NONE, response: '0}; s3[i] = s2[i]; s4[i] = s2[i]; end
    lq_head = 0; lq_tail = 0; sq_head = 0; sq_tail = 0; sq_commit = 0; rob_head = 0;
    loss_pick = '{-1, -1, -1};
    block_count = 0;
    seq_state = SEQ_IDLE;
    irrevocable = 1'b0;
    reservation_valid = 1'b0;
    slot_load = -1;
    slot_store = -1;
    slot_sequencer = 1'b0;
    pending_load = -1;
    pending_store = -1;
    pending_sequencer = 1'b0;
    replay_outstanding = -1;
    seq_request = '0;
    status_q = '0;
    writeback_q = '0;
    address_done_q = '0;
    data_done_q = '0;
    limit_q = '0;
    head_performing_q = 1'b0;
    replay_q = '0;
    load_request_q = '0;
    translation_request_q = '0;
    drain_q = '0;
    nonspec_q = '0;
    hold_q = '0;
    csr_q = '0;
    load_allowed_q = '1;
    store_allowed_q = '1;
    status_q.free_loads  = LOAD_COUNT_W'(LQ);
    status_q.free_stores = STORE_COUNT_W'(SQ);
  endtask

  // ==========================================================================
  // One clock edge
  // ==========================================================================
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni || !reset_sync_2) begin
      clear_all();
    end else begin
      edge_step();
    end
  end

  task automatic edge_step();
    kill_t            kill = core_els_kill_i;
    bit               kill_any = kill.valid || kill.flush;
    load_stage_t      l1_next[LOAD_PIPES];
    int               replay_candidate = -1;
    cycle++;
    writeback_next = '0;

    // commit
    rob_head = rob_serial(core_els_commit_i.head);
    for (int i = 0; i < int'(core_els_commit_i.loads); i++) begin
      lq[lq_head % LQ].valid = 1'b0;
      lq_head++;
    end
    if (sq_commit < sq_head) sq_commit = sq_head;
    for (int i = 0; i < int'(core_els_commit_i.stores); i++) begin
      while (sq_commit < sq_tail && sq[sq_commit % SQ].kind != KIND_STORE) sq_commit++;
      sq[sq_commit % SQ].committed = 1'b1;
      if ($test$plusargs("model_trace")) $display("%0d model commit store entry %0d rob %0d address %0h", cycle, sq_commit, sq[sq_commit % SQ].rob, sq[sq_commit % SQ].address);
      sq_commit++;
    end
    if (irrevocable && rob_head > irrevocable_rob) irrevocable = 1'b0;

    // L3: results of the loads registered from L2
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      load_stage_t stage = l3[pipe];
      if (!stage.valid) continue;
      if (stage.sequencer) begin
        load_entry_t entry = lq[stage.serial % LQ];
        writeback_next[pipe].valid       = 1'b1;
        writeback_next[pipe].destination = preg_t'(entry.destination);
        writeback_next[pipe].rob         = rob_code(entry.rob);
        writeback_next[pipe].data        = stage.data;
        writeback_next[pipe].exception   = stage.exception;
        writeback_next[pipe].address     = stage.address;
        lq[stage.serial % LQ].performed  = 1'b1;
        lq[stage.serial % LQ].in_flight  = 1'b0;
        continue;
      end
      l3_load(pipe, stage);
    end

    // S4: completions and violation pick, registered from S3
    address_done_q = '0;
    for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
      store_stage_t stage = s4[pipe];
      if (!stage.valid) continue;
      if (stage.victim >= 0 && (replay_candidate < 0 || stage.victim < replay_candidate)) begin
        replay_candidate = stage.victim;
      end
      if (stage.response.result == TRANSLATION_MISS && stage.exception == EXCEPTION_NONE) continue;
      address_done_q[pipe].valid     = 1'b1;
      address_done_q[pipe].rob       = rob_code(sq[stage.serial % SQ].rob);
      address_done_q[pipe].exception = stage.exception;
      address_done_q[pipe].address   = stage.address;
    end

    // S3: address into the entry and violation search
    for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
      store_stage_t stage = s3[pipe];
      s4[pipe] = stage;
      s4[pipe].victim = -1;
      if (!stage.valid) continue;
      if (stage.exception == EXCEPTION_NONE) begin
        if (stage.response.result == TRANSLATION_MISS) begin
          sq[stage.serial % SQ].parked = 1'b1;
          sq[stage.serial % SQ].woken  = 1'b0;
          continue;
        end
        if (stage.response.result != TRANSLATION_HIT) begin
          s4[pipe].exception = (stage.response.result == TRANSLATION_PAGE_FAULT) ?
                               EXCEPTION_PAGE_FAULT : EXCEPTION_ACCESS_FAULT;
        end
      end
      sq[stage.serial % SQ].address_known = 1'b1;
      sq[stage.serial % SQ].address       = (s4[pipe].exception == EXCEPTION_NONE) ?
                                            stage.response.address : stage.address;
      sq[stage.serial % SQ].io            = stage.response.io;
      sq[stage.serial % SQ].exception     = s4[pipe].exception != EXCEPTION_NONE;
      if (s4[pipe].exception == EXCEPTION_NONE) s4[pipe].victim = violation(stage.serial);
      if (s4[pipe].victim >= 0) lq[s4[pipe].victim % LQ].hold = 1'b1;
    end

    // line loss: the pick travels two more cycles
    if (loss_pick[1] >= 0 && (replay_candidate < 0 || loss_pick[1] < replay_candidate)) begin
      replay_candidate = loss_pick[1];
    end
    loss_pick[1] = loss_pick[0];
    loss_pick[0] = -1;
    if (memory_els_line_loss_i.valid) begin
      loss_pick[0] = loss_victim(longint'(memory_els_line_loss_i.line) << 6);
      if (reservation_valid && reservation_line == longint'(memory_els_line_loss_i.line) << 6) begin
        reservation_valid = 1'b0;
      end
    end
    if (loss_pick[0] >= 0) lq[loss_pick[0] % LQ].hold = 1'b1;

    // replay output; a pick that is not sent releases its hold
    replay_q = '0;
    if (replay_candidate >= lq_head && replay_candidate < lq_tail) begin
      lq[replay_candidate % LQ].hold = 1'b0;
    end
    if (replay_candidate >= 0 && replay_candidate >= lq_head && replay_candidate < lq_tail &&
        lq[replay_candidate % LQ].valid && !killed(lq[replay_candidate % LQ].rob, kill) &&
        (replay_outstanding < 0 || replay_candidate < replay_outstanding)) begin
      replay_q.valid = 1'b1;
      replay_q.rob   = rob_code(lq[replay_candidate % LQ].rob);
      replay_q.cause = (replay_candidate == loss_pick[1] || replay_candidate == loss_pick[0]) ?
                       CAUSE_ORDERING : CAUSE_STORE_LOAD;
      lq[replay_candidate % LQ].replay_pending = 1'b1;
      replay_outstanding = replay_candidate;
    end

    // S2 to S3, translation answers
    for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
      s3[pipe] = s2[pipe];
      if (s2[pipe].valid) s3[pipe].response = memory_els_translation_response_i[pipe];
    end

    // S1: store-address issue or a store replay
    translation_request_q = '0;
    for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
      store_issue_t issue = core_els_store_issue_i[pipe];
      int           serial = -1;
      longint unsigned address;
      s2[pipe] = '{default: 0, exception: EXCEPTION_NONE, response: '0};
      if (pipe == STORE_PIPES - 1 && slot_store >= 0) begin
        serial  = slot_store;
        address = sq[serial % SQ].address;
        sq[serial % SQ].parked = 1'b0;
      end else if (issue.valid) begin
        serial  = sq_serial(issue.index);
        address = issue.base + longint'(signed'(issue.immediate));
        sq[serial % SQ].address = address;
      end
      if (serial < 0) continue;
      s2[pipe].valid   = 1'b1;
      s2[pipe].serial  = serial;
      s2[pipe].address = address;
      if (misaligned(sq[serial % SQ].size, address[2:0])) begin
        s2[pipe].exception = EXCEPTION_MISALIGNED;
      end else begin
        translation_request_q[pipe].valid   = 1'b1;
        translation_request_q[pipe].address = address;
        translation_request_q[pipe].size    = sq[serial % SQ].size;
      end
    end
    slot_store    = pending_store;
    pending_store = -1;

    // store data
    data_done_q = '0;
    for (int port = 0; port < STORE_DATA_PORTS; port++) begin
      if (!core_els_store_data_i[port].valid) continue;
      begin
        int serial = sq_serial(core_els_store_data_i[port].index);
        sq[serial % SQ].data       = core_els_store_data_i[port].data;
        sq[serial % SQ].data_valid = 1'b1;
        data_done_q[port].valid = 1'b1;
        data_done_q[port].rob   = rob_code(sq[serial % SQ].rob);
      end
    end

    // L2 to L3, memory answers
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      l3[pipe] = l2[pipe];
      if (l2[pipe].valid && !l2[pipe].sequencer) l3[pipe].response = memory_els_load_response_i[pipe];
      l3[pipe].fills  = 32'(memory_els_wake_i.fill);
      l3[pipe].refill = memory_els_wake_i.refill;
    end

    // L1: load issue, replay or sequencer result
    load_request_q = '0;
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      load_issue_t issue = core_els_load_issue_i[pipe];
      l2[pipe] = '{default: 0, exception: EXCEPTION_NONE, response: '0};
      if (pipe == LOAD_PIPES - 1 && slot_sequencer) begin
        l2[pipe].valid     = 1'b1;
        l2[pipe].sequencer = 1'b1;
        l2[pipe].serial    = seq_serial;
        l2[pipe].data      = seq_data;
        l2[pipe].exception = seq_exception;
        l2[pipe].address   = lq[seq_serial % LQ].address;
        continue;
      end
      if (pipe == LOAD_PIPES - 1 && slot_load >= 0) begin
        l2[pipe].valid   = 1'b1;
        l2[pipe].serial  = slot_load;
        l2[pipe].address = lq[slot_load % LQ].address;
        lq[slot_load % LQ].park  = PARK_NONE;
        lq[slot_load % LQ].woken = 1'b0;
      end else if (issue.valid) begin
        int serial = lq_serial(issue.index);
        l2[pipe].valid   = 1'b1;
        l2[pipe].serial  = serial;
        l2[pipe].address = issue.base + longint'(signed'(issue.immediate));
        lq[serial % LQ].address       = l2[pipe].address;
        lq[serial % LQ].address_known = 1'b1;
        if ($test$plusargs("model_trace")) $display("%0d model issue pipe %0d entry %0d rob %0d address %0h", cycle, pipe, serial, lq[serial % LQ].rob, l2[pipe].address);
      end
      if (!l2[pipe].valid) continue;
      lq[l2[pipe].serial % LQ].in_flight = 1'b1;
      if (misaligned(lq[l2[pipe].serial % LQ].size, l2[pipe].address[2:0])) begin
        l2[pipe].exception = EXCEPTION_MISALIGNED;
      end else begin
        load_request_q[pipe].valid   = 1'b1;
        load_request_q[pipe].address = l2[pipe].address;
        load_request_q[pipe].size    = lq[l2[pipe].serial % LQ].size;
      end
    end
    slot_load      = pending_load;
    slot_sequencer = pending_sequencer;
    pending_load      = -1;
    pending_sequencer = 1'b0;

    // dispatch
    if (block_count == 0 && !kill_any) begin
      for (int i = 0; i < WIDTH; i++) begin
        dispatch_slot_t slot = core_els_dispatch_i.slot[i];
        if (!slot.valid) continue;
        if (slot.kind != KIND_STORE) begin
          lq[lq_tail % LQ] = '{default: 0, kind: slot.kind, size: slot.size, amo: slot.amo_function, park: PARK_NONE};
          lq[lq_tail % LQ].valid          = 1'b1;
          lq[lq_tail % LQ].sign_extend    = slot.sign_extend;
          lq[lq_tail % LQ].fp_word        = slot.fp_word;
          lq[lq_tail % LQ].rob            = rob_serial(slot.rob);
          lq[lq_tail % LQ].destination    = int'(slot.destination);
          lq[lq_tail % LQ].predecessor    = slot.predecessor;
          lq[lq_tail % LQ].successor      = slot.successor;
          lq[lq_tail % LQ].store_boundary = sq_tail;
          lq[lq_tail % LQ].forward_source = -1;
          if (slot.kind == KIND_FENCE && !(slot.successor[1] || slot.successor[3])) begin
            lq[lq_tail % LQ].performed = 1'b1;
          end
          if ($test$plusargs("model_trace")) $display("%0d model load entry %0d rob %0d kind %s", cycle, lq_tail, rob_serial(slot.rob), slot.kind.name());
          lq_tail++;
        end
        if (slot.kind inside {KIND_STORE, KIND_AMO, KIND_SC}) begin
          sq[sq_tail % SQ] = '{default: 0, kind: slot.kind, size: slot.size};
          sq[sq_tail % SQ].valid         = 1'b1;
          sq[sq_tail % SQ].rob           = rob_serial(slot.rob);
          sq[sq_tail % SQ].load_boundary = lq_tail - ((slot.kind == KIND_STORE) ? 0 : 1);
          sq_tail++;
        end
      end
    end

    // fences perform in order
    for (int serial = lq_head; serial < lq_tail; serial++) begin
      load_entry_t entry = lq[serial % LQ];
      if (entry.kind != KIND_FENCE || entry.performed) continue;
      if (!older_performed(serial)) break;
      if ((entry.predecessor[0] || entry.predecessor[2]) && sq_head < entry.store_boundary) break;
      lq[serial % LQ].performed = 1'b1;
    end

    sequencer(kill);
    drain();
    wakes();

    // kill
    if (block_count > 0) block_count--;
    if (kill_any) begin
      apply_kill(kill);
      block_count = 2;
    end

    // replay and store-replay slots for the next cycle
    load_allowed_q  = '1;
    store_allowed_q = '1;
    if (seq_state == SEQ_RESULT && !(kill_any && seq_serial >= lq_tail)) begin
      load_allowed_q[LOAD_PIPES-1] = 1'b0;
      pending_sequencer = 1'b1;
      seq_state         = SEQ_DONE;
    end else begin
      for (int serial = lq_head; serial < lq_tail; serial++) begin
        if (lq[serial % LQ].valid && lq[serial % LQ].woken && !lq[serial % LQ].in_flight) begin
          pending_load = serial;
          lq[serial % LQ].in_flight = 1'b1;
          load_allowed_q[LOAD_PIPES-1] = 1'b0;
          break;
        end
      end
    end
    for (int serial = sq_head; serial < sq_tail; serial++) begin
      if (sq[serial % SQ].parked && sq[serial % SQ].woken) begin
        pending_store = serial;
        sq[serial % SQ].woken = 1'b0;
        store_allowed_q[STORE_PIPES-1] = 1'b0;
        break;
      end
    end

    writeback_q = writeback_next;

    // commit limit
    limit_q = '0;
    for (int serial = lq_head; serial < lq_tail; serial++) begin
      load_entry_t entry = lq[serial % LQ];
      if (!entry.performed || entry.replay_pending || entry.hold) begin
        limit_q.valid = 1'b1;
        limit_q.rob   = rob_code(entry.rob);
        break;
      end
    end

    // status
    status_q.free_loads  = LOAD_COUNT_W'(LQ - (lq_tail - lq_head));
    status_q.free_stores = STORE_COUNT_W'(SQ - (sq_tail - sq_head));
    status_q.load_tail   = lq_code(lq_tail);
    status_q.store_tail  = sq_code(sq_tail);
    status_q.block       = block_count > 0;
    head_performing_q    = irrevocable;

    // reservation hold
    if (reservation_valid) reservation_age++;
    hold_q.valid = reservation_valid && reservation_age <= RESERVATION_HOLD_CYCLES;
    hold_q.line  = line_t'(reservation_line >> 6);

    // register port
    csr_q = '0;
    if (csr_els_request_i.valid && !csr_els_request_i.write) begin
      csr_q.valid = 1'b1;
      csr_q.data  = (csr_els_request_i.address == 0) ? 64'h1003 : 64'h0;
    end
  endtask

  function automatic bit older_performed(int serial);
    for (int older = lq_head; older < serial; older++) begin
      if (!lq[older % LQ].performed) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // Load L3
  // ==========================================================================
  task automatic l3_load(int pipe, load_stage_t stage);
    writeback_t   result = '0;
    int           serial = stage.serial;
    load_entry_t  entry  = lq[serial % LQ];
    load_response_t response = stage.response;
    int           picked = -1;
    bit [7:0]     mask;
    longint unsigned word;
    lq[serial % LQ].in_flight = 1'b0;

    if (stage.exception != EXCEPTION_NONE || response.result inside {RESULT_PAGE_FAULT, RESULT_ACCESS_FAULT}) begin
      result.valid       = 1'b1;
      result.destination = preg_t'(entry.destination);
      result.rob         = rob_code(entry.rob);
      result.exception   = (stage.exception != EXCEPTION_NONE) ? stage.exception :
                           (response.result == RESULT_PAGE_FAULT) ? EXCEPTION_PAGE_FAULT :
                           EXCEPTION_ACCESS_FAULT;
      result.address     = stage.address;
      lq[serial % LQ].performed = 1'b1;
      writeback_next[pipe] = result;
      return;
    end
    case (response.result)
      RESULT_MISS: begin
        lq[serial % LQ].park        = PARK_FILL;
        lq[serial % LQ].park_handle = int'(response.handle);
        lq[serial % LQ].woken = stage.fills[response.handle] || memory_els_wake_i.fill[response.handle];
        return;
      end
      RESULT_TLB_MISS: begin
        lq[serial % LQ].park  = PARK_REFILL;
        lq[serial % LQ].woken = stage.refill || memory_els_wake_i.refill;
        return;
      end
      RESULT_RETRY: begin
        lq[serial % LQ].park       = PARK_RETRY;
        lq[serial % LQ].park_since = cycle;
        lq[serial % LQ].woken      = 1'b0;
        return;
      end
      default: ;
    endcase
    lq[serial % LQ].address = response.address;
    lq[serial % LQ].io      = response.io;
    if (response.io || entry.kind == KIND_LR) begin
      lq[serial % LQ].park  = PARK_SEQUENCER;
      lq[serial % LQ].woken = 1'b0;
      return;
    end

    // youngest older store on the word with overlapping bytes
    mask = mask_of(response.address, entry.size);
    for (int store = entry.store_boundary - 1; store >= sq_head; store--) begin
      store_entry_t candidate = sq[store % SQ];
      if (!candidate.address_known || candidate.exception) continue;
      if ((candidate.address >> 3) != (response.address >> 3)) continue;
      if ((mask_of(candidate.address, candidate.size) & mask) == 0) continue;
      picked = store;
      break;
    end
    word = response.data;
    if (picked >= 0) begin
      store_entry_t store = sq[picked % SQ];
      bit [7:0] store_mask = mask_of(store.address, store.size);
      if ((store_mask & mask) != mask || store.kind != KIND_STORE) begin
        lq[serial % LQ].park       = PARK_STORE_DRAIN;
        lq[serial % LQ].park_store = picked;
        lq[serial % LQ].woken      = 1'b0;
        return;
      end
      if (!store.data_valid) begin
        lq[serial % LQ].park       = PARK_STORE_DATA;
        lq[serial % LQ].park_store = picked;
        lq[serial % LQ].woken      = 1'b0;
        return;
      end
      word = store.data << (8 * (store.address & 7));
      lq[serial % LQ].forward_source = picked;
    end else begin
      lq[serial % LQ].forward_source = -1;
    end
    result.valid       = 1'b1;
    result.destination = preg_t'(entry.destination);
    result.rob         = rob_code(entry.rob);
    result.data        = extend(word, response.address, entry.size, entry.sign_extend,
                                entry.fp_word);
    result.exception   = EXCEPTION_NONE;
    lq[serial % LQ].performed = 1'b1;
    writeback_next[pipe] = result;
  endtask

  // Oldest performed younger load that read around this store
  function automatic int violation(int store_serial);
    store_entry_t store = sq[store_serial % SQ];
    bit [7:0]     mask  = mask_of(store.address, store.size);
    for (int serial = store.load_boundary; serial < lq_tail; serial++) begin
      load_entry_t entry = lq[serial % LQ];
      if (serial < lq_head || !entry.valid || entry.kind != KIND_LOAD || !entry.performed) continue;
      if ((entry.address >> 3) != (store.address >> 3)) continue;
      if ((mask_of(entry.address, entry.size) & mask) == 0) continue;
      if (entry.forward_source >= store_serial) continue;
      return serial;
    end
    return -1;
  endfunction

  // Oldest performed load of the line with an ordering predecessor
  function automatic int loss_victim(longint unsigned line);
    bit predecessor = 1'b0;
    for (int serial = lq_head; serial < lq_tail; serial++) begin
      load_entry_t entry = lq[serial % LQ];
      if (!entry.valid) continue;
      if (entry.performed && entry.kind == KIND_LOAD && predecessor &&
          (entry.address & ~64'h3F) == line) begin
        return serial;
      end
      if (!entry.performed && (is_barrier(entry) || !entry.address_known ||
                               (entry.address & ~64'h3F) == line)) begin
        predecessor = 1'b1;
      end
    end
    return -1;
  endfunction

  // ==========================================================================
  // Wakes
  // ==========================================================================
  task automatic wakes();
    for (int serial = lq_head; serial < lq_tail; serial++) begin
      load_entry_t entry = lq[serial % LQ];
      if (!entry.valid || entry.woken) continue;
      case (entry.park)
        PARK_FILL:        if (memory_els_wake_i.fill[entry.park_handle]) lq[serial % LQ].woken = 1'b1;
        PARK_REFILL:      if (memory_els_wake_i.refill) lq[serial % LQ].woken = 1'b1;
        PARK_RETRY:       if (memory_els_wake_i.fill != 0 || cycle >= entry.park_since + RETRY_CYCLES) lq[serial % LQ].woken = 1'b1;
        PARK_STORE_DRAIN: if (entry.park_store < sq_head) lq[serial % LQ].woken = 1'b1;
        PARK_STORE_DATA:  if (sq[entry.park_store % SQ].data_valid) lq[serial % LQ].woken = 1'b1;
        default: ;
      endcase
    end
    if (memory_els_wake_i.refill) begin
      for (int serial = sq_head; serial < sq_tail; serial++) begin
        if (sq[serial % SQ].parked) sq[serial % SQ].woken = 1'b1;
      end
    end
  endtask

  // ==========================================================================
  // Drain
  // ==========================================================================
  task automatic drain();
    if (drain_q.valid && memory_els_drain_ready_i) begin
      sq[sq_head % SQ].valid = 1'b0;
      sq_head++;
      drain_q = '0;
    end
    if (!drain_q.valid && sq_head < sq_tail && sq[sq_head % SQ].kind == KIND_STORE &&
        sq[sq_head % SQ].committed) begin
      store_entry_t store = sq[sq_head % SQ];
      drain_q.valid   = 1'b1;
      drain_q.address = paddr_t'(store.address);
      drain_q.data    = store.data << (8 * (store.address & 7));
      drain_q.mask    = mask_of(store.address, store.size);
      drain_q.io      = store.io;
    end
  endtask

  // ==========================================================================
  // Atomic sequencer
  // ==========================================================================
  task automatic sequencer(kill_t kill);
    load_entry_t  entry;
    store_entry_t store;
    bit           response = memory_els_nonspec_response_i.valid;

    if (nonspec_q.valid && memory_els_nonspec_ready_i) begin
      if (!irrevocable) begin
        irrevocable     = 1'b1;
        irrevocable_rob = lq[seq_serial % LQ].rob;
      end
      if (nonspec_q.kind == NONSPEC_LR_READ) begin
        reservation_valid = 1'b1;
        reservation_line  = nonspec_q.address & ~64'h3F;
        reservation_age   = 0;
      end
      if (nonspec_q.kind inside {NONSPEC_UNLOCKING_WRITE, NONSPEC_CONDITIONAL_WRITE}) begin
        sq[sq_head % SQ].valid = 1'b0;
        sq_head++;
      end
      if (nonspec_q.kind == NONSPEC_CONDITIONAL_WRITE) reservation_valid = 1'b0;
      nonspec_q = '0;
    end

    case (seq_state)
      SEQ_IDLE: begin
        if (lq_head >= lq_tail) return;
        entry = lq[lq_head % LQ];
        if (!entry.valid || entry.performed || entry.rob != rob_head) return;
        if (entry.kind == KIND_LOAD && entry.park != PARK_SEQUENCER) return;
        if (!(entry.kind inside {KIND_LOAD, KIND_LR, KIND_AMO, KIND_SC})) return;
        if (entry.kind == KIND_LR && entry.park != PARK_SEQUENCER) return;
        if (sq_head != entry.store_boundary) return;
        seq_serial = lq_head;
        seq_exception = EXCEPTION_NONE;
        if (entry.kind inside {KIND_AMO, KIND_SC}) begin
          if (sq_head >= sq_tail) return;
          store = sq[sq_head % SQ];
          if (!store.address_known || !store.data_valid) return;
          lq[lq_head % LQ].address = store.address;
          if (store.exception) begin
            // the address half already carried the exception
            seq_exception = misaligned(store.size, store.address[2:0]) ? EXCEPTION_MISALIGNED :
                            EXCEPTION_PAGE_FAULT;
            sq[sq_head % SQ].valid = 1'b0;
            sq_head++;
            seq_data  = 0;
            seq_state = SEQ_RESULT;
            return;
          end
          if (store.io) begin
            seq_exception = EXCEPTION_ACCESS_FAULT;
            sq[sq_head % SQ].valid = 1'b0;
            sq_head++;
            seq_data  = 0;
            seq_state = SEQ_RESULT;
            return;
          end
          if (entry.kind == KIND_SC && !(reservation_valid &&
                                         reservation_line == (store.address & ~64'h3F))) begin
            sq[sq_head % SQ].valid = 1'b0;
            sq_head++;
            seq_data  = 1;
            seq_state = SEQ_RESULT;
            return;
          end
        end else begin
          if (sq_head != entry.store_boundary) return;
          if (entry.kind == KIND_LR && entry.io) begin
            seq_exception = EXCEPTION_ACCESS_FAULT;
            seq_data  = 0;
            seq_state = SEQ_RESULT;
            return;
          end
        end
        nonspec_q       = '0;
        nonspec_q.valid = 1'b1;
        nonspec_q.size  = entry.size;
        case (entry.kind)
          KIND_AMO: begin
            nonspec_q.kind    = NONSPEC_LOCKED_READ;
            nonspec_q.address = paddr_t'(sq[sq_head % SQ].address);
          end
          KIND_SC: begin
            nonspec_q.kind    = NONSPEC_CONDITIONAL_WRITE;
            nonspec_q.address = paddr_t'(sq[sq_head % SQ].address);
            nonspec_q.data    = sq[sq_head % SQ].data << (8 * (sq[sq_head % SQ].address & 7));
          end
          KIND_LR: begin
            nonspec_q.kind    = NONSPEC_LR_READ;
            nonspec_q.address = paddr_t'(entry.address);
          end
          default: begin
            nonspec_q.kind    = NONSPEC_IO_READ;
            nonspec_q.address = paddr_t'(entry.address);
          end
        endcase
        seq_request = nonspec_q;
        seq_state   = SEQ_WAIT;
      end
      SEQ_WAIT: begin
        if (!response) return;
        entry = lq[seq_serial % LQ];
        case (seq_request.kind)
          NONSPEC_LOCKED_READ: begin
            longint unsigned address = seq_request.address;
            longint unsigned old = memory_els_nonspec_response_i.data >> (8 * (address & 7));
            seq_data = extend(memory_els_nonspec_response_i.data, address, entry.size, 1'b1, 1'b0);
            seq_request.kind = NONSPEC_UNLOCKING_WRITE;
            seq_request.data = amo_compute(entry.amo, old, sq[sq_head % SQ].data, entry.size)
                               << (8 * (address & 7));
            seq_gap   = 2;
            seq_state = SEQ_GAP;
            return;
          end
          NONSPEC_CONDITIONAL_WRITE: seq_data = memory_els_nonspec_response_i.success ? 0 : 1;
          NONSPEC_UNLOCKING_WRITE: ;
          default: begin
            seq_data = extend(memory_els_nonspec_response_i.data, seq_request.address, entry.size,
                              entry.sign_extend || entry.kind == KIND_LR && entry.size == SIZE_WORD,
                              entry.fp_word);
          end
        endcase
        if (memory_els_nonspec_response_i.fault) seq_exception = EXCEPTION_ACCESS_FAULT;
        seq_state = SEQ_RESULT;
      end
      SEQ_DONE: begin
        if (seq_serial < lq_head || seq_serial >= lq_tail || lq[seq_serial % LQ].performed) begin
          seq_state = SEQ_IDLE;
        end
      end
      SEQ_GAP: begin
        if (--seq_gap > 0) return;
        nonspec_q = seq_request;
        nonspec_q.valid = 1'b1;
        seq_state = SEQ_WAIT;
      end
      default: ;
    endcase
  endtask

  // ==========================================================================
  // Kill and flush
  // ==========================================================================
  task automatic apply_kill(kill_t kill);
    int first_load  = lq_tail;
    int first_store = sq_tail;
    if ($test$plusargs("model_trace")) $display("%0d model kill %p head %0d", cycle, kill, rob_head);
    for (int serial = lq_head; serial < lq_tail; serial++) begin
      if (lq[serial % LQ].valid && killed(lq[serial % LQ].rob, kill)) begin
        if (serial < first_load) first_load = serial;
      end
    end
    for (int serial = sq_head; serial < sq_tail; serial++) begin
      if (sq[serial % SQ].valid && !sq[serial % SQ].committed && killed(sq[serial % SQ].rob, kill)) begin
        if (serial < first_store) first_store = serial;
      end
    end
    for (int serial = first_load; serial < lq_tail; serial++) lq[serial % LQ].valid = 1'b0;
    for (int serial = first_store; serial < sq_tail; serial++) sq[serial % SQ].valid = 1'b0;
    lq_tail = first_load;
    sq_tail = first_store;
    if (sq_commit > sq_tail) sq_commit = sq_tail;
    if (replay_outstanding >= lq_tail) replay_outstanding = -1;
    if (replay_q.valid && killed(rob_serial(replay_q.rob), kill)) replay_q = '0;
    foreach (l2[pipe]) if (l2[pipe].valid && l2[pipe].serial >= lq_tail) l2[pipe].valid = 1'b0;
    foreach (l3[pipe]) if (l3[pipe].valid && l3[pipe].serial >= lq_tail) l3[pipe].valid = 1'b0;
    foreach (s2[pipe]) if (s2[pipe].valid && s2[pipe].serial >= sq_tail) s2[pipe].valid = 1'b0;
    foreach (s3[pipe]) if (s3[pipe].valid && s3[pipe].serial >= sq_tail) s3[pipe].valid = 1'b0;
    foreach (s4[pipe]) if (s4[pipe].valid && s4[pipe].serial >= sq_tail) s4[pipe].valid = 1'b0;
    foreach (load_request_q[pipe]) if (!l2[pipe].valid) load_request_q[pipe] = '0;
    foreach (translation_request_q[pipe]) if (!s2[pipe].valid) translation_request_q[pipe] = '0;
    foreach (writeback_next[pipe]) begin
      if (writeback_next[pipe].valid && killed(rob_serial(writeback_next[pipe].rob), kill)) begin
        writeback_next[pipe] = '0;
      end
    end
    foreach (address_done_q[pipe]) begin
      if (address_done_q[pipe].valid && killed(rob_serial(address_done_q[pipe].rob), kill)) address_done_q[pipe] = '0;
    end
    foreach (data_done_q[port]) begin
      if (data_done_q[port].valid && killed(rob_serial(data_done_q[port].rob), kill)) data_done_q[port] = '0;
    end
    if (slot_load >= lq_tail) slot_load = -1;
    if (slot_store >= sq_tail) slot_store = -1;
    if (slot_sequencer && seq_serial >= lq_tail) slot_sequencer = 1'b0;
    for (int i = 0; i < 3; i++) if (loss_pick[i] >= lq_tail) loss_pick[i] = -1;
    if (seq_state != SEQ_IDLE && seq_serial >= lq_tail) begin
      seq_state = SEQ_IDLE;
      nonspec_q = '0;
    end
    if (kill.flush) reservation_valid = 1'b0;
  endtask

endmodule : els_model_top
