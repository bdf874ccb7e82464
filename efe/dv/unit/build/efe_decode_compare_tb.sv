// ============================================================================
// efe_decode_compare_tb.sv : decoder against the reference decoder
// ============================================================================

module efe_decode_compare_tb;

  import efe_config_pkg::*;
  import efe_pkg::*;

`include "efe_ref_decoder.svh"

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int unsigned RANDOM_WORDS = 2_000_000;
  localparam int unsigned REPORT_LIMIT = 40;

  // --------------------------------------------------------------------------
  // Decoder under test
  // --------------------------------------------------------------------------
  logic [INSTRUCTION_W-1:0] instruction;
  offset_t                  offset;
  uop_t                     uop;

  efe_decode_slot u_slot (
    .instruction_i (instruction),
    .offset_i      (offset),
    .fault_i       (1'b0),
    .uop_o         (uop)
  );

  // --------------------------------------------------------------------------
  // Compare
  // --------------------------------------------------------------------------
  int unsigned checked;
  int unsigned mismatches;

  task automatic compare(input logic [31:0] bits);
    bit [UOP_W-1:0] expected;
    longint         pc;
    int             illegal;
    pc          = longint'($urandom_range(0, 32'hffff)) << 1;
    instruction = (bits[1:0] == 2'b11) ? bits : {16'h0000, bits[15:0]};
    offset      = pc[WINDOW_SHIFT-1:1];
    illegal     = efe_ref_decode(int'(bits), pc, WINDOW_BYTES, expected);
    #1;
    checked++;
    if (uop !== uop_t'(expected)) begin
      mismatches++;
      if (mismatches <= REPORT_LIMIT) begin
        $display("mismatch %08h (reference illegal %0d)", instruction, illegal);
        $display("  design    %p", uop);
        $display("  reference %p", uop_t'(expected));
      end
    end
  endtask

  initial begin
    logic [31:0] word;
    if (efe_ref_uop_width(WINDOW_BYTES) != UOP_W) begin
      $fatal(1, "reference micro-op width %0d, design %0d", efe_ref_uop_width(WINDOW_BYTES), UOP_W);
    end

    // Every compressed encoding
    for (int unsigned half = 0; half < 65536; half++) begin
      if (half[1:0] != 2'b11) compare({16'h0000, half[15:0]});
    end

    // Random 32-bit encodings, half of them on a valid major opcode
    for (int unsigned count = 0; count < RANDOM_WORDS; count++) begin
      word = $urandom();
      word[1:0] = 2'b11;
      if (count[0]) word[6:2] = 5'($urandom_range(0, 31));
      compare(word);
    end

    $display("decode compare: %0d encodings, %0d mismatches", checked, mismatches);
    if (mismatches != 0) $error("decode compare failed");
    $finish;
  end

endmodule : efe_decode_compare_tb
