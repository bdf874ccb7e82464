// ============================================================================
// els_program.svh : per-hart program of memory operations
// ============================================================================

// Older operations of the program whose loaded values reach an operation's
// base register or its store data, as distances back in program order
class els_producers;
  int unsigned address[$];
  int unsigned data[$];
endclass

class els_program;
  els_knobs        knobs;
  els_random       random;
  int unsigned     hart;
  els_op           ops[longint unsigned];
  longint unsigned generated;
  longint unsigned released;
  els_op           script[$];
  els_producers    script_producers[$];
  els_producers    producers[longint unsigned];
  bit              scripted;
  bit              idle;

  function new(els_knobs knobs, longint unsigned seed, int unsigned hart);
    this.knobs = knobs;
    this.hart  = hart;
    random     = new(seed);
    generated  = 0;
    released   = 0;
    scripted   = 1'b0;
    idle       = 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Addresses
  // --------------------------------------------------------------------------
  function longint unsigned private_line(int unsigned line);
    return PRIVATE_BASE + hart * PRIVATE_STRIDE + line * LINE_BYTES;
  endfunction

  function longint unsigned pick_address(int unsigned size, bit allow_special, bit store = 1'b0);
    longint unsigned line;
    int unsigned     offset;

    if (allow_special && random.chance(knobs.io_permille)) begin
      line = IO_BASE + hart * 256 + random.below(2) * LINE_BYTES;
    end else if (allow_special && random.chance(knobs.fault_permille)) begin
      line = FAULT_BASE + random.below(2) * PAGE_BYTES + random.below(4) * LINE_BYTES;
    end else if (random.chance(knobs.shared_permille)) begin
      line = SHARED_BASE + random.below(knobs.lines) * LINE_BYTES;
    end else begin
      line = private_line(random.below(knobs.lines));
    end

    // Loads and stores on separate lines never meet
    if (knobs.split_lines) begin
      line = private_line(random.below(knobs.lines / 2) +
                          (store ? knobs.lines / 2 : 0));
    end

    // Most accesses fall on two words of the line, so bytes overlap often
    if (knobs.split_lines) offset = random.below(8) * 8;
    else if (random.chance(700)) offset = random.below(2) * 8;
    else offset = random.below(8) * 8;
    if (allow_special && random.chance(knobs.misaligned_permille) && size > 1) begin
      offset += random.range(1, size - 1);
    end else begin
      offset += random.below(8 / size) * size;
    end
    return line + offset;
  endfunction

  function void set_operands(els_op op);
    op.immediate = int'(random.below(4096)) - 2048;
    if (random.chance(300)) op.immediate = 0;
    op.base        = op.address - longint'(op.immediate);
    op.destination = random.range(1, 31);
    op.pc_hash     = random.below(1024);
  endfunction

  function int unsigned pick_size();
    case (random.below(4))
      0: return 1;
      1: return 2;
      2: return 4;
      default: return 8;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Operations
  // --------------------------------------------------------------------------
  function els_op make_load(longint unsigned address, int unsigned size);
    els_op op = new();
    op.kind      = OP_LOAD;
    op.size      = size;
    op.address   = address;
    op.is_signed = (size < 8) && random.chance(500);
    op.fp_word   = (size == 4) && random.chance(knobs.fp_permille);
    if (op.fp_word) op.is_signed = 1'b0;
    set_operands(op);
    return op;
  endfunction

  function els_op make_store(longint unsigned address, int unsigned size);
    els_op op = new();
    op.kind    = OP_STORE;
    op.size    = size;
    op.address = address;
    op.data    = random.next64();
    set_operands(op);
    return op;
  endfunction

  function els_op make_fence(bit [3:0] predecessor, bit [3:0] successor);
    els_op op = new();
    op.kind        = OP_FENCE;
    op.size        = 8;
    op.predecessor = predecessor;
    op.successor   = successor;
    op.pc_hash     = random.below(1024);
    return op;
  endfunction

  function els_op make_atomic(els_kind_e kind, longint unsigned address, int unsigned size);
    els_op op = new();
    op.kind      = kind;
    op.size      = size;
    op.address   = address;
    op.is_signed = (size == 4);
    op.amo       = amo_function_e'(random.below(9));
    op.data      = random.next64();
    op.aq        = random.chance(300);
    op.rl        = random.chance(300);
    set_operands(op);
    op.immediate = 0;
    op.base      = address;
    return op;
  endfunction

  function els_op random_op();
    int unsigned     roll = random.below(1000);
    int unsigned     size = pick_size();
    int unsigned     bound;
    longint unsigned address;

    bound = knobs.fence_permille;
    if (roll < bound) begin
      return make_fence(4'(random.below(16)), 4'(random.below(16)));
    end
    bound += knobs.amo_permille;
    if (roll < bound) begin
      size    = random.chance(500) ? 4 : 8;
      address = pick_address(size, 1'b0);
      if (random.chance(knobs.misaligned_permille * 10)) address += 4'(random.range(1, 3));
      if (random.chance(knobs.io_atomic_permille * 10)) address = IO_BASE + hart * 256 + 128;
      return make_atomic(OP_AMO, address, size);
    end
    bound += knobs.lr_sc_permille;
    if (roll < bound) begin
      size    = random.chance(500) ? 4 : 8;
      address = pick_address(size, 1'b0);
      if (random.chance(knobs.io_atomic_permille * 10)) address = IO_BASE + hart * 256 + 136;
      return make_atomic(random.chance(500) ? OP_LR : OP_SC, address, size);
    end
    if (random.below(1000) < knobs.store_permille) begin
      return make_store(pick_address(size, 1'b1, 1'b1), size);
    end
    return make_load(pick_address(size, 1'b1), size);
  endfunction

  // A pair of LR and SC to one address keeps the reservation in use
  function void generate_next();
    els_op op;
    if (scripted) begin
      els_producers sources;
      if (script.size() == 0) return;
      op      = script.pop_front();
      sources = script_producers.pop_front();
      if (sources != null) producers[generated] = sources;
    end else begin
      op = random_op();
      if (op.kind == OP_LR && random.chance(700)) begin
        els_op sc = make_atomic(OP_SC, op.address, op.size);
        op.position       = generated;
        ops[generated++]  = op;
        op                = sc;
      end
    end
    op.position      = generated;
    ops[generated++] = op;
  endfunction

  // --------------------------------------------------------------------------
  // Access by position
  // --------------------------------------------------------------------------
  function bit available(longint unsigned position);
    if (idle) return 1'b0;
    while (generated <= position) begin
      longint unsigned previous = generated;
      generate_next();
      if (generated == previous) return 1'b0;
    end
    return 1'b1;
  endfunction

  function els_op at(longint unsigned position);
    return ops[position];
  endfunction

  // Operations previous a committed position are never fetched again
  function void release_before(longint unsigned position);
    while (released < position) begin
      if (ops.exists(released)) ops.delete(released);
      if (producers.exists(released)) producers.delete(released);
      released++;
    end
  endfunction

  function void add(els_op op, els_producers sources = null);
    scripted = 1'b1;
    script.push_back(op);
    script_producers.push_back(sources);
  endfunction

  // Positions of the producers of an operation's address or store data
  function void producers_of(longint unsigned position, bit data, ref longint unsigned found[$]);
    found.delete();
    if (!producers.exists(position)) return;
    if (data) begin
      foreach (producers[position].data[i]) found.push_back(position - producers[position].data[i]);
    end else begin
      foreach (producers[position].address[i]) begin
        found.push_back(position - producers[position].address[i]);
      end
    end
  endfunction

  function bit drained();
    return scripted && script.size() == 0;
  endfunction
endclass
