// ============================================================================
// ebr_config_pkg.sv : small build sizes
// ============================================================================

package ebr_config_pkg;

  // --------------------------------------------------------------------------
  // Core widths
  // --------------------------------------------------------------------------
  localparam int unsigned WIDTH = 4;
  localparam int unsigned ROB_ENTRIES = 192;
  localparam int unsigned PHYS_REGS = 192;
  localparam int unsigned LOG_REGS = 64;

  // --------------------------------------------------------------------------
  // Branch tracking
  // --------------------------------------------------------------------------
  localparam int unsigned TAGS = 48;
  localparam int unsigned PORTS = 2;
  localparam int unsigned CHECKPOINTS = 12;
  localparam bit CHECKPOINT_MACROS = 1'b0;
  localparam int unsigned REPLAY_MAX = 64;
  localparam int unsigned CHECKPOINT_RESERVE = 3;
  localparam int unsigned RESTORE_LIMIT = 19;

  // --------------------------------------------------------------------------
  // Early recovery
  // --------------------------------------------------------------------------
  localparam int unsigned DISTANCE_ENTRIES = 1024;
  localparam int unsigned TARGET_ENTRIES = 256;
  localparam int unsigned EVENT_RECORDS = 8;

endpackage : ebr_config_pkg
