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

    if (inst.branch) begin
      uncertain = 1'b0;
      case (inst.kind)
        ebr_pkg::KIND_CONDITIONAL: begin
          predictor.predict_direction(inst.pc, entry.folded_history, entry.predicted_taken, uncertain);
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

    entry.current_taken  = entry.predicted_taken;
    entry.current_target = entry.predicted_target;
    predicted_next       = entry.predicted_taken ? entry.predicted_target : inst.pc + size;
    if (predicted_next != inst.next_pc) begin
      entry.wrong_successor = 1'b1;
      source.redirect(inst.snapshot, predicted_next);
    end
    return entry;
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
    speculative.apply(redirect.kind, redirect.taken, entry.inst.pc, entry.inst.compressed);
    source.redirect(entry.inst.snapshot, redirect.pc);
  endfunction

  function void flush(int snapshot, longint unsigned pc);
    queue.delete();
    speculative = committed.copy();
    source.redirect(snapshot, pc);
  endfunction

  function void commit(ebr_rob_entry entry);
    if (!entry.inst.branch) return;
    committed.apply(entry.inst.kind, entry.inst.taken, entry.inst.pc, entry.inst.compressed);
    predictor.train(entry);
  endfunction
endclass
