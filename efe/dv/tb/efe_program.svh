// ============================================================================
// efe_program.svh : program images, reference traces and built loops
// ============================================================================

// ----------------------------------------------------------------------------
// Image and trace files
// ----------------------------------------------------------------------------
function automatic bit efe_load_image(string path);
  efe_iss_clear_memory();
  if (efe_iss_load_image(path) != 0) begin
    efe_fail($sformatf("image %s cannot be read", path));
    return 1'b0;
  end
  return 1'b1;
endfunction

function automatic bit efe_load_trace(string path, efe_core core);
  int            file;
  int            count;
  longint        pc;
  int            bits;
  efe_trace_line line;
  string         text;
  file = $fopen(path, "r");
  if (file == 0) begin
    efe_fail($sformatf("reference trace %s cannot be read", path));
    return 1'b0;
  end
  core.trace.delete();
  while (!$feof(file)) begin
    text = "";
    void'($fgets(text, file));
    if (text.len() < 2) continue;
    count = $sscanf(text, "%h %h", pc, bits);
    if (count != 2) begin
      efe_fail($sformatf("reference trace %s: line not parsed: %s", path, text));
      break;
    end
    line      = new();
    line.pc   = pc_t'(pc);
    line.bits = bits;
    core.trace.push_back(line);
  end
  $fclose(file);
  return core.trace.size() != 0;
endfunction

// ----------------------------------------------------------------------------
// Loops built in the model's memory
// ----------------------------------------------------------------------------
class efe_assembler;
  pc_t at;

  function void half(logic [15:0] bits);
    efe_iss_write_byte(longint'(at), int'(bits[7:0]));
    efe_iss_write_byte(longint'(at) + 1, int'(bits[15:8]));
    at += 2;
  endfunction

  function void word(logic [31:0] bits);
    half(bits[15:0]);
    half(bits[31:16]);
  endfunction

  function void addi(logic [4:0] rd, logic [4:0] rs1, int immediate);
    word({12'(immediate), rs1, 3'b000, rd, 7'h13});
  endfunction

  function void lui(logic [4:0] rd, int upper);
    word({20'(upper), rd, 7'h37});
  endfunction

  function void andi(logic [4:0] rd, logic [4:0] rs1, int immediate);
    word({12'(immediate), rs1, 3'b111, rd, 7'h13});
  endfunction

  function void csrw(logic [11:0] csr, logic [4:0] rs1);
    word({csr, rs1, 3'b001, 5'd0, 7'h73});
  endfunction

  function void beq(logic [4:0] rs1, logic [4:0] rs2, pc_t target);
    logic [12:0] offset;
    offset = 13'(target - at);
    word({offset[12], offset[10:5], rs2, rs1, 3'b000, offset[4:1], offset[11], 7'h63});
  endfunction

  function void c_addi(logic [4:0] rd, int immediate);
    half({3'b000, 1'(immediate >> 5), rd, 5'(immediate), 2'b01});
  endfunction

  function void slli(logic [4:0] rd, logic [4:0] rs1, int shift);
    word({6'b000000, 6'(shift), rs1, 3'b001, rd, 7'h13});
  endfunction

  function void jalr(logic [4:0] rd, logic [4:0] rs1, int immediate);
    word({12'(immediate), rs1, 3'b000, rd, 7'h67});
  endfunction

  function void csrr(logic [4:0] rd, logic [11:0] csr);
    word({csr, 5'd0, 3'b010, rd, 7'h73});
  endfunction

  function void sd(logic [4:0] rs2, logic [4:0] rs1, int immediate);
    logic [11:0] offset;
    offset = 12'(immediate);
    word({offset[11:5], rs2, rs1, 3'b011, offset[4:0], 7'h23});
  endfunction

  function void ld(logic [4:0] rd, logic [4:0] rs1, int immediate);
    word({12'(immediate), rs1, 3'b011, rd, 7'h03});
  endfunction

  function void c_nop();
    half(16'h0001);
  endfunction

  function void c_jalr(logic [4:0] rs1);
    half({4'b1001, rs1, 5'd0, 2'b10});
  endfunction

  function void bne(logic [4:0] rs1, logic [4:0] rs2, pc_t target);
    logic [12:0] offset;
    offset = 13'(target - at);
    word({offset[12], offset[10:5], rs2, rs1, 3'b001, offset[4:1], offset[11], 7'h63});
  endfunction

  function void c_j(pc_t target);
    logic [11:0] offset;
    offset = 12'(target - at);
    half({3'b101, offset[11], offset[4], offset[9:8], offset[10], offset[6], offset[7], offset[3:1],
          offset[5], 2'b01});
  endfunction

  function void jal(logic [4:0] rd, pc_t target);
    logic [20:0] offset;
    offset = 21'(target - at);
    word({offset[20], offset[10:1], offset[11], offset[19:12], rd, 7'h6F});
  endfunction

  // Half-word no-ops up to an address that is never executed
  function void pad_to(pc_t address);
    while (at < address) c_nop();
  endfunction
endclass

// Register numbers
localparam logic [4:0] REG_RA  = 5'd1;
localparam logic [4:0] REG_SP  = 5'd2;
localparam logic [4:0] REG_T0  = 5'd5;
localparam logic [4:0] REG_T1  = 5'd6;
localparam logic [4:0] REG_S1  = 5'd9;
localparam logic [4:0] REG_A0  = 5'd10;
localparam logic [4:0] REG_A1  = 5'd11;
localparam logic [4:0] REG_A2  = 5'd12;
localparam logic [4:0] REG_A3  = 5'd13;
localparam logic [4:0] REG_S6  = 5'd22;

localparam int TRIP_UPPER = 16;

// Entry that loads the trip count and jumps to the loop
function automatic pc_t efe_build_prologue(efe_assembler assembler, pc_t at, pc_t loop,
                                           int trip_upper);
  assembler.at = at;
  assembler.lui(REG_S1, trip_upper);
  assembler.jal(5'd0, loop);
  return at;
endfunction

// One block: two additions and the back branch
function automatic void efe_build_short_loop(efe_assembler assembler, pc_t loop,
                                             logic [4:0] counter_register);
  assembler.at = loop;
  assembler.addi(counter_register, counter_register, 1);
  assembler.addi(REG_S1, REG_S1, -1);
  assembler.bne(REG_S1, 5'd0, loop);
  assembler.jal(5'd0, assembler.at);
endfunction

// Blocks of exactly one window each, chained by taken jumps
function automatic void efe_build_chain(efe_assembler assembler, pc_t base, int blocks);
  pc_t start;
  for (int block = 0; block < blocks; block++) begin
    start        = base + 64'(block * 64);
    assembler.at = start;
    if (block == 0) assembler.addi(REG_S1, REG_S1, -1);
    else assembler.addi(REG_A2, REG_A2, 1);
    for (int i = 1; i < WIDTH - 1; i++) assembler.addi(REG_A2, REG_A2, 1);
    if (block == blocks - 1) begin
      assembler.bne(REG_S1, 5'd0, base);
      assembler.jal(5'd0, assembler.at);
    end else begin
      assembler.jal(5'd0, start + 64);
    end
  end
endfunction

// Straight-line windows of 32-bit instructions closed by the back branch
function automatic void efe_build_straight(efe_assembler assembler, pc_t base, int windows);
  assembler.at = base;
  for (int i = 0; i < windows * WIDTH - 2; i++) assembler.addi(REG_A1, REG_A1, 1);
  assembler.addi(REG_S1, REG_S1, -1);
  assembler.bne(REG_S1, 5'd0, base);
  assembler.jal(5'd0, assembler.at);
endfunction

// Loop with a call, a data-dependent branch and mixed lengths, and a
// machine-mode handler that returns to the interrupted instruction
function automatic pc_t efe_build_interrupt_loop(efe_assembler assembler, pc_t base);
  pc_t handler;
  pc_t loop;
  pc_t skip;
  pc_t function_start;
  handler        = base + 64'h100;
  loop           = base + 64'h200;
  skip           = loop + 64'd18;
  function_start = base + 64'h300;

  assembler.at = base;
  assembler.lui(REG_T0, int'(handler >> 12));
  assembler.addi(REG_T0, REG_T0, int'(handler & 64'hFFF));
  assembler.csrw(12'h305, REG_T0);
  assembler.lui(REG_S1, TRIP_UPPER);
  assembler.jal(5'd0, loop);

  assembler.at = handler;
  assembler.word(32'h3020_0073);

  assembler.at = loop;
  assembler.addi(REG_A0, REG_A0, 1);
  assembler.andi(REG_A1, REG_A0, 3);
  assembler.beq(REG_A1, 5'd0, skip);
  assembler.c_addi(REG_A2, 1);
  assembler.jal(REG_RA, function_start);
  if (assembler.at != skip) efe_fail("interrupt loop laid out wrongly");
  assembler.addi(REG_S1, REG_S1, -1);
  assembler.bne(REG_S1, 5'd0, loop);
  assembler.jal(5'd0, assembler.at);

  assembler.at = function_start;
  assembler.c_addi(REG_A3, 1);
  assembler.word(32'h0000_8067);
  return base;
endfunction

// Jumps to a non-canonical PC and to the top of the canonical range, where a
// 32-bit instruction straddles into the non-canonical half. The handler
// returns to the link address.
function automatic pc_t efe_build_noncanonical_loop(efe_assembler assembler, pc_t base);
  pc_t handler;
  pc_t loop;
  pc_t top_edge;
  handler = base + 64'h100;
  loop    = base + 64'h200;
  top_edge    = 64'h0000_7FFF_FFFF_FFF8;

  assembler.at = base;
  assembler.lui(REG_T0, int'(handler >> 12));
  assembler.addi(REG_T0, REG_T0, int'(handler & 64'hFFF));
  assembler.csrw(12'h305, REG_T0);
  assembler.lui(REG_S1, 1);
  assembler.jal(5'd0, loop);

  assembler.at = handler;
  assembler.csrw(12'h341, REG_RA);
  assembler.word(32'h3020_0073);

  assembler.at = loop;
  assembler.lui(REG_T0, 32'h12340);
  assembler.slli(REG_T0, REG_T0, 32);
  assembler.addi(REG_T0, REG_T0, 32'h100);
  assembler.jalr(REG_RA, REG_T0, 0);
  assembler.addi(REG_T1, 5'd0, 1);
  assembler.slli(REG_T1, REG_T1, VA_BITS - 1);
  assembler.addi(REG_T1, REG_T1, -8);
  assembler.jalr(REG_RA, REG_T1, 0);
  assembler.addi(REG_S1, REG_S1, -1);
  assembler.bne(REG_S1, 5'd0, loop);
  assembler.jal(5'd0, assembler.at);

  assembler.at = top_edge;
  assembler.addi(REG_A0, REG_A0, 1);
  assembler.c_addi(REG_A1, 1);
  assembler.addi(REG_A2, REG_A2, 1);
  return base;
endfunction

// Supervisor-mode loop on a page that the testbench maps to one of two
// physical pages, with different code, at every SFENCE.VMA. Each pass ends
// in an ECALL whose machine-mode handler runs SFENCE.VMA and returns.

function automatic pc_t efe_build_remap_program(efe_assembler assembler, pc_t base);
  pc_t handler;
  handler = base + 64'h100;

  // Machine mode: handler, translation on, return to supervisor mode
  assembler.at = base;
  assembler.lui(REG_T0, int'(handler >> 12));
  assembler.addi(REG_T0, REG_T0, int'(handler & 64'hFFF));
  assembler.csrw(12'h305, REG_T0);
  assembler.addi(REG_T0, 5'd0, 1);
  assembler.slli(REG_T0, REG_T0, 63);
  assembler.csrw(12'h180, REG_T0);
  assembler.lui(REG_T0, 1);
  assembler.addi(REG_T0, REG_T0, -2048);
  assembler.csrw(12'h300, REG_T0);
  assembler.lui(REG_T0, int'(REMAP_VIRTUAL >> 12));
  assembler.csrw(12'h341, REG_T0);
  assembler.lui(REG_S1, 1);
  assembler.word(32'h3020_0073);

  assembler.at = handler;
  assembler.csrr(REG_T0, 12'h341);
  assembler.addi(REG_T0, REG_T0, 4);
  assembler.csrw(12'h341, REG_T0);
  assembler.word(32'h1200_0073);
  assembler.word(32'h3020_0073);

  // The two physical pages differ in their first instruction only
  for (int page = 0; page < 2; page++) begin
    assembler.at = page == 0 ? REMAP_PHYSICAL : REMAP_OTHER;
    if (page == 0) assembler.addi(REG_A0, REG_A0, 1);
    else assembler.addi(REG_A1, REG_A1, 1);
    assembler.word(32'h0000_0073);
    assembler.addi(REG_S1, REG_S1, -1);
    assembler.bne(REG_S1, 5'd0, assembler.at - 64'd12);
    assembler.jal(5'd0, assembler.at);
  end
  efe_iss_map_page(longint'(REMAP_VIRTUAL), longint'(REMAP_PHYSICAL), REMAP_PERMISSIONS);
  return base;
endfunction

// Outer loop around an inner loop of a fixed trip count; returns the inner
// loop's closing branch
function automatic pc_t efe_build_trip_loop(efe_assembler assembler, pc_t base, int trips,
                                            output pc_t entry);
  pc_t outer;
  pc_t inner;
  pc_t branch;
  entry        = base;
  assembler.at = base;
  assembler.lui(REG_S1, TRIP_UPPER);
  outer = assembler.at;
  assembler.addi(REG_T1, 5'd0, trips);
  inner = assembler.at;
  assembler.addi(REG_A0, REG_A0, 1);
  assembler.addi(REG_T1, REG_T1, -1);
  branch = assembler.at;
  assembler.bne(REG_T1, 5'd0, inner);
  assembler.addi(REG_S1, REG_S1, -1);
  assembler.bne(REG_S1, 5'd0, outer);
  assembler.jal(5'd0, assembler.at);
  return branch;
endfunction

// Recursion of a fixed call depth; returns the function's return
function automatic pc_t efe_build_recursion(efe_assembler assembler, pc_t base, int depth,
                                            output pc_t entry);
  pc_t function_start;
  pc_t done;
  pc_t loop;
  function_start = base + 64'h100;
  done           = function_start + 64'd28;

  entry        = base;
  assembler.at = base;
  assembler.lui(REG_S1, TRIP_UPPER);
  assembler.lui(REG_SP, 32'h30);
  loop = assembler.at;
  assembler.addi(REG_A0, 5'd0, depth - 1);
  assembler.jal(REG_RA, function_start);
  assembler.addi(REG_S1, REG_S1, -1);
  assembler.bne(REG_S1, 5'd0, loop);
  assembler.jal(5'd0, assembler.at);

  assembler.at = function_start;
  assembler.beq(REG_A0, 5'd0, done);
  assembler.addi(REG_SP, REG_SP, -16);
  assembler.sd(REG_RA, REG_SP, 0);
  assembler.addi(REG_A0, REG_A0, -1);
  assembler.jal(REG_RA, function_start);
  assembler.ld(REG_RA, REG_SP, 0);
  assembler.addi(REG_SP, REG_SP, 16);
  if (assembler.at != done) efe_fail("recursion laid out wrongly");
  assembler.word(32'h0000_8067);
  return done;
endfunction
