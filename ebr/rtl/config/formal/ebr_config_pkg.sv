// ============================================================================
// ebr_config_pkg.sv : formal build sizes
// ============================================================================

package ebr_config_pkg;

  // --------------------------------------------------------------------------
  // Core widths
  // --------------------------------------------------------------------------
  localparam int unsigned WIDTH = 2;
  localparam int unsigned ROB_ENTRIES = 8;
  localparam int unsigned PHYS_REGS = 12;
  localparam int unsigned LOG_REGS = 4;

  // --------------------------------------------------------------------------
  // Branch tracking
  // --------------------------------------------------------------------------
  localparam int unsigned TAGS = 8;
  localparam int unsigned PORTS = 2;
  localparam int unsigned CHECKPOINTS = 2;
  localparam bit CHECKPOINT_MACROS = 1'b0;
  localparam int unsigned REPLAY_MAX = 7;
  localparam int unsigned CHECKPOINT_RESERVE = 1;
  localparam int unsigned RESTORE_LIMIT = 7;

  // --------------------------------------------------------------------------
  // Early recovery
  // --------------------------------------------------------------------------
  localparam int unsigned DISTANCE_ENTRIES = 16;
  localparam int unsigned TARGET_ENTRIES = 4;
  localparam int unsigned EVENT_RECORDS = 2;

endpackage : ebr_config_pkg
