// ============================================================================
// ebr_fetch_model.svh : fetch and branch predictor models
// ============================================================================

// ----------------------------------------------------------------------------
// Predictor
// ----------------------------------------------------------------------------
class ebr_predictor;
  localparam int unsigned COUNTERS = 1024;
  localparam int unsigned TARGETS  = 256;

  bit [1:0]        counter[COUNTERS];
  longint unsigned target[TARGETS];
  bit              target_valid[TARGETS];

  function new();
    reset();
  endfunction

  function void reset();
    foreach (counter[i]) counter[i] = 2'd1;
    foreach (target_valid[i]) target_valid[i] = 1'b0;
  endfunction

  function int unsigned direction_index(longint unsigned pc,
                                        logic [ebr_pkg::FOLDED_HISTORY_W-1:0] folded);
    logic [ebr_pkg::FOLDED_HISTORY_W-1:0] index = pc[10:1] ^ folded;
    return int'(index);
  endfunction

  function int unsigned target_index(longint unsigned pc);
    logic [7:0] index = pc[8:1] ^ pc[16:9];
    return int'(index);
  endfunction

  function void predict_direction(longint unsigned pc,
                                  logic [ebr_pkg::FOLDED_HISTORY_W-1:0] folded,
                                  output bit taken, output bit uncertain);
    bit [1:0] value = counter[direction_index(pc, folded)];
    taken = value[1];
    uncertain  = (value == 2'd1) || (value == 2'd2);
  endfunction

  function bit predict_target(longint unsigned pc, output longint unsigned predicted);
    int unsigned index = target_index(pc);
    predicted = target[index];
    return target_valid[index];
  endfunction

  function void train(ebr_rob_entry entry);
    int unsigned index;
    if (entry.inst.kind == ebr_pkg::KIND_CONDITIONAL) begin
      index = direction_index(entry.inst.pc, entry.folded_history);
      if (entry.inst.taken && counter[index] != 2'd3) counter[index]++;
      if (!entry.inst.taken && counter[index] != 2'd0) counter[index]--;
    end else if (entry.inst.kind == ebr_pkg::KIND_INDIRECT) begin
      index               = target_index(entry.inst.pc);
      target[index]       = entry.inst.next_pc;
      target_valid[index] = 1'b1;
    end
  endfunction
endclass

// ----------------------------------------------------------------------------
// Fetch
// ----------------------------------------------------------------------------
class ebr_fetch_model;
  localparam int unsigned QUEUE_DEPTH = 4 * ebr_config_pkg::WIDTH;

  ebr_fetch_source source;
  ebr_predictor    predictor;
  ebr_knobs        knobs;
  ebr_random       random;
  ebr_fetch_state  speculative;
  ebr_fetch_state  committed;
  ebr_rob_entry    queue[$];
  longint unsigned reset_pc;
  longint unsigned trap_pc;
  longint unsigned serial;
  bit              wrong_path;

  function new(ebr_fetch_source source, ebr_knobs knobs, ebr_random random,
               longint unsigned reset_pc, longint unsigned trap_pc);
    this.source   = source;
    this.knobs    = knobs;
    this.random   = random;
    this.reset_pc = reset_pc;
    this.trap_pc  = trap_pc;
    predictor     = new();
    speculative   = new();
    committed     = new();
    serial        = 0;
  endfunction

  function void reset(bit restart_source);
    queue.delete();
    speculative = new();
    committed   = new();
    predictor.reset();
    wrong_path = 1'b0;
    if (restart_source) source.redirect(-1, reset_pc);
  endfunction

  // --------------------------------------------------------------------------
  // Fetch and predict
  // --------------------------------------------------------------------------
  function void fetch_cycle();
    for (int slot = 0; slot < ebr_config_pkg::WIDTH; slot++) begin
      ebr_instruction inst;
      ebr_rob_entry   entry;
      if (queue.size() >= QUEUE_DEPTH) break;
      inst = source.next();
      if (inst == null) break;
      entry = predict(inst);
      queue.push_back(entry);
    end
  endfunction

  function ebr_rob_entry predict(ebr_instruction inst);
    ebr_rob_entry            entry = new();
    ebr_directed_instruction directed;
    bit                      uncertain;
    longint unsigned         size = inst.compressed ? 2 : 4;
    longint unsigned         predicted_next;
    bit                      is_directed = $cast(directed, inst);

    entry.inst            = inst;
    entry.serial          = serial++;
    entry.folded_history  = speculative.folded();
    entry.frontend        = speculative.frontend();
    entry.predicted_taken = 1'b0;
    entry.predicted_target = 0;
    entry.low_confidence  = 1'b0;
    entry.fetched_wrong   = wrong_path || inst.wrong_path;
    entry.ras_depth       = speculative.ras_depth;

    if (inst.branch) begin
      uncertain = 1'b0;
      case (inst.kind)
        ebr_pkg::KIND_CONDITIONAL: begin
          predictor.predict_direction(inst.pc, entry.folded_history, entry.predicted_taken, uncertain);
          if (knobs.backward_taken) entry.predicted_taken = inst.decoded_target < inst.pc;
          entry.predicted_target = inst.decoded_target;
          if (random.chance(knobs.flip_permille)) entry.predicted_taken = !entry.predicted_taken;
        end
        ebr_pkg::KIND_JUMP, ebr_pkg::KIND_CALL: begin
          entry.predicted_taken  = 1'b1;
          entry.predicted_target = inst.decoded_target;
          if (random.chance(knobs.flip_permille / 4)) entry.predicted_target += 16;
        end
        ebr_pkg::KIND_RETURN: begin
          entry.predicted_taken  = 1'b1;
          entry.predicted_target = speculative.ras[speculative.ras_pointer];
          if (knobs.ras_events && speculative.ras_depth == 0 && !inst.event_valid) begin
            inst.event_valid = 1'b1;
            inst.event_class = ebr_pkg::EVENT_RAS_UNDERFLOW;
          end
        end
        default: begin
          entry.predicted_taken = 1'b1;
          if (!predictor.predict_target(inst.pc, entry.predicted_target)) begin
            entry.predicted_target = inst.pc + size;
            uncertain                   = 1'b1;
          end
          if (random.chance(knobs.flip_permille)) entry.predicted_target += 8;
        end
      endcase
      entry.low_confidence = uncertain || random.chance(knobs.low_confidence_permille);

      if (is_directed) begin
        if (directed.predict_mode == PREDICT_CORRECT) entry.predicted_taken = inst.taken;
        if (directed.predict_mode == PREDICT_WRONG)   entry.predicted_taken = !inst.taken;
        if (directed.confidence_mode == CONFIDENCE_LOW)  entry.low_confidence = 1'b1;
        if (directed.confidence_mode == CONFIDENCE_HIGH) entry.low_confidence = 1'b0;
      end

      speculative.apply(inst.kind, entry.predicted_taken, inst.pc, inst.compressed);
    end
    random_event(entry);

    entry.current_taken  = entry.predicted_taken;
    entry.current_target = entry.predicted_target;
    predicted_next       = entry.predicted_taken ? entry.predicted_target : inst.pc + size;
    if (predicted_next != inst.next_pc) begin
      entry.wrong_successor = 1'b1;
      wrong_path            = 1'b1;
      source.redirect(inst.snapshot, predicted_next);
    end
    return entry;
  endfunction

  // --------------------------------------------------------------------------
  // Random events
  // --------------------------------------------------------------------------
  // Exception classes go to the wrong path and to the odd correct-path
  // instruction, which then traps at commit. TLB misses, divide by zero and
  // return-stack underflow are no exceptions and come on either path.
  function void random_event(ebr_rob_entry entry);
    ebr_instruction        inst = entry.inst;
    ebr_pkg::event_class_e event_class;
    bit                    trap = 1'b0;

    if (inst.event_valid || inst.branch) return;
    if (entry.fetched_wrong && random.chance(knobs.event_wrong_permille)) begin
      case (random.below(7))
        0:       event_class = ebr_pkg::EVENT_NULL_PAGE;
        1:       event_class = ebr_pkg::EVENT_READ_ONLY_STORE;
        2:       event_class = ebr_pkg::EVENT_OUT_OF_RANGE;
        3:       event_class = ebr_pkg::EVENT_TLB_MISSES;
        4:       event_class = ebr_pkg::EVENT_RAS_UNDERFLOW;
        5:       event_class = ebr_pkg::EVENT_MISALIGNED_FETCH;
        default: event_class = ebr_pkg::EVENT_DIVIDE_BY_ZERO;
      endcase
      trap = event_class inside {ebr_pkg::EVENT_NULL_PAGE, ebr_pkg::EVENT_READ_ONLY_STORE,
                                 ebr_pkg::EVENT_OUT_OF_RANGE, ebr_pkg::EVENT_MISALIGNED_FETCH};
    end else if (!entry.fetched_wrong && random.chance(knobs.tlb_event_permille)) begin
      event_class = ebr_pkg::EVENT_TLB_MISSES;
    end else if (!entry.fetched_wrong && random.chance(knobs.event_correct_permille)) begin
      case (random.below(3))
        0:       event_class = ebr_pkg::EVENT_TLB_MISSES;
        1:       event_class = ebr_pkg::EVENT_DIVIDE_BY_ZERO;
        default: event_class = ebr_pkg::EVENT_RAS_UNDERFLOW;
      endcase
    end else if (!entry.fetched_wrong && random.chance(knobs.event_trap_permille)) begin
      event_class = random.chance(500) ? ebr_pkg::EVENT_NULL_PAGE : ebr_pkg::EVENT_OUT_OF_RANGE;
      trap        = 1'b1;
    end else begin
      return;
    end

    inst.event_valid = 1'b1;
    inst.event_class = event_class;
    inst.tlb_misses  = random.below(16);
    if (event_class == ebr_pkg::EVENT_NULL_PAGE) begin
      inst.address = random.chance(850) ? 64'(random.below(4096)) :
                                          64'(random.range(4096, 1 << 20));
    end else begin
      inst.address = random.next64();
    end
    if (trap) inst.exception = 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Redirect, flush and commit
  // --------------------------------------------------------------------------
  function void redirect(ebr_rob_entry entry, ebr_pkg::redirect_t redirect);
    queue.delete();
    speculative.history_pointer = int'(redirect.frontend.history_pointer);
    speculative.path_history    = redirect.frontend.path_history;
    speculative.ras_pointer     = int'(redirect.frontend.ras_pointer);
    speculative.ras[speculative.ras_pointer] = redirect.frontend.ras_top;
    speculative.ras_depth       = entry.ras_depth;
    wrong_path                  = entry.fetched_wrong || (redirect.pc != entry.inst.next_pc);
    speculative.apply(redirect.kind, redirect.taken, entry.inst.pc, entry.inst.compressed);
    source.redirect(entry.inst.snapshot, redirect.pc);
  endfunction

  function void flush(int snapshot, longint unsigned pc);
    queue.delete();
    speculative = committed.copy();
    wrong_path  = 1'b0;
    source.redirect(snapshot, pc);
  endfunction

  function void commit(ebr_rob_entry entry);
    if (!entry.inst.branch) return;
    committed.apply(entry.inst.kind, entry.inst.taken, entry.inst.pc, entry.inst.compressed);
    predictor.train(entry);
  endfunction
endclass
