// ============================================================================
// els_atomic.sv : AMO, LR, SC and I/O load sequencer
// ============================================================================

module els_atomic
  import els_config_pkg::*;
  import els_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Queue heads
  input  lq_head_t load_queue_atomic_head_q,
  input  sq_head_t store_queue_atomic_head_q,
  output logic     atomic_store_queue_release_q,

  // Commit, kill and flush
  input  commit_t      core_commit,
  input  kill_t        core_kill,
  output irrevocable_t atomic_irrevocable_q,
  output logic         atomic_head_performing_q,

  // Non-speculative port
  output nonspec_request_t  atomic_nonspec_request_q,
  input  logic              memory_nonspec_ready,
  input  nonspec_response_t memory_nonspec_response,

  // Result into the last load pipe
  output atomic_result_t atomic_load_queue_result_q,
  input  logic           load_queue_atomic_taken_l1,

  // Reservation
  input  line_loss_t        memory_line_loss,
  output reservation_hold_t atomic_reservation_hold_q,

  // Statistics
  output logic atomic_csr_amo_q,
  output logic atomic_csr_sc_failure_q
);

  // ==========================================================================
  // Types
  // ==========================================================================
  typedef enum logic [2:0] {
    STATE_IDLE       = 3'd0,
    STATE_FIRST      = 3'd1,
    STATE_READ       = 3'd2,
    STATE_COMPUTE    = 3'd3,
    STATE_WRITE      = 3'd4,
    STATE_WRITE_WAIT = 3'd5,
    STATE_RESULT     = 3'd6,
    STATE_RETIRE     = 3'd7
  } state_e;

  typedef enum logic [1:0] {
    OPERATION_AMO = 2'd0,
    OPERATION_LR  = 2'd1,
    OPERATION_SC  = 2'd2,
    OPERATION_IO  = 2'd3
  } operation_e;

  // Operation taken at the start
  typedef struct packed {
    operation_e    operation;
    lq_t           load;
    sq_t           store;
    rob_t          rob;
    size_e         size;
    logic          sign_extend;
    amo_function_e amo_function;
    paddr_t        physical;
    vaddr_t        virtual_address;
    data_t         store_data;
  } operation_t;

  localparam int unsigned HOLD_COUNT_W = $clog2(RESERVATION_HOLD_CYCLES);
  localparam logic [HOLD_COUNT_W-1:0] HOLD_LAST = HOLD_COUNT_W'(RESERVATION_HOLD_CYCLES - 1);
  localparam data_t SC_FAILED = DATA_W'(1);

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // Value of an access out of its byte lanes, extended to 64 bits
  function automatic data_t lane_value(input data_t lanes, input logic [2:0] offset,
                                       input size_e size, input logic sign_extend);
    data_t shifted;
    data_t value;
    shifted = lanes >> {offset, 3'b000};
    case (size)
      SIZE_BYTE: value = sign_extend ? DATA_W'($signed(shifted[7:0])) : DATA_W'(shifted[7:0]);
      SIZE_HALF: value = sign_extend ? DATA_W'($signed(shifted[15:0])) : DATA_W'(shifted[15:0]);
      SIZE_WORD: value = sign_extend ? DATA_W'($signed(shifted[31:0])) : DATA_W'(shifted[31:0]);
      default:   value = shifted;
    endcase
    return value;
  endfunction

  // ==========================================================================
  // Start condition
  // ==========================================================================
  state_e     state_q;
  operation_t operation_q;
  logic       reservation_valid_q;
  line_t      reservation_line_q;

  logic       head_is_atomic;
  logic       head_is_lr;
  logic       head_is_io;
  logic       older_stores_drained;
  logic       store_entry_ready;
  logic       start;
  operation_t operation_start;

  assign head_is_atomic = (load_queue_atomic_head_q.kind == KIND_AMO)
                        | (load_queue_atomic_head_q.kind == KIND_SC);
  assign head_is_lr = load_queue_atomic_head_q.kind == KIND_LR;
  assign head_is_io = load_queue_atomic_head_q.kind == KIND_LOAD;

  // The store head is the first store not older than the load boundary
  assign older_stores_drained = ~store_queue_atomic_head_q.valid
                              | (store_queue_atomic_head_q.index
                                 == load_queue_atomic_head_q.store_boundary);

  // An AMO or SC owns the store entry at its own boundary
  assign store_entry_ready = store_queue_atomic_head_q.valid
                           & (store_queue_atomic_head_q.index
                              == load_queue_atomic_head_q.store_boundary)
                           & (store_queue_atomic_head_q.kind == load_queue_atomic_head_q.kind)
                           & store_queue_atomic_head_q.address_valid
                           & store_queue_atomic_head_q.data_valid;

  assign start = (state_q == STATE_IDLE)
               & load_queue_atomic_head_q.valid
               & ~load_queue_atomic_head_q.performed
               & (load_queue_atomic_head_q.rob == core_commit.head)
               & ~rob_killed(
    load_queue_atomic_head_q.rob, core_kill
  ) & (head_is_atomic ? store_entry_ready : (
       (head_is_lr | head_is_io) & load_queue_atomic_head_q.sequencer_wait & older_stores_drained));

  always_comb begin
    case (load_queue_atomic_head_q.kind)
      KIND_AMO: operation_start.operation = OPERATION_AMO;
      KIND_SC:  operation_start.operation = OPERATION_SC;
      KIND_LR:  operation_start.operation = OPERATION_LR;
      default:  operation_start.operation = OPERATION_IO;
    endcase
    operation_start.load = load_queue_atomic_head_q.index;
    operation_start.store = store_queue_atomic_head_q.index;
    operation_start.rob = load_queue_atomic_head_q.rob;
    operation_start.size = load_queue_atomic_head_q.size;
    operation_start.sign_extend = load_queue_atomic_head_q.sign_extend;
    operation_start.amo_function = load_queue_atomic_head_q.amo_function;
    operation_start.physical        = head_is_atomic ? store_queue_atomic_head_q.physical
                                                     : load_queue_atomic_head_q.physical;
    operation_start.virtual_address = head_is_atomic ? store_queue_atomic_head_q.virtual_address
                                                     : load_queue_atomic_head_q.virtual_address;
    operation_start.store_data = store_queue_atomic_head_q.data;
  end

  // ==========================================================================
  // Decisions at the start
  // ==========================================================================
  // An AMO or SC with an address exception, or to an I/O region, sends
  // nothing and writes back with the exception.
  logic       start_exception;
  exception_e start_exception_cause;
  logic       start_sc_covered;
  logic       start_sc_fail;
  logic       start_request;

  assign start_exception = head_is_atomic
                         & ((store_queue_atomic_head_q.exception != EXCEPTION_NONE)
                            | store_queue_atomic_head_q.io);
  assign start_exception_cause = (store_queue_atomic_head_q.exception != EXCEPTION_NONE)
                               ? store_queue_atomic_head_q.exception
                               : EXCEPTION_ACCESS_FAULT;

  assign start_sc_covered = reservation_valid_q
                          & (reservation_line_q == store_queue_atomic_head_q.physical[PADDR_W-1:6]);
  assign start_sc_fail = (load_queue_atomic_head_q.kind == KIND_SC) & ~start_exception
                       & ~start_sc_covered;
  assign start_request = start & ~start_exception & ~start_sc_fail;

  // ==========================================================================
  // Request and response events
  // ==========================================================================
  logic request_valid_q;
  logic accepted;
  logic first_accepted;
  logic first_killed;
  logic cancel;
  logic response;
  logic response_fault;
  logic write_accepted;

  assign accepted = request_valid_q & memory_nonspec_ready;
  assign first_accepted = (state_q == STATE_FIRST) & accepted;
  assign first_killed = rob_killed(operation_q.rob, core_kill);

  // A kill before acceptance cancels. One in the cycle of acceptance comes
  // too late, because the memory side has the request: the operation goes
  // on, and both queues must keep its entries through that kill.
  assign cancel = (state_q == STATE_FIRST) & ~accepted & first_killed;

  assign response = memory_nonspec_response.valid
                  & ((state_q == STATE_READ) | (state_q == STATE_WRITE_WAIT));
  assign response_fault = response & memory_nonspec_response.fault;
  assign write_accepted = (state_q == STATE_WRITE) & accepted;

  // ==========================================================================
  // AMO arithmetic
  // ==========================================================================
  // The read data is registered before the arithmetic, and the unlocking
  // write is registered after it, so the write leaves two cycles after the
  // read data arrives.
  data_t read_data_q;
  logic  amo_word;
  logic  amo_upper;
  logic  amo_unsigned;
  data_t amo_old;
  data_t amo_source;
  data_t amo_sum;
  logic  amo_less;
  data_t amo_new;
  data_t amo_write_data;
  data_t amo_result;

  assign amo_word = operation_q.size != SIZE_DOUBLE;
  assign amo_upper = operation_q.physical[2];
  assign amo_unsigned = (operation_q.amo_function == AMO_MINU)
                      | (operation_q.amo_function == AMO_MAXU);

  // Words are extended to match the compare, signed or unsigned
  always_comb begin
    logic [31:0] old_word;
    logic [31:0] source_word;
    old_word    = amo_upper ? read_data_q[63:32] : read_data_q[31:0];
    source_word = amo_upper ? operation_q.store_data[63:32] : operation_q.store_data[31:0];
    if (!amo_word) begin
      amo_old    = read_data_q;
      amo_source = operation_q.store_data;
    end else if (amo_unsigned) begin
      amo_old    = DATA_W'(old_word);
      amo_source = DATA_W'(source_word);
    end else begin
      amo_old    = DATA_W'($signed(old_word));
      amo_source = DATA_W'($signed(source_word));
    end
    amo_result = amo_word ? DATA_W'($signed(old_word)) : read_data_q;
  end

  assign amo_sum = amo_old + amo_source;
  assign amo_less = amo_unsigned ? (amo_old < amo_source) : ($signed(
    amo_old
  ) < $signed(
    amo_source
  ));

  always_comb begin
    case (operation_q.amo_function)
      AMO_ADD:           amo_new = amo_sum;
      AMO_XOR:           amo_new = amo_old ^ amo_source;
      AMO_AND:           amo_new = amo_old & amo_source;
      AMO_OR:            amo_new = amo_old | amo_source;
      AMO_MIN, AMO_MINU: amo_new = amo_less ? amo_old : amo_source;
      AMO_MAX, AMO_MAXU: amo_new = amo_less ? amo_source : amo_old;
      default:           amo_new = amo_source;
    endcase
  end

  // A word goes out in both halves, and the size picks the lanes
  always_comb begin
    if (amo_word) begin
      amo_write_data = {amo_new[31:0], amo_new[31:0]};
    end else begin
      amo_write_data = amo_new;
    end
  end

  always_ff @(posedge clk_i) begin
    if (response && state_q == STATE_READ) begin
      read_data_q <= memory_nonspec_response.data;
    end
  end

  // ==========================================================================
  // State
  // ==========================================================================
  logic   retire;
  logic   result_killed;
  state_e state_d;

  assign retire        = (state_q == STATE_RETIRE) & (core_commit.loads != '0);

  // Results of operations that sent nothing can still be squashed
  assign result_killed = ~atomic_irrevocable_q.valid & rob_killed(operation_q.rob, core_kill);

  always_comb begin
    state_d = state_q;
    case (state_q)
      STATE_IDLE: begin
        if (start) begin
          state_d = start_request ? STATE_FIRST : STATE_RESULT;
        end
      end
      STATE_FIRST: begin
        if (accepted) begin
          state_d = STATE_READ;
        end else if (cancel) begin
          state_d = STATE_IDLE;
        end
      end
      STATE_READ: begin
        if (response) begin
          if (operation_q.operation == OPERATION_AMO && !response_fault) begin
            state_d = STATE_COMPUTE;
          end else begin
            state_d = STATE_RESULT;
          end
        end
      end
      STATE_COMPUTE: state_d = STATE_WRITE;
      STATE_WRITE: begin
        if (accepted) begin
          state_d = STATE_WRITE_WAIT;
        end
      end
      STATE_WRITE_WAIT: begin
        if (response) begin
          state_d = STATE_RESULT;
        end
      end
      STATE_RESULT: begin
        if (result_killed) begin
          state_d = STATE_IDLE;
        end else if (load_queue_atomic_taken_l1) begin
          state_d = STATE_RETIRE;
        end
      end
      default: begin
        if (retire || result_killed) begin
          state_d = STATE_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= STATE_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      operation_q <= operation_start;
    end
  end

  // ==========================================================================
  // Request
  // ==========================================================================
  logic          request_load;
  nonspec_kind_e request_kind_d;
  nonspec_kind_e request_kind_q;
  paddr_t        request_address_q;
  size_e         request_size_q;
  data_t         request_data_q;

  assign request_load = start_request | (state_q == STATE_COMPUTE);

  always_comb begin
    if (state_q == STATE_COMPUTE) begin
      request_kind_d = NONSPEC_UNLOCKING_WRITE;
    end else begin
      case (load_queue_atomic_head_q.kind)
        KIND_AMO: request_kind_d = NONSPEC_LOCKED_READ;
        KIND_SC:  request_kind_d = NONSPEC_CONDITIONAL_WRITE;
        KIND_LR:  request_kind_d = NONSPEC_LR_READ;
        default:  request_kind_d = NONSPEC_IO_READ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q <= 1'b0;
    end else if (request_load) begin
      request_valid_q <= 1'b1;
    end else if (accepted || cancel) begin
      request_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (request_load) begin
      request_kind_q <= request_kind_d;
    end
    if (start_request) begin
      request_address_q <= operation_start.physical;
      request_size_q    <= operation_start.size;
      request_data_q    <= operation_start.store_data;
    end else if (state_q == STATE_COMPUTE) begin
      request_data_q <= amo_write_data;
    end
  end

  always_comb begin
    atomic_nonspec_request_q.valid   = request_valid_q;
    atomic_nonspec_request_q.kind    = request_kind_q;
    atomic_nonspec_request_q.address = request_address_q;
    atomic_nonspec_request_q.size    = request_size_q;
    atomic_nonspec_request_q.data    = request_data_q;
  end

  // ==========================================================================
  // Result
  // ==========================================================================
  logic       result_load;
  data_t      result_data_d;
  exception_e result_exception_d;
  data_t      result_data_q;
  exception_e result_exception_q;
  vaddr_t     result_address_q;

  always_comb begin
    result_load        = 1'b0;
    result_data_d      = '0;
    result_exception_d = EXCEPTION_NONE;
    if (start && !start_request) begin
      result_load        = 1'b1;
      result_data_d      = start_exception ? '0 : SC_FAILED;
      result_exception_d = start_exception ? start_exception_cause : EXCEPTION_NONE;
    end else if (state_q == STATE_COMPUTE) begin
      result_load   = 1'b1;
      result_data_d = amo_result;
    end else if (response && response_fault) begin
      result_load        = 1'b1;
      result_exception_d = EXCEPTION_ACCESS_FAULT;
    end else if (response && state_q == STATE_READ) begin
      result_load = operation_q.operation != OPERATION_AMO;
      case (operation_q.operation)
        OPERATION_SC: result_data_d = memory_nonspec_response.success ? '0 : SC_FAILED;
        OPERATION_LR: begin
          result_data_d = lane_value(memory_nonspec_response.data, operation_q.physical[2:0],
                                     operation_q.size, 1'b1);
        end
        default: begin
          result_data_d = lane_value(
            memory_nonspec_response.data,
            operation_q.physical[2:0],
            operation_q.size,
            operation_q.sign_extend
          );
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_load) begin
      result_data_q      <= result_data_d;
      result_exception_q <= result_exception_d;
    end
    if (start) begin
      result_address_q <= operation_start.virtual_address;
    end
  end

  always_comb begin
    atomic_load_queue_result_q.valid     = state_q == STATE_RESULT;
    atomic_load_queue_result_q.index     = operation_q.load;
    atomic_load_queue_result_q.data      = result_data_q;
    atomic_load_queue_result_q.exception = result_exception_q;
    atomic_load_queue_result_q.address   = result_address_q;
  end

  // ==========================================================================
  // Irrevocable operation and head performing
  // ==========================================================================
  // After a fault answer the memory side has performed nothing. The entries
  // stay shielded until the cycle of the fault's writeback, three cycles
  // after the last pipe took it, so that the trap's flush, which can come in
  // that cycle, squashes the operation like any other.
  logic       irrevocable_valid_q;
  logic       irrevocable_store_q;
  logic       head_performing_q;
  logic       faulted_q;
  logic [1:0] writeback_count_q;
  logic       fault_written;
  logic       release_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      faulted_q <= 1'b0;
    end else if (first_accepted) begin
      faulted_q <= 1'b0;
    end else if (response_fault) begin
      faulted_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writeback_count_q <= '0;
    end else if (state_q == STATE_RESULT && load_queue_atomic_taken_l1) begin
      writeback_count_q <= 2'd3;
    end else if (writeback_count_q != '0) begin
      writeback_count_q <= writeback_count_q - 2'd1;
    end
  end

  assign fault_written = (state_q == STATE_RETIRE) & faulted_q & (writeback_count_q == 2'd2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irrevocable_valid_q <= 1'b0;
    end else if (first_accepted) begin
      irrevocable_valid_q <= 1'b1;
    end else if (retire || fault_written) begin
      irrevocable_valid_q <= 1'b0;
    end
  end

  // The store entry stays shielded through its release cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irrevocable_store_q <= 1'b0;
    end else if (first_accepted) begin
      irrevocable_store_q <= (operation_q.operation == OPERATION_AMO
                                             | operation_q.operation == OPERATION_SC);
    end else if (atomic_store_queue_release_q || retire || fault_written) begin
      irrevocable_store_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_performing_q <= 1'b0;
    end else if (first_accepted) begin
      head_performing_q <= 1'b1;
    end else if (retire || (state_q == STATE_RETIRE && result_killed)) begin
      head_performing_q <= 1'b0;
    end
  end

  always_comb begin
    atomic_irrevocable_q.valid       = irrevocable_valid_q;
    atomic_irrevocable_q.load        = operation_q.load;
    atomic_irrevocable_q.store_valid = irrevocable_store_q;
    atomic_irrevocable_q.store       = operation_q.store;
  end

  assign atomic_head_performing_q = head_performing_q;

  // ==========================================================================
  // Store entry release and statistics
  // ==========================================================================
  logic amo_done;
  logic sc_failed;

  assign release_d = (start & start_sc_fail)
                   | (first_accepted & (operation_q.operation == OPERATION_SC))
                   | write_accepted;

  assign amo_done = write_accepted;
  assign sc_failed = (start & start_sc_fail)
                   | (response & (state_q == STATE_READ)
                      & (operation_q.operation == OPERATION_SC)
                      & ~memory_nonspec_response.fault & ~memory_nonspec_response.success);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      atomic_store_queue_release_q <= 1'b0;
      atomic_csr_amo_q             <= 1'b0;
      atomic_csr_sc_failure_q      <= 1'b0;
    end else begin
      atomic_store_queue_release_q <= release_d;
      atomic_csr_amo_q             <= amo_done;
      atomic_csr_sc_failure_q      <= sc_failed;
    end
  end

  // ==========================================================================
  // Reservation and its hold
  // ==========================================================================
  logic                    reservation_set;
  logic                    reservation_lost_at_set;
  logic                    reservation_clear;
  logic                    hold_valid_q;
  logic [HOLD_COUNT_W-1:0] hold_count_q;

  assign reservation_set = first_accepted & (operation_q.operation == OPERATION_LR);

  // A loss of the line in the cycle the LR is accepted may have come before
  // the read, so it leaves no reservation.
  assign reservation_lost_at_set = memory_line_loss.valid
                                 & (memory_line_loss.line == operation_q.physical[PADDR_W-1:6]);

  // A flush during an accepted access leaves the reservation alone
  assign reservation_clear = (start & (load_queue_atomic_head_q.kind == KIND_SC))
                           | (memory_line_loss.valid
                              & (memory_line_loss.line == reservation_line_q))
                           | (core_kill.flush & ~irrevocable_valid_q)
                           | (response_fault & (operation_q.operation == OPERATION_LR));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reservation_valid_q <= 1'b0;
    end else if (reservation_set) begin
      reservation_valid_q <= ~reservation_lost_at_set;
    end else if (reservation_clear) begin
      reservation_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reservation_line_q <= '0;
    end else if (reservation_set) begin
      reservation_line_q <= operation_q.physical[PADDR_W-1:6];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_count_q <= '0;
    end else if (reservation_set) begin
      hold_valid_q <= ~reservation_lost_at_set;
      hold_count_q <= HOLD_LAST;
    end else if (reservation_clear) begin
      hold_valid_q <= 1'b0;
    end else if (hold_valid_q) begin
      hold_valid_q <= hold_count_q != '0;
      hold_count_q <= hold_count_q - 1'b1;
    end
  end

  always_comb begin
    atomic_reservation_hold_q.valid = hold_valid_q;
    atomic_reservation_hold_q.line  = reservation_line_q;
  end

endmodule : els_atomic
