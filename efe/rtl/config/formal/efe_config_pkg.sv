// ============================================================================
// efe_config_pkg.sv : formal build sizes
// ============================================================================

package efe_config_pkg;

  // --------------------------------------------------------------------------
  // Delivery
  // --------------------------------------------------------------------------
  localparam int unsigned WIDTH = 2;
  localparam int unsigned WINDOW_BYTES = 8;
  localparam int unsigned FTQ_ENTRIES = 4;
  localparam int unsigned UOP_QUEUE_ENTRIES = 4;
  localparam int unsigned FETCH_BUFFER_WINDOWS = 2;
  localparam int unsigned VA_BITS = 16;

  // --------------------------------------------------------------------------
  // Micro-op cache
  // --------------------------------------------------------------------------
  localparam int unsigned UOP_CACHE_SETS = 2;
  localparam int unsigned UOP_CACHE_WAYS = 2;
  localparam int unsigned UOP_CACHE_LINE_UOPS = 2;

  // --------------------------------------------------------------------------
  // Predictors
  // --------------------------------------------------------------------------
  localparam int unsigned BTB_SETS = 2;
  localparam int unsigned BTB_WAYS = 2;
  localparam int unsigned NEXT_BLOCK_ENTRIES = 2;
  localparam int unsigned BIMODAL_ENTRIES = 8;
  localparam int unsigned TAGGED_TABLES = 1;
  localparam int unsigned TAGGED_ENTRIES = 4;
  localparam int unsigned TAGGED_TAG_W = 4;
  localparam int unsigned GLOBAL_HISTORY_BITS = 16;
  localparam int unsigned RAS_ENTRIES = 4;
  localparam int unsigned INDIRECT_ENTRIES = 2;

  // History length of each tagged table, shortest first
  localparam int unsigned TAGGED_HISTORY[TAGGED_TABLES] = '{4};

  // --------------------------------------------------------------------------
  // Memories
  // --------------------------------------------------------------------------
  // Arrays past 4,096 bits go to macros in this build
  localparam bit MACROS = 1'b0;

endpackage : efe_config_pkg
