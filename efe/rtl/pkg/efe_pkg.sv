// ============================================================================
// efe_pkg.sv : shared widths, port types and unit records
// ============================================================================

package efe_pkg;

  import efe_config_pkg::*;

  // --------------------------------------------------------------------------
  // Fixed widths
  // --------------------------------------------------------------------------
  localparam int unsigned PC_W = 64;
  localparam int unsigned FOLDED_HISTORY_W = 10;
  localparam int unsigned HISTORY_POINTER_W = 10;
  localparam int unsigned PATH_HISTORY_W = 16;
  localparam int unsigned RAS_POINTER_W = 5;
  localparam int unsigned RAS_ENTRY_W = 64;
  localparam int unsigned CSR_ADDRESS_W = 12;
  localparam int unsigned CSR_DATA_W = 64;
  localparam int unsigned INSTRUCTION_W = 32;
  localparam int unsigned IMMEDIATE_W = 32;
  localparam int unsigned REGISTER_W = 5;
  localparam int unsigned EPOCH_W = 4;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned UOP_STORED_W = 96;

  // --------------------------------------------------------------------------
  // Derived widths
  // --------------------------------------------------------------------------
  localparam int unsigned WINDOW_HALVES = WINDOW_BYTES / 2;
  localparam int unsigned WINDOW_BITS = WINDOW_BYTES * 8;
  localparam int unsigned OFFSET_W = $clog2(WINDOW_HALVES);
  localparam int unsigned WINDOW_SHIFT = $clog2(WINDOW_BYTES);
  localparam int unsigned LINE_SHIFT = $clog2(LINE_BYTES);
  localparam int unsigned FTQ_INDEX_W = $clog2(FTQ_ENTRIES);
  localparam int unsigned FTQ_COUNT_W = $clog2(FTQ_ENTRIES + 1);
  localparam int unsigned SLOT_W = (WIDTH > 1) ? $clog2(WIDTH) : 1;
  localparam int unsigned SLOT_COUNT_W = $clog2(WIDTH + 1);
  localparam int unsigned UOP_QUEUE_COUNT_W = $clog2(UOP_QUEUE_ENTRIES + 1);
  localparam int unsigned LINE_SLOT_W = (UOP_CACHE_LINE_UOPS > 1) ? $clog2(UOP_CACHE_LINE_UOPS) : 1;
  localparam int unsigned UOP_CACHE_SET_W = (UOP_CACHE_SETS > 1) ? $clog2(UOP_CACHE_SETS) : 1;
  localparam int unsigned UOP_CACHE_WAY_W = (UOP_CACHE_WAYS > 1) ? $clog2(UOP_CACHE_WAYS) : 1;
  localparam int unsigned BRANCH_SLOTS = 2;

  // --------------------------------------------------------------------------
  // Scalars
  // --------------------------------------------------------------------------
  typedef logic [PC_W-1:0] pc_t;
  typedef logic [VA_BITS-1:0] va_t;
  typedef logic [OFFSET_W-1:0] offset_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [WINDOW_BITS-1:0] window_t;

  // FTQ position with one wrap bit
  typedef struct packed {
    logic                   wrap;
    logic [FTQ_INDEX_W-1:0] index;
  } ftq_pointer_t;

  // Virtual address bits and the flag of a PC outside the sign-extended range
  typedef struct packed {
    logic noncanonical;
    va_t  address;
  } vpc_t;

  typedef enum logic [1:0] {
    PRIVILEGE_USER       = 2'd0,
    PRIVILEGE_SUPERVISOR = 2'd1,
    PRIVILEGE_MACHINE    = 2'd3
  } privilege_e;

  typedef enum logic [1:0] {
    FAULT_NONE   = 2'd0,
    FAULT_PAGE   = 2'd1,
    FAULT_ACCESS = 2'd2
  } fault_e;

  typedef enum logic [1:0] {
    EXCEPTION_NONE    = 2'd0,
    EXCEPTION_PAGE    = 2'd1,
    EXCEPTION_ACCESS  = 2'd2,
    EXCEPTION_ILLEGAL = 2'd3
  } exception_e;

  // Encodings 0 to 4 are the branch kinds of the branch record
  typedef enum logic [2:0] {
    KIND_CONDITIONAL = 3'd0,
    KIND_JUMP        = 3'd1,
    KIND_INDIRECT    = 3'd2,
    KIND_CALL        = 3'd3,
    KIND_RETURN      = 3'd4,
    KIND_NONE        = 3'd7
  } branch_kind_e;

  // --------------------------------------------------------------------------
  // Micro-op
  // --------------------------------------------------------------------------
  typedef enum logic [3:0] {
    UNIT_ALU      = 4'd0,
    UNIT_BRANCH   = 4'd1,
    UNIT_MULTIPLY = 4'd2,
    UNIT_DIVIDE   = 4'd3,
    UNIT_LOAD     = 4'd4,
    UNIT_STORE    = 4'd5,
    UNIT_ATOMIC   = 4'd6,
    UNIT_FLOAT    = 4'd7,
    UNIT_CSR      = 4'd8,
    UNIT_SYSTEM   = 4'd9,
    UNIT_FENCE    = 4'd10,
    UNIT_ILLEGAL  = 4'd15
  } unit_e;

  // Operation codes, read together with the unit
  localparam logic [4:0] OP_ADD = 5'd0;
  localparam logic [4:0] OP_SUB = 5'd1;
  localparam logic [4:0] OP_SLL = 5'd2;
  localparam logic [4:0] OP_SLT = 5'd3;
  localparam logic [4:0] OP_SLTU = 5'd4;
  localparam logic [4:0] OP_XOR = 5'd5;
  localparam logic [4:0] OP_SRL = 5'd6;
  localparam logic [4:0] OP_SRA = 5'd7;
  localparam logic [4:0] OP_OR = 5'd8;
  localparam logic [4:0] OP_AND = 5'd9;
  localparam logic [4:0] OP_LUI = 5'd10;
  localparam logic [4:0] OP_AUIPC = 5'd11;

  localparam logic [4:0] OP_BEQ = 5'd0;
  localparam logic [4:0] OP_BNE = 5'd1;
  localparam logic [4:0] OP_BLT = 5'd4;
  localparam logic [4:0] OP_BGE = 5'd5;
  localparam logic [4:0] OP_BLTU = 5'd6;
  localparam logic [4:0] OP_BGEU = 5'd7;
  localparam logic [4:0] OP_JAL = 5'd8;
  localparam logic [4:0] OP_JALR = 5'd9;

  localparam logic [4:0] OP_MUL = 5'd0;
  localparam logic [4:0] OP_MULH = 5'd1;
  localparam logic [4:0] OP_MULHSU = 5'd2;
  localparam logic [4:0] OP_MULHU = 5'd3;
  localparam logic [4:0] OP_DIV = 5'd4;
  localparam logic [4:0] OP_DIVU = 5'd5;
  localparam logic [4:0] OP_REM = 5'd6;
  localparam logic [4:0] OP_REMU = 5'd7;

  localparam logic [4:0] OP_MEMORY = 5'd0;

  localparam logic [4:0] OP_LR = 5'd0;
  localparam logic [4:0] OP_SC = 5'd1;
  localparam logic [4:0] OP_AMOSWAP = 5'd2;
  localparam logic [4:0] OP_AMOADD = 5'd3;
  localparam logic [4:0] OP_AMOXOR = 5'd4;
  localparam logic [4:0] OP_AMOAND = 5'd5;
  localparam logic [4:0] OP_AMOOR = 5'd6;
  localparam logic [4:0] OP_AMOMIN = 5'd7;
  localparam logic [4:0] OP_AMOMAX = 5'd8;
  localparam logic [4:0] OP_AMOMINU = 5'd9;
  localparam logic [4:0] OP_AMOMAXU = 5'd10;

  localparam logic [4:0] OP_FADD = 5'd0;
  localparam logic [4:0] OP_FSUB = 5'd1;
  localparam logic [4:0] OP_FMUL = 5'd2;
  localparam logic [4:0] OP_FDIV = 5'd3;
  localparam logic [4:0] OP_FSQRT = 5'd4;
  localparam logic [4:0] OP_FSGNJ = 5'd5;
  localparam logic [4:0] OP_FSGNJN = 5'd6;
  localparam logic [4:0] OP_FSGNJX = 5'd7;
  localparam logic [4:0] OP_FMIN = 5'd8;
  localparam logic [4:0] OP_FMAX = 5'd9;
  localparam logic [4:0] OP_FCVT_FF = 5'd10;
  localparam logic [4:0] OP_FCVT_FI = 5'd11;
  localparam logic [4:0] OP_FCVT_IF = 5'd12;
  localparam logic [4:0] OP_FMV_FI = 5'd13;
  localparam logic [4:0] OP_FMV_IF = 5'd14;
  localparam logic [4:0] OP_FEQ = 5'd15;
  localparam logic [4:0] OP_FLT = 5'd16;
  localparam logic [4:0] OP_FLE = 5'd17;
  localparam logic [4:0] OP_FCLASS = 5'd18;
  localparam logic [4:0] OP_FMADD = 5'd19;
  localparam logic [4:0] OP_FMSUB = 5'd20;
  localparam logic [4:0] OP_FNMSUB = 5'd21;
  localparam logic [4:0] OP_FNMADD = 5'd22;

  localparam logic [4:0] OP_CSRRW = 5'd1;
  localparam logic [4:0] OP_CSRRS = 5'd2;
  localparam logic [4:0] OP_CSRRC = 5'd3;
  localparam logic [4:0] OP_CSRRWI = 5'd5;
  localparam logic [4:0] OP_CSRRSI = 5'd6;
  localparam logic [4:0] OP_CSRRCI = 5'd7;

  localparam logic [4:0] OP_ECALL = 5'd0;
  localparam logic [4:0] OP_EBREAK = 5'd1;
  localparam logic [4:0] OP_MRET = 5'd2;
  localparam logic [4:0] OP_SRET = 5'd3;
  localparam logic [4:0] OP_WFI = 5'd4;
  localparam logic [4:0] OP_SFENCE_VMA = 5'd5;

  localparam logic [4:0] OP_FENCE = 5'd0;
  localparam logic [4:0] OP_FENCE_I = 5'd1;

  typedef enum logic [1:0] {
    REGISTER_NONE    = 2'd0,
    REGISTER_INTEGER = 2'd1,
    REGISTER_FLOAT   = 2'd2
  } register_class_e;

  typedef struct packed {
    register_class_e       kind;
    logic [REGISTER_W-1:0] index;
  } register_t;

  // Stored form of one micro-op in a cache line, at most UOP_STORED_W bits
  typedef struct packed {
    unit_e                  unit;
    logic [4:0]             op;
    logic                   word;
    logic [1:0]             size;
    logic                   unsigned_op;
    logic                   double_op;
    logic [2:0]             rounding;
    logic [1:0]             ordering;
    register_t              destination;
    register_t              source1;
    register_t              source2;
    register_t              source3;
    logic                   use_immediate;
    logic [IMMEDIATE_W-1:0] immediate;
    branch_kind_e           branch_kind;
    logic                   compressed;
    offset_t                offset;
  } uop_t;

  localparam int unsigned UOP_W = $bits(uop_t);

  // --------------------------------------------------------------------------
  // Branch record, at the widths of Eindhoven-BRU
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [HISTORY_POINTER_W-1:0] history_pointer;
    logic [PATH_HISTORY_W-1:0]    path_history;
    logic [RAS_POINTER_W-1:0]     ras_pointer;
    logic [RAS_ENTRY_W-1:0]       ras_top;
  } frontend_state_t;

  typedef struct packed {
    pc_t                         pc;
    branch_kind_e                kind;
    logic                        compressed;
    logic                        predicted_taken;
    pc_t                         predicted_target;
    logic                        low_confidence;
    logic [FOLDED_HISTORY_W-1:0] folded_history;
    frontend_state_t             frontend;
  } branch_record_t;

  // --------------------------------------------------------------------------
  // Rename port
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic           valid;
    pc_t            pc;
    uop_t           uop;
    ftq_pointer_t   ftq_pointer;
    exception_e     exception;
    pc_t            exception_value;
    logic           ras_underflow;
    logic           branch;
    branch_record_t record;
  } delivered_uop_t;

  typedef delivered_uop_t [WIDTH-1:0] uop_group_t;

  // --------------------------------------------------------------------------
  // Core side
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                        valid;
    pc_t                         pc;
    ftq_pointer_t                ftq_pointer;
    logic                        inclusive;
    branch_kind_e                kind;
    logic                        taken;
    logic                        compressed;
    logic [FOLDED_HISTORY_W-1:0] folded_history;
    frontend_state_t             frontend;
  } redirect_t;

  typedef struct packed {
    logic       valid;
    pc_t        pc;
    privilege_e privilege;
    logic       invalidate;
  } flush_t;

  typedef struct packed {
    logic         valid;
    ftq_pointer_t ftq_pointer;
    offset_t      offset;
  } commit_t;

  // --------------------------------------------------------------------------
  // Memory side
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic       valid;
    pc_t        address;
    logic       noncanonical;
    privilege_e privilege;
    epoch_t     epoch;
  } fetch_request_t;

  typedef struct packed {
    logic    valid;
    window_t data;
    fault_e  fault;
    epoch_t  epoch;
  } fetch_answer_t;

  typedef struct packed {
    logic   valid;
    epoch_t epoch;
  } fetch_cancel_t;

  typedef struct packed {
    logic valid;
    pc_t  address;
  } prefetch_t;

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

  typedef struct packed {
    logic uop_cache;
    logic next_block;
    logic tagged_tables;
    logic return_stack;
    logic indirect;
    logic prefetch;
  } csr_config_t;

  // Per-cycle statistics events, counted by the register block
  typedef struct packed {
    logic                    block_predicted;
    logic                    prediction_override;
    logic                    frontend_redirect;
    logic                    core_redirect;
    logic                    flush;
    logic                    uop_cache_lookup;
    logic                    uop_cache_hit;
    logic                    uop_cache_fill;
    logic                    fill_dropped;
    logic                    path_switch;
    logic [SLOT_COUNT_W-1:0] stream_uops;
    logic [SLOT_COUNT_W-1:0] build_uops;
    logic                    queue_empty;
    logic                    rename_stall;
    logic                    ftq_full;
  } statistics_t;

  // --------------------------------------------------------------------------
  // Kill broadcast inside the block
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    KILL_FLUSH    = 2'd0,
    KILL_CORE     = 2'd1,
    KILL_FRONTEND = 2'd2
  } kill_source_e;

  // Every FTQ entry younger than keep_pointer dies. A flush or core redirect
  // also empties both paths and the queue; a front-end redirect keeps what
  // belongs to keep_pointer and older.
  typedef struct packed {
    logic         valid;
    kill_source_e source;
    ftq_pointer_t keep_pointer;
    logic         keep_none;
  } kill_t;

  // --------------------------------------------------------------------------
  // Block handed from the FTQ to a path
  // --------------------------------------------------------------------------
  // start is where delivery begins (the predecessor's actual end after a
  // straddle), window_end the end of the block's aligned fetch window, and
  // end_offset the half-word offset of the last instruction start that the
  // prediction lets into the block (taken slot, else the window's last).
  // end_pending marks a block handed to fetch before its prediction is
  // written. Its end_offset and ends_taken then come once, later, as a
  // block_end_t.
  typedef struct packed {
    logic         valid;
    ftq_pointer_t pointer;
    vpc_t         start;
    offset_t      end_offset;
    logic         ends_taken;
    privilege_e   privilege;
    epoch_t       epoch;
    logic         end_pending;
  } block_handout_t;

  typedef struct packed {
    logic         valid;
    ftq_pointer_t pointer;
    offset_t      end_offset;
    logic         ends_taken;
  } block_end_t;

  // --------------------------------------------------------------------------
  // Micro-ops of one block on their way to the queue
  // --------------------------------------------------------------------------
  // A chunk carries up to WIDTH micro-ops of one block, slots filled from 0.
  // last marks the block's final chunk, and end is the address after its
  // last instruction. A fetch fault ends the block at the last valid slot.
  typedef struct packed {
    logic             valid;
    ftq_pointer_t     pointer;
    logic [WIDTH-1:0] slot_valid;
    uop_t [WIDTH-1:0] uop;
    logic             last;
    vpc_t             end_address;
    fault_e           fault;
    pc_t              fault_value;
  } uop_chunk_t;

  // Line written into the micro-op cache by the build path
  typedef struct packed {
    logic                           valid;
    vpc_t                           start;
    vpc_t                           end_address;
    privilege_e                     privilege;
    logic [UOP_CACHE_LINE_UOPS-1:0] slot_valid;
    uop_t [UOP_CACHE_LINE_UOPS-1:0] uop;
  } uop_line_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  // Older-than compare across one wrap
  function automatic logic ftq_older(ftq_pointer_t first, ftq_pointer_t second);
    return (first.wrap == second.wrap) ? (first.index < second.index)
                                       : (first.index > second.index);
  endfunction

  function automatic ftq_pointer_t ftq_next(ftq_pointer_t pointer);
    ftq_pointer_t next;
    if (pointer.index == FTQ_INDEX_W'(FTQ_ENTRIES - 1)) begin
      next.index = '0;
      next.wrap  = ~pointer.wrap;
    end else begin
      next.index = pointer.index + 1'b1;
      next.wrap  = pointer.wrap;
    end
    return next;
  endfunction

  // Full 64-bit form of an internal PC. A flagged PC that came from a step
  // across the top of the range has upper bits inverse to its top bit.
  function automatic pc_t vpc_full(vpc_t pc);
    logic top;
    top = pc.address[VA_BITS-1];
    return {{(PC_W - VA_BITS) {pc.noncanonical ? ~top : top}}, pc.address};
  endfunction

  function automatic vpc_t vpc_from_full(pc_t pc);
    vpc_t result;
    result.address      = pc[VA_BITS-1:0];
    result.noncanonical = (pc[PC_W-1:VA_BITS] != {(PC_W - VA_BITS) {pc[VA_BITS-1]}});
    return result;
  endfunction

endpackage : efe_pkg
