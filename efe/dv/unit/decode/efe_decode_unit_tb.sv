// ============================================================================
// efe_decode_unit_tb.sv : decode unit against the reference decoder
// ============================================================================

module efe_decode_unit_tb;

  import efe_config_pkg::*;
  import efe_pkg::*;
  import efe_fetch_pkg::*;

  `include "efe_ref_decoder.svh"

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int unsigned RANDOM_WORDS = 120_000;
  localparam int unsigned REPORT_LIMIT = 30;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned FAULT_PERCENT = 1;
  localparam int unsigned HOLD_PERCENT = 20;
  localparam int unsigned IDLE_PERCENT = 10;
  localparam int unsigned KILL_PER_MILLE = 5;

  // --------------------------------------------------------------------------
  // Unit under test
  // --------------------------------------------------------------------------
  logic           clk = 1'b0;
  logic           rst_n = 1'b0;
  aligned_chunk_t chunk;
  kill_t          kill;
  logic           hold;
  uop_chunk_t     result;

  always #5 clk = ~clk;

  efe_decode u_decode (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .fetch_decode_chunk_i(chunk),
    .ftq_kill_i          (kill),
    .queue_build_hold_i  (hold),
    .decode_queue_chunk_o(result)
  );

  bind efe_decode efe_decode_checker u_checker (.*);

  // --------------------------------------------------------------------------
  // Stimulus words
  // --------------------------------------------------------------------------
  // Every compressed encoding in order, then random 32-bit encodings. Most of
  // the random ones get a valid major opcode and likely function fields,
  // because uniform words are nearly all illegal.
  logic [31:0] words[$];

  function automatic logic [4:0] pick_register();
    case ($urandom_range(
      0, 5
    ))
      0:       return 5'd0;
      1:       return 5'd1;
      2:       return 5'd5;
      default: return 5'($urandom);
    endcase
  endfunction

  function automatic logic [31:0] structured_word();
    logic [31:0] word;
    logic [6:0] opcode;
    logic [6:0] opcodes[21] = '{
      7'h03,
      7'h07,
      7'h0f,
      7'h13,
      7'h17,
      7'h1b,
      7'h23,
      7'h27,
      7'h2f,
      7'h33,
      7'h37,
      7'h3b,
      7'h43,
      7'h47,
      7'h4b,
      7'h4f,
      7'h53,
      7'h63,
      7'h67,
      7'h6f,
      7'h73
    };
    logic [6:0] op_funct7[3] = '{7'h00, 7'h20, 7'h01};
    logic [4:0] fp_funct5[16] = '{
      5'h00,
      5'h01,
      5'h02,
      5'h03,
      5'h0b,
      5'h04,
      5'h05,
      5'h08,
      5'h14,
      5'h18,
      5'h1a,
      5'h1c,
      5'h1e,
      5'h0c,
      5'h1c,
      5'h14
    };
    logic [4:0] amo_funct5[11] = '{
      5'h02,
      5'h03,
      5'h01,
      5'h00,
      5'h04,
      5'h0c,
      5'h08,
      5'h10,
      5'h14,
      5'h18,
      5'h1c
    };
    logic [31:0] system_words[8] = '{
      32'h0000_0073,
      32'h0010_0073,
      32'h3020_0073,
      32'h1020_0073,
      32'h1050_0073,
      32'h1200_0073,
      32'h0000_100f,
      32'h0ff0_000f
    };

    word        = $urandom;
    opcode      = opcodes[$urandom_range(0, 20)];
    word[6:0]   = opcode;
    word[11:7]  = pick_register();
    word[19:15] = pick_register();
    word[24:20] = pick_register();

    case (opcode)
      7'h33, 7'h3b: if ($urandom_range(0, 3) != 0) word[31:25] = op_funct7[$urandom_range(0, 2)];
      7'h13, 7'h1b:
      if ($urandom_range(0, 1) != 0) word[31:26] = {1'b0, $urandom_range(0, 1) == 0, 4'b0};
      7'h2f: begin
        if ($urandom_range(0, 3) != 0) word[31:27] = amo_funct5[$urandom_range(0, 10)];
        if ($urandom_range(0, 3) != 0) word[14:12] = 3'($urandom_range(2, 3));
      end
      7'h53: begin
        if ($urandom_range(0, 3) != 0) word[31:27] = fp_funct5[$urandom_range(0, 15)];
        if ($urandom_range(0, 3) != 0) word[26:25] = 2'($urandom_range(0, 1));
        if ($urandom_range(0, 3) == 0) word[24:20] = 5'($urandom_range(0, 3));
      end
      7'h43, 7'h47, 7'h4b, 7'h4f:
      if ($urandom_range(0, 3) != 0) word[26:25] = 2'($urandom_range(0, 1));
      7'h73: begin
        case ($urandom_range(
          0, 3
        ))
          0:       word = system_words[$urandom_range(0, 7)];
          1: begin
            word[31:25] = 7'h09;
            word[14:7]  = '0;
          end
          2:       word[31:20] = 12'($urandom_range(0, 12'h3ff));
          default: ;
        endcase
      end
      7'h0f: if ($urandom_range(0, 1) == 0) word[14:12] = 3'($urandom_range(0, 1));
      default: ;
    endcase
    return word;
  endfunction

  // --------------------------------------------------------------------------
  // Encodings checked against the micro-op format by hand
  // --------------------------------------------------------------------------
  // Each entry is written from the interface specification's micro-op
  // section, independently of both decoders, for the rules that are easiest
  // to get wrong: reserved and HINT compressed encodings, link registers,
  // FENCE fields, SYSTEM encodings, rounding modes and CSR immediates.
  // Offsets are not part of an entry.
  localparam register_t NONE = '{REGISTER_NONE, 5'd0};

  uop_t        spec_uop        [logic [31:0]];
  bit          spec_illegal    [logic [31:0]];
  int unsigned spec_checked;
  int unsigned spec_mismatched;

  function automatic register_t x(int number);
    return (number == 0) ? NONE : '{REGISTER_INTEGER, 5'(number)};
  endfunction

  function automatic register_t f(int number);
    return '{REGISTER_FLOAT, 5'(number)};
  endfunction

  function automatic uop_t spec_base(unit_e unit, logic [4:0] op, register_t destination,
                                     register_t source1, register_t source2, logic [31:0] immediate,
                                     bit use_immediate, branch_kind_e kind, bit compressed);
    uop_t uop;
    uop               = '0;
    uop.unit          = unit;
    uop.op            = op;
    uop.destination   = destination;
    uop.source1       = source1;
    uop.source2       = source2;
    uop.immediate     = immediate;
    uop.use_immediate = use_immediate;
    uop.branch_kind   = kind;
    uop.compressed    = compressed;
    return uop;
  endfunction

  function automatic void spec_entry(logic [31:0] bits, uop_t uop);
    spec_uop[bits]     = uop;
    spec_illegal[bits] = (uop.unit == UNIT_ILLEGAL);
  endfunction

  function automatic void spec_illegal_entry(logic [31:0] bits);
    spec_entry(bits, spec_base(
               UNIT_ILLEGAL, 5'd0, NONE, NONE, NONE, bits, 1'b0, KIND_NONE, bits[1:0] != 2'b11));
  endfunction

  function automatic void spec_entries();
    uop_t uop;

    // Reserved compressed encodings
    spec_illegal_entry(32'h0000);  // all zero
    spec_illegal_entry(32'h0004);  // c.addi4spn, zero immediate
    spec_illegal_entry(32'h4002);  // c.lwsp x0
    spec_illegal_entry(32'h6002);  // c.ldsp x0
    spec_illegal_entry(32'h8002);  // c.jr x0
    spec_illegal_entry(32'h2001);  // c.addiw x0
    spec_illegal_entry(32'h6101);  // c.addi16sp 0
    spec_illegal_entry(32'h6081);  // c.lui x1, 0
    spec_illegal_entry(32'h8000);  // quadrant 0, funct3 100
    spec_illegal_entry(32'h9c41);  // quadrant 1, bit 12 set, bits 6:5 10
    spec_illegal_entry(32'h9c61);  // quadrant 1, bit 12 set, bits 6:5 11

    // Compressed HINTs and kinds
    spec_entry(32'h9c01, spec_base(UNIT_ALU, OP_SUB, x(8), x(8), x(8), '0, 1'b0, KIND_NONE, 1'b1));
    spec_uop[32'h9c01].word = 1'b1;  // c.subw
    spec_entry(32'h0005, spec_base(UNIT_ALU, OP_ADD, NONE, NONE, NONE, 32'd1, 1'b1, KIND_NONE, 1'b1
               ));  // c.nop 1
    spec_entry(32'h4005, spec_base(UNIT_ALU, OP_ADD, NONE, NONE, NONE, 32'd1, 1'b1, KIND_NONE, 1'b1
               ));  // c.li x0, 1
    spec_entry(32'h7001, spec_base(
               UNIT_ALU, OP_LUI, NONE, NONE, NONE, 32'hfffe_0000, 1'b1, KIND_NONE, 1'b1
               ));  // c.lui x0, 0x20
    spec_entry(32'h0082, spec_base(UNIT_ALU, OP_SLL, x(1), x(1), NONE, 32'd0, 1'b1, KIND_NONE, 1'b1
               ));  // c.slli x1, 0
    spec_entry(32'h8001, spec_base(UNIT_ALU, OP_SRL, x(8), x(8), NONE, 32'd0, 1'b1, KIND_NONE, 1'b1
               ));  // c.srli x8, 0
    spec_entry(32'h800a, spec_base(UNIT_ALU, OP_ADD, NONE, NONE, x(2), '0, 1'b0, KIND_NONE, 1'b1
               ));  // c.mv x0, x2
    spec_entry(32'h900a, spec_base(UNIT_ALU, OP_ADD, NONE, NONE, x(2), '0, 1'b0, KIND_NONE, 1'b1
               ));  // c.add x0, x2
    spec_entry(32'h8082, spec_base(
               UNIT_BRANCH, OP_JALR, NONE, x(1), NONE, 32'd0, 1'b1, KIND_RETURN, 1'b1));  // c.jr x1
    spec_entry(32'h9082, spec_base(
               UNIT_BRANCH, OP_JALR, x(1), x(1), NONE, 32'd0, 1'b1, KIND_CALL, 1'b1));  // c.jalr x1
    spec_entry(32'ha001, spec_base(
               UNIT_BRANCH, OP_JAL, NONE, NONE, NONE, 32'd0, 1'b1, KIND_JUMP, 1'b1));  // c.j 0
    spec_entry(32'h9002, spec_base(
               UNIT_SYSTEM, OP_EBREAK, NONE, NONE, NONE, '0, 1'b0, KIND_NONE, 1'b1));  // c.ebreak

    // Jumps and link registers
    spec_entry(32'h0000_02ef, spec_base(
               UNIT_BRANCH, OP_JAL, x(5), NONE, NONE, 32'd0, 1'b1, KIND_CALL, 1'b0));  // jal x5, 0
    spec_entry(32'h0002_8067, spec_base(
               UNIT_BRANCH, OP_JALR, NONE, x(5), NONE, 32'd0, 1'b1, KIND_RETURN, 1'b0
               ));  // jalr x0, 0(x5)
    spec_entry(32'h0002_80e7, spec_base(
               UNIT_BRANCH, OP_JALR, x(1), x(5), NONE, 32'd0, 1'b1, KIND_CALL, 1'b0
               ));  // jalr x1, 0(x5)
    spec_entry(32'hffc3_8367, spec_base(
               UNIT_BRANCH, OP_JALR, x(6), x(7), NONE, 32'hffff_fffc, 1'b1, KIND_INDIRECT, 1'b0
               ));  // jalr x6, -4(x7)

    // FENCE, FENCE.I and SYSTEM
    spec_entry(32'h8330_808f, spec_base(
               UNIT_FENCE, OP_FENCE, NONE, NONE, NONE, 32'h833, 1'b0, KIND_NONE, 1'b0
               ));  // fence, fm rd rs1 set
    spec_entry(32'h1230_908f, spec_base(
               UNIT_FENCE, OP_FENCE_I, NONE, NONE, NONE, '0, 1'b0, KIND_NONE, 1'b0
               ));  // fence.i, imm rd rs1 set
    spec_entry(32'h1050_0073, spec_base(
               UNIT_SYSTEM, OP_WFI, NONE, NONE, NONE, '0, 1'b0, KIND_NONE, 1'b0));
    spec_entry(32'h1220_8073, spec_base(
               UNIT_SYSTEM, OP_SFENCE_VMA, NONE, x(1), x(2), '0, 1'b0, KIND_NONE, 1'b0));
    spec_illegal_entry(32'h0000_00f3);  // ecall with rd set
    spec_illegal_entry(32'h0000_4073);  // funct3 100
    spec_illegal_entry(32'h0000_001f);  // longer encoding

    // CSR immediates
    spec_entry(32'h3002_d0f3, spec_base(
               UNIT_CSR, OP_CSRRWI, x(1), NONE, NONE, 32'h5300, 1'b1, KIND_NONE, 1'b0
               ));  // csrrwi x1, 0x300, 5
    spec_entry(32'hc000_2073, spec_base(
               UNIT_CSR, OP_CSRRS, NONE, NONE, NONE, 32'h0c00, 1'b1, KIND_NONE, 1'b0
               ));  // csrrs x0, 0xc00, x0

    // Shifts
    spec_entry(32'h03f0_9093, spec_base(
               UNIT_ALU, OP_SLL, x(1), x(1), NONE, 32'd63, 1'b1, KIND_NONE, 1'b0
               ));  // slli x1, x1, 63
    spec_entry(32'h43f0_d093, spec_base(
               UNIT_ALU, OP_SRA, x(1), x(1), NONE, 32'd63, 1'b1, KIND_NONE, 1'b0
               ));  // srai x1, x1, 63
    spec_illegal_entry(32'h4200_d09b);  // sraiw with shamt bit 5

    // Loads and atomics
    uop = spec_base(UNIT_LOAD, OP_MEMORY, x(1), x(1), NONE, 32'd0, 1'b1, KIND_NONE, 1'b0);
    uop.size = 2'd2;
    uop.unsigned_op = 1'b1;
    spec_entry(32'h0000_e083, uop);  // lwu x1, 0(x1)
    uop          = spec_base(UNIT_ATOMIC, OP_AMOADD, x(1), x(1), x(2), '0, 1'b0, KIND_NONE, 1'b0);
    uop.size     = 2'd3;
    uop.ordering = 2'b11;
    spec_entry(32'h0620_b0af, uop);  // amoadd.d.aqrl x1, x2, (x1)
    spec_illegal_entry(32'h1010_a0af);  // lr.w with rs2 set

    // Floating point
    spec_illegal_entry(32'h0000_5053);  // fadd.s rm 101
    spec_illegal_entry(32'h0000_6053);  // fadd.s rm 110
    uop          = spec_base(UNIT_FLOAT, OP_FADD, f(0), f(0), f(0), '0, 1'b0, KIND_NONE, 1'b0);
    uop.rounding = 3'd7;
    spec_entry(32'h0000_7053, uop);  // fadd.s f0, f0, f0, dyn
    uop           = spec_base(UNIT_FLOAT, OP_FCVT_FI, x(1), f(2), NONE, '0, 1'b0, KIND_NONE, 1'b0);
    uop.size      = 2'd3;
    uop.double_op = 1'b1;
    uop.rounding  = 3'd1;
    spec_entry(32'hc221_10d3, uop);  // fcvt.l.d x1, f2, rtz
    uop           = spec_base(UNIT_FLOAT, OP_FMV_FI, x(1), f(2), NONE, '0, 1'b0, KIND_NONE, 1'b0);
    uop.double_op = 1'b1;
    spec_entry(32'he201_00d3, uop);  // fmv.x.d x1, f2
  endfunction

  // --------------------------------------------------------------------------
  // Expected chunks
  // --------------------------------------------------------------------------
  typedef struct {
    aligned_chunk_t  chunk;
    bit [UOP_W-1:0]  uop[WIDTH];
    int              illegal[WIDTH];
    longint unsigned pc[WIDTH];
  } expected_t;

  expected_t   expected         [$];
  int unsigned checked_words;
  int unsigned mismatched_words;
  int unsigned illegal_words;
  int unsigned chunk_errors;
  int unsigned fault_chunks;
  int unsigned reported;

  function automatic void report_field(string name, logic [31:0] seen, logic [31:0] want,
                                       inout string text);
    if (seen !== want) text = {text, $sformatf(" %s=%0h/%0h", name, seen, want)};
  endfunction

  // Mismatching fields as name=seen/expected
  function automatic string field_differences(uop_t seen, uop_t want);
    string text;
    text = "";
    report_field("unit", 32'(seen.unit), 32'(want.unit), text);
    report_field("op", 32'(seen.op), 32'(want.op), text);
    report_field("word", 32'(seen.word), 32'(want.word), text);
    report_field("size", 32'(seen.size), 32'(want.size), text);
    report_field("unsigned_op", 32'(seen.unsigned_op), 32'(want.unsigned_op), text);
    report_field("double_op", 32'(seen.double_op), 32'(want.double_op), text);
    report_field("rounding", 32'(seen.rounding), 32'(want.rounding), text);
    report_field("ordering", 32'(seen.ordering), 32'(want.ordering), text);
    report_field("destination", 32'(seen.destination), 32'(want.destination), text);
    report_field("source1", 32'(seen.source1), 32'(want.source1), text);
    report_field("source2", 32'(seen.source2), 32'(want.source2), text);
    report_field("source3", 32'(seen.source3), 32'(want.source3), text);
    report_field("use_immediate", 32'(seen.use_immediate), 32'(want.use_immediate), text);
    report_field("immediate", 32'(seen.immediate), 32'(want.immediate), text);
    report_field("branch_kind", 32'(seen.branch_kind), 32'(want.branch_kind), text);
    report_field("compressed", 32'(seen.compressed), 32'(want.compressed), text);
    report_field("offset", 32'(seen.offset), 32'(want.offset), text);
    return text;
  endfunction

  function automatic bit faulting_slot(aligned_chunk_t input_chunk, int slot);
    if (input_chunk.fault == FAULT_NONE) return 1'b0;
    return (slot == WIDTH - 1) || !input_chunk.slot_valid[slot+1];
  endfunction

  // Both decoders against the hand-written entry, reported apart
  function automatic void check_spec(logic [31:0] bits, offset_t offset, uop_t seen,
                                     bit reference_illegal, uop_t reference);
    uop_t want;
    if (!spec_uop.exists(bits)) return;
    spec_checked++;
    want        = spec_uop[bits];
    want.offset = offset;
    if (seen !== want) begin
      spec_mismatched++;
      $display("specification %08h: design differs:%s", bits, field_differences(seen, want));
    end
    if (reference !== want || reference_illegal != spec_illegal[bits]) begin
      spec_mismatched++;
      $display("specification %08h: reference decoder differs (illegal %0d):%s", bits,
               reference_illegal, field_differences(reference, want));
    end
  endfunction

  task automatic check_chunk(uop_chunk_t seen, expected_t want);
    aligned_chunk_t input_chunk;
    input_chunk = want.chunk;

    if (seen.pointer !== input_chunk.pointer || seen.slot_valid !== input_chunk.slot_valid ||
        seen.last !== input_chunk.last || seen.end_address !== input_chunk.end_address ||
        seen.fault !== input_chunk.fault || seen.fault_value !== input_chunk.fault_value) begin
      chunk_errors++;
      if (reported++ < REPORT_LIMIT)
        $display(
          "chunk %0h: fields seen %p expected pointer %p slots %b last %b end %p fault %0d",
          input_chunk.pointer,
          seen,
          input_chunk.pointer,
          input_chunk.slot_valid,
          input_chunk.last,
          input_chunk.end_address,
          input_chunk.fault
        );
    end

    for (int slot = 0; slot < WIDTH; slot++) begin
      uop_t  expected_uop;
      uop_t  seen_uop;
      string differences;
      if (!input_chunk.slot_valid[slot]) continue;
      seen_uop = seen.uop[slot];

      // A fetch-fault micro-op is zero but for its length and offset
      if (faulting_slot(input_chunk, slot)) begin
        expected_uop            = '0;
        expected_uop.offset     = input_chunk.offset[slot];
        expected_uop.compressed = seen_uop.compressed;
        fault_chunks++;
      end else begin
        expected_uop = uop_t'(want.uop[slot]);
        checked_words++;
        if (want.illegal[slot] != 0) illegal_words++;
        check_spec(input_chunk.instruction[slot], input_chunk.offset[slot], seen_uop,
                   want.illegal[slot] != 0, expected_uop);
      end

      if (seen_uop !== expected_uop) begin
        mismatched_words++;
        differences = field_differences(seen_uop, expected_uop);
        if (reported++ < REPORT_LIMIT)
          $display(
            "mismatch %08h pc %0h%s (reference illegal %0d):%s",
            input_chunk.instruction[slot],
            want.pc[slot],
            faulting_slot(
              input_chunk, slot
            ) ? " fault" : "",
            want.illegal[slot],
            differences
          );
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Chunk builder
  // --------------------------------------------------------------------------
  // A faulting chunk ends at its last valid slot, which holds bits that were
  // never fetched, so that slot takes a random word off the list.
  int unsigned next_word;
  int unsigned chunk_count;

  function automatic void build_chunk(output aligned_chunk_t built, output expected_t want);
    int unsigned               slots;
    logic        [VA_BITS-1:0] window;
    built                          = '0;
    slots                          = ($urandom_range(0, 3) == 0) ? $urandom_range(1, WIDTH) : WIDTH;
    window                         = VA_BITS'({$urandom, $urandom}) & ~VA_BITS'(WINDOW_BYTES - 1);

    built.valid                    = 1'b1;
    built.pointer                  = ftq_pointer_t'(chunk_count);
    built.last                     = ($urandom_range(0, 1) == 0);
    built.end_address.address      = VA_BITS'({$urandom, $urandom});
    built.end_address.noncanonical = ($urandom_range(0, 15) == 0);
    built.fault                    = FAULT_NONE;
    built.fault_value              = '0;
    if ($urandom_range(0, 99) < FAULT_PERCENT) begin
      built.fault       = ($urandom_range(0, 1) == 0) ? FAULT_PAGE : FAULT_ACCESS;
      built.fault_value = {$urandom, $urandom};
      built.last        = 1'b1;
    end else if (slots > words.size() - next_word) begin
      slots = words.size() - next_word;
    end

    for (int slot = 0; slot < WIDTH; slot++) begin
      logic [31:0] word;
      if (slot >= slots) continue;
      if (built.fault != FAULT_NONE && slot == slots - 1) word = $urandom;
      else if (next_word < words.size()) word = words[next_word++];
      else word = $urandom;
      built.slot_valid[slot] = 1'b1;
      built.instruction[slot] = (word[1:0] == 2'b11) ? word : {16'h0000, word[15:0]};
      built.offset[slot] = offset_t'($urandom);
      want.pc[slot] = longint'({window[VA_BITS-1:WINDOW_SHIFT], built.offset[slot], 1'b0});
      want.illegal[slot] =
        efe_ref_decode(int'(word), longint'(want.pc[slot]), WINDOW_BYTES, want.uop[slot]);
    end
    want.chunk = built;
    chunk_count++;
  endfunction

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  // At each falling edge the output of the cycle is checked against the hold
  // of the cycle before, then the hold and the chunk of this cycle are set.
  // Like F3, the testbench keeps its chunk unchanged while decode holds. A
  // kill empties decode and F3, so no chunk is presented in its cycle and the
  // words of the dropped chunks are sent again later.
  initial begin
    int unsigned    seed;
    int unsigned    random_words;
    int unsigned    cycle;
    logic           hold_before;
    uop_chunk_t     result_before;
    aligned_chunk_t next_chunk;
    expected_t      next_want;
    logic           kill_before;
    int unsigned    kills;
    int unsigned    killed_words;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("random_words=%d", random_words)) random_words = RANDOM_WORDS;
    void'($urandom(seed));

    if (efe_ref_uop_width(WINDOW_BYTES) != UOP_W) begin
      $error("reference micro-op width %0d, design %0d", efe_ref_uop_width(WINDOW_BYTES), UOP_W);
      $finish;
    end

    for (int unsigned bits = 0; bits < 65536; bits++)
    if (bits[1:0] != 2'b11) words.push_back(32'(bits));
    spec_entries();
    foreach (spec_uop[bits]) if (bits[1:0] == 2'b11) words.push_back(bits);
    for (int unsigned index = 0; index < random_words; index++) begin
      logic [31:0] word;
      word      = ($urandom_range(0, 9) < 3) ? $urandom : structured_word();
      word[1:0] = 2'b11;
      words.push_back(word);
    end

    chunk        = '0;
    kill         = '0;
    hold         = 1'b0;
    hold_before  = 1'b0;
    kill_before  = 1'b0;
    kills        = 0;
    killed_words = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    result_before = result;

    for (cycle = 0; cycle < WATCHDOG_CYCLES; cycle++) begin
      @(negedge clk);

      if (hold_before && result_before.valid && result !== result_before) begin
        chunk_errors++;
        if (reported++ < REPORT_LIMIT) $display("cycle %0d: output changed under hold", cycle);
      end

      if (kill_before && result.valid) begin
        chunk_errors++;
        if (reported++ < REPORT_LIMIT) $display("cycle %0d: chunk left after a kill", cycle);
      end

      // Kill of both chunks
      hold = ($urandom_range(0, 99) < HOLD_PERCENT);
      kill = '0;
      if ($urandom_range(0, 999) < KILL_PER_MILLE) begin
        kill.valid        = 1'b1;
        kill.source       = kill_source_e'($urandom_range(0, 2));
        kill.keep_pointer = ftq_pointer_t'($urandom);
        kill.keep_none    = $urandom_range(0, 1);
        kills++;
        foreach (expected[index])
        for (int slot = 0; slot < WIDTH; slot++)
        if (expected[index].chunk.slot_valid[slot] && !faulting_slot(
            expected[index].chunk, slot
          )) begin
          words.push_back(expected[index].chunk.instruction[slot]);
          killed_words++;
        end
        expected.delete();
        chunk         = '0;
        hold_before   = 1'b0;
        kill_before   = 1'b1;
        result_before = result;
        continue;
      end
      kill_before = 1'b0;

      // Output taken in this cycle
      if (result.valid && !hold) begin
        if (expected.size() == 0) begin
          chunk_errors++;
          if (reported++ < REPORT_LIMIT) $display("cycle %0d: chunk with no input", cycle);
        end else begin
          check_chunk(result, expected.pop_front());
        end
      end

      // Next chunk once the last one was taken
      if (!hold_before) begin
        if (next_word < words.size() && $urandom_range(0, 99) >= IDLE_PERCENT) begin
          build_chunk(next_chunk, next_want);
          chunk = next_chunk;
          expected.push_back(next_want);
        end else begin
          chunk = '0;
        end
      end

      hold_before   = hold;
      result_before = result;
      if (next_word >= words.size() && expected.size() == 0) break;
    end

    if (expected.size() != 0) begin
      chunk_errors++;
      $display("%0d chunks never left decode", expected.size());
    end
    if (cycle >= WATCHDOG_CYCLES) begin
      chunk_errors++;
      $display("watchdog: %0d cycles", cycle);
    end

    $display("decode W=%0d seed %0d: %0d encodings compared (%0d illegal), %0d mismatched", WIDTH,
             seed, checked_words, illegal_words, mismatched_words);
    $display("decode W=%0d seed %0d: %0d fault slots, %0d kills, %0d chunk errors", WIDTH, seed,
             fault_chunks, kills, chunk_errors);
    $display("decode W=%0d seed %0d: %0d checks of %0d hand-written encodings, %0d differences",
             WIDTH, seed, spec_checked, spec_uop.num(), spec_mismatched);
    if (mismatched_words == 0 && chunk_errors == 0 && checked_words + killed_words == words.size() &&
        spec_checked >= spec_uop.num() && spec_mismatched == 0)
      $display("PASS");
    else $error("FAIL");
    $finish;
  end

endmodule : efe_decode_unit_tb
