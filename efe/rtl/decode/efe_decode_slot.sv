// ============================================================================
// efe_decode_slot.sv : one instruction to one micro-op
// ============================================================================

module efe_decode_slot
  import efe_config_pkg::*;
  import efe_pkg::*;
(
  input  logic    [INSTRUCTION_W-1:0] instruction_i,
  input  offset_t                     offset_i,
  input  logic                        fault_i,
  output uop_t                        uop_o
);

  // --------------------------------------------------------------------------
  // Major opcodes, bits 6:2
  // --------------------------------------------------------------------------
  localparam logic [4:0] LOAD = 5'b00000;
  localparam logic [4:0] LOAD_FP = 5'b00001;
  localparam logic [4:0] MISC_MEM = 5'b00011;
  localparam logic [4:0] OP_IMM = 5'b00100;
  localparam logic [4:0] AUIPC = 5'b00101;
  localparam logic [4:0] OP_IMM_32 = 5'b00110;
  localparam logic [4:0] STORE = 5'b01000;
  localparam logic [4:0] STORE_FP = 5'b01001;
  localparam logic [4:0] AMO = 5'b01011;
  localparam logic [4:0] OP = 5'b01100;
  localparam logic [4:0] LUI = 5'b01101;
  localparam logic [4:0] OP_32 = 5'b01110;
  localparam logic [4:0] MADD = 5'b10000;
  localparam logic [4:0] MSUB = 5'b10001;
  localparam logic [4:0] NMSUB = 5'b10010;
  localparam logic [4:0] NMADD = 5'b10011;
  localparam logic [4:0] OP_FP = 5'b10100;
  localparam logic [4:0] BRANCH = 5'b11000;
  localparam logic [4:0] JALR = 5'b11001;
  localparam logic [4:0] JAL = 5'b11011;
  localparam logic [4:0] SYSTEM = 5'b11100;

  // --------------------------------------------------------------------------
  // Compressed expansion
  // --------------------------------------------------------------------------
  logic                     compressed;
  logic [             31:0] expanded;
  logic                     expand_illegal;
  logic [INSTRUCTION_W-1:0] inst;

  assign compressed = (instruction_i[1:0] != 2'b11);

  efe_rvc_expand u_expand (
    .compressed_i(instruction_i[15:0]),
    .expanded_o  (expanded),
    .illegal_o   (expand_illegal)
  );

  assign inst = compressed ? expanded : instruction_i;

  // --------------------------------------------------------------------------
  // Fields
  // --------------------------------------------------------------------------
  logic [ 4:0] opcode;
  logic [ 4:0] rd;
  logic [ 4:0] rs1;
  logic [ 4:0] rs2;
  logic [ 4:0] rs3;
  logic [ 2:0] funct3;
  logic [ 6:0] funct7;
  logic [ 4:0] funct5;

  logic [31:0] imm_i;
  logic [31:0] imm_s;
  logic [31:0] imm_b;
  logic [31:0] imm_u;
  logic [31:0] imm_j;

  logic        rm_legal;
  logic        fmt_legal;

  assign opcode    = inst[6:2];
  assign rd        = inst[11:7];
  assign rs1       = inst[19:15];
  assign rs2       = inst[24:20];
  assign rs3       = inst[31:27];
  assign funct3    = inst[14:12];
  assign funct7    = inst[31:25];
  assign funct5    = inst[31:27];

  assign imm_i     = {{20{inst[31]}}, inst[31:20]};
  assign imm_s     = {{20{inst[31]}}, inst[31:25], inst[11:7]};
  assign imm_b     = {{19{inst[31]}}, inst[31], inst[7], inst[30:25], inst[11:8], 1'b0};
  assign imm_u     = {inst[31:12], 12'h000};
  assign imm_j     = {{11{inst[31]}}, inst[31], inst[19:12], inst[20], inst[30:21], 1'b0};

  assign rm_legal  = (funct3 != 3'b101) && (funct3 != 3'b110);
  assign fmt_legal = (inst[26:25] == 2'b00) || (inst[26:25] == 2'b01);

  function automatic register_t integer_register(logic [4:0] number);
    register_t register;
    register.kind  = (number == '0) ? REGISTER_NONE : REGISTER_INTEGER;
    register.index = number;
    return register;
  endfunction

  function automatic register_t float_register(logic [4:0] number);
    register_t register;
    register.kind  = REGISTER_FLOAT;
    register.index = number;
    return register;
  endfunction

  function automatic logic link(logic [4:0] number);
    return (number == 5'd1) || (number == 5'd5);
  endfunction

  // ALU operation of funct3, with bit 30 choosing SUB and SRA
  function automatic logic [4:0] alu_op(logic [2:0] funct, logic alternate);
    case (funct)
      3'b000:  return alternate ? OP_SUB : OP_ADD;
      3'b001:  return OP_SLL;
      3'b010:  return OP_SLT;
      3'b011:  return OP_SLTU;
      3'b100:  return OP_XOR;
      3'b101:  return alternate ? OP_SRA : OP_SRL;
      3'b110:  return OP_OR;
      default: return OP_AND;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------
  uop_t decoded;
  logic illegal;

  always_comb begin
    decoded             = '0;
    decoded.branch_kind = KIND_NONE;
    illegal             = 1'b0;

    case (opcode)

      // Upper immediates
      LUI, AUIPC: begin
        decoded.unit          = UNIT_ALU;
        decoded.op            = (opcode == LUI) ? OP_LUI : OP_AUIPC;
        decoded.destination   = integer_register(rd);
        decoded.use_immediate = 1'b1;
        decoded.immediate     = imm_u;
      end

      // Register-immediate
      OP_IMM: begin
        decoded.unit          = UNIT_ALU;
        decoded.op            = alu_op(funct3, inst[30]);
        decoded.destination   = integer_register(rd);
        decoded.source1       = integer_register(rs1);
        decoded.use_immediate = 1'b1;
        decoded.immediate     = imm_i;
        if (funct3 == 3'b001) begin
          illegal           = (inst[31:26] != 6'b000000);
          decoded.immediate = {26'b0, inst[25:20]};
        end else if (funct3 == 3'b101) begin
          illegal           = (inst[31:26] != 6'b000000) && (inst[31:26] != 6'b010000);
          decoded.immediate = {26'b0, inst[25:20]};
        end else begin
          decoded.op = alu_op(funct3, 1'b0);
        end
      end

      OP_IMM_32: begin
        decoded.unit          = UNIT_ALU;
        decoded.op            = alu_op(funct3, inst[30]);
        decoded.word          = 1'b1;
        decoded.destination   = integer_register(rd);
        decoded.source1       = integer_register(rs1);
        decoded.use_immediate = 1'b1;
        case (funct3)
          3'b000: begin
            decoded.op        = OP_ADD;
            decoded.immediate = imm_i;
          end
          3'b001: begin
            illegal           = (funct7 != 7'b0000000);
            decoded.immediate = {27'b0, inst[24:20]};
          end
          3'b101: begin
            illegal           = (funct7 != 7'b0000000) && (funct7 != 7'b0100000);
            decoded.immediate = {27'b0, inst[24:20]};
          end
          default: illegal = 1'b1;
        endcase
      end

      // Register-register
      OP, OP_32: begin
        decoded.word        = (opcode == OP_32);
        decoded.destination = integer_register(rd);
        decoded.source1     = integer_register(rs1);
        decoded.source2     = integer_register(rs2);
        if (funct7 == 7'b0000001) begin
          decoded.unit = funct3[2] ? UNIT_DIVIDE : UNIT_MULTIPLY;
          decoded.op   = {2'b00, funct3};
          illegal      = (opcode == OP_32) && (funct3 != 3'b000) && !funct3[2];
        end else begin
          decoded.unit = UNIT_ALU;
          decoded.op   = alu_op(funct3, inst[30]);
          if (opcode == OP) begin
            illegal = (funct7 != 7'b0000000) &&
                      !((funct7 == 7'b0100000) && ((funct3 == 3'b000) || (funct3 == 3'b101)));
          end else begin
            illegal = !((funct3 == 3'b000) || (funct3 == 3'b001) || (funct3 == 3'b101)) ||
                      ((funct7 != 7'b0000000) &&
                       !((funct7 == 7'b0100000) && ((funct3 == 3'b000) || (funct3 == 3'b101))));
          end
        end
      end

      // Control transfers
      BRANCH: begin
        decoded.unit          = UNIT_BRANCH;
        decoded.op            = {2'b00, funct3};
        decoded.source1       = integer_register(rs1);
        decoded.source2       = integer_register(rs2);
        decoded.use_immediate = 1'b1;
        decoded.immediate     = imm_b;
        decoded.branch_kind   = KIND_CONDITIONAL;
        illegal               = (funct3 == 3'b010) || (funct3 == 3'b011);
      end

      JAL: begin
        decoded.unit          = UNIT_BRANCH;
        decoded.op            = OP_JAL;
        decoded.destination   = integer_register(rd);
        decoded.use_immediate = 1'b1;
        decoded.immediate     = imm_j;
        decoded.branch_kind   = link(rd) ? KIND_CALL : KIND_JUMP;
      end

      JALR: begin
        decoded.unit          = UNIT_BRANCH;
        decoded.op            = OP_JALR;
        decoded.destination   = integer_register(rd);
        decoded.source1       = integer_register(rs1);
        decoded.use_immediate = 1'b1;
        decoded.immediate     = imm_i;
        if (link(rd)) begin
          decoded.branch_kind = KIND_CALL;
        end else if (link(rs1)) begin
          decoded.branch_kind = KIND_RETURN;
        end else begin
          decoded.branch_kind = KIND_INDIRECT;
        end
        illegal = (funct3 != 3'b000);
      end

      // Memory
      LOAD: begin
        decoded.unit          = UNIT_LOAD;
        decoded.op            = OP_MEMORY;
        decoded.size          = funct3[1:0];
        decoded.unsigned_op   = funct3[2];
        decoded.destination   = integer_register(rd);
        decoded.source1       = integer_register(rs1);
        decoded.use_immediate = 1'b1;
        decoded.immediate     = imm_i;
        illegal               = (funct3 == 3'b111);
      end

      LOAD_FP: begin
        decoded.unit          = UNIT_LOAD;
        decoded.op            = OP_MEMORY;
        decoded.size          = funct3[1:0];
        decoded.destination   = float_register(rd);
        decoded.source1       = integer_register(rs1);
        decoded.use_immediate = 1'b1;
        decoded.immediate     = imm_i;
        illegal               = (funct3 != 3'b010) && (funct3 != 3'b011);
      end

      STORE: begin
        decoded.unit          = UNIT_STORE;
        decoded.op            = OP_MEMORY;
        decoded.size          = funct3[1:0];
        decoded.source1       = integer_register(rs1);
        decoded.source2       = integer_register(rs2);
        decoded.use_immediate = 1'b1;
        decoded.immediate     = imm_s;
        illegal               = funct3[2];
      end

      STORE_FP: begin
        decoded.unit          = UNIT_STORE;
        decoded.op            = OP_MEMORY;
        decoded.size          = funct3[1:0];
        decoded.source1       = integer_register(rs1);
        decoded.source2       = float_register(rs2);
        decoded.use_immediate = 1'b1;
        decoded.immediate     = imm_s;
        illegal               = (funct3 != 3'b010) && (funct3 != 3'b011);
      end

      AMO: begin
        decoded.unit        = UNIT_ATOMIC;
        decoded.size        = funct3[1:0];
        decoded.ordering    = inst[26:25];
        decoded.destination = integer_register(rd);
        decoded.source1     = integer_register(rs1);
        decoded.source2     = integer_register(rs2);
        illegal             = (funct3 != 3'b010) && (funct3 != 3'b011);
        case (funct5)
          5'b00010: begin
            decoded.op      = OP_LR;
            decoded.source2 = '0;
            illegal         = illegal || (rs2 != '0);
          end
          5'b00011: decoded.op = OP_SC;
          5'b00001: decoded.op = OP_AMOSWAP;
          5'b00000: decoded.op = OP_AMOADD;
          5'b00100: decoded.op = OP_AMOXOR;
          5'b01100: decoded.op = OP_AMOAND;
          5'b01000: decoded.op = OP_AMOOR;
          5'b10000: decoded.op = OP_AMOMIN;
          5'b10100: decoded.op = OP_AMOMAX;
          5'b11000: decoded.op = OP_AMOMINU;
          5'b11100: decoded.op = OP_AMOMAXU;
          default:  illegal = 1'b1;
        endcase
      end

      // Fused multiply-add
      MADD, MSUB, NMSUB, NMADD: begin
        decoded.unit        = UNIT_FLOAT;
        decoded.op          = OP_FMADD + {3'b000, opcode[1:0]};
        decoded.double_op   = inst[25];
        decoded.rounding    = funct3;
        decoded.destination = float_register(rd);
        decoded.source1     = float_register(rs1);
        decoded.source2     = float_register(rs2);
        decoded.source3     = float_register(rs3);
        illegal             = !fmt_legal || !rm_legal;
      end

      OP_FP: begin
        decoded.unit        = UNIT_FLOAT;
        decoded.double_op   = inst[25];
        decoded.destination = float_register(rd);
        decoded.source1     = float_register(rs1);
        decoded.source2     = float_register(rs2);
        illegal             = !fmt_legal;
        case (funct5)
          5'b00000, 5'b00001, 5'b00010, 5'b00011: begin
            decoded.op       = {3'b000, funct5[1:0]};
            decoded.rounding = funct3;
            illegal          = illegal || !rm_legal;
          end
          5'b01011: begin
            decoded.op       = OP_FSQRT;
            decoded.rounding = funct3;
            decoded.source2  = '0;
            illegal          = illegal || !rm_legal || (rs2 != '0);
          end
          5'b00100: begin
            decoded.op = OP_FSGNJ + {3'b000, funct3[1:0]};
            illegal    = illegal || (funct3[2] || (funct3[1:0] == 2'b11));
          end
          5'b00101: begin
            decoded.op = funct3[0] ? OP_FMAX : OP_FMIN;
            illegal    = illegal || (funct3[2:1] != 2'b00);
          end
          5'b01000: begin
            decoded.op       = OP_FCVT_FF;
            decoded.rounding = funct3;
            decoded.source2  = '0;
            illegal          = illegal || !rm_legal || (rs2 != {4'b0000, !inst[25]});
          end
          5'b11000: begin
            decoded.op          = OP_FCVT_FI;
            decoded.size        = {1'b1, rs2[1]};
            decoded.unsigned_op = rs2[0];
            decoded.rounding    = funct3;
            decoded.destination = integer_register(rd);
            decoded.source2     = '0;
            illegal             = illegal || !rm_legal || (rs2[4:2] != 3'b000);
          end
          5'b11010: begin
            decoded.op          = OP_FCVT_IF;
            decoded.size        = {1'b1, rs2[1]};
            decoded.unsigned_op = rs2[0];
            decoded.rounding    = funct3;
            decoded.source1     = integer_register(rs1);
            decoded.source2     = '0;
            illegal             = illegal || !rm_legal || (rs2[4:2] != 3'b000);
          end
          5'b11100: begin
            decoded.op          = funct3[0] ? OP_FCLASS : OP_FMV_FI;
            decoded.destination = integer_register(rd);
            decoded.source2     = '0;
            illegal             = illegal || (funct3[2:1] != 2'b00) || (rs2 != '0);
          end
          5'b11110: begin
            decoded.op      = OP_FMV_IF;
            decoded.source1 = integer_register(rs1);
            decoded.source2 = '0;
            illegal         = illegal || (funct3 != 3'b000) || (rs2 != '0);
          end
          5'b10100: begin
            decoded.destination = integer_register(rd);
            case (funct3)
              3'b010:  decoded.op = OP_FEQ;
              3'b001:  decoded.op = OP_FLT;
              3'b000:  decoded.op = OP_FLE;
              default: illegal = 1'b1;
            endcase
          end
          default: illegal = 1'b1;
        endcase
      end

      // Fences
      MISC_MEM: begin
        decoded.unit = UNIT_FENCE;
        if (funct3 == 3'b000) begin
          decoded.op        = OP_FENCE;
          decoded.immediate = {20'h00000, inst[31:20]};
        end else if (funct3 == 3'b001) begin
          decoded.op = OP_FENCE_I;
        end else begin
          illegal = 1'b1;
        end
      end

      // System and CSR
      SYSTEM: begin
        if (funct3[1:0] != 2'b00) begin
          decoded.unit          = UNIT_CSR;
          decoded.op            = {2'b00, funct3};
          decoded.destination   = integer_register(rd);
          decoded.use_immediate = 1'b1;
          if (funct3[2]) begin
            decoded.immediate = {15'h0000, rs1, inst[31:20]};
          end else begin
            decoded.source1   = integer_register(rs1);
            decoded.immediate = {20'h00000, inst[31:20]};
          end
        end else begin
          decoded.unit = UNIT_SYSTEM;
          if (funct3 == 3'b000 && rd == '0 && funct7 == 7'b0001001) begin
            decoded.op      = OP_SFENCE_VMA;
            decoded.source1 = integer_register(rs1);
            decoded.source2 = integer_register(rs2);
          end else begin
            case (inst)
              32'h0000_0073: decoded.op = OP_ECALL;
              32'h0010_0073: decoded.op = OP_EBREAK;
              32'h3020_0073: decoded.op = OP_MRET;
              32'h1020_0073: decoded.op = OP_SRET;
              32'h1050_0073: decoded.op = OP_WFI;
              default:       illegal = 1'b1;
            endcase
          end
        end
      end

      default: illegal = 1'b1;
    endcase

    if (compressed && expand_illegal) begin
      illegal = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Micro-op
  // --------------------------------------------------------------------------
  // A fetch fault never read the bits, so its micro-op is zero.
  always_comb begin
    if (fault_i) begin
      uop_o = '0;
    end else if (illegal) begin
      uop_o             = '0;
      uop_o.unit        = UNIT_ILLEGAL;
      uop_o.immediate   = compressed ? {16'h0000, instruction_i[15:0]} : instruction_i;
      uop_o.branch_kind = KIND_NONE;
      uop_o.compressed  = compressed;
    end else begin
      uop_o            = decoded;
      uop_o.compressed = compressed;
    end
    uop_o.offset = offset_i;
  end

endmodule : efe_decode_slot
