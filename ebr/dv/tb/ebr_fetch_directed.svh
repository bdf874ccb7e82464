// ============================================================================
// ebr_fetch_directed.svh : scripted instruction stream
// ============================================================================

typedef enum int {
  PREDICT_MODEL,
  PREDICT_CORRECT,
  PREDICT_WRONG
} ebr_predict_mode_e;

typedef enum int {
  CONFIDENCE_MODEL,
  CONFIDENCE_LOW,
  CONFIDENCE_HIGH
} ebr_confidence_mode_e;

class ebr_directed_instruction extends ebr_instruction;
  ebr_predict_mode_e    predict_mode    = PREDICT_MODEL;
  ebr_confidence_mode_e confidence_mode = CONFIDENCE_MODEL;
  longint unsigned      target_offset   = 64;
endclass

// The script is the correct path. A wrong path first reads the wrong-path
// script, then plain ALU filler, and the correct path stops when the script
// runs out.
class ebr_fetch_directed extends ebr_fetch_source;
  localparam longint unsigned CODE_BASE      = 64'h0000_0000_4000_0000;
  localparam longint unsigned DECODED_OFFSET = 64;

  ebr_directed_instruction script[$];
  ebr_directed_instruction wrong_script[$];
  int                      position;
  int                      wrong_position;
  bit                      wrong_path;
  bit                      restart_pending;
  bit                      trap_pending;
  bit                      build_wrong;
  longint unsigned         pc;
  int                      next_handle;
  int                      generation;

  // state after each instruction, by snapshot
  int                      handle_generation[int];
  int                      handle_position[int];
  int                      handle_wrong_position[int];
  bit                      handle_wrong[int];
  longint unsigned         handle_next_pc[int];

  // return addresses of the calls on the fetched path
  longint unsigned         return_stack[$];
  longint unsigned         handle_stack[int][$];

  function new();
    position       = 0;
    wrong_position = 0;
    wrong_path     = 1'b0;
    restart_pending = 1'b0;
    pc             = CODE_BASE;
    next_handle    = 0;
    generation     = 0;
  endfunction

  // --------------------------------------------------------------------------
  // Script building
  // --------------------------------------------------------------------------
  function void add_alu(int unsigned count, bit with_destination);
    for (int i = 0; i < count; i++) begin
      ebr_directed_instruction inst = new();
      inst.branch            = 1'b0;
      inst.compressed        = (i % 3) == 1;
      inst.destination_valid = with_destination;
      inst.destination       = 1 + (i % (ebr_config_pkg::LOG_REGS - 1));
      inst.latency           = 1;
      place(inst);
    end
  endfunction

  // Instructions younger than a mispredicted branch exist only on its wrong
  // path, so a test builds them into the wrong-path script.
  function void place(ebr_directed_instruction inst);
    if (build_wrong) wrong_script.push_back(inst);
    else script.push_back(inst);
  endfunction

  function ebr_directed_instruction add_writer(int unsigned logical);
    ebr_directed_instruction inst = new();
    inst.branch            = 1'b0;
    inst.destination_valid = 1'b1;
    inst.destination       = logical;
    inst.latency           = 1;
    place(inst);
    return inst;
  endfunction

  function ebr_directed_instruction add_wrong_alu(bit exception);
    ebr_directed_instruction inst = new();
    inst.branch            = 1'b0;
    inst.destination_valid = 1'b1;
    inst.destination       = 7;
    inst.exception         = exception;
    inst.latency           = 1;
    wrong_script.push_back(inst);
    return inst;
  endfunction

  function ebr_directed_instruction add_branch(bit taken, ebr_predict_mode_e predict_mode,
                                               ebr_confidence_mode_e confidence_mode,
                                               int unsigned latency);
    ebr_directed_instruction inst = new();
    inst.branch          = 1'b1;
    inst.kind            = ebr_pkg::KIND_CONDITIONAL;
    inst.taken           = taken;
    inst.predict_mode    = predict_mode;
    inst.confidence_mode = confidence_mode;
    inst.latency         = latency;
    place(inst);
    return inst;
  endfunction

  // A held branch is resolved only by the test
  function ebr_directed_instruction add_held(int label, bit taken,
                                             ebr_predict_mode_e predict_mode,
                                             ebr_confidence_mode_e confidence_mode);
    ebr_directed_instruction inst = add_branch(taken, predict_mode, confidence_mode, 1);
    inst.label = label;
    inst.held  = 1'b1;
    return inst;
  endfunction

  function void end_group();
    if (build_wrong && wrong_script.size() > 0) begin
      wrong_script[wrong_script.size() - 1].end_group = 1'b1;
    end else if (!build_wrong && script.size() > 0) begin
      script[script.size() - 1].end_group = 1'b1;
    end
  endfunction

  // Later rounds of a test start at the same PC, so their events share a
  // predictor index.
  function void rebase(longint unsigned offset = 0);
    pc = CODE_BASE + offset;
    return_stack.delete();
  endfunction

  function ebr_directed_instruction add_kind(ebr_pkg::branch_kind_e kind);
    ebr_directed_instruction inst = new();
    inst.branch          = 1'b1;
    inst.kind            = kind;
    inst.taken           = 1'b1;
    inst.predict_mode    = PREDICT_CORRECT;
    inst.confidence_mode = CONFIDENCE_HIGH;
    inst.latency         = 2;
    inst.target_offset   = DECODED_OFFSET;
    place(inst);
    return inst;
  endfunction

  function void clear();
    script.delete();
    wrong_script.delete();
    position       = 0;
    wrong_position = 0;
    build_wrong    = 1'b0;
    generation++;
  endfunction

  // --------------------------------------------------------------------------
  // Fetch
  // --------------------------------------------------------------------------
  virtual function ebr_instruction next();
    ebr_directed_instruction inst;
    ebr_directed_instruction template_inst;
    longint unsigned         target_offset;

    if (!wrong_path && position >= script.size()) return null;

    inst          = new();
    inst.pc       = pc;
    target_offset = DECODED_OFFSET;
    template_inst = null;
    if (!wrong_path) begin
      template_inst = script[position];
      position++;
    end else if (wrong_position < wrong_script.size()) begin
      template_inst = wrong_script[wrong_position];
      wrong_position++;
    end

    if (template_inst == null) begin
      inst.branch  = 1'b0;
      inst.latency = 1;
    end else begin
      inst.compressed        = template_inst.compressed;
      inst.branch            = template_inst.branch;
      inst.kind              = template_inst.kind;
      inst.taken             = template_inst.taken;
      inst.destination_valid = template_inst.destination_valid;
      inst.destination       = template_inst.destination;
      inst.exception         = template_inst.exception;
      inst.latency           = template_inst.latency;
      inst.label             = template_inst.label;
      inst.held              = template_inst.held;
      inst.end_group         = template_inst.end_group;
      inst.predict_mode      = template_inst.predict_mode;
      inst.confidence_mode   = template_inst.confidence_mode;
      inst.target_offset     = template_inst.target_offset;
      target_offset          = template_inst.target_offset;
      inst.event_valid       = template_inst.event_valid;
      inst.event_class       = template_inst.event_class;
      inst.address           = template_inst.address;
      inst.tlb_misses        = template_inst.tlb_misses;
    end
    inst.wrong_path     = wrong_path;
    inst.decoded_target = pc + DECODED_OFFSET;
    inst.next_pc        = inst.taken ? pc + target_offset : pc + (inst.compressed ? 2 : 4);
    if (inst.branch && inst.kind == ebr_pkg::KIND_CALL) begin
      return_stack.push_back(pc + (inst.compressed ? 2 : 4));
    end else if (inst.branch && inst.kind == ebr_pkg::KIND_RETURN) begin
      if (return_stack.size() > 0) inst.next_pc = return_stack.pop_back();
      inst.decoded_target = inst.next_pc;
    end
    inst.snapshot       = next_handle;
    handle_stack[next_handle] = return_stack;

    handle_generation[next_handle]     = generation;
    handle_position[next_handle]       = position;
    handle_wrong_position[next_handle] = wrong_position;
    handle_wrong[next_handle]          = wrong_path;
    handle_next_pc[next_handle]        = inst.next_pc;
    next_handle++;
    pc = inst.next_pc;
    return inst;
  endfunction

  // A redirect after a wrong-path instruction stays on that wrong path
  virtual function void redirect(int snapshot, longint unsigned pc);
    this.pc = pc;
    wrong_path     = 1'b0;
    wrong_position = 0;

    // A test that replaced the script mid-flight restarts it at the flush
    if (restart_pending || snapshot < 0) begin
      restart_pending = 1'b0;
      trap_pending    = 1'b0;
      position = 0;
      return_stack.delete();
      return;
    end
    if (!handle_position.exists(snapshot)) begin
      ebr_fail($sformatf("directed source: redirect to unknown snapshot %0d", snapshot));
      return;
    end
    // nothing of the current script has committed yet
    if (handle_generation[snapshot] != generation) begin
      position = 0;
      return_stack.delete();
      return;
    end
    return_stack = handle_stack[snapshot];
    position = handle_position[snapshot];
    if (handle_wrong[snapshot]) begin
      wrong_path     = 1'b1;
      wrong_position = handle_wrong_position[snapshot];
    end else begin
      wrong_path = (pc != handle_next_pc[snapshot]) && !trap_pending;
    end
    trap_pending = 1'b0;
  endfunction

  virtual function void retire(int snapshot);
  endfunction

  // A trap resumes the script after the trapping instruction, on the
  // correct path although the vector is not its next PC.
  virtual function void trap_next();
    trap_pending = 1'b1;
  endfunction
endclass
