// ============================================================================
// ebr_config_pkg.sv : reduced sizes for placement and routing
// ============================================================================

package ebr_config_pkg;

  // --------------------------------------------------------------------------
  // Core widths
  // --------------------------------------------------------------------------
  localparam int unsigned WIDTH = 4;
  localparam int unsigned ROB_ENTRIES = 32;
  localparam int unsigned PHYS_REGS = 64;
  localparam int unsigned LOG_REGS = 32;

  // --------------------------------------------------------------------------
  // Branch tracking
  // --------------------------------------------------------------------------
  localparam int unsigned TAGS = 8;
  localparam int unsigned PORTS = 2;
  localparam int unsigned CHECKPOINTS = 8;
  localparam bit CHECKPOINT_MACROS = 1'b1;
  localparam int unsigned REPLAY_MAX = 15;
  localparam int unsigned CHECKPOINT_RESERVE = 2;
  localparam int unsigned RESTORE_LIMIT = 7;

  // --------------------------------------------------------------------------
  // Early recovery
  // --------------------------------------------------------------------------
  localparam int unsigned DISTANCE_ENTRIES = 256;
  localparam int unsigned TARGET_ENTRIES = 256;
  localparam int unsigned EVENT_RECORDS = 8;

endpackage : ebr_config_pkg
