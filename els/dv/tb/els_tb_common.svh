// ============================================================================
// els_tb_common.svh : random numbers, knobs and operation records
// ============================================================================

// ----------------------------------------------------------------------------
// Failure reporting
// ----------------------------------------------------------------------------
int unsigned     els_failures;
longint unsigned els_cycle;

localparam int unsigned FAILURES_SHOWN = 25;

function automatic void els_fail(string message);
  els_failures++;
  if (els_failures <= FAILURES_SHOWN) begin
    $error("cycle %0d: %s", els_cycle, message);
  end
endfunction

function automatic longint unsigned els_mix(longint unsigned value);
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
class els_random;
  longint unsigned state;

  function new(longint unsigned seed);
    state = els_mix(seed);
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
// Address map of the memory side
// ----------------------------------------------------------------------------
// Identity translation. Each hart owns a private region, every hart shares
// one region, one page is I/O and one page always faults.
localparam longint unsigned PRIVATE_BASE   = 64'h0000_0001_0000;
localparam longint unsigned PRIVATE_STRIDE = 64'h0000_0000_1000;
localparam longint unsigned SHARED_BASE    = 64'h0000_0002_0000;
localparam longint unsigned IO_BASE        = 64'h0000_0003_0000;
localparam longint unsigned FAULT_BASE     = 64'h0000_0004_0000;
localparam longint unsigned PAGE_BYTES     = 64'h1000;
localparam longint unsigned LINE_BYTES     = 64;

function automatic bit els_is_io(longint unsigned address);
  return (address & ~(PAGE_BYTES - 1)) == IO_BASE;
endfunction

// The first fault page gives page faults, the next access faults
function automatic bit els_is_fault(longint unsigned address);
  return (address & ~(2 * PAGE_BYTES - 1)) == FAULT_BASE;
endfunction

function automatic bit els_is_access_fault(longint unsigned address);
  return (address & ~(PAGE_BYTES - 1)) == FAULT_BASE + PAGE_BYTES;
endfunction

function automatic longint unsigned els_line(longint unsigned address);
  return address & ~(LINE_BYTES - 1);
endfunction

// ----------------------------------------------------------------------------
// Traffic knobs
// ----------------------------------------------------------------------------
class els_knobs;
  // program mix, per mille of operations
  int unsigned store_permille        = 330;
  int unsigned fence_permille        = 15;
  int unsigned amo_permille          = 12;
  int unsigned lr_sc_permille        = 8;
  int unsigned io_permille           = 8;
  int unsigned io_atomic_permille    = 2;
  int unsigned misaligned_permille   = 4;
  int unsigned fault_permille        = 3;
  int unsigned shared_permille       = 250;
  int unsigned fp_permille           = 80;
  int unsigned lines                 = 4;
  bit          split_lines           = 1'b0;

  // core timing
  int unsigned dispatch_stall_permille = 100;
  int unsigned group_cut_permille      = 150;
  int unsigned issue_permille          = 600;
  int unsigned data_permille           = 500;
  int unsigned commit_stall_permille   = 100;
  int unsigned mispredict_permille     = 6;
  int unsigned inclusive_kill_permille = 4;
  int unsigned interrupt_permille      = 2;
  int unsigned replay_delay_max        = 2;
  int unsigned gap_permille            = 150;

  // memory side
  int unsigned tlb_miss_permille       = 30;
  int unsigned miss_permille           = 80;
  int unsigned retry_permille          = 20;
  int unsigned evict_permille          = 10;
  int unsigned fill_latency_min        = 4;
  int unsigned fill_latency_max        = 30;
  int unsigned refill_latency_min      = 3;
  int unsigned refill_latency_max      = 20;
  int unsigned drain_ready_permille    = 800;
  int unsigned nonspec_ready_permille  = 700;
  int unsigned nonspec_latency_max     = 12;
  int unsigned sc_fail_permille        = 50;
  int unsigned other_write_permille    = 0;

  // register port and the first cycle after each reset
  int unsigned csr_permille            = 0;
  bit          first_cycle_access      = 1'b0;
endclass

// ----------------------------------------------------------------------------
// Memory operations
// ----------------------------------------------------------------------------
typedef enum int {
  OP_LOAD,
  OP_STORE,
  OP_FENCE,
  OP_AMO,
  OP_LR,
  OP_SC
} els_kind_e;

// fence set bits, in the order of the instruction's fields
localparam bit [3:0] FENCE_W = 4'b0001;
localparam bit [3:0] FENCE_R = 4'b0010;
localparam bit [3:0] FENCE_O = 4'b0100;
localparam bit [3:0] FENCE_I = 4'b1000;

class els_op;
  // program
  longint unsigned position;
  els_kind_e       kind;
  int unsigned     size;
  bit              is_signed;
  bit              fp_word;
  longint unsigned address;
  longint unsigned base;
  int              immediate;
  longint unsigned data;
  amo_function_e   amo;
  bit              aq;
  bit              rl;
  bit [3:0]        predecessor;
  bit [3:0]        successor;
  int unsigned     destination;
  int unsigned     pc_hash;
  bit              wrong_path;
  bit              other;
  bit              mispredict;

  // dispatch instance
  int unsigned     rob;
  int unsigned     load_index;
  int unsigned     store_index;
  longint unsigned dispatch_cycle;
  longint unsigned issue_cycle;
  longint unsigned address_cycle;
  longint unsigned data_cycle;
  bit              address_issued;
  bit              data_issued;
  bit              written_back;
  bit              address_done;
  bit              data_done;
  bit              exception;
  int unsigned     cause;
  longint unsigned fault_address;
  longint unsigned value;
  longint unsigned writeback_cycle;
  bit              replay_raised;
  bit              squashed;
  longint unsigned read_data;
  bit              read_seen;
  longint unsigned write_sequence;
  bit              write_seen;
  bit              write_success;
  int unsigned     nonspec_requests;
  longint unsigned accept_cycle;
  longint unsigned commit_cycle;

  function els_op copy();
    els_op result = new();
    result.position    = position;
    result.kind        = kind;
    result.size        = size;
    result.is_signed   = is_signed;
    result.fp_word     = fp_word;
    result.address     = address;
    result.base        = base;
    result.immediate   = immediate;
    result.data        = data;
    result.amo         = amo;
    result.aq          = aq;
    result.rl          = rl;
    result.predecessor = predecessor;
    result.successor   = successor;
    result.destination = destination;
    result.pc_hash     = pc_hash;
    result.wrong_path  = wrong_path;
    return result;
  endfunction

  function bit takes_load_entry();
    return kind != OP_STORE;
  endfunction

  function bit takes_store_entry();
    return kind inside {OP_STORE, OP_AMO, OP_SC};
  endfunction

  function bit uses_store_pipe();
    return kind inside {OP_STORE, OP_AMO, OP_SC};
  endfunction

  function bit uses_load_pipe();
    return kind inside {OP_LOAD, OP_LR};
  endfunction

  function bit writes_back();
    return kind inside {OP_LOAD, OP_AMO, OP_LR, OP_SC};
  endfunction

  function bit misaligned();
    return (address & 64'(size - 1)) != 0;
  endfunction

  // A store needs both halves, an AMO or SC both halves and its writeback,
  // which comes last. An exception on the address half is enough to trap.
  function bit complete();
    if (other) return !mispredict;
    if (kind == OP_FENCE) return 1'b1;
    if (kind == OP_STORE) return address_done && (data_done || exception);
    if (kind inside {OP_AMO, OP_SC}) return address_done && data_done && written_back;
    return written_back;
  endfunction

  function string describe();
    return $sformatf("%s pos %0d rob %0d size %0d addr %0h", kind.name(), position, rob, size,
                     address);
  endfunction
endclass
