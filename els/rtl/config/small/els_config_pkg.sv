// ============================================================================
// els_config_pkg.sv : small build sizes
// ============================================================================

package els_config_pkg;

  // --------------------------------------------------------------------------
  // Core widths
  // --------------------------------------------------------------------------
  localparam int unsigned WIDTH = 4;
  localparam int unsigned ROB_ENTRIES = 192;
  localparam int unsigned PHYS_REGS = 192;

  // --------------------------------------------------------------------------
  // Queues and pipes
  // --------------------------------------------------------------------------
  localparam int unsigned LOAD_QUEUE_ENTRIES = 48;
  localparam int unsigned STORE_QUEUE_ENTRIES = 32;
  localparam int unsigned LOAD_PIPES = 2;
  localparam int unsigned STORE_PIPES = 1;
  localparam int unsigned STORE_DATA_PORTS = 1;

  // --------------------------------------------------------------------------
  // Memory side
  // --------------------------------------------------------------------------
  localparam int unsigned PADDR_W = 48;
  localparam int unsigned WAIT_TABLE_ENTRIES = 1024;
  localparam int unsigned MISS_HANDLES = 8;

  // --------------------------------------------------------------------------
  // Derived widths
  // --------------------------------------------------------------------------
  localparam int unsigned ROB_INDEX_W = $clog2(ROB_ENTRIES);
  localparam int unsigned PREG_W = $clog2(PHYS_REGS);
  localparam int unsigned LOAD_INDEX_W = $clog2(LOAD_QUEUE_ENTRIES);
  localparam int unsigned STORE_INDEX_W = $clog2(STORE_QUEUE_ENTRIES);
  localparam int unsigned LOAD_COUNT_W = $clog2(LOAD_QUEUE_ENTRIES + 1);
  localparam int unsigned STORE_COUNT_W = $clog2(STORE_QUEUE_ENTRIES + 1);
  localparam int unsigned SLOT_COUNT_W = $clog2(WIDTH + 1);
  localparam int unsigned HANDLE_W = (MISS_HANDLES > 1) ? $clog2(MISS_HANDLES) : 1;
  localparam int unsigned WAIT_INDEX_W = $clog2(WAIT_TABLE_ENTRIES);
  localparam int unsigned LINE_W = PADDR_W - 6;
  localparam int unsigned WORD_W = PADDR_W - 3;
  localparam int unsigned SEARCH_MSB = (PADDR_W < 12) ? PADDR_W - 1 : 11;
  localparam int unsigned SEARCH_W = SEARCH_MSB - 2;

endpackage : els_config_pkg
