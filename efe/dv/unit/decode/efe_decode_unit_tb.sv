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
  // Like F3, the testbench keeps its chunk unchanged while decode holds.
  initial begin
    int unsigned    seed;
    int unsigned    random_words;
    int unsigned    cycle;
    logic           hold_before;
    uop_chunk_t     result_before;
    aligned_chunk_t next_chunk;
    expected_t      next_want;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("random_words=%d", random_words)) random_words = RANDOM_WORDS;
    void'($urandom(seed));

    if (efe_ref_uop_width(WINDOW_BYTES) != UOP_W) begin
      $error("reference micro-op width %0d, design %0d", efe_ref_uop_width(WINDOW_BYTES), UOP_W);
      $finish;
    end

    for (int unsigned bits = 0; bits < 65536; bits++)
    if (bits[1:0] != 2'b11) words.push_back(32'(bits));
    for (int unsigned index = 0; index < random_words; index++) begin
      logic [31:0] word;
      word      = ($urandom_range(0, 9) < 3) ? $urandom : structured_word();
      word[1:0] = 2'b11;
      words.push_back(word);
    end

    chunk       = '0;
    kill        = '0;
    hold        = 1'b0;
    hold_before = 1'b0;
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

      // Output taken in this cycle
      hold = ($urandom_range(0, 99) < HOLD_PERCENT);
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
    $display("decode W=%0d seed %0d: %0d fault slots, %0d chunk errors", WIDTH, seed, fault_chunks,
             chunk_errors);
    if (mismatched_words == 0 && chunk_errors == 0 && checked_words == words.size())
      $display("PASS");
    else $error("FAIL");
    $finish;
  end

endmodule : efe_decode_unit_tb
