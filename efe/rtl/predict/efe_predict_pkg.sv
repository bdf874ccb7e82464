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

  // --------------------------------------------------------------------------
  // Speculative state before a block
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [GHIST_POINTER_W-1:0]                   ghist_pointer;
    logic [TAGGED_TABLES-1:0][TAGGED_INDEX_W-1:0] index_fold;
    logic [TAGGED_TABLES-1:0][TAGGED_TAG_W-1:0]   tag_fold;
    logic [TAGGED_TABLES-1:0][TAGGED_TAG_W-2:0]   tag_fold_short;
    logic [FOLDED_HISTORY_W-1:0]                  record_fold;
    logic [PATH_HISTORY_W-1:0]                    path_history;
    logic [RAS_POINTER_W-1:0]                     ras_pointer;
    logic [RAS_ENTRY_W-1:0]                       ras_top;
    logic [RAS_DEPTH_W-1:0]                       ras_depth;
  } predict_state_t;

  // --------------------------------------------------------------------------
  // Training metadata of one branch slot, stored at prediction
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [TABLE_ID_W-1:0]    provider;
    logic [2:0]               provider_counter;
    logic                     alternate_taken;
    logic [1:0]               bimodal_counter;
    logic [TAGGED_TABLES-1:0] not_useful;
  } slot_meta_t;

  typedef struct packed {
    slot_meta_t [BRANCH_SLOTS-1:0] slot;
    logic                          next_block_hit;
    logic                          btb_hit;
    logic [1:0]                    btb_way;
  } predict_meta_t;

  // --------------------------------------------------------------------------
  // Branch slot of a block
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic         valid;
    offset_t      offset;
    branch_kind_e kind;
    logic         taken;
    logic         low_confidence;
  } branch_slot_t;

  // --------------------------------------------------------------------------
  // Block written into the FTQ in P2
  // --------------------------------------------------------------------------
  // next is the start of the block predicted to follow: target when the
  // block ends taken, else the end of its fetch window.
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
  // state is what was saved with the block that holds the named instruction.
  // The named instruction's outcome and the block's slots before it are
  // applied on top of it. A flush names no instruction.
  typedef struct packed {
    logic                            valid;
    kill_source_e                    source;
    pc_t                             pc;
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
  // actual holds the control transfers that the branch check and the core's
  // redirects found, with their final directions; next is the PC that
  // followed the block.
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

endpackage : efe_predict_pkg
