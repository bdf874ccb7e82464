// ============================================================================
// efe_rvc_expand.sv : RV64C expansion to 32-bit encodings
// ============================================================================

module efe_rvc_expand (
  input  logic [15:0] compressed_i,
  output logic [31:0] expanded_o,
  output logic        illegal_o
);

  // --------------------------------------------------------------------------
  // Major opcodes
  // --------------------------------------------------------------------------
  localparam logic [6:0] LOAD = 7'b0000011;
  localparam logic [6:0] LOAD_FP = 7'b0000111;
  localparam logic [6:0] OP_IMM = 7'b0010011;
  localparam logic [6:0] OP_IMM_32 = 7'b0011011;
  localparam logic [6:0] STORE = 7'b0100011;
  localparam logic [6:0] STORE_FP = 7'b0100111;
  localparam logic [6:0] OP = 7'b0110011;
  localparam logic [6:0] OP_32 = 7'b0111011;
  localparam logic [6:0] LUI = 7'b0110111;
  localparam logic [6:0] BRANCH = 7'b1100011;
  localparam logic [6:0] JALR = 7'b1100111;
  localparam logic [6:0] JAL = 7'b1101111;

  localparam logic [4:0] ZERO = 5'd0;
  localparam logic [4:0] RA = 5'd1;
  localparam logic [4:0] SP = 5'd2;

  // --------------------------------------------------------------------------
  // Fields
  // --------------------------------------------------------------------------
  logic [15:0] c;
  logic [ 4:0] rd;
  logic [ 4:0] rs2;
  logic [ 4:0] rd_short;
  logic [ 4:0] rs1_short;
  logic [ 4:0] rs2_short;
  logic [11:0] imm6;
  logic [ 5:0] shamt;
  logic [ 9:0] addi4spn_imm;
  logic [ 6:0] word_offset;
  logic [ 7:0] double_offset;
  logic [ 7:0] word_sp_offset;
  logic [ 8:0] double_sp_offset;
  logic [ 7:0] word_sp_store;
  logic [ 8:0] double_sp_store;
  logic [11:0] addi16sp_imm;
  logic [19:0] lui_imm;
  logic [ 8:0] branch_offset;

  assign c                = compressed_i;
  assign rd               = c[11:7];
  assign rs2              = c[6:2];
  assign rd_short         = {2'b01, c[4:2]};
  assign rs1_short        = {2'b01, c[9:7]};
  assign rs2_short        = {2'b01, c[4:2]};

  assign imm6             = {{6{c[12]}}, c[12], c[6:2]};
  assign shamt            = {c[12], c[6:2]};
  assign addi4spn_imm     = {c[10:7], c[12:11], c[5], c[6], 2'b00};
  assign word_offset      = {c[5], c[12:10], c[6], 2'b00};
  assign double_offset    = {c[6:5], c[12:10], 3'b000};
  assign word_sp_offset   = {c[3:2], c[12], c[6:4], 2'b00};
  assign double_sp_offset = {c[4:2], c[12], c[6:5], 3'b000};
  assign word_sp_store    = {c[8:7], c[12:9], 2'b00};
  assign double_sp_store  = {c[9:7], c[12:10], 3'b000};
  assign addi16sp_imm     = {{3{c[12]}}, c[4:3], c[5], c[2], c[6], 4'b0000};
  assign lui_imm          = {{14{c[12]}}, c[12], c[6:2]};
  assign branch_offset    = {c[12], c[6:5], c[2], c[11:10], c[4:3], 1'b0};

  // --------------------------------------------------------------------------
  // Expansion
  // --------------------------------------------------------------------------
  always_comb begin
    expanded_o = '0;
    illegal_o  = 1'b0;
    case ({
      c[1:0], c[15:13]
    })

      // Quadrant 0
      5'b00_000: begin
        expanded_o = {2'b00, addi4spn_imm, SP, 3'b000, rd_short, OP_IMM};
        illegal_o  = (c[12:5] == '0);
      end
      5'b00_001: expanded_o = {4'b0000, double_offset, rs1_short, 3'b011, rd_short, LOAD_FP};
      5'b00_010: expanded_o = {5'b00000, word_offset, rs1_short, 3'b010, rd_short, LOAD};
      5'b00_011: expanded_o = {4'b0000, double_offset, rs1_short, 3'b011, rd_short, LOAD};
      5'b00_100: illegal_o = 1'b1;
      5'b00_101: begin
        expanded_o = {
          4'b0000, double_offset[7:5], rs2_short, rs1_short, 3'b011, double_offset[4:0], STORE_FP
        };
      end
      5'b00_110: begin
        expanded_o = {
          5'b00000, word_offset[6:5], rs2_short, rs1_short, 3'b010, word_offset[4:0], STORE
        };
      end
      5'b00_111: begin
        expanded_o = {
          4'b0000, double_offset[7:5], rs2_short, rs1_short, 3'b011, double_offset[4:0], STORE
        };
      end

      // Quadrant 1
      5'b01_000: expanded_o = {imm6, rd, 3'b000, rd, OP_IMM};
      5'b01_001: begin
        expanded_o = {imm6, rd, 3'b000, rd, OP_IMM_32};
        illegal_o  = (rd == ZERO);
      end
      5'b01_010: expanded_o = {imm6, ZERO, 3'b000, rd, OP_IMM};
      5'b01_011: begin
        if (rd == SP) begin
          expanded_o = {addi16sp_imm, SP, 3'b000, SP, OP_IMM};
        end else begin
          expanded_o = {lui_imm, rd, LUI};
        end
        illegal_o = (shamt == '0);
      end
      5'b01_100: begin
        case (c[11:10])
          2'b00: expanded_o = {6'b000000, shamt, rs1_short, 3'b101, rs1_short, OP_IMM};
          2'b01: expanded_o = {6'b010000, shamt, rs1_short, 3'b101, rs1_short, OP_IMM};
          2'b10: expanded_o = {imm6, rs1_short, 3'b111, rs1_short, OP_IMM};
          default: begin
            case ({
              c[12], c[6:5]
            })
              3'b000:  expanded_o = {7'b0100000, rs2_short, rs1_short, 3'b000, rs1_short, OP};
              3'b001:  expanded_o = {7'b0000000, rs2_short, rs1_short, 3'b100, rs1_short, OP};
              3'b010:  expanded_o = {7'b0000000, rs2_short, rs1_short, 3'b110, rs1_short, OP};
              3'b011:  expanded_o = {7'b0000000, rs2_short, rs1_short, 3'b111, rs1_short, OP};
              3'b100:  expanded_o = {7'b0100000, rs2_short, rs1_short, 3'b000, rs1_short, OP_32};
              3'b101:  expanded_o = {7'b0000000, rs2_short, rs1_short, 3'b000, rs1_short, OP_32};
              default: illegal_o = 1'b1;
            endcase
          end
        endcase
      end
      5'b01_101: begin
        expanded_o = {
          c[12], c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3], c[12], {8{c[12]}}, ZERO, JAL
        };
      end
      5'b01_110, 5'b01_111: begin
        expanded_o = {
          branch_offset[8],
          {3{branch_offset[8]}},
          branch_offset[7:5],
          ZERO,
          rs1_short,
          2'b00,
          c[13],
          branch_offset[4:1],
          branch_offset[8],
          BRANCH
        };
      end

      // Quadrant 2
      5'b10_000: expanded_o = {6'b000000, shamt, rd, 3'b001, rd, OP_IMM};
      5'b10_001: expanded_o = {3'b000, double_sp_offset, SP, 3'b011, rd, LOAD_FP};
      5'b10_010: begin
        expanded_o = {4'b0000, word_sp_offset, SP, 3'b010, rd, LOAD};
        illegal_o  = (rd == ZERO);
      end
      5'b10_011: begin
        expanded_o = {3'b000, double_sp_offset, SP, 3'b011, rd, LOAD};
        illegal_o  = (rd == ZERO);
      end
      5'b10_100: begin
        if (!c[12]) begin
          if (rs2 == ZERO) begin
            expanded_o = {12'h000, rd, 3'b000, ZERO, JALR};
            illegal_o  = (rd == ZERO);
          end else begin
            expanded_o = {7'b0000000, rs2, ZERO, 3'b000, rd, OP};
          end
        end else if (rs2 == ZERO) begin
          if (rd == ZERO) begin
            expanded_o = 32'h0010_0073;
          end else begin
            expanded_o = {12'h000, rd, 3'b000, RA, JALR};
          end
        end else begin
          expanded_o = {7'b0000000, rs2, rd, 3'b000, rd, OP};
        end
      end
      5'b10_101: begin
        expanded_o = {
          3'b000, double_sp_store[8:5], rs2, SP, 3'b011, double_sp_store[4:0], STORE_FP
        };
      end
      5'b10_110: begin
        expanded_o = {4'b0000, word_sp_store[7:5], rs2, SP, 3'b010, word_sp_store[4:0], STORE};
      end
      5'b10_111: begin
        expanded_o = {3'b000, double_sp_store[8:5], rs2, SP, 3'b011, double_sp_store[4:0], STORE};
      end

      // Low bits 11 are no compressed encoding
      default: illegal_o = 1'b1;
    endcase
  end

endmodule : efe_rvc_expand
