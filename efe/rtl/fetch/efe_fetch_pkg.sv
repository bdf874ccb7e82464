// ============================================================================
// efe_fetch_pkg.sv : build-path records from fetch to decode
// ============================================================================

package efe_fetch_pkg;

  import efe_config_pkg::*;
  import efe_pkg::*;

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int unsigned HALF_W = 16;
  localparam int unsigned BUFFER_INDEX_W = $clog2(FETCH_BUFFER_WINDOWS);
  localparam int unsigned BUFFER_COUNT_W = $clog2(FETCH_BUFFER_WINDOWS + 1);
  localparam int unsigned HALF_COUNT_W = $clog2(WINDOW_HALVES + 2);
  localparam int unsigned LAST_HALF = WINDOW_HALVES - 1;

  typedef logic [HALF_W-1:0] half_t;
  typedef logic [INSTRUCTION_W-1:0] instruction_t;
  typedef logic [HALF_COUNT_W-1:0] half_count_t;

  // --------------------------------------------------------------------------
  // Fetch-buffer entry tag, written with the request
  // --------------------------------------------------------------------------
  // extra marks the second read of a block whose last instruction may
  // straddle, and sequential a block that starts at the window end of the
  // block requested before it. end_known is clear until the end of a block
  // handed over early has come.
  typedef struct packed {
    logic         extra;
    logic         sequential;
    ftq_pointer_t pointer;
    vpc_t         window;
    offset_t      start_offset;
    offset_t      end_offset;
    logic         ends_taken;
    logic         end_known;
    epoch_t       epoch;
  } window_tag_t;

  // --------------------------------------------------------------------------
  // Boundary pass, F2 to F3
  // --------------------------------------------------------------------------
  // One block over one window. Half WINDOW_HALVES is the first half of the
  // next window, present when the block's last instruction straddles.
  // continues marks a pass that leaves that instruction for the next pass.
  typedef struct packed {
    logic                     valid;
    logic                     continues;
    ftq_pointer_t             pointer;
    vpc_t                     window;
    vpc_t                     window_next;
    half_t [WINDOW_HALVES:0]  halves;
    logic [WINDOW_HALVES-1:0] mask;
    offset_t                  start_offset;
    fault_e                   fault;
    pc_t                      fault_value;
  } boundary_pass_t;

  // --------------------------------------------------------------------------
  // Aligned instructions of one block, F3 to F4
  // --------------------------------------------------------------------------
  // A 16-bit instruction has its upper half zero. A fault belongs to the
  // last valid slot of a last chunk.
  typedef struct packed {
    logic                     valid;
    ftq_pointer_t             pointer;
    logic [WIDTH-1:0]         slot_valid;
    instruction_t [WIDTH-1:0] instruction;
    offset_t [WIDTH-1:0]      offset;
    logic                     last;
    vpc_t                     end_address;
    fault_e                   fault;
    pc_t                      fault_value;
  } aligned_chunk_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic vpc_t window_of(vpc_t pc);
    vpc_t window;
    window                           = pc;
    window.address[WINDOW_SHIFT-1:0] = '0;
    return window;
  endfunction

  // The full add keeps the flag right across the top of the range
  function automatic vpc_t next_window(vpc_t window);
    return vpc_from_full(vpc_full(window) + PC_W'(WINDOW_BYTES));
  endfunction

  function automatic vpc_t window_position(vpc_t window, vpc_t window_next, half_count_t half);
    vpc_t position;
    if (half < half_count_t'(WINDOW_HALVES)) begin
      position                           = window;
      position.address[WINDOW_SHIFT-1:0] = {half[OFFSET_W-1:0], 1'b0};
    end else begin
      position                           = window_next;
      position.address[WINDOW_SHIFT-1:0] = {OFFSET_W'(half - half_count_t'(WINDOW_HALVES)), 1'b0};
    end
    return position;
  endfunction

endpackage : efe_fetch_pkg
