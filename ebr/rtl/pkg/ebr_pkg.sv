// ============================================================================
// ebr_pkg.sv : shared widths, types and helpers
// ============================================================================

package ebr_pkg;

  import ebr_config_pkg::*;

  // --------------------------------------------------------------------------
  // Fixed widths
  // --------------------------------------------------------------------------
  localparam int unsigned PC_W = 64;
  localparam int unsigned FOLDED_HISTORY_W = 10;
  localparam int unsigned HISTORY_POINTER_W = 10;
  localparam int unsigned PATH_HISTORY_W = 16;
  localparam int unsigned RAS_POINTER_W = 5;
  localparam int unsigned RAS_ENTRY_W = 64;
  localparam int unsigned ADDRESS_W = 64;
  localparam int unsigned TLB_MISS_W = 4;
  localparam int unsigned CSR_ADDRESS_W = 12;
  localparam int unsigned CSR_DATA_W = 64;
  localparam int unsigned EVENT_PORTS = 5;

  // --------------------------------------------------------------------------
  // Derived widths
  // --------------------------------------------------------------------------
  localparam int unsigned TAG_INDEX_W = $clog2(TAGS);
  localparam int unsigned TAG_COUNT_W = $clog2(TAGS + 1);
  localparam int unsigned ROB_INDEX_W = $clog2(ROB_ENTRIES);
  localparam int unsigned PREG_W = $clog2(PHYS_REGS);
  localparam int unsigned LREG_W = $clog2(LOG_REGS);
  localparam int unsigned CHECKPOINT_W = (CHECKPOINTS > 1) ? $clog2(CHECKPOINTS) : 1;
  localparam int unsigned CHECKPOINT_COUNT_W = $clog2(CHECKPOINTS + 1);
  localparam int unsigned FREELIST_ENTRIES = PHYS_REGS - LOG_REGS;
  localparam int unsigned FREELIST_W = $clog2(FREELIST_ENTRIES);
  localparam int unsigned REPLAY_W = $clog2(REPLAY_MAX + 2);
  localparam int unsigned SLOT_W = (WIDTH > 1) ? $clog2(WIDTH) : 1;
  localparam int unsigned SLOT_COUNT_W = $clog2(WIDTH + 1);
  localparam int unsigned PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam int unsigned RECORD_W = (EVENT_RECORDS > 1) ? $clog2(EVENT_RECORDS) : 1;
  localparam int unsigned LOG_BANK_ENTRIES = ROB_ENTRIES / WIDTH;
  localparam int unsigned BOQ_ROWS = TAGS / WIDTH;
  localparam int unsigned BOQ_ROW_W = (BOQ_ROWS > 1) ? $clog2(BOQ_ROWS) : 1;

  // --------------------------------------------------------------------------
  // Indices with one wrap bit
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                   wrap;
    logic [TAG_INDEX_W-1:0] index;
  } tag_t;

  typedef struct packed {
    logic                   wrap;
    logic [ROB_INDEX_W-1:0] index;
  } rob_t;

  typedef logic [PREG_W-1:0] preg_t;
  typedef logic [LREG_W-1:0] lreg_t;
  typedef logic [FREELIST_W-1:0] freelist_head_t;
  typedef logic [TAGS-1:0] tag_mask_t;
  typedef logic [PC_W-1:0] pc_t;

  typedef preg_t [LOG_REGS-1:0] rename_map_t;

  // --------------------------------------------------------------------------
  // Branch kinds and states
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    KIND_CONDITIONAL = 3'd0,
    KIND_JUMP        = 3'd1,
    KIND_INDIRECT    = 3'd2,
    KIND_CALL        = 3'd3,
    KIND_RETURN      = 3'd4
  } branch_kind_e;

  typedef enum logic [1:0] {
    STATE_UNRESOLVED = 2'd0,
    STATE_RESOLVED   = 2'd1,
    STATE_MARKED     = 2'd2
  } branch_state_e;

  typedef enum logic [2:0] {
    EVENT_NULL_PAGE         = 3'd0,
    EVENT_READ_ONLY_STORE   = 3'd1,
    EVENT_OUT_OF_RANGE      = 3'd2,
    EVENT_TLB_MISSES        = 3'd3,
    EVENT_MISPREDICT_NESTED = 3'd4,
    EVENT_RAS_UNDERFLOW     = 3'd5,
    EVENT_MISALIGNED_FETCH  = 3'd6,
    EVENT_DIVIDE_BY_ZERO    = 3'd7
  } event_class_e;

  // --------------------------------------------------------------------------
  // Front-end state at a branch
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [HISTORY_POINTER_W-1:0] history_pointer;
    logic [PATH_HISTORY_W-1:0]    path_history;
    logic [RAS_POINTER_W-1:0]     ras_pointer;
    logic [RAS_ENTRY_W-1:0]       ras_top;
  } frontend_state_t;

  // --------------------------------------------------------------------------
  // Rename group
  // --------------------------------------------------------------------------
  typedef struct packed {
    pc_t                         pc;
    branch_kind_e                kind;
    logic                        compressed;
    logic                        predicted_taken;
    pc_t                         predicted_target;
    logic                        low_confidence;
    logic [FOLDED_HISTORY_W-1:0] folded_history;
    frontend_state_t             frontend;
  } branch_info_t;

  typedef struct packed {
    logic         valid;
    rob_t         rob;
    logic         destination_valid;
    lreg_t        destination_logical;
    preg_t        destination_physical;
    logic         branch;
    branch_info_t info;
  } rename_slot_t;

  typedef struct packed {
    rename_slot_t [WIDTH-1:0] slot;
    freelist_head_t           freelist_head;
  } rename_group_t;

  typedef struct packed {
    logic [TAG_COUNT_W-1:0] free_tags;
    tag_t                   next_tag;
    logic                   block;
  } rename_status_t;

  typedef struct packed {
    logic           valid;
    rename_map_t    map;
    freelist_head_t freelist_head;
  } restore_t;

  // --------------------------------------------------------------------------
  // Commit, resolution, kill and redirect
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [SLOT_COUNT_W-1:0] count;
    logic                    flush;
    rob_t                    flush_head;
  } commit_t;

  typedef struct packed {
    logic valid;
    tag_t tag;
    logic taken;
    pc_t  target;
  } resolution_t;

  typedef struct packed {
    logic      valid;
    tag_t      tag;
    rob_t      rob;
    tag_mask_t squash_mask;
    logic      early;
  } kill_t;

  typedef struct packed {
    logic            valid;
    pc_t             pc;
    frontend_state_t frontend;
    branch_kind_e    kind;
    logic            taken;
  } redirect_t;

  // --------------------------------------------------------------------------
  // Wrong-path events and register port
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                        valid;
    event_class_e                event_class;
    rob_t                        rob;
    pc_t                         pc;
    logic [FOLDED_HISTORY_W-1:0] folded_history;
    logic [ADDRESS_W-1:0]        address;
    logic [TLB_MISS_W-1:0]       tlb_misses;
  } event_t;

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

  // --------------------------------------------------------------------------
  // Internal records
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                    valid;
    logic [CHECKPOINT_W-1:0] id;
    tag_t                    owner;
    logic [REPLAY_W-1:0]     replay;
  } cover_t;

  typedef struct packed {
    pc_t                         pc;
    branch_kind_e                kind;
    logic                        compressed;
    logic                        predicted_taken;
    pc_t                         predicted_target;
    logic                        current_taken;
    pc_t                         current_target;
    rob_t                        rob;
    cover_t                      covering;
    logic [FOLDED_HISTORY_W-1:0] folded_history;
    frontend_state_t             frontend;
    logic [RECORD_W-1:0]         record;
  } branch_record_t;

  typedef struct packed {
    logic  destination_valid;
    lreg_t destination_logical;
    preg_t destination_physical;
    logic  branch;
    tag_t  tag;
  } log_entry_t;

  typedef struct packed {
    rename_map_t    map;
    freelist_head_t freelist_head;
  } checkpoint_t;

  typedef struct packed {
    logic                valid;
    tag_t                tag;
    rob_t                rob;
    cover_t              covering;
    tag_mask_t           squash_mask;
    logic                taken;
    pc_t                 target;
    logic                early;
    logic [RECORD_W-1:0] record;
  } recovery_t;

  // --------------------------------------------------------------------------
  // Early recovery
  // --------------------------------------------------------------------------
  localparam int unsigned DISTANCE_INDEX_W = $clog2(DISTANCE_ENTRIES);
  localparam int unsigned TARGET_INDEX_W = $clog2(TARGET_ENTRIES);
  localparam int unsigned DISTANCE_W = ROB_INDEX_W;
  localparam int unsigned CONFIDENCE_W = 2;
  localparam int unsigned THRESHOLD_W = 4;
  localparam int unsigned EVENT_CLASSES = 8;
  localparam int unsigned EVENT_SOURCES = EVENT_PORTS + 1;
  localparam int unsigned EVENT_COUNT_W = $clog2(EVENT_SOURCES + 1);

  typedef struct packed {
    logic                     early_enable;
    logic [EVENT_CLASSES-1:0] class_enable;
    logic [ADDRESS_W-1:0]     null_page_limit;
    logic [THRESHOLD_W-1:0]   nested_threshold;
    logic [TLB_MISS_W-1:0]    tlb_threshold;
  } collector_config_t;

  typedef struct packed {
    logic                        valid;
    event_class_e                event_class;
    rob_t                        rob;
    pc_t                         pc;
    logic [FOLDED_HISTORY_W-1:0] folded_history;
  } accepted_event_t;

  typedef struct packed {
    logic                    valid;
    logic [DISTANCE_W-1:0]   distance;
    logic [CONFIDENCE_W-1:0] confidence;
  } distance_entry_t;

  typedef struct packed {
    logic valid;
    tag_t tag;
    rob_t rob;
  } branch_position_t;

  typedef struct packed {
    logic                valid;
    tag_t                tag;
    rob_t                event_rob;
    logic                record_valid;
    logic [RECORD_W-1:0] record;
    logic                taken;
    pc_t                 target;
  } early_candidate_t;

  typedef struct packed {
    logic                valid;
    logic [RECORD_W-1:0] record;
    tag_t                tag;
    logic                correct;
    branch_kind_e        kind;
    pc_t                 target;
  } marked_resolution_t;

  typedef struct packed {
    logic                     mispredict;
    logic                     restore_checkpoint;
    logic                     walk;
    logic                     early_recovery;
    logic [EVENT_COUNT_W-1:0] early_confirmed;
    logic                     early_undone;
    logic                     false_alarm;
    logic [EVENT_COUNT_W-1:0] events_dropped;
    logic                     record_unavailable;
  } statistics_t;

  // --------------------------------------------------------------------------
  // Wrap-safe ordering and modulo steps
  // --------------------------------------------------------------------------
  function automatic logic tag_older(input tag_t a, input tag_t b);
    return (a.wrap == b.wrap) ? (a.index < b.index) : (a.index > b.index);
  endfunction

  function automatic logic rob_older(input rob_t a, input rob_t b);
    return (a.wrap == b.wrap) ? (a.index < b.index) : (a.index > b.index);
  endfunction

  function automatic tag_t tag_add(input tag_t a, input logic [TAG_COUNT_W-1:0] step);
    logic [TAG_INDEX_W:0] sum;
    tag_t                 result;
    sum = {1'b0, a.index} + (TAG_INDEX_W + 1)'(step);
    if (sum >= (TAG_INDEX_W + 1)'(TAGS)) begin
      result.index = TAG_INDEX_W'(sum - (TAG_INDEX_W + 1)'(TAGS));
      result.wrap  = ~a.wrap;
    end else begin
      result.index = TAG_INDEX_W'(sum);
      result.wrap  = a.wrap;
    end
    return result;
  endfunction

  function automatic rob_t rob_add(input rob_t a, input logic [ROB_INDEX_W:0] step);
    logic [ROB_INDEX_W+1:0] sum;
    rob_t                   result;
    sum = {1'b0, a.index} + (ROB_INDEX_W + 2)'(step);
    if (sum >= (ROB_INDEX_W + 2)'(ROB_ENTRIES)) begin
      result.index = ROB_INDEX_W'(sum - (ROB_INDEX_W + 2)'(ROB_ENTRIES));
      result.wrap  = ~a.wrap;
    end else begin
      result.index = ROB_INDEX_W'(sum);
      result.wrap  = a.wrap;
    end
    return result;
  endfunction

  // Number of entries from a to b, b not older than a
  function automatic logic [ROB_INDEX_W:0] rob_distance(input rob_t a, input rob_t b);
    return (a.wrap == b.wrap) ? (ROB_INDEX_W + 1)'(b.index - a.index)
                              : (ROB_INDEX_W + 1)'((ROB_INDEX_W + 1)'(b.index) +
                                                   (ROB_INDEX_W + 1)'(ROB_ENTRIES) -
                                                   (ROB_INDEX_W + 1)'(a.index));
  endfunction

  function automatic logic [TAG_COUNT_W-1:0] tag_distance(input tag_t a, input tag_t b);
    return (a.wrap == b.wrap) ? TAG_COUNT_W'(b.index - a.index)
                              : TAG_COUNT_W'(TAG_COUNT_W'(b.index) + TAG_COUNT_W'(TAGS) -
                                             TAG_COUNT_W'(a.index));
  endfunction

  function automatic freelist_head_t freelist_add(input freelist_head_t a,
                                                  input logic [SLOT_COUNT_W-1:0] step);
    logic [FREELIST_W:0] sum;
    sum = {1'b0, a} + (FREELIST_W + 1)'(step);
    if (sum >= (FREELIST_W + 1)'(FREELIST_ENTRIES)) begin
      return FREELIST_W'(sum - (FREELIST_W + 1)'(FREELIST_ENTRIES));
    end
    return FREELIST_W'(sum);
  endfunction

endpackage : ebr_pkg
