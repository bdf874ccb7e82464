// ============================================================================
// els_pkg.sv : shared widths, types and helpers
// ============================================================================

package els_pkg;

  import els_config_pkg::*;

  // --------------------------------------------------------------------------
  // Fixed widths
  // --------------------------------------------------------------------------
  localparam int unsigned VADDR_W = 64;
  localparam int unsigned DATA_W = 64;
  localparam int unsigned BYTES = DATA_W / 8;
  localparam int unsigned IMMEDIATE_W = 12;
  localparam int unsigned PC_HASH_W = 10;
  localparam int unsigned CSR_ADDRESS_W = 12;
  localparam int unsigned CSR_DATA_W = 64;
  localparam int unsigned INTERVAL_W = 5;

  // --------------------------------------------------------------------------
  // Fixed timing
  // --------------------------------------------------------------------------
  localparam int unsigned RETRY_CYCLES = 16;
  localparam int unsigned RESERVATION_HOLD_CYCLES = 64;
  localparam logic [INTERVAL_W-1:0] CLEAR_INTERVAL_RESET = 5'd16;

  // --------------------------------------------------------------------------
  // Indices with one wrap bit
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                   wrap;
    logic [ROB_INDEX_W-1:0] index;
  } rob_t;

  typedef struct packed {
    logic                    wrap;
    logic [LOAD_INDEX_W-1:0] index;
  } lq_t;

  typedef struct packed {
    logic                     wrap;
    logic [STORE_INDEX_W-1:0] index;
  } sq_t;

  typedef logic [PREG_W-1:0] preg_t;
  typedef logic [VADDR_W-1:0] vaddr_t;
  typedef logic [PADDR_W-1:0] paddr_t;
  typedef logic [WORD_W-1:0] word_address_t;
  typedef logic [LINE_W-1:0] line_t;
  typedef logic [SEARCH_W-1:0] search_address_t;
  typedef logic [DATA_W-1:0] data_t;
  typedef logic [BYTES-1:0] byte_mask_t;
  typedef logic [HANDLE_W-1:0] handle_t;
  typedef logic [PC_HASH_W-1:0] pc_hash_t;
  typedef logic [LOAD_QUEUE_ENTRIES-1:0] lq_mask_t;
  typedef logic [STORE_QUEUE_ENTRIES-1:0] sq_mask_t;

  // --------------------------------------------------------------------------
  // Operation kinds and attributes
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    KIND_LOAD  = 3'd0,
    KIND_STORE = 3'd1,
    KIND_FENCE = 3'd2,
    KIND_AMO   = 3'd3,
    KIND_LR    = 3'd4,
    KIND_SC    = 3'd5
  } kind_e;

  typedef enum logic [1:0] {
    SIZE_BYTE   = 2'd0,
    SIZE_HALF   = 2'd1,
    SIZE_WORD   = 2'd2,
    SIZE_DOUBLE = 2'd3
  } size_e;

  typedef enum logic [3:0] {
    AMO_SWAP = 4'd0,
    AMO_ADD  = 4'd1,
    AMO_XOR  = 4'd2,
    AMO_AND  = 4'd3,
    AMO_OR   = 4'd4,
    AMO_MIN  = 4'd5,
    AMO_MAX  = 4'd6,
    AMO_MINU = 4'd7,
    AMO_MAXU = 4'd8
  } amo_function_e;

  // Bit order of the FENCE instruction's pred and succ fields
  typedef struct packed {
    logic device_input;
    logic device_output;
    logic read;
    logic write;
  } fence_set_t;

  typedef enum logic [1:0] {
    EXCEPTION_NONE         = 2'd0,
    EXCEPTION_MISALIGNED   = 2'd1,
    EXCEPTION_PAGE_FAULT   = 2'd2,
    EXCEPTION_ACCESS_FAULT = 2'd3
  } exception_e;

  // --------------------------------------------------------------------------
  // Memory-side results
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    RESULT_HIT          = 3'd0,
    RESULT_MISS         = 3'd1,
    RESULT_TLB_MISS     = 3'd2,
    RESULT_RETRY        = 3'd3,
    RESULT_PAGE_FAULT   = 3'd4,
    RESULT_ACCESS_FAULT = 3'd5
  } load_result_e;

  typedef enum logic [1:0] {
    TRANSLATION_HIT          = 2'd0,
    TRANSLATION_MISS         = 2'd1,
    TRANSLATION_PAGE_FAULT   = 2'd2,
    TRANSLATION_ACCESS_FAULT = 2'd3
  } translation_result_e;

  typedef enum logic [2:0] {
    NONSPEC_LOCKED_READ       = 3'd0,
    NONSPEC_UNLOCKING_WRITE   = 3'd1,
    NONSPEC_LR_READ           = 3'd2,
    NONSPEC_CONDITIONAL_WRITE = 3'd3,
    NONSPEC_IO_READ           = 3'd4
  } nonspec_kind_e;

  // --------------------------------------------------------------------------
  // Parking and replay
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    PARK_NONE        = 3'd0,
    PARK_FILL        = 3'd1,
    PARK_REFILL      = 3'd2,
    PARK_RETRY       = 3'd3,
    PARK_STORE_DRAIN = 3'd4,
    PARK_STORE_DATA  = 3'd5,
    PARK_ADDRESSES   = 3'd6,
    PARK_SEQUENCER   = 3'd7
  } park_e;

  typedef enum logic {
    CAUSE_STORE_LOAD = 1'b0,
    CAUSE_ORDERING   = 1'b1
  } replay_cause_e;

  // ==========================================================================
  // Block ports
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic          valid;
    kind_e         kind;
    size_e         size;
    logic          sign_extend;
    logic          fp_word;
    rob_t          rob;
    preg_t         destination;
    pc_hash_t      pc_hash;
    fence_set_t    predecessor;
    fence_set_t    successor;
    amo_function_e amo_function;
    logic          aq;
    logic          rl;
  } dispatch_slot_t;

  typedef struct packed {dispatch_slot_t [WIDTH-1:0] slot;} dispatch_group_t;

  typedef struct packed {
    logic [LOAD_COUNT_W-1:0]  free_loads;
    logic [STORE_COUNT_W-1:0] free_stores;
    lq_t                      load_tail;
    sq_t                      store_tail;
    logic                     block;
  } dispatch_status_t;

  // --------------------------------------------------------------------------
  // Issue
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                   valid;
    lq_t                    index;
    logic [VADDR_W-1:0]     base;
    logic [IMMEDIATE_W-1:0] immediate;
  } load_issue_t;

  typedef struct packed {
    logic                   valid;
    sq_t                    index;
    logic [VADDR_W-1:0]     base;
    logic [IMMEDIATE_W-1:0] immediate;
  } store_issue_t;

  typedef struct packed {
    logic  valid;
    sq_t   index;
    data_t data;
  } store_data_issue_t;

  // --------------------------------------------------------------------------
  // Writeback and completions
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic       valid;
    preg_t      destination;
    data_t      data;
    rob_t       rob;
    exception_e exception;
    vaddr_t     address;
  } writeback_t;

  typedef struct packed {
    logic       valid;
    rob_t       rob;
    exception_e exception;
    vaddr_t     address;
  } address_completion_t;

  typedef struct packed {
    logic valid;
    rob_t rob;
  } data_completion_t;

  // --------------------------------------------------------------------------
  // Commit, kill and replay
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [SLOT_COUNT_W-1:0] loads;
    logic [SLOT_COUNT_W-1:0] stores;
    rob_t                    head;
  } commit_t;

  typedef struct packed {
    logic valid;
    rob_t rob;
  } commit_limit_t;

  typedef struct packed {
    logic valid;
    rob_t rob;
    logic inclusive;
    logic flush;
  } kill_t;

  typedef struct packed {
    logic          valid;
    rob_t          rob;
    replay_cause_e cause;
  } replay_t;

  // --------------------------------------------------------------------------
  // Memory side
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic   valid;
    vaddr_t address;
    size_e  size;
  } load_request_t;

  typedef struct packed {
    logic         valid;
    load_result_e result;
    handle_t      handle;
    paddr_t       address;
    logic         io;
    data_t        data;
  } load_response_t;

  typedef struct packed {
    logic   valid;
    vaddr_t address;
    size_e  size;
  } translation_request_t;

  typedef struct packed {
    logic                valid;
    translation_result_e result;
    paddr_t              address;
    logic                io;
  } translation_response_t;

  typedef struct packed {
    logic [MISS_HANDLES-1:0] fill;
    logic                    refill;
  } wake_t;

  typedef struct packed {
    logic  valid;
    line_t line;
  } line_loss_t;

  typedef struct packed {
    logic       valid;
    paddr_t     address;
    data_t      data;
    byte_mask_t mask;
    logic       io;
  } drain_t;

  typedef struct packed {
    logic          valid;
    nonspec_kind_e kind;
    paddr_t        address;
    size_e         size;
    data_t         data;
  } nonspec_request_t;

  typedef struct packed {
    logic  valid;
    data_t data;
    logic  success;
    logic  fault;
  } nonspec_response_t;

  typedef struct packed {
    logic  valid;
    line_t line;
  } reservation_hold_t;

  // --------------------------------------------------------------------------
  // Register port
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                     valid;
    logic                     write;
    logic [CSR_ADDRESS_W-1:0] address;
    logic [CSR_DATA_W-1:0]    write_data;
  } csr_request_t;

  typedef struct packed {
    logic                  valid;
    logic [CSR_DATA_W-1:0] data;
  } csr_response_t;

  // ==========================================================================
  // Buses between units
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Allocation and tail restore
  // --------------------------------------------------------------------------
  typedef struct packed {
    dispatch_slot_t slot;
    logic           load_valid;
    logic           store_valid;
    lq_t            load_index;
    sq_t            store_index;
  } allocation_t;

  typedef struct packed {
    logic valid;
    lq_t  tail;
  } lq_restore_t;

  typedef struct packed {
    logic valid;
    sq_t  tail;
  } sq_restore_t;

  typedef struct packed {
    logic valid;
    sq_t  store;
  } sq_pointer_t;

  // --------------------------------------------------------------------------
  // Load pipe and load queue
  // --------------------------------------------------------------------------
  typedef struct packed {
    kind_e kind;
    size_e size;
    logic  sign_extend;
    logic  fp_word;
    rob_t  rob;
    preg_t destination;
    sq_t   store_boundary;
    logic  wait_bit;
  } load_static_t;

  typedef struct packed {
    logic       valid;
    logic       sequencer;
    logic       irrevocable;
    lq_t        index;
    vaddr_t     address;
    data_t      data;
    exception_e exception;
  } load_slot_t;

  typedef struct packed {
    logic       valid;
    lq_t        index;
    logic       address_valid;
    paddr_t     physical;
    vaddr_t     virtual_address;
    byte_mask_t mask;
    logic       performed;
    logic       forwarded;
    sq_t        store;
    park_e      park;
    handle_t    handle;
    logic       woken;
  } lq_write_t;

  // --------------------------------------------------------------------------
  // Load pipe and store queue
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic            valid;
    search_address_t word;
    byte_mask_t      mask;
    sq_t             boundary;
  } sq_search_t;

  typedef struct packed {
    logic match;
    sq_t  store;
    logic data_valid;
    logic older_unknown;
    logic atomic;
  } sq_search_result_t;

  typedef struct packed {
    word_address_t word;
    data_t         data;
    byte_mask_t    mask;
    logic          data_valid;
  } sq_entry_read_t;

  // --------------------------------------------------------------------------
  // Store pipe, store queue and load queue
  // --------------------------------------------------------------------------
  typedef struct packed {
    kind_e kind;
    size_e size;
    rob_t  rob;
    lq_t   load_boundary;
  } store_static_t;

  typedef struct packed {
    logic   valid;
    sq_t    index;
    vaddr_t address;
  } store_slot_t;

  typedef struct packed {
    logic       valid;
    sq_t        index;
    logic       address_valid;
    paddr_t     physical;
    vaddr_t     virtual_address;
    byte_mask_t mask;
    logic       io;
    exception_e exception;
    logic       parked;
    logic       woken;
  } sq_write_t;

  typedef struct packed {
    logic          valid;
    word_address_t word;
    byte_mask_t    mask;
    lq_t           boundary;
    sq_t           store;
  } violation_search_t;

  // --------------------------------------------------------------------------
  // Line loss and commit limit
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic     valid;
    lq_mask_t performed_match;
    lq_mask_t predecessor;
  } loss_snapshot_t;

  // --------------------------------------------------------------------------
  // Atomic sequencer
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic          valid;
    lq_t           index;
    kind_e         kind;
    size_e         size;
    logic          sign_extend;
    rob_t          rob;
    amo_function_e amo_function;
    logic          aq;
    logic          rl;
    logic          sequencer_wait;
    logic          performed;
    paddr_t        physical;
    vaddr_t        virtual_address;
    sq_t           store_boundary;
  } lq_head_t;

  typedef struct packed {
    logic       valid;
    sq_t        index;
    kind_e      kind;
    logic       address_valid;
    logic       data_valid;
    paddr_t     physical;
    vaddr_t     virtual_address;
    data_t      data;
    byte_mask_t mask;
    logic       io;
    exception_e exception;
  } sq_head_t;

  typedef struct packed {
    logic       valid;
    lq_t        index;
    data_t      data;
    exception_e exception;
    vaddr_t     address;
  } atomic_result_t;

  typedef struct packed {
    logic valid;
    lq_t  load;
    logic store_valid;
    sq_t  store;
  } irrevocable_t;

  // --------------------------------------------------------------------------
  // Configuration and statistics
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                  speculation_enable;
    logic                  forward_enable;
    logic [INTERVAL_W-1:0] clear_interval;
  } config_t;

  typedef struct packed {
    logic load;
    logic forward;
    logic miss_park;
    logic tlb_park;
    logic partial_park;
    logic wait_park;
  } load_pipe_statistics_t;

  typedef struct packed {
    logic [LOAD_PIPES-1:0]  loads;
    logic                   stores;
    logic [LOAD_PIPES-1:0]  forwards;
    logic                   violations;
    logic                   ordering_replays;
    logic [LOAD_PIPES-1:0]  miss_parks;
    logic [LOAD_PIPES-1:0]  load_tlb_parks;
    logic [STORE_PIPES-1:0] store_tlb_parks;
    logic [LOAD_PIPES-1:0]  partial_parks;
    logic [LOAD_PIPES-1:0]  wait_parks;
    logic                   amos;
    logic                   sc_failures;
    logic                   line_losses;
  } statistics_t;

  // ==========================================================================
  // Wrap-safe ordering and modulo steps
  // ==========================================================================
  // Equal wrap bits: the smaller index is older. Different wrap bits: the
  // larger index is older. Exact while both values lie within one lap.
  function automatic logic rob_older(input rob_t a, input rob_t b);
    return (a.wrap == b.wrap) ? (a.index < b.index) : (a.index > b.index);
  endfunction

  function automatic logic lq_older(input lq_t a, input lq_t b);
    return (a.wrap == b.wrap) ? (a.index < b.index) : (a.index > b.index);
  endfunction

  function automatic logic sq_older(input sq_t a, input sq_t b);
    return (a.wrap == b.wrap) ? (a.index < b.index) : (a.index > b.index);
  endfunction

  // Kill or flush reaches an operation that is not irrevocable
  function automatic logic rob_killed(input rob_t entry, input kill_t kill);
    return kill.flush |
      (kill.valid & (kill.inclusive ? ~rob_older(entry, kill.rob) : rob_older(kill.rob, entry)));
  endfunction

  function automatic lq_t lq_add(input lq_t a, input logic [LOAD_COUNT_W-1:0] step);
    logic [LOAD_INDEX_W:0] sum;
    lq_t                   result;
    sum = {1'b0, a.index} + (LOAD_INDEX_W + 1)'(step);
    if (sum >= (LOAD_INDEX_W + 1)'(LOAD_QUEUE_ENTRIES)) begin
      result.index = LOAD_INDEX_W'(sum - (LOAD_INDEX_W + 1)'(LOAD_QUEUE_ENTRIES));
      result.wrap  = ~a.wrap;
    end else begin
      result.index = LOAD_INDEX_W'(sum);
      result.wrap  = a.wrap;
    end
    return result;
  endfunction

  function automatic sq_t sq_add(input sq_t a, input logic [STORE_COUNT_W-1:0] step);
    logic [STORE_INDEX_W:0] sum;
    sq_t                    result;
    sum = {1'b0, a.index} + (STORE_INDEX_W + 1)'(step);
    if (sum >= (STORE_INDEX_W + 1)'(STORE_QUEUE_ENTRIES)) begin
      result.index = STORE_INDEX_W'(sum - (STORE_INDEX_W + 1)'(STORE_QUEUE_ENTRIES));
      result.wrap  = ~a.wrap;
    end else begin
      result.index = STORE_INDEX_W'(sum);
      result.wrap  = a.wrap;
    end
    return result;
  endfunction

  function automatic lq_t lq_increment(input lq_t a);
    return lq_add(a, LOAD_COUNT_W'(1));
  endfunction

  function automatic sq_t sq_increment(input sq_t a);
    return sq_add(a, STORE_COUNT_W'(1));
  endfunction

  // Entries from a to b, b not older than a
  function automatic logic [LOAD_COUNT_W-1:0] lq_distance(input lq_t a, input lq_t b);
    return (a.wrap == b.wrap) ? LOAD_COUNT_W'(b.index - a.index)
                              : LOAD_COUNT_W'(LOAD_COUNT_W'(b.index) +
                                              LOAD_COUNT_W'(LOAD_QUEUE_ENTRIES) -
                                              LOAD_COUNT_W'(a.index));
  endfunction

  function automatic logic [STORE_COUNT_W-1:0] sq_distance(input sq_t a, input sq_t b);
    return (a.wrap == b.wrap) ? STORE_COUNT_W'(b.index - a.index)
                              : STORE_COUNT_W'(STORE_COUNT_W'(b.index) +
                                               STORE_COUNT_W'(STORE_QUEUE_ENTRIES) -
                                               STORE_COUNT_W'(a.index));
  endfunction

  // Bytes of an access within its 8-byte word
  function automatic byte_mask_t size_mask(input size_e size, input logic [2:0] offset);
    byte_mask_t mask;
    unique case (size)
      SIZE_BYTE:   mask = 8'b0000_0001;
      SIZE_HALF:   mask = 8'b0000_0011;
      SIZE_WORD:   mask = 8'b0000_1111;
      SIZE_DOUBLE: mask = 8'b1111_1111;
    endcase
    return mask << offset;
  endfunction

  function automatic logic misaligned(input size_e size, input logic [2:0] offset);
    unique case (size)
      SIZE_BYTE:   return 1'b0;
      SIZE_HALF:   return offset[0];
      SIZE_WORD:   return offset[1:0] != 2'b00;
      SIZE_DOUBLE: return offset != 3'b000;
    endcase
  endfunction

endpackage : els_pkg
