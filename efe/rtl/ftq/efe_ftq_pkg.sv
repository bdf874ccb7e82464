// ============================================================================
// efe_ftq_pkg.sv : FTQ, micro-op cache and queue records
// ============================================================================

package efe_ftq_pkg;

  import efe_config_pkg::*;
  import efe_pkg::*;
  import efe_predict_pkg::*;

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  // A line end counts half-words from its window base and reaches two past
  // the window end after a straddling instruction
  localparam int unsigned END_HALF_W = OFFSET_W + 1;
  localparam int unsigned ACTUAL_COUNT_W = $clog2(BRANCH_SLOTS + 1);
  localparam int unsigned PLRU_W = (UOP_CACHE_WAYS > 1) ? UOP_CACHE_WAYS - 1 : 1;

  typedef logic [END_HALF_W-1:0] end_half_t;

  // --------------------------------------------------------------------------
  // Block as the FTQ holds it for delivery
  // --------------------------------------------------------------------------
  // start is where delivery began (the predecessor's actual end after a
  // straddle), predicted_start the start that prediction gave.
  typedef struct packed {
    vpc_t                            predicted_start;
    vpc_t                            start;
    branch_slot_t [BRANCH_SLOTS-1:0] slot;
    logic                            taken;
    logic                            taken_slot;
    vpc_t                            target;
    vpc_t                            next;
    logic                            ras_underflow;
  } ftq_block_t;

  // What the branch check and the core's redirects learn about a block
  typedef struct packed {
    branch_slot_t [BRANCH_SLOTS-1:0] actual;
    logic [ACTUAL_COUNT_W-1:0]       actual_count;
    logic                            mispredicted;
    logic                            truncated;
    vpc_t                            next;
    logic                            complete;
    logic                            last_known;
    offset_t                         last_offset;
  } ftq_learn_t;

  // Block at the delivery pointer, offered to the lookup sequencer
  typedef struct packed {
    logic         valid;
    ftq_pointer_t pointer;
    vpc_t         start;
    offset_t      end_offset;
    logic         ends_taken;
  } delivery_block_t;

  // Lookup address of the first block after a restart
  typedef struct packed {
    logic         valid;
    ftq_pointer_t pointer;
    vpc_t         start;
  } restart_lookup_t;

  // Start moved by the stream path onto the predecessor's actual end
  typedef struct packed {
    logic         valid;
    ftq_pointer_t pointer;
    vpc_t         start;
  } start_record_t;

  // Fields of the block under check, read when its micro-ops are written
  typedef struct packed {
    logic                            valid;
    vpc_t                            start;
    branch_slot_t [BRANCH_SLOTS-1:0] slot;
    logic                            taken;
    logic                            taken_slot;
    vpc_t                            target;
    logic                            ras_underflow;
    logic [FOLDED_HISTORY_W-1:0]     record_fold;
    logic [PATH_HISTORY_W-1:0]       path_history;
    logic [RAS_POINTER_W-1:0]        ras_pointer;
    logic [RAS_ENTRY_W-1:0]          ras_top;
  } check_entry_t;

  // --------------------------------------------------------------------------
  // Stream path output
  // --------------------------------------------------------------------------
  // A line as read from the micro-op cache. The check drops the micro-ops
  // past the block's end and finds the block's last line.
  typedef struct packed {
    logic             valid;
    ftq_pointer_t     pointer;
    end_half_t        end_half;
    logic [WIDTH-1:0] slot_valid;
    uop_t [WIDTH-1:0] uop;
  } stream_chunk_t;

  // --------------------------------------------------------------------------
  // Branch check results
  // --------------------------------------------------------------------------
  // Front-end redirect after the instruction at offset in block pointer
  typedef struct packed {
    logic         valid;
    ftq_pointer_t pointer;
    offset_t      offset;
    vpc_t         pc;
    branch_kind_e kind;
    logic         taken;
    logic         compressed;
  } frontend_redirect_t;

  // Findings of one written chunk. found holds the first control transfers of
  // the chunk in program order, and last marks the block's final chunk.
  typedef struct packed {
    branch_slot_t [BRANCH_SLOTS-1:0] found;
    logic [ACTUAL_COUNT_W-1:0]       found_count;
    logic                            last;
    offset_t                         last_offset;
    logic                            mispredicted;
    logic                            truncated;
    logic                            next_valid;
    vpc_t                            next;
  } check_findings_t;

  typedef struct packed {
    logic            valid;
    ftq_pointer_t    pointer;
    check_findings_t findings;
  } check_learn_t;

  // --------------------------------------------------------------------------
  // Micro-op cache
  // --------------------------------------------------------------------------
  typedef struct packed {
    vpc_t             start;
    end_half_t        end_half;
    privilege_e       privilege;
    logic [WIDTH-1:0] slot_valid;
  } uop_tag_t;

  localparam int unsigned UOP_TAG_W = $bits(uop_tag_t);
  localparam int unsigned LINE_DATA_W = UOP_CACHE_LINE_UOPS * UOP_STORED_W;

  // Line waiting in the fill buffer
  typedef struct packed {
    logic                           valid;
    uop_tag_t                       tag;
    logic [UOP_CACHE_SET_W-1:0]     set;
    uop_t [UOP_CACHE_LINE_UOPS-1:0] uop;
  } fill_line_t;

  // --------------------------------------------------------------------------
  // Statistics events of the delivery units
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic uop_cache_lookup;
    logic uop_cache_hit;
    logic uop_cache_fill;
    logic fill_dropped;
    logic path_switch;
  } cache_events_t;

  typedef struct packed {
    logic                    frontend_redirect;
    logic [SLOT_COUNT_W-1:0] stream_uops;
    logic [SLOT_COUNT_W-1:0] build_uops;
    logic                    queue_empty;
    logic                    rename_stall;
  } queue_events_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  // Entries from one FTQ pointer to another, wrap bit included
  function automatic logic [FTQ_INDEX_W:0] ftq_distance(ftq_pointer_t from, ftq_pointer_t to);
    return {to.wrap, to.index} - {from.wrap, from.index};
  endfunction

  // Base of the aligned window holding a PC
  function automatic vpc_t vpc_window_base(vpc_t pc);
    vpc_t result;
    result                           = pc;
    result.address[WINDOW_SHIFT-1:0] = '0;
    return result;
  endfunction

  // PC plus a signed byte offset, with the flag kept exact across the top of
  // the virtual range
  function automatic vpc_t vpc_add(vpc_t pc, logic [IMMEDIATE_W-1:0] offset);
    pc_t full;
    full = vpc_full(pc) + {{(PC_W - IMMEDIATE_W) {offset[IMMEDIATE_W-1]}}, offset};
    return vpc_from_full(full);
  endfunction

  // PC at a count of half-words from a window base; counts past the window
  // step into the next one
  function automatic vpc_t vpc_at_half(vpc_t base, end_half_t half);
    vpc_t result;
    if (half[END_HALF_W-1]) begin
      result                           = vpc_window_end(base);
      result.address[WINDOW_SHIFT-1:0] = {half[OFFSET_W-1:0], 1'b0};
    end else begin
      result                           = base;
      result.address[WINDOW_SHIFT-1:0] = {half[OFFSET_W-1:0], 1'b0};
    end
    return result;
  endfunction

  // Half-words from a line's start window to an end address; an end offset
  // at or below the start offset lies in the next window
  function automatic end_half_t end_half_of(offset_t start_offset, offset_t end_offset);
    return (end_offset <= start_offset) ? {1'b1, end_offset} : {1'b0, end_offset};
  endfunction

  // Tree pseudo-LRU: victim way and update on a touch
  function automatic logic [UOP_CACHE_WAY_W-1:0] plru_victim(logic [PLRU_W-1:0] bits);
    logic        [UOP_CACHE_WAY_W-1:0] way;
    int unsigned                       node;
    way  = '0;
    node = 0;
    if (UOP_CACHE_WAYS > 1) begin
      for (int level = UOP_CACHE_WAY_W - 1; level >= 0; level--) begin
        way[level] = bits[node];
        node       = 2 * node + 1 + int'(bits[node]);
      end
    end
    return way;
  endfunction

  function automatic logic [PLRU_W-1:0] plru_touch(logic [PLRU_W-1:0] bits,
                                                   logic [UOP_CACHE_WAY_W-1:0] way);
    logic        [PLRU_W-1:0] result;
    int unsigned              node;
    result = bits;
    node   = 0;
    if (UOP_CACHE_WAYS > 1) begin
      for (int level = UOP_CACHE_WAY_W - 1; level >= 0; level--) begin
        result[node] = ~way[level];
        node         = 2 * node + 1 + int'(way[level]);
      end
    end
    return result;
  endfunction

endpackage : efe_ftq_pkg
