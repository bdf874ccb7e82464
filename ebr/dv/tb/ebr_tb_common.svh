// ============================================================================
// ebr_tb_common.svh : random numbers, knobs and shared records
// ============================================================================

// ----------------------------------------------------------------------------
// Failure reporting
// ----------------------------------------------------------------------------
int unsigned     ebr_failures;
longint unsigned ebr_cycle;

localparam int unsigned FAILURES_SHOWN = 25;

function automatic void ebr_fail(string message);
  ebr_failures++;
  if (ebr_failures <= FAILURES_SHOWN) begin
    $error("cycle %0d: %s", ebr_cycle, message);
  end
endfunction

function automatic int unsigned ebr_permille(longint unsigned value);
  return int'(value % 1000);
endfunction

function automatic longint unsigned ebr_mix(longint unsigned value);
  longint unsigned z;
  z = value + 64'h9E37_79B9_7F4A_7C15;
  z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
  z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
  return z ^ (z >> 31);
endfunction

// ----------------------------------------------------------------------------
// Random numbers
// ----------------------------------------------------------------------------
// A private generator keeps the stimulus identical on both simulators.
class ebr_random;
  longint unsigned state;

  function new(longint unsigned seed);
    state = ebr_mix(seed);
    if (state == 0) state = 1;
  endfunction

  function longint unsigned next64();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function int unsigned below(int unsigned limit);
    if (limit == 0) return 0;
    return int'((next64() >> 33) % 64'(limit));
  endfunction

  function bit chance(int unsigned permille);
    return below(1000) < permille;
  endfunction

  function int unsigned range(int unsigned low, int unsigned high);
    return low + below(high - low + 1);
  endfunction
endclass

// ----------------------------------------------------------------------------
// Traffic knobs
// ----------------------------------------------------------------------------
class ebr_knobs;
  int unsigned branch_permille         = 250;
  int unsigned compressed_permille     = 250;
  int unsigned destination_permille    = 700;
  int unsigned exception_permille      = 0;
  int unsigned flip_permille           = 30;
  int unsigned low_confidence_permille = 80;
  int unsigned rename_stall_permille   = 100;
  int unsigned group_cut_permille      = 100;
  int unsigned commit_stall_permille   = 100;
  int unsigned interrupt_permille      = 0;
  int unsigned random_head_permille    = 200;
  int unsigned latency_min             = 1;
  int unsigned latency_max             = 12;
  int unsigned port_idle_permille      = 50;
  int unsigned stale_permille          = 200;
  bit          stale_first             = 1'b0;

  // wrong-path events and register traffic
  int unsigned event_wrong_permille    = 0;
  int unsigned event_correct_permille  = 0;
  int unsigned event_trap_permille     = 0;
  int unsigned event_late_permille     = 300;
  int unsigned tlb_event_permille      = 0;
  int unsigned csr_permille            = 0;
  bit          ras_events              = 1'b0;
  bit          backward_taken          = 1'b0;
  bit          first_cycle_access      = 1'b0;
endclass

// ----------------------------------------------------------------------------
// Fetch state
// ----------------------------------------------------------------------------
localparam int unsigned HISTORY_ENTRIES = 1 << ebr_pkg::HISTORY_POINTER_W;
localparam int unsigned RAS_ENTRIES     = 1 << ebr_pkg::RAS_POINTER_W;
localparam int unsigned FOLD_LENGTH     = 2 * ebr_pkg::FOLDED_HISTORY_W;

class ebr_fetch_state;
  int unsigned                            history_pointer;
  bit                                     history[HISTORY_ENTRIES];
  bit              [ebr_pkg::PATH_HISTORY_W-1:0] path_history;
  int unsigned                            ras_pointer;
  longint unsigned                        ras[RAS_ENTRIES];
  int unsigned                            ras_depth;

  function ebr_fetch_state copy();
    ebr_fetch_state result = new();
    result.history_pointer = history_pointer;
    result.history         = history;
    result.path_history    = path_history;
    result.ras_pointer     = ras_pointer;
    result.ras             = ras;
    result.ras_depth       = ras_depth;
    return result;
  endfunction

  function logic [ebr_pkg::FOLDED_HISTORY_W-1:0] folded();
    logic [ebr_pkg::FOLDED_HISTORY_W-1:0] value = '0;
    for (int i = 0; i < FOLD_LENGTH; i++) begin
      if (history[(history_pointer + HISTORY_ENTRIES - i) % HISTORY_ENTRIES]) begin
        value[i % ebr_pkg::FOLDED_HISTORY_W] ^= 1'b1;
      end
    end
    return value;
  endfunction

  function ebr_pkg::frontend_state_t frontend();
    ebr_pkg::frontend_state_t state;
    state.history_pointer = ebr_pkg::HISTORY_POINTER_W'(history_pointer);
    state.path_history    = path_history;
    state.ras_pointer     = ebr_pkg::RAS_POINTER_W'(ras_pointer);
    state.ras_top         = ras[ras_pointer];
    return state;
  endfunction

  function void apply(ebr_pkg::branch_kind_e kind, bit taken, longint unsigned pc,
                      bit compressed);
    if (kind == ebr_pkg::KIND_CONDITIONAL) begin
      history_pointer          = (history_pointer + 1) % HISTORY_ENTRIES;
      history[history_pointer] = taken;
    end
    if (taken) begin
      path_history = {path_history[ebr_pkg::PATH_HISTORY_W-2:0], 1'b0} ^
                     pc[ebr_pkg::PATH_HISTORY_W+1:2];
    end
    if (kind == ebr_pkg::KIND_CALL) begin
      ras_pointer      = (ras_pointer + 1) % RAS_ENTRIES;
      ras[ras_pointer] = pc + (compressed ? 2 : 4);
      if (ras_depth < RAS_ENTRIES) ras_depth++;
    end else if (kind == ebr_pkg::KIND_RETURN) begin
      ras_pointer = (ras_pointer + RAS_ENTRIES - 1) % RAS_ENTRIES;
      if (ras_depth > 0) ras_depth--;
    end
  endfunction
endclass

// ----------------------------------------------------------------------------
// One instruction in flight
// ----------------------------------------------------------------------------
class ebr_rob_entry;
  ebr_instruction                        inst;
  longint unsigned                       serial;

  // fetch
  bit                                    predicted_taken;
  longint unsigned                       predicted_target;
  bit                                    low_confidence;
  logic [ebr_pkg::FOLDED_HISTORY_W-1:0]  folded_history;
  ebr_pkg::frontend_state_t              frontend;
  bit                                    wrong_successor;
  bit                                    current_taken;
  longint unsigned                       current_target;
  bit                                    fetched_wrong;
  int unsigned                           ras_depth;

  // rename
  ebr_pkg::rob_t                         rob;
  ebr_pkg::tag_t                         tag;
  ebr_pkg::preg_t                        physical;
  ebr_pkg::preg_t                        previous_physical;
  ebr_pkg::rename_map_t                  map_after;
  ebr_pkg::freelist_head_t               freelist_after;
  longint unsigned                       rename_cycle;

  // execute
  longint unsigned                       ready_cycle;
  bit                                    result_presented;
  bit                                    result_mispredict;
  longint unsigned                       resolve_cycle;
  bit                                    squashed;
  longint unsigned                       squash_cycle;
  longint unsigned                       stale_until;
  bit                                    stale_presented;
  longint unsigned                       commit_cycle;

  // wrong-path event
  longint unsigned                       event_cycle;
  bit                                    event_presented;
  bit                                    marked;

  function bit has_destination();
    return inst.destination_valid && inst.destination != 0;
  endfunction

  function bit complete(longint unsigned cycle);
    if (inst.branch) return result_presented && cycle >= resolve_cycle + 3;
    return cycle >= ready_cycle;
  endfunction
endclass
