// ============================================================================
// efe_predict_pkg.sv : prediction state, FTQ block and training records
// ============================================================================

package efe_predict_pkg;

  import efe_config_pkg::*;
  import efe_pkg::*;

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int unsigned GHIST_POINTER_W = $clog2(GLOBAL_HISTORY_BITS);
  localparam int unsigned TAGGED_INDEX_W = $clog2(TAGGED_ENTRIES);
  localparam int unsigned TABLE_ID_W = $clog2(TAGGED_TABLES + 1);
  localparam int unsigned RAS_DEPTH_W = $clog2(RAS_ENTRIES + 1);
  localparam int unsigned RAS_INDEX_W = $clog2(RAS_ENTRIES);
  localparam int unsigned BIMODAL_INDEX_W = $clog2(BIMODAL_ENTRIES);
  localparam int unsigned BTB_SET_W = (BTB_SETS > 1) ? $clog2(BTB_SETS) : 1;
  localparam int unsigned BTB_WAY_W = (BTB_WAYS > 1) ? $clog2(BTB_WAYS) : 1;
  localparam int unsigned NEXT_BLOCK_INDEX_W = (NEXT_BLOCK_ENTRIES > 1) ? $clog2(
    NEXT_BLOCK_ENTRIES
  ) : 1;
  localparam int unsigned INDIRECT_INDEX_W = (INDIRECT_ENTRIES > 1) ? $clog2(INDIRECT_ENTRIES) : 1;

  // Tag widths of the block target buffer and next-block predictor
  localparam int unsigned BTB_TAG_HIGH_W =
    (VA_BITS - WINDOW_SHIFT - BTB_SET_W < 12) ? (VA_BITS - WINDOW_SHIFT - BTB_SET_W) : 12;
  localparam int unsigned BTB_TAG_W = OFFSET_W + BTB_TAG_HIGH_W;
  localparam int unsigned NEXT_BLOCK_TAG_W = (VA_BITS - 1 < 24) ? (VA_BITS - 1) : 24;

  // Folded histories: one group per tagged table and one for the branch record
  localparam int unsigned FOLD_GROUPS = TAGGED_TABLES + 1;
  localparam int unsigned RECORD_HISTORY =
    (GLOBAL_HISTORY_BITS / 2 < 32) ? (GLOBAL_HISTORY_BITS / 2) : 32;

  // Bits a restart can shift in: the slots before the named instruction and it
  localparam int unsigned RESTART_SHIFTS = BRANCH_SLOTS + 1;

  // Tagged direction counters
  localparam int unsigned TAGGED_COUNTER_W = 3;
  localparam int unsigned BIMODAL_COUNTER_W = 2;
  localparam int unsigned ALLOCATION_FAIL_W = 8;

  // Rows in the largest predictor table, walked once after reset
  localparam int unsigned CLEAR_ROWS_01 = (BIMODAL_ENTRIES > TAGGED_ENTRIES) ? BIMODAL_ENTRIES
                                                                             : TAGGED_ENTRIES;
  localparam int unsigned CLEAR_ROWS_23 = (BTB_SETS > INDIRECT_ENTRIES) ? BTB_SETS
                                                                         : INDIRECT_ENTRIES;
  localparam int unsigned CLEAR_ROWS = (CLEAR_ROWS_01 > CLEAR_ROWS_23) ? CLEAR_ROWS_01
                                                                       : CLEAR_ROWS_23;
  localparam int unsigned CLEAR_ROW_W = $clog2(CLEAR_ROWS);

  // --------------------------------------------------------------------------
  // Speculative state before a block
  // --------------------------------------------------------------------------
  // outgoing holds, per fold group, the history bits h[L-1], h[L-2] and
  // h[L-3] of that group's length L, so a restart updates the folds without
  // reading the history buffer. Group TAGGED_TABLES is the record fold.
  typedef struct packed {
    logic [GHIST_POINTER_W-1:0]                   ghist_pointer;
    logic [TAGGED_TABLES-1:0][TAGGED_INDEX_W-1:0] index_fold;
    logic [TAGGED_TABLES-1:0][TAGGED_TAG_W-1:0]   tag_fold;
    logic [TAGGED_TABLES-1:0][TAGGED_TAG_W-2:0]   tag_fold_short;
    logic [FOLDED_HISTORY_W-1:0]                  record_fold;
    logic [FOLD_GROUPS-1:0][RESTART_SHIFTS-1:0]   outgoing;
    logic [PATH_HISTORY_W-1:0]                    path_history;
    logic [RAS_POINTER_W-1:0]                     ras_pointer;
    logic [RAS_ENTRY_W-1:0]                       ras_top;
    logic [RAS_DEPTH_W-1:0]                       ras_depth;
  } predict_state_t;

  // Folded histories that address the tagged tables of one block
  typedef struct packed {
    logic [TAGGED_TABLES-1:0][TAGGED_INDEX_W-1:0] index_fold;
    logic [TAGGED_TABLES-1:0][TAGGED_TAG_W-1:0]   tag_fold;
    logic [TAGGED_TABLES-1:0][TAGGED_TAG_W-2:0]   tag_fold_short;
  } direction_history_t;

  // --------------------------------------------------------------------------
  // Block target buffer entry
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic         valid;
    offset_t      offset;
    branch_kind_e kind;
    logic         compressed;
    vpc_t         target;
  } btb_slot_t;

  typedef struct packed {
    logic                         valid;
    logic [BTB_TAG_W-1:0]         tag;
    btb_slot_t [BRANCH_SLOTS-1:0] slot;
  } btb_entry_t;

  // --------------------------------------------------------------------------
  // Direction predictor lookup result and training metadata
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic taken;
    logic low_confidence;
  } direction_slot_t;

  // provider is 0 for the bimodal table and t + 1 for tagged table t
  typedef struct packed {
    logic [BIMODAL_INDEX_W-1:0]                     bimodal_index;
    logic [BRANCH_SLOTS-1:0][BIMODAL_COUNTER_W-1:0] bimodal_counter;
    logic [TAGGED_TABLES-1:0][TAGGED_INDEX_W-1:0]   index;
    logic [TAGGED_TABLES-1:0][TAGGED_TAG_W-1:0]     tag;
    logic [TABLE_ID_W-1:0]                          provider;
    logic [BRANCH_SLOTS-1:0][TAGGED_COUNTER_W-1:0]  provider_counter;
    logic [BRANCH_SLOTS-1:0]                        alternate_taken;
    logic [TAGGED_TABLES-1:0]                       not_useful;
  } direction_meta_t;

  // Tagged table row; the useful bits sit in flops beside it
  typedef struct packed {
    logic                                          valid;
    logic [TAGGED_TAG_W-1:0]                       tag;
    logic [BRANCH_SLOTS-1:0][TAGGED_COUNTER_W-1:0] counter;
  } tagged_row_t;

  // Training of the direction predictor, one committed block per cycle.
  // outcome_valid marks the slots whose control transfer is a conditional
  // branch of the committed block, slot s being its s-th control transfer.
  typedef struct packed {
    logic                    valid;
    logic                    tagged_enable;
    direction_meta_t         meta;
    logic [BRANCH_SLOTS-1:0] outcome_valid;
    logic [BRANCH_SLOTS-1:0] outcome_taken;
    logic                    clear;
    logic [CLEAR_ROW_W-1:0]  clear_row;
  } direction_update_t;

  // --------------------------------------------------------------------------
  // Training metadata stored with each block at prediction
  // --------------------------------------------------------------------------
  typedef struct packed {
    direction_meta_t               direction;
    logic                          btb_hit;
    logic [BTB_WAY_W-1:0]          btb_way;
    logic [BTB_SET_W-1:0]          btb_set;
    btb_slot_t [BRANCH_SLOTS-1:0]  btb_slot;
    logic                          next_block_hit;
    logic [NEXT_BLOCK_INDEX_W-1:0] next_block_index;
    logic                          indirect_valid;
    logic [INDIRECT_INDEX_W-1:0]   indirect_index;
    vpc_t                          indirect_target;
  } predict_meta_t;

  // --------------------------------------------------------------------------
  // Branch slot of a block
  // --------------------------------------------------------------------------
  // offset is the half-word offset of the instruction in its aligned window
  typedef struct packed {
    logic         valid;
    offset_t      offset;
    branch_kind_e kind;
    logic         compressed;
    logic         taken;
    logic         low_confidence;
  } branch_slot_t;

  // --------------------------------------------------------------------------
  // Block written into the FTQ in P2
  // --------------------------------------------------------------------------
  // next is the start of the block predicted to follow: target when the
  // block ends taken, else the end of its fetch window. Slots past the taken
  // slot are not valid.
  typedef struct packed {
    logic                            valid;
    vpc_t                            start;
    branch_slot_t [BRANCH_SLOTS-1:0] slot;
    logic                            taken;
    logic                            taken_slot;
    vpc_t                            target;
    vpc_t                            next;
    logic                            ras_underflow;
    predict_state_t                  state;
    predict_meta_t                   meta;
  } block_prediction_t;

  // --------------------------------------------------------------------------
  // Restart of the prediction pipeline
  // --------------------------------------------------------------------------
  // With restore set, state is what was saved with the block that holds the
  // named instruction, and the block's slots before the named offset and the
  // named instruction's outcome are applied on top of it. With restore clear
  // (a flush with no entry left) the current state is kept. A flush names no
  // instruction.
  typedef struct packed {
    logic                            valid;
    kill_source_e                    source;
    pc_t                             pc;
    logic                            restore;
    predict_state_t                  state;
    branch_slot_t [BRANCH_SLOTS-1:0] slot;
    logic                            named;
    offset_t                         named_offset;
    pc_t                             named_pc;
    logic                            inclusive;
    branch_kind_e                    kind;
    logic                            taken;
    logic                            compressed;
  } restart_t;

  // --------------------------------------------------------------------------
  // Committed entry handed to training
  // --------------------------------------------------------------------------
  // actual holds the control transfers of the block in program order, as the
  // branch check and the core's redirects found them, with their final
  // directions. The block ends after the first taken one. next is the PC that
  // followed the block. truncated is set when the block's end came from
  // something other than its own control transfers (an inclusive redirect, a
  // redirect on an instruction that is no taken control transfer, a fault),
  // and then only the direction counters of the recorded slots are trained.
  typedef struct packed {
    logic                            valid;
    vpc_t                            start;
    branch_slot_t [BRANCH_SLOTS-1:0] predicted;
    branch_slot_t [BRANCH_SLOTS-1:0] actual;
    logic                            mispredicted;
    logic                            truncated;
    vpc_t                            next;
    predict_state_t                  state;
    predict_meta_t                   meta;
  } train_entry_t;

  // --------------------------------------------------------------------------
  // Table writes from training
  // --------------------------------------------------------------------------
  // A next-block write names the block's tag and next PC, with valid set when
  // the block ended taken; the predictor applies it to the entry's current
  // value
  typedef struct packed {
    logic                        valid;
    logic [NEXT_BLOCK_TAG_W-1:0] tag;
    vpc_t                        target;
  } next_block_entry_t;

  typedef struct packed {
    logic valid;
    vpc_t target;
  } indirect_entry_t;

  // btb_allocate advances the round-robin way of the written set, and
  // next_block_allocate moves a next-block write onto an entry that already
  // holds its tag
  typedef struct packed {
    logic                          btb_write;
    logic [BTB_WAYS-1:0]           btb_way_mask;
    logic [BTB_SET_W-1:0]          btb_set;
    logic                          btb_allocate;
    btb_entry_t                    btb_entry;
    logic                          next_block_write;
    logic                          next_block_allocate;
    logic [NEXT_BLOCK_INDEX_W-1:0] next_block_index;
    next_block_entry_t             next_block_entry;
    logic                          indirect_write;
    logic [INDIRECT_INDEX_W-1:0]   indirect_index;
    indirect_entry_t               indirect_entry;
    direction_update_t             direction;
  } train_update_t;

  // --------------------------------------------------------------------------
  // Statistics events of the prediction pipeline
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic block_predicted;
    logic overridden;
  } predict_events_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  // End of the aligned fetch window of a PC. A carry out of the top address
  // bit inverts the upper bits, which the flag then tracks.
  function automatic vpc_t vpc_window_end(vpc_t pc);
    vpc_t                          result;
    logic [VA_BITS-WINDOW_SHIFT:0] sum;
    logic                          upper;
    sum                 = {1'b0, pc.address[VA_BITS-1:WINDOW_SHIFT]} + 1'b1;
    upper               = pc.noncanonical ^ pc.address[VA_BITS-1];
    upper               = upper ^ sum[VA_BITS-WINDOW_SHIFT];
    result.address      = {sum[VA_BITS-WINDOW_SHIFT-1:0], {WINDOW_SHIFT{1'b0}}};
    result.noncanonical = upper ^ result.address[VA_BITS-1];
    return result;
  endfunction

  // PC of the instruction at a half-word offset in a block's window
  function automatic vpc_t vpc_at_offset(vpc_t start, offset_t offset);
    vpc_t result;
    result                           = start;
    result.address[WINDOW_SHIFT-1:0] = {offset, 1'b0};
    return result;
  endfunction

  // Link address of a call: its PC plus its length
  function automatic vpc_t vpc_link(vpc_t pc, logic compressed);
    vpc_t             result;
    logic [VA_BITS:0] sum;
    logic             upper;
    sum                 = {1'b0, pc.address} + (compressed ? (VA_BITS + 1)'(2) : (VA_BITS + 1)'(4));
    upper               = pc.noncanonical ^ pc.address[VA_BITS-1] ^ sum[VA_BITS];
    result.address      = sum[VA_BITS-1:0];
    result.noncanonical = upper ^ result.address[VA_BITS-1];
    return result;
  endfunction

  // Fold of one history shift: rotate left, insert the new bit at 0 and
  // remove the bit that leaves the window at position length mod width
  function automatic logic [31:0] fold_shift(logic [31:0] fold, int unsigned width,
                                             int unsigned length, logic new_bit, logic old_bit);
    logic [31:0] result;
    result = '0;
    for (int unsigned bit_index = 0; bit_index < width; bit_index++) begin
      result[bit_index] = (bit_index == 0) ? fold[width-1] : fold[bit_index-1];
    end
    result[0]            = result[0] ^ new_bit;
    result[length%width] = result[length%width] ^ old_bit;
    return result;
  endfunction

endpackage : efe_predict_pkg
