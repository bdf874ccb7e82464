// ============================================================================
// efe_tb_common.svh : failures, random numbers and knobs
// ============================================================================

// ----------------------------------------------------------------------------
// Failure reporting
// ----------------------------------------------------------------------------
int unsigned     efe_failures;
longint unsigned efe_cycle;
string           efe_build;

localparam int unsigned FAILURES_SHOWN = 200;

function automatic void efe_fail(string message);
  efe_failures++;
  if (efe_failures <= FAILURES_SHOWN) begin
    $error("cycle %0d: %s", efe_cycle, message);
  end
endfunction

function automatic longint unsigned efe_mix(longint unsigned value);
  longint unsigned z;
  z = value + 64'h9E37_79B9_7F4A_7C15;
  z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
  z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
  return z ^ (z >> 31);
endfunction

// ----------------------------------------------------------------------------
// Remapped page of the remap test
// ----------------------------------------------------------------------------
localparam logic [63:0] REMAP_VIRTUAL     = 64'h4_0000;
localparam logic [63:0] REMAP_PHYSICAL    = 64'h5_0000;
localparam logic [63:0] REMAP_OTHER       = 64'h6_0000;
localparam int          REMAP_PERMISSIONS = 'h5;

// ----------------------------------------------------------------------------
// Random numbers
// ----------------------------------------------------------------------------
// A private generator keeps the stimulus identical on both simulators.
class efe_random;
  longint unsigned state;

  function new(longint unsigned seed);
    state = efe_mix(seed);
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
    if (high <= low) return low;
    return low + below(high - low + 1);
  endfunction
endclass

// ----------------------------------------------------------------------------
// Knobs
// ----------------------------------------------------------------------------
class efe_knobs;
  // Rename and commit
  int unsigned rename_stall_permille   = 150;
  int unsigned commit_stall_permille   = 200;
  int unsigned commit_width            = 8;
  int unsigned window_entries          = 256;

  // Branch resolution and redirects
  int unsigned resolve_min             = 1;
  int unsigned resolve_max             = 12;
  int unsigned resolve_long_permille   = 50;
  int unsigned resolve_long_max        = 80;
  int unsigned wrong_flip_permille     = 300;
  int unsigned wild_target_permille    = 40;
  int unsigned early_permille          = 40;
  int unsigned refetch_permille        = 8;
  int unsigned flush_permille          = 2;
  int unsigned flush_invalidate_permille = 300;
  int unsigned flush_with_redirect_permille = 200;
  int unsigned interrupt_permille      = 0;

  // Memory side
  int unsigned memory_stall_permille   = 100;
  int unsigned miss_permille           = 250;
  int unsigned miss_min                = 2;
  int unsigned miss_max                = 30;
  int unsigned cancel_late_permille    = 500;
  int unsigned prefetch_stall_permille = 300;

  // Resets in mid-traffic
  int unsigned reset_permille          = 0;

  function void quiet();
    rename_stall_permille     = 0;
    commit_stall_permille     = 0;
    commit_width              = 16;
    resolve_min               = 1;
    resolve_max               = 3;
    resolve_long_permille     = 0;
    early_permille            = 0;
    refetch_permille          = 0;
    flush_permille            = 0;
    interrupt_permille        = 0;
    memory_stall_permille     = 0;
    miss_permille             = 0;
    prefetch_stall_permille   = 0;
    reset_permille            = 0;
  endfunction

  function void storm();
    early_permille            = 150;
    refetch_permille          = 40;
    flush_permille            = 15;
    flush_invalidate_permille = 500;
    resolve_long_permille     = 100;
    miss_permille             = 400;
  endfunction
endclass
