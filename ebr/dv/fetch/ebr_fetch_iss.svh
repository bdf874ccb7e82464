// ============================================================================
// ebr_fetch_iss.svh : program-driven instruction source
// ============================================================================

// ----------------------------------------------------------------------------
// Instruction-set model
// ----------------------------------------------------------------------------
import "DPI-C" function int ebr_iss_load(input string image_path, input longint base,
                                         input longint entry);
import "DPI-C" function int ebr_iss_step(output longint pc, output int flags, output int kind,
                                         output longint decoded_target, output longint next_pc,
                                         output int destination, output int latency,
                                         output longint address, output int event_class);
import "DPI-C" function int ebr_iss_redirect(input int snapshot, input longint pc);
import "DPI-C" function int ebr_iss_retire(input int snapshot);
import "DPI-C" function int ebr_iss_exit_code();

// ----------------------------------------------------------------------------
// Program source
// ----------------------------------------------------------------------------
class ebr_fetch_iss extends ebr_fetch_source;
  localparam longint unsigned IMAGE_BASE     = 64'h1_0000;
  localparam int unsigned     ERRORS_SHOWN   = 5;

  // Report flags
  localparam int unsigned     FLAG_COMPRESSED  = 0;
  localparam int unsigned     FLAG_BRANCH      = 1;
  localparam int unsigned     FLAG_TAKEN       = 2;
  localparam int unsigned     FLAG_DESTINATION = 3;
  localparam int unsigned     FLAG_EXCEPTION   = 4;
  localparam int unsigned     FLAG_DONE        = 5;
  localparam int unsigned     FLAG_EVENT       = 6;

  int unsigned        matched;
  int unsigned        mismatched;
  int unsigned        missing;
  bit                 trace_loaded;
  bit                 exited;
  bit                 image_loaded;
  string              image_path;
  string              trace_path;

  longint unsigned    trace_pc[$];
  bit                 trace_taken[$];
  longint unsigned    trace_next_pc[$];
  int unsigned        trace_position;

  // Branches and exit calls fetched and not yet retired, by snapshot
  ebr_instruction     branches[int];

  function new(string path);
    image_path   = path;
    image_loaded = ebr_iss_load(image_path, IMAGE_BASE, IMAGE_BASE) == 0;
    if (!image_loaded) $error("program image %s could not be loaded", image_path);
    if ($value$plusargs("branch_trace=%s", trace_path)) begin
      load_trace();
    end else begin
      $error("program source needs +branch_trace=PATH");
    end
  endfunction

  // --------------------------------------------------------------------------
  // Reference trace
  // --------------------------------------------------------------------------
  function void load_trace();
    int              file;
    longint unsigned pc;
    longint unsigned next_pc;
    int              taken;

    file = $fopen(trace_path, "r");
    if (file == 0) begin
      $error("branch trace %s could not be opened", trace_path);
      return;
    end
    while ($fscanf(file, "%h %d %h", pc, taken, next_pc) == 3) begin
      trace_pc.push_back(pc);
      trace_taken.push_back(taken != 0);
      trace_next_pc.push_back(next_pc);
    end
    $fclose(file);
    trace_loaded = trace_pc.size() > 0;
    if (!trace_loaded) $error("branch trace %s holds no branches", trace_path);
  endfunction

  function void compare(ebr_instruction inst);
    if (trace_position >= trace_pc.size()) begin
      if (mismatched < ERRORS_SHOWN) begin
        $error("committed branch at %h beyond the end of the reference trace", inst.pc);
      end
      mismatched++;
      return;
    end
    if (inst.pc != trace_pc[trace_position] || inst.taken != trace_taken[trace_position] ||
        inst.next_pc != trace_next_pc[trace_position]) begin
      if (mismatched < ERRORS_SHOWN) begin
        $error("committed branch %0d: %h %0d %h, reference %h %0d %h", trace_position, inst.pc,
               inst.taken, inst.next_pc, trace_pc[trace_position], trace_taken[trace_position],
               trace_next_pc[trace_position]);
      end
      mismatched++;
    end else begin
      matched++;
    end
    trace_position++;
  endfunction

  // --------------------------------------------------------------------------
  // Source interface
  // --------------------------------------------------------------------------
  virtual function ebr_instruction next();
    ebr_instruction     inst = new();
    longint             pc;
    longint             decoded_target;
    longint             next_pc;
    longint             address;
    int                 flags;
    int                 kind;
    int                 destination;
    int                 latency;
    int                 event_class;

    inst.snapshot = ebr_iss_step(pc, flags, kind, decoded_target, next_pc, destination, latency,
                                 address, event_class);
    inst.pc                = pc;
    inst.compressed        = flags[FLAG_COMPRESSED];
    inst.branch            = flags[FLAG_BRANCH];
    inst.kind              = ebr_pkg::branch_kind_e'(kind[2:0]);
    inst.decoded_target    = decoded_target;
    inst.taken             = flags[FLAG_TAKEN];
    inst.next_pc           = next_pc;
    inst.destination_valid = flags[FLAG_DESTINATION];
    inst.destination       = destination;
    inst.exception         = flags[FLAG_EXCEPTION];
    inst.done              = flags[FLAG_DONE];
    inst.latency           = latency;
    inst.address           = address;
    inst.event_valid       = flags[FLAG_EVENT];
    inst.event_class       = ebr_pkg::event_class_e'(event_class[2:0]);

    if (inst.branch || inst.done) branches[inst.snapshot] = inst;
    return inst;
  endfunction

  // The testbench restarts its source at reset PC 0, which here stands for
  // the program entry, because a program has no code in the null page.
  virtual function void redirect(int snapshot, longint unsigned pc);
    int key;

    if (snapshot < 0) begin
      branches.delete();
      trace_position = 0;
      exited         = 1'b0;
      void'(ebr_iss_redirect(-1, (pc == 0) ? IMAGE_BASE : pc));
      return;
    end

    // squash younger branches
    if (branches.last(key) != 0) begin
      while (key > snapshot) begin
        branches.delete(key);
        if (branches.last(key) == 0) break;
      end
    end

    if (ebr_iss_redirect(snapshot, pc) != 0) begin
      $error("redirect to snapshot %0d, which the model no longer holds", snapshot);
    end
  endfunction

  virtual function void retire(int snapshot);
    int key;

    // Compare retired branches in program order. The core can commit the
    // code after the exit call in the same cycle, so branches after a
    // retired exit are not part of the program.
    while (branches.first(key) != 0 && key <= snapshot) begin
      if (branches[key].branch && !exited) compare(branches[key]);
      if (branches[key].done) exited = 1'b1;
      branches.delete(key);
    end

    if (ebr_iss_retire(snapshot) != 0) begin
      $error("retire of snapshot %0d, which the model no longer holds", snapshot);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------
  // Returns 1 when every reference branch was committed in order and no
  // other branch was.
  function bit report();
    missing = (trace_position < trace_pc.size()) ? trace_pc.size() - trace_position : 0;
    $display("BRANCHTRACE matched=%0d mismatched=%0d missing=%0d", matched, mismatched, missing);
    $display("program %s exit status %0d", image_path, ebr_iss_exit_code());
    if (!image_loaded || !trace_loaded || mismatched != 0 || missing != 0) begin
      $error("committed branch trace differs from the reference %s", trace_path);
      return 1'b0;
    end
    return 1'b1;
  endfunction
endclass
