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
endclass

// The script is the correct path. Any wrong path reads plain ALU filler, and
// the correct path stops when the script runs out.
class ebr_fetch_directed extends ebr_fetch_source;
  localparam longint unsigned CODE_BASE = 64'h0000_0000_4000_0000;

  ebr_directed_instruction script[$];
  int                      position;
  bit                      wrong_path;
  longint unsigned         pc;
  int                      next_handle;
  int                      handle_position[int];
  longint unsigned         handle_next_pc[int];

  function new();
    position    = 0;
    wrong_path  = 1'b0;
    pc          = CODE_BASE;
    next_handle = 0;
  endfunction

  function void add_alu(int unsigned count, bit with_destination);
    for (int i = 0; i < count; i++) begin
      ebr_directed_instruction inst = new();
      inst.branch            = 1'b0;
      inst.compressed        = (i % 3) == 1;
      inst.destination_valid = with_destination;
      inst.destination       = 1 + (i % (ebr_config_pkg::LOG_REGS - 1));
      inst.latency           = 1;
      script.push_back(inst);
    end
  endfunction

  function void add_branch(bit taken, ebr_predict_mode_e predict_mode,
                           ebr_confidence_mode_e confidence_mode, int unsigned latency);
    ebr_directed_instruction inst = new();
    inst.branch          = 1'b1;
    inst.kind            = ebr_pkg::KIND_CONDITIONAL;
    inst.taken           = taken;
    inst.predict_mode    = predict_mode;
    inst.confidence_mode = confidence_mode;
    inst.latency         = latency;
    script.push_back(inst);
  endfunction

  function void clear();
    script.delete();
    position = 0;
  endfunction

  virtual function ebr_instruction next();
    ebr_directed_instruction inst;
    ebr_directed_instruction template_inst;

    if (!wrong_path && position >= script.size()) return null;

    inst = new();
    inst.pc = pc;
    if (wrong_path) begin
      inst.branch  = 1'b0;
      inst.latency = 1;
    end else begin
      template_inst = script[position];
      position++;
      inst.compressed        = template_inst.compressed;
      inst.branch            = template_inst.branch;
      inst.kind              = template_inst.kind;
      inst.taken             = template_inst.taken;
      inst.destination_valid = template_inst.destination_valid;
      inst.destination       = template_inst.destination;
      inst.latency           = template_inst.latency;
      inst.predict_mode      = template_inst.predict_mode;
      inst.confidence_mode   = template_inst.confidence_mode;
    end
    inst.decoded_target = pc + 64;
    inst.next_pc        = inst.taken ? inst.decoded_target : pc + (inst.compressed ? 2 : 4);
    inst.snapshot       = next_handle;

    handle_position[next_handle] = position;
    handle_next_pc[next_handle]  = inst.next_pc;
    next_handle++;
    pc = inst.next_pc;
    return inst;
  endfunction

  virtual function void redirect(int snapshot, longint unsigned pc);
    this.pc = pc;
    wrong_path = 1'b0;
    if (snapshot < 0) begin
      position = 0;
      return;
    end
    if (!handle_position.exists(snapshot)) begin
      ebr_fail($sformatf("directed source: redirect to unknown snapshot %0d", snapshot));
      return;
    end
    position   = handle_position[snapshot];
    wrong_path = (pc != handle_next_pc[snapshot]);
  endfunction

  virtual function void retire(int snapshot);
  endfunction
endclass
