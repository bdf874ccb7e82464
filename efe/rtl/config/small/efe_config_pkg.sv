// ============================================================================
// efe_config_pkg.sv : small build sizes
// ============================================================================

package efe_config_pkg;

  // --------------------------------------------------------------------------
  // Delivery
  // --------------------------------------------------------------------------
  localparam int unsigned WIDTH = 4;
  localparam int unsigned WINDOW_BYTES = 16;
  localparam int unsigned FTQ_ENTRIES = 32;
  localparam int unsigned UOP_QUEUE_ENTRIES = 24;
  localparam int unsigned FETCH_BUFFER_WINDOWS = 4;
  localparam int unsigned VA_BITS = 48;

  // --------------------------------------------------------------------------
  // Micro-op cache
  // --------------------------------------------------------------------------
  localparam int unsigned UOP_CACHE_SETS = 32;
  localparam int unsigned UOP_CACHE_WAYS = 4;
  localparam int unsigned UOP_CACHE_LINE_UOPS = 4;

  // --------------------------------------------------------------------------
  // Predictors
  // --------------------------------------------------------------------------
  localparam int unsigned BTB_SETS = 128;
  localparam int unsigned BTB_WAYS = 4;
  localparam int unsigned NEXT_BLOCK_ENTRIES = 16;
  localparam int unsigned BIMODAL_ENTRIES = 2048;
  localparam int unsigned TAGGED_TABLES = 4;
  localparam int unsigned TAGGED_ENTRIES = 512;
  localparam int unsigned TAGGED_TAG_W = 9;
  localparam int unsigned GLOBAL_HISTORY_BITS = 256;
  localparam int unsigned RAS_ENTRIES = 32;
  localparam int unsigned INDIRECT_ENTRIES = 128;

  // History length of each tagged table, shortest first
  localparam int unsigned TAGGED_HISTORY[TAGGED_TABLES] = '{8, 16, 32, 64};

  // --------------------------------------------------------------------------
  // Memories
  // --------------------------------------------------------------------------
  // Arrays past 4,096 bits go to macros in this build
  localparam bit MACROS = 1'b0;

endpackage : efe_config_pkg
