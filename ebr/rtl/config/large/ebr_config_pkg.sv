// ============================================================================
// ebr_config_pkg.sv : large build sizes
// ============================================================================

package ebr_config_pkg;

  // --------------------------------------------------------------------------
  // Core widths
  // --------------------------------------------------------------------------
  localparam int unsigned WIDTH = 8;
  localparam int unsigned ROB_ENTRIES = 512;
  localparam int unsigned PHYS_REGS = 384;
  localparam int unsigned LOG_REGS = 64;

  // --------------------------------------------------------------------------
  // Branch tracking
  // --------------------------------------------------------------------------
  localparam int unsigned TAGS = 128;
  localparam int unsigned PORTS = 4;
  localparam int unsigned CHECKPOINTS = 32;
  localparam bit CHECKPOINT_MACROS = 1'b1;
  localparam int unsigned REPLAY_MAX = 64;
  localparam int unsigned CHECKPOINT_RESERVE = 8;
  localparam int unsigned RESTORE_LIMIT = 11;

  // --------------------------------------------------------------------------
  // Early recovery
  // --------------------------------------------------------------------------
  localparam int unsigned DISTANCE_ENTRIES = 1024;
  localparam int unsigned TARGET_ENTRIES = 256;
  localparam int unsigned EVENT_RECORDS = 8;

endpackage : ebr_config_pkg
