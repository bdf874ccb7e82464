// ============================================================================
// ebr_fetch_random.svh : synthetic instruction stream
// ============================================================================

// Path state carried by a snapshot: a running hash and a short call stack
class ebr_path_state;
  localparam int unsigned STACK_DEPTH = 8;

  longint unsigned hash;
  longint unsigned stack[STACK_DEPTH];
  int unsigned     depth;
  int unsigned     top;

  function ebr_path_state copy();
    ebr_path_state result = new();
    result.hash  = hash;
    result.stack = stack;
    result.depth = depth;
    result.top   = top;
    return result;
  endfunction
endclass

// Code is a fixed function of the PC, and outcomes are a function of the path
// hash and the PC, so a redirect replays the same stream from its snapshot.
class ebr_fetch_random extends ebr_fetch_source;
  localparam longint unsigned CODE_BASE   = 64'h0000_0000_8000_0000;
  localparam longint unsigned CODE_MASK   = 64'h0000_0000_0000_FFFE;
  localparam longint unsigned TRAP_VECTOR = 64'h0000_0000_8000_0100;

  ebr_knobs        knobs;
  longint unsigned program_seed;
  ebr_path_state   current;
  longint unsigned pc;
  ebr_path_state   saved[int];
  int              next_handle;
  int              oldest_handle;

  function new(ebr_knobs knobs, longint unsigned program_seed);
    this.knobs        = knobs;
    this.program_seed = program_seed;
    next_handle       = 0;
    oldest_handle     = 0;
    restart(CODE_BASE);
  endfunction

  function void restart(longint unsigned start_pc);
    current      = new();
    current.hash = program_seed;
    pc           = start_pc;
  endfunction

  function longint unsigned place(longint unsigned address);
    return CODE_BASE | (address & CODE_MASK);
  endfunction

  // --------------------------------------------------------------------------
  // Static code at a PC
  // --------------------------------------------------------------------------
  function void decode(ebr_instruction inst);
    longint unsigned code  = ebr_mix(inst.pc ^ program_seed);
    longint unsigned shape = ebr_mix(code);
    int unsigned     kind_pick;
    longint unsigned offset;

    inst.compressed        = ebr_permille(code) < knobs.compressed_permille;
    inst.branch            = ebr_permille(shape) < knobs.branch_permille;
    inst.kind              = ebr_pkg::KIND_CONDITIONAL;
    inst.decoded_target    = 0;
    inst.destination_valid = 1'b0;
    inst.destination       = 0;

    if (!inst.branch) begin
      if (ebr_permille(code >> 20) < knobs.destination_permille) begin
        inst.destination_valid = 1'b1;
        inst.destination       = 1 + int'((code >> 40) % 64'(ebr_config_pkg::LOG_REGS - 1));
      end
      return;
    end

    kind_pick = int'((shape >> 20) % 10);
    case (kind_pick)
      6:       inst.kind = ebr_pkg::KIND_JUMP;
      7:       inst.kind = ebr_pkg::KIND_CALL;
      8:       inst.kind = ebr_pkg::KIND_RETURN;
      9:       inst.kind = ebr_pkg::KIND_INDIRECT;
      default: inst.kind = ebr_pkg::KIND_CONDITIONAL;
    endcase

    offset              = ((shape >> 32) % 1024) * 2;
    inst.decoded_target = place(inst.pc + offset - 600);

    if (inst.kind == ebr_pkg::KIND_CALL) begin
      inst.destination_valid = 1'b1;
      inst.destination       = 1;
    end else if (inst.kind == ebr_pkg::KIND_INDIRECT && shape[50]) begin
      inst.destination_valid = 1'b1;
      inst.destination       = 5;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Next instruction on the current path
  // --------------------------------------------------------------------------
  virtual function ebr_instruction next();
    ebr_instruction  inst    = new();
    longint unsigned code;
    longint unsigned outcome;
    int unsigned     bias;
    int unsigned     variety;
    longint unsigned target;

    inst.pc = pc;
    decode(inst);
    code    = ebr_mix(inst.pc ^ program_seed);
    outcome = ebr_mix(current.hash ^ inst.pc);
    target  = 0;
    inst.taken = 1'b0;

    if (inst.branch) begin
      case (inst.kind)
        ebr_pkg::KIND_CONDITIONAL: begin
          case ((code >> 8) % 4)
            0:       bias = 500;
            1:       bias = 920;
            2:       bias = 80;
            default: bias = 985;
          endcase
          inst.taken = ebr_permille(outcome) < bias;
          target     = inst.decoded_target;
        end
        ebr_pkg::KIND_JUMP, ebr_pkg::KIND_CALL: begin
          inst.taken = 1'b1;
          target     = inst.decoded_target;
        end
        ebr_pkg::KIND_RETURN: begin
          inst.taken = 1'b1;
          if (current.depth > 0) begin
            target        = current.stack[current.top];
            current.top   = (current.top + ebr_path_state::STACK_DEPTH - 1) %
                            ebr_path_state::STACK_DEPTH;
            current.depth = current.depth - 1;
          end else begin
            target = place(outcome >> 16);
          end
          inst.decoded_target = target;
        end
        default: begin
          inst.taken          = 1'b1;
          variety             = int'((code >> 12) % 3);
          target              = place(inst.decoded_target + 64 * ((outcome >> 8) % 64'(variety + 1)));
          inst.decoded_target = target;
        end
      endcase
    end

    if (inst.branch && inst.kind == ebr_pkg::KIND_CALL) begin
      current.top                = (current.top + 1) % ebr_path_state::STACK_DEPTH;
      current.stack[current.top] = inst.pc + (inst.compressed ? 2 : 4);
      if (current.depth < ebr_path_state::STACK_DEPTH) current.depth = current.depth + 1;
    end

    // Straight-line code runs past the region end on purpose, so sequential
    // PCs carry into the upper bits.
    inst.next_pc   = inst.taken ? target : inst.pc + (inst.compressed ? 2 : 4);
    inst.exception = !inst.branch && knobs.exception_permille > 0 &&
                     ebr_permille(outcome >> 24) < knobs.exception_permille;
    inst.done      = 1'b0;
    inst.latency   = 0;

    current.hash       = ebr_mix(current.hash + inst.pc + inst.taken);
    inst.snapshot      = next_handle;
    saved[next_handle] = current.copy();
    next_handle++;
    pc = inst.next_pc;
    return inst;
  endfunction

  // --------------------------------------------------------------------------
  // Redirect and retire
  // --------------------------------------------------------------------------
  // Handle -1 names the state at reset, before any instruction.
  virtual function void redirect(int snapshot, longint unsigned pc);
    if (snapshot < 0) begin
      restart(pc);
      return;
    end
    if (!saved.exists(snapshot)) begin
      ebr_fail($sformatf("random source: redirect to unknown snapshot %0d", snapshot));
      restart(pc);
      return;
    end
    current  = saved[snapshot].copy();
    this.pc  = pc;
  endfunction

  virtual function void retire(int snapshot);
    while (oldest_handle < snapshot) begin
      if (saved.exists(oldest_handle)) saved.delete(oldest_handle);
      oldest_handle++;
    end
  endfunction
endclass
