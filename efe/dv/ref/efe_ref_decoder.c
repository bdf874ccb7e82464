/* ========================================================================== */
/* efe_ref_decoder.c : RV64GC reference decoder into micro-op fields          */
/* ========================================================================== */

#include <stdint.h>
#include <string.h>

#include "efe_isa.h"
#include "efe_ref_decoder.h"

#ifdef EFE_REF_NO_SVDPI
typedef uint32_t svBitVecVal;
#else
#include "svdpi.h"
#endif

#ifdef __cplusplus
extern "C" {
#endif

/* -------------------------------------------------------------------------- */
/* Micro-op encodings                                                         */
/* -------------------------------------------------------------------------- */
/* Values of unit_e, branch_kind_e, register_class_e and the OP_* codes */
enum {
  UNIT_ALU      = 0,
  UNIT_BRANCH   = 1,
  UNIT_MULTIPLY = 2,
  UNIT_DIVIDE   = 3,
  UNIT_LOAD     = 4,
  UNIT_STORE    = 5,
  UNIT_ATOMIC   = 6,
  UNIT_FLOAT    = 7,
  UNIT_CSR      = 8,
  UNIT_SYSTEM   = 9,
  UNIT_FENCE    = 10,
  UNIT_ILLEGAL  = 15
};

enum {
  BRANCH_CONDITIONAL = 0,
  BRANCH_JUMP        = 1,
  BRANCH_INDIRECT    = 2,
  BRANCH_CALL        = 3,
  BRANCH_RETURN      = 4,
  BRANCH_NONE        = 7
};

enum {
  CLASS_NONE    = 0,
  CLASS_INTEGER = 1,
  CLASS_FLOAT   = 2
};

enum {
  OP_ADD = 0, OP_SUB = 1, OP_SLL = 2, OP_SLT = 3, OP_SLTU = 4, OP_XOR = 5, OP_SRL = 6,
  OP_SRA = 7, OP_OR = 8, OP_AND = 9, OP_LUI = 10, OP_AUIPC = 11
};

enum {
  OP_BEQ = 0, OP_BNE = 1, OP_BLT = 4, OP_BGE = 5, OP_BLTU = 6, OP_BGEU = 7, OP_JAL = 8,
  OP_JALR = 9
};

enum {
  OP_MUL = 0, OP_MULH = 1, OP_MULHSU = 2, OP_MULHU = 3, OP_DIV = 4, OP_DIVU = 5, OP_REM = 6,
  OP_REMU = 7
};

enum {
  OP_LR = 0, OP_SC = 1, OP_AMOSWAP = 2, OP_AMOADD = 3, OP_AMOXOR = 4, OP_AMOAND = 5,
  OP_AMOOR = 6, OP_AMOMIN = 7, OP_AMOMAX = 8, OP_AMOMINU = 9, OP_AMOMAXU = 10
};

enum {
  OP_FADD = 0, OP_FSUB = 1, OP_FMUL = 2, OP_FDIV = 3, OP_FSQRT = 4, OP_FSGNJ = 5,
  OP_FSGNJN = 6, OP_FSGNJX = 7, OP_FMIN = 8, OP_FMAX = 9, OP_FCVT_FF = 10, OP_FCVT_FI = 11,
  OP_FCVT_IF = 12, OP_FMV_FI = 13, OP_FMV_IF = 14, OP_FEQ = 15, OP_FLT = 16, OP_FLE = 17,
  OP_FCLASS = 18, OP_FMADD = 19, OP_FMSUB = 20, OP_FNMSUB = 21, OP_FNMADD = 22
};

enum {
  OP_ECALL = 0, OP_EBREAK = 1, OP_MRET = 2, OP_SRET = 3, OP_WFI = 4, OP_SFENCE_VMA = 5
};

enum {
  OP_FENCE = 0, OP_FENCE_I = 1
};

/* -------------------------------------------------------------------------- */
/* Operand formats                                                            */
/* -------------------------------------------------------------------------- */
typedef enum {
  FORMAT_UPPER,        /* rd, U-immediate */
  FORMAT_IMMEDIATE,    /* rd, rs1, I-immediate */
  FORMAT_SHIFT64,      /* rd, rs1, 6-bit shift amount */
  FORMAT_SHIFT32,      /* rd, rs1, 5-bit shift amount */
  FORMAT_REGISTER,     /* rd, rs1, rs2 */
  FORMAT_BRANCH,       /* rs1, rs2, B-offset */
  FORMAT_JAL,          /* rd, J-offset */
  FORMAT_JALR,         /* rd, rs1, I-immediate */
  FORMAT_LOAD,         /* rd, rs1, I-immediate */
  FORMAT_LOAD_FP,      /* F rd, rs1, I-immediate */
  FORMAT_STORE,        /* rs1, rs2, S-immediate */
  FORMAT_STORE_FP,     /* rs1, F rs2, S-immediate */
  FORMAT_LR,           /* rd, rs1 */
  FORMAT_AMO,          /* rd, rs1, rs2 */
  FORMAT_FP3,          /* F rd, F rs1, F rs2 */
  FORMAT_FP2,          /* F rd, F rs1 */
  FORMAT_FP_TO_X,      /* rd, F rs1 */
  FORMAT_FP_COMPARE,   /* rd, F rs1, F rs2 */
  FORMAT_X_TO_FP,      /* F rd, rs1 */
  FORMAT_FUSED,        /* F rd, F rs1, F rs2, F rs3 */
  FORMAT_CSR,          /* rd, rs1, CSR number */
  FORMAT_CSR_IMMEDIATE,/* rd, CSR number and uimm */
  FORMAT_SFENCE,       /* rs1, rs2 */
  FORMAT_FENCE,        /* inst[31:20] */
  FORMAT_NONE
} format_t;

/* Pattern flags */
#define WORD       0x01u  /* W form */
#define ROUNDING   0x02u  /* has an rm field */
#define FP_FORMAT  0x04u  /* double_op from inst[25] */
#define CONVERSION 0x08u  /* size and unsigned_op from rs2 */
#define ACCESS     0x10u  /* size (and unsigned_op for loads) from funct3 */

typedef struct {
  uint32_t mask;
  uint32_t match;
  uint8_t  unit;
  uint8_t  op;
  uint8_t  format;
  uint8_t  flags;
} pattern_t;

/* -------------------------------------------------------------------------- */
/* 32-bit encodings                                                           */
/* -------------------------------------------------------------------------- */
#define MASK_OPCODE  0x0000007Fu
#define MASK_FUNCT3  0x0000707Fu
#define MASK_FUNCT7  0xFE00707Fu
#define MASK_FUNCT6  0xFC00707Fu
#define MASK_AMO     0xF800707Fu
#define MASK_LR      0xF9F0707Fu
#define MASK_FP_RM   0xFE00007Fu
#define MASK_FP_RS2  0xFFF0007Fu
#define MASK_FP_BOTH 0xFFF0707Fu
#define MASK_FUSED   0x0600007Fu
#define MASK_ALL     0xFFFFFFFFu
#define MASK_SFENCE  0xFE007FFFu

static const pattern_t patterns[] = {
  /* RV64I */
  {MASK_OPCODE, 0x00000037, UNIT_ALU,      OP_LUI,    FORMAT_UPPER,     0},
  {MASK_OPCODE, 0x00000017, UNIT_ALU,      OP_AUIPC,  FORMAT_UPPER,     0},
  {MASK_OPCODE, 0x0000006F, UNIT_BRANCH,   OP_JAL,    FORMAT_JAL,       0},
  {MASK_FUNCT3, 0x00000067, UNIT_BRANCH,   OP_JALR,   FORMAT_JALR,      0},
  {MASK_FUNCT3, 0x00000063, UNIT_BRANCH,   OP_BEQ,    FORMAT_BRANCH,    0},
  {MASK_FUNCT3, 0x00001063, UNIT_BRANCH,   OP_BNE,    FORMAT_BRANCH,    0},
  {MASK_FUNCT3, 0x00004063, UNIT_BRANCH,   OP_BLT,    FORMAT_BRANCH,    0},
  {MASK_FUNCT3, 0x00005063, UNIT_BRANCH,   OP_BGE,    FORMAT_BRANCH,    0},
  {MASK_FUNCT3, 0x00006063, UNIT_BRANCH,   OP_BLTU,   FORMAT_BRANCH,    0},
  {MASK_FUNCT3, 0x00007063, UNIT_BRANCH,   OP_BGEU,   FORMAT_BRANCH,    0},
  {MASK_FUNCT3, 0x00000003, UNIT_LOAD,     0,         FORMAT_LOAD,      ACCESS},
  {MASK_FUNCT3, 0x00001003, UNIT_LOAD,     0,         FORMAT_LOAD,      ACCESS},
  {MASK_FUNCT3, 0x00002003, UNIT_LOAD,     0,         FORMAT_LOAD,      ACCESS},
  {MASK_FUNCT3, 0x00003003, UNIT_LOAD,     0,         FORMAT_LOAD,      ACCESS},
  {MASK_FUNCT3, 0x00004003, UNIT_LOAD,     0,         FORMAT_LOAD,      ACCESS},
  {MASK_FUNCT3, 0x00005003, UNIT_LOAD,     0,         FORMAT_LOAD,      ACCESS},
  {MASK_FUNCT3, 0x00006003, UNIT_LOAD,     0,         FORMAT_LOAD,      ACCESS},
  {MASK_FUNCT3, 0x00000023, UNIT_STORE,    0,         FORMAT_STORE,     ACCESS},
  {MASK_FUNCT3, 0x00001023, UNIT_STORE,    0,         FORMAT_STORE,     ACCESS},
  {MASK_FUNCT3, 0x00002023, UNIT_STORE,    0,         FORMAT_STORE,     ACCESS},
  {MASK_FUNCT3, 0x00003023, UNIT_STORE,    0,         FORMAT_STORE,     ACCESS},
  {MASK_FUNCT3, 0x00000013, UNIT_ALU,      OP_ADD,    FORMAT_IMMEDIATE, 0},
  {MASK_FUNCT3, 0x00002013, UNIT_ALU,      OP_SLT,    FORMAT_IMMEDIATE, 0},
  {MASK_FUNCT3, 0x00003013, UNIT_ALU,      OP_SLTU,   FORMAT_IMMEDIATE, 0},
  {MASK_FUNCT3, 0x00004013, UNIT_ALU,      OP_XOR,    FORMAT_IMMEDIATE, 0},
  {MASK_FUNCT3, 0x00006013, UNIT_ALU,      OP_OR,     FORMAT_IMMEDIATE, 0},
  {MASK_FUNCT3, 0x00007013, UNIT_ALU,      OP_AND,    FORMAT_IMMEDIATE, 0},
  {MASK_FUNCT6, 0x00001013, UNIT_ALU,      OP_SLL,    FORMAT_SHIFT64,   0},
  {MASK_FUNCT6, 0x00005013, UNIT_ALU,      OP_SRL,    FORMAT_SHIFT64,   0},
  {MASK_FUNCT6, 0x40005013, UNIT_ALU,      OP_SRA,    FORMAT_SHIFT64,   0},
  {MASK_FUNCT3, 0x0000001B, UNIT_ALU,      OP_ADD,    FORMAT_IMMEDIATE, WORD},
  {MASK_FUNCT7, 0x0000101B, UNIT_ALU,      OP_SLL,    FORMAT_SHIFT32,   WORD},
  {MASK_FUNCT7, 0x0000501B, UNIT_ALU,      OP_SRL,    FORMAT_SHIFT32,   WORD},
  {MASK_FUNCT7, 0x4000501B, UNIT_ALU,      OP_SRA,    FORMAT_SHIFT32,   WORD},
  {MASK_FUNCT7, 0x00000033, UNIT_ALU,      OP_ADD,    FORMAT_REGISTER,  0},
  {MASK_FUNCT7, 0x40000033, UNIT_ALU,      OP_SUB,    FORMAT_REGISTER,  0},
  {MASK_FUNCT7, 0x00001033, UNIT_ALU,      OP_SLL,    FORMAT_REGISTER,  0},
  {MASK_FUNCT7, 0x00002033, UNIT_ALU,      OP_SLT,    FORMAT_REGISTER,  0},
  {MASK_FUNCT7, 0x00003033, UNIT_ALU,      OP_SLTU,   FORMAT_REGISTER,  0},
  {MASK_FUNCT7, 0x00004033, UNIT_ALU,      OP_XOR,    FORMAT_REGISTER,  0},
  {MASK_FUNCT7, 0x00005033, UNIT_ALU,      OP_SRL,    FORMAT_REGISTER,  0},
  {MASK_FUNCT7, 0x40005033, UNIT_ALU,      OP_SRA,    FORMAT_REGISTER,  0},
  {MASK_FUNCT7, 0x00006033, UNIT_ALU,      OP_OR,     FORMAT_REGISTER,  0},
  {MASK_FUNCT7, 0x00007033, UNIT_ALU,      OP_AND,    FORMAT_REGISTER,  0},
  {MASK_FUNCT7, 0x0000003B, UNIT_ALU,      OP_ADD,    FORMAT_REGISTER,  WORD},
  {MASK_FUNCT7, 0x4000003B, UNIT_ALU,      OP_SUB,    FORMAT_REGISTER,  WORD},
  {MASK_FUNCT7, 0x0000103B, UNIT_ALU,      OP_SLL,    FORMAT_REGISTER,  WORD},
  {MASK_FUNCT7, 0x0000503B, UNIT_ALU,      OP_SRL,    FORMAT_REGISTER,  WORD},
  {MASK_FUNCT7, 0x4000503B, UNIT_ALU,      OP_SRA,    FORMAT_REGISTER,  WORD},
  {MASK_FUNCT3, 0x0000000F, UNIT_FENCE,    OP_FENCE,  FORMAT_FENCE,     0},
  {MASK_FUNCT3, 0x0000100F, UNIT_FENCE,    OP_FENCE_I, FORMAT_NONE,     0},

  /* Privileged */
  {MASK_ALL,    0x00000073, UNIT_SYSTEM,   OP_ECALL,  FORMAT_NONE,      0},
  {MASK_ALL,    0x00100073, UNIT_SYSTEM,   OP_EBREAK, FORMAT_NONE,      0},
  {MASK_ALL,    0x30200073, UNIT_SYSTEM,   OP_MRET,   FORMAT_NONE,      0},
  {MASK_ALL,    0x10200073, UNIT_SYSTEM,   OP_SRET,   FORMAT_NONE,      0},
  {MASK_ALL,    0x10500073, UNIT_SYSTEM,   OP_WFI,    FORMAT_NONE,      0},
  {MASK_SFENCE, 0x12000073, UNIT_SYSTEM,   OP_SFENCE_VMA, FORMAT_SFENCE, 0},

  /* Zicsr */
  {MASK_FUNCT3, 0x00001073, UNIT_CSR,      1,         FORMAT_CSR,       0},
  {MASK_FUNCT3, 0x00002073, UNIT_CSR,      2,         FORMAT_CSR,       0},
  {MASK_FUNCT3, 0x00003073, UNIT_CSR,      3,         FORMAT_CSR,       0},
  {MASK_FUNCT3, 0x00005073, UNIT_CSR,      5,         FORMAT_CSR_IMMEDIATE, 0},
  {MASK_FUNCT3, 0x00006073, UNIT_CSR,      6,         FORMAT_CSR_IMMEDIATE, 0},
  {MASK_FUNCT3, 0x00007073, UNIT_CSR,      7,         FORMAT_CSR_IMMEDIATE, 0},

  /* M */
  {MASK_FUNCT7, 0x02000033, UNIT_MULTIPLY, OP_MUL,    FORMAT_REGISTER,  0},
  {MASK_FUNCT7, 0x02001033, UNIT_MULTIPLY, OP_MULH,   FORMAT_REGISTER,  0},
  {MASK_FUNCT7, 0x02002033, UNIT_MULTIPLY, OP_MULHSU, FORMAT_REGISTER,  0},
  {MASK_FUNCT7, 0x02003033, UNIT_MULTIPLY, OP_MULHU,  FORMAT_REGISTER,  0},
  {MASK_FUNCT7, 0x02004033, UNIT_DIVIDE,   OP_DIV,    FORMAT_REGISTER,  0},
  {MASK_FUNCT7, 0x02005033, UNIT_DIVIDE,   OP_DIVU,   FORMAT_REGISTER,  0},
  {MASK_FUNCT7, 0x02006033, UNIT_DIVIDE,   OP_REM,    FORMAT_REGISTER,  0},
  {MASK_FUNCT7, 0x02007033, UNIT_DIVIDE,   OP_REMU,   FORMAT_REGISTER,  0},
  {MASK_FUNCT7, 0x0200003B, UNIT_MULTIPLY, OP_MUL,    FORMAT_REGISTER,  WORD},
  {MASK_FUNCT7, 0x0200403B, UNIT_DIVIDE,   OP_DIV,    FORMAT_REGISTER,  WORD},
  {MASK_FUNCT7, 0x0200503B, UNIT_DIVIDE,   OP_DIVU,   FORMAT_REGISTER,  WORD},
  {MASK_FUNCT7, 0x0200603B, UNIT_DIVIDE,   OP_REM,    FORMAT_REGISTER,  WORD},
  {MASK_FUNCT7, 0x0200703B, UNIT_DIVIDE,   OP_REMU,   FORMAT_REGISTER,  WORD},

  /* A, word then double */
  {MASK_LR,     0x1000202F, UNIT_ATOMIC,   OP_LR,      FORMAT_LR,       ACCESS},
  {MASK_AMO,    0x1800202F, UNIT_ATOMIC,   OP_SC,      FORMAT_AMO,      ACCESS},
  {MASK_AMO,    0x0800202F, UNIT_ATOMIC,   OP_AMOSWAP, FORMAT_AMO,      ACCESS},
  {MASK_AMO,    0x0000202F, UNIT_ATOMIC,   OP_AMOADD,  FORMAT_AMO,      ACCESS},
  {MASK_AMO,    0x2000202F, UNIT_ATOMIC,   OP_AMOXOR,  FORMAT_AMO,      ACCESS},
  {MASK_AMO,    0x6000202F, UNIT_ATOMIC,   OP_AMOAND,  FORMAT_AMO,      ACCESS},
  {MASK_AMO,    0x4000202F, UNIT_ATOMIC,   OP_AMOOR,   FORMAT_AMO,      ACCESS},
  {MASK_AMO,    0x8000202F, UNIT_ATOMIC,   OP_AMOMIN,  FORMAT_AMO,      ACCESS},
  {MASK_AMO,    0xA000202F, UNIT_ATOMIC,   OP_AMOMAX,  FORMAT_AMO,      ACCESS},
  {MASK_AMO,    0xC000202F, UNIT_ATOMIC,   OP_AMOMINU, FORMAT_AMO,      ACCESS},
  {MASK_AMO,    0xE000202F, UNIT_ATOMIC,   OP_AMOMAXU, FORMAT_AMO,      ACCESS},
  {MASK_LR,     0x1000302F, UNIT_ATOMIC,   OP_LR,      FORMAT_LR,       ACCESS},
  {MASK_AMO,    0x1800302F, UNIT_ATOMIC,   OP_SC,      FORMAT_AMO,      ACCESS},
  {MASK_AMO,    0x0800302F, UNIT_ATOMIC,   OP_AMOSWAP, FORMAT_AMO,      ACCESS},
  {MASK_AMO,    0x0000302F, UNIT_ATOMIC,   OP_AMOADD,  FORMAT_AMO,      ACCESS},
  {MASK_AMO,    0x2000302F, UNIT_ATOMIC,   OP_AMOXOR,  FORMAT_AMO,      ACCESS},
  {MASK_AMO,    0x6000302F, UNIT_ATOMIC,   OP_AMOAND,  FORMAT_AMO,      ACCESS},
  {MASK_AMO,    0x4000302F, UNIT_ATOMIC,   OP_AMOOR,   FORMAT_AMO,      ACCESS},
  {MASK_AMO,    0x8000302F, UNIT_ATOMIC,   OP_AMOMIN,  FORMAT_AMO,      ACCESS},
  {MASK_AMO,    0xA000302F, UNIT_ATOMIC,   OP_AMOMAX,  FORMAT_AMO,      ACCESS},
  {MASK_AMO,    0xC000302F, UNIT_ATOMIC,   OP_AMOMINU, FORMAT_AMO,      ACCESS},
  {MASK_AMO,    0xE000302F, UNIT_ATOMIC,   OP_AMOMAXU, FORMAT_AMO,      ACCESS},

  /* F and D loads and stores */
  {MASK_FUNCT3, 0x00002007, UNIT_LOAD,     0,          FORMAT_LOAD_FP,  ACCESS},
  {MASK_FUNCT3, 0x00003007, UNIT_LOAD,     0,          FORMAT_LOAD_FP,  ACCESS},
  {MASK_FUNCT3, 0x00002027, UNIT_STORE,    0,          FORMAT_STORE_FP, ACCESS},
  {MASK_FUNCT3, 0x00003027, UNIT_STORE,    0,          FORMAT_STORE_FP, ACCESS},

  /* F and D arithmetic, single then double */
  {MASK_FUSED,   0x00000043, UNIT_FLOAT,   OP_FMADD,  FORMAT_FUSED,      ROUNDING | FP_FORMAT},
  {MASK_FUSED,   0x00000047, UNIT_FLOAT,   OP_FMSUB,  FORMAT_FUSED,      ROUNDING | FP_FORMAT},
  {MASK_FUSED,   0x0000004B, UNIT_FLOAT,   OP_FNMSUB, FORMAT_FUSED,      ROUNDING | FP_FORMAT},
  {MASK_FUSED,   0x0000004F, UNIT_FLOAT,   OP_FNMADD, FORMAT_FUSED,      ROUNDING | FP_FORMAT},
  {MASK_FP_RM,   0x00000053, UNIT_FLOAT,   OP_FADD,   FORMAT_FP3,        ROUNDING | FP_FORMAT},
  {MASK_FP_RM,   0x08000053, UNIT_FLOAT,   OP_FSUB,   FORMAT_FP3,        ROUNDING | FP_FORMAT},
  {MASK_FP_RM,   0x10000053, UNIT_FLOAT,   OP_FMUL,   FORMAT_FP3,        ROUNDING | FP_FORMAT},
  {MASK_FP_RM,   0x18000053, UNIT_FLOAT,   OP_FDIV,   FORMAT_FP3,        ROUNDING | FP_FORMAT},
  {MASK_FP_RS2,  0x58000053, UNIT_FLOAT,   OP_FSQRT,  FORMAT_FP2,        ROUNDING | FP_FORMAT},
  {MASK_FUNCT7,  0x20000053, UNIT_FLOAT,   OP_FSGNJ,  FORMAT_FP3,        FP_FORMAT},
  {MASK_FUNCT7,  0x20001053, UNIT_FLOAT,   OP_FSGNJN, FORMAT_FP3,        FP_FORMAT},
  {MASK_FUNCT7,  0x20002053, UNIT_FLOAT,   OP_FSGNJX, FORMAT_FP3,        FP_FORMAT},
  {MASK_FUNCT7,  0x28000053, UNIT_FLOAT,   OP_FMIN,   FORMAT_FP3,        FP_FORMAT},
  {MASK_FUNCT7,  0x28001053, UNIT_FLOAT,   OP_FMAX,   FORMAT_FP3,        FP_FORMAT},
  {MASK_FP_RS2,  0x40100053, UNIT_FLOAT,   OP_FCVT_FF, FORMAT_FP2,       ROUNDING | FP_FORMAT},
  {MASK_FUNCT7,  0xA0002053, UNIT_FLOAT,   OP_FEQ,    FORMAT_FP_COMPARE, FP_FORMAT},
  {MASK_FUNCT7,  0xA0001053, UNIT_FLOAT,   OP_FLT,    FORMAT_FP_COMPARE, FP_FORMAT},
  {MASK_FUNCT7,  0xA0000053, UNIT_FLOAT,   OP_FLE,    FORMAT_FP_COMPARE, FP_FORMAT},
  {MASK_FP_RS2,  0xC0000053, UNIT_FLOAT,   OP_FCVT_FI, FORMAT_FP_TO_X,   ROUNDING | FP_FORMAT | CONVERSION},
  {MASK_FP_RS2,  0xC0100053, UNIT_FLOAT,   OP_FCVT_FI, FORMAT_FP_TO_X,   ROUNDING | FP_FORMAT | CONVERSION},
  {MASK_FP_RS2,  0xC0200053, UNIT_FLOAT,   OP_FCVT_FI, FORMAT_FP_TO_X,   ROUNDING | FP_FORMAT | CONVERSION},
  {MASK_FP_RS2,  0xC0300053, UNIT_FLOAT,   OP_FCVT_FI, FORMAT_FP_TO_X,   ROUNDING | FP_FORMAT | CONVERSION},
  {MASK_FP_RS2,  0xD0000053, UNIT_FLOAT,   OP_FCVT_IF, FORMAT_X_TO_FP,   ROUNDING | FP_FORMAT | CONVERSION},
  {MASK_FP_RS2,  0xD0100053, UNIT_FLOAT,   OP_FCVT_IF, FORMAT_X_TO_FP,   ROUNDING | FP_FORMAT | CONVERSION},
  {MASK_FP_RS2,  0xD0200053, UNIT_FLOAT,   OP_FCVT_IF, FORMAT_X_TO_FP,   ROUNDING | FP_FORMAT | CONVERSION},
  {MASK_FP_RS2,  0xD0300053, UNIT_FLOAT,   OP_FCVT_IF, FORMAT_X_TO_FP,   ROUNDING | FP_FORMAT | CONVERSION},
  {MASK_FP_BOTH, 0xE0000053, UNIT_FLOAT,   OP_FMV_FI, FORMAT_FP_TO_X,    FP_FORMAT},
  {MASK_FP_BOTH, 0xE0001053, UNIT_FLOAT,   OP_FCLASS, FORMAT_FP_TO_X,    FP_FORMAT},
  {MASK_FP_BOTH, 0xF0000053, UNIT_FLOAT,   OP_FMV_IF, FORMAT_X_TO_FP,    FP_FORMAT},

  {MASK_FUSED,   0x02000043, UNIT_FLOAT,   OP_FMADD,  FORMAT_FUSED,      ROUNDING | FP_FORMAT},
  {MASK_FUSED,   0x02000047, UNIT_FLOAT,   OP_FMSUB,  FORMAT_FUSED,      ROUNDING | FP_FORMAT},
  {MASK_FUSED,   0x0200004B, UNIT_FLOAT,   OP_FNMSUB, FORMAT_FUSED,      ROUNDING | FP_FORMAT},
  {MASK_FUSED,   0x0200004F, UNIT_FLOAT,   OP_FNMADD, FORMAT_FUSED,      ROUNDING | FP_FORMAT},
  {MASK_FP_RM,   0x02000053, UNIT_FLOAT,   OP_FADD,   FORMAT_FP3,        ROUNDING | FP_FORMAT},
  {MASK_FP_RM,   0x0A000053, UNIT_FLOAT,   OP_FSUB,   FORMAT_FP3,        ROUNDING | FP_FORMAT},
  {MASK_FP_RM,   0x12000053, UNIT_FLOAT,   OP_FMUL,   FORMAT_FP3,        ROUNDING | FP_FORMAT},
  {MASK_FP_RM,   0x1A000053, UNIT_FLOAT,   OP_FDIV,   FORMAT_FP3,        ROUNDING | FP_FORMAT},
  {MASK_FP_RS2,  0x5A000053, UNIT_FLOAT,   OP_FSQRT,  FORMAT_FP2,        ROUNDING | FP_FORMAT},
  {MASK_FUNCT7,  0x22000053, UNIT_FLOAT,   OP_FSGNJ,  FORMAT_FP3,        FP_FORMAT},
  {MASK_FUNCT7,  0x22001053, UNIT_FLOAT,   OP_FSGNJN, FORMAT_FP3,        FP_FORMAT},
  {MASK_FUNCT7,  0x22002053, UNIT_FLOAT,   OP_FSGNJX, FORMAT_FP3,        FP_FORMAT},
  {MASK_FUNCT7,  0x2A000053, UNIT_FLOAT,   OP_FMIN,   FORMAT_FP3,        FP_FORMAT},
  {MASK_FUNCT7,  0x2A001053, UNIT_FLOAT,   OP_FMAX,   FORMAT_FP3,        FP_FORMAT},
  {MASK_FP_RS2,  0x42000053, UNIT_FLOAT,   OP_FCVT_FF, FORMAT_FP2,       ROUNDING | FP_FORMAT},
  {MASK_FUNCT7,  0xA2002053, UNIT_FLOAT,   OP_FEQ,    FORMAT_FP_COMPARE, FP_FORMAT},
  {MASK_FUNCT7,  0xA2001053, UNIT_FLOAT,   OP_FLT,    FORMAT_FP_COMPARE, FP_FORMAT},
  {MASK_FUNCT7,  0xA2000053, UNIT_FLOAT,   OP_FLE,    FORMAT_FP_COMPARE, FP_FORMAT},
  {MASK_FP_RS2,  0xC2000053, UNIT_FLOAT,   OP_FCVT_FI, FORMAT_FP_TO_X,   ROUNDING | FP_FORMAT | CONVERSION},
  {MASK_FP_RS2,  0xC2100053, UNIT_FLOAT,   OP_FCVT_FI, FORMAT_FP_TO_X,   ROUNDING | FP_FORMAT | CONVERSION},
  {MASK_FP_RS2,  0xC2200053, UNIT_FLOAT,   OP_FCVT_FI, FORMAT_FP_TO_X,   ROUNDING | FP_FORMAT | CONVERSION},
  {MASK_FP_RS2,  0xC2300053, UNIT_FLOAT,   OP_FCVT_FI, FORMAT_FP_TO_X,   ROUNDING | FP_FORMAT | CONVERSION},
  {MASK_FP_RS2,  0xD2000053, UNIT_FLOAT,   OP_FCVT_IF, FORMAT_X_TO_FP,   ROUNDING | FP_FORMAT | CONVERSION},
  {MASK_FP_RS2,  0xD2100053, UNIT_FLOAT,   OP_FCVT_IF, FORMAT_X_TO_FP,   ROUNDING | FP_FORMAT | CONVERSION},
  {MASK_FP_RS2,  0xD2200053, UNIT_FLOAT,   OP_FCVT_IF, FORMAT_X_TO_FP,   ROUNDING | FP_FORMAT | CONVERSION},
  {MASK_FP_RS2,  0xD2300053, UNIT_FLOAT,   OP_FCVT_IF, FORMAT_X_TO_FP,   ROUNDING | FP_FORMAT | CONVERSION},
  {MASK_FP_BOTH, 0xE2000053, UNIT_FLOAT,   OP_FMV_FI, FORMAT_FP_TO_X,    FP_FORMAT},
  {MASK_FP_BOTH, 0xE2001053, UNIT_FLOAT,   OP_FCLASS, FORMAT_FP_TO_X,    FP_FORMAT},
  {MASK_FP_BOTH, 0xF2000053, UNIT_FLOAT,   OP_FMV_IF, FORMAT_X_TO_FP,    FP_FORMAT},
};

#define PATTERN_COUNT (sizeof(patterns) / sizeof(patterns[0]))

/* -------------------------------------------------------------------------- */
/* Field helpers                                                              */
/* -------------------------------------------------------------------------- */
static uint32_t bits_of(uint32_t word, int high, int low) {
  return (word >> low) & ((1u << (high - low + 1)) - 1);
}

static uint32_t sign_extend32(uint32_t value, int width) {
  uint32_t sign = 1u << (width - 1);
  value &= (width == 32) ? 0xFFFFFFFFu : (1u << width) - 1;
  return (value ^ sign) - sign;
}

/* x0 reads as no register at all */
static unsigned integer_register(unsigned number) {
  return number ? (CLASS_INTEGER << 5) | number : 0;
}

static unsigned float_register(unsigned number) {
  return (CLASS_FLOAT << 5) | number;
}

static int is_link(unsigned number) {
  return number == 1 || number == 5;
}

static void set_illegal(efe_ref_uop_t *uop, uint32_t encoding) {
  unsigned compressed = uop->compressed;
  unsigned offset     = uop->offset;
  memset(uop, 0, sizeof(*uop));
  uop->unit        = UNIT_ILLEGAL;
  uop->immediate   = encoding;
  uop->branch_kind = BRANCH_NONE;
  uop->compressed  = compressed;
  uop->offset      = offset;
  uop->illegal     = 1;
}

/* -------------------------------------------------------------------------- */
/* 32-bit decode                                                              */
/* -------------------------------------------------------------------------- */
static void decode_full(uint32_t inst, efe_ref_uop_t *uop) {
  const pattern_t *pattern = NULL;
  unsigned         rd  = bits_of(inst, 11, 7);
  unsigned         rs1 = bits_of(inst, 19, 15);
  unsigned         rs2 = bits_of(inst, 24, 20);
  unsigned         rs3 = bits_of(inst, 31, 27);
  unsigned         rm  = bits_of(inst, 14, 12);
  uint32_t         imm_i = sign_extend32(inst >> 20, 12);
  uint32_t         imm_s = sign_extend32((bits_of(inst, 31, 25) << 5) | rd, 12);
  uint32_t         imm_b = sign_extend32((bits_of(inst, 31, 31) << 12) | (bits_of(inst, 7, 7) << 11) |
                                             (bits_of(inst, 30, 25) << 5) | (bits_of(inst, 11, 8) << 1),
                                         13);
  uint32_t         imm_j = sign_extend32((bits_of(inst, 31, 31) << 20) | (bits_of(inst, 19, 12) << 12) |
                                             (bits_of(inst, 20, 20) << 11) | (bits_of(inst, 30, 21) << 1),
                                         21);

  for (size_t i = 0; i < PATTERN_COUNT; i++) {
    if ((inst & patterns[i].mask) == patterns[i].match) {
      pattern = &patterns[i];
      break;
    }
  }
  if (!pattern || ((pattern->flags & ROUNDING) && (rm == 5 || rm == 6))) {
    set_illegal(uop, inst);
    return;
  }

  uop->unit        = pattern->unit;
  uop->op          = pattern->op;
  uop->branch_kind = BRANCH_NONE;
  if (pattern->flags & WORD) uop->word = 1;
  if (pattern->flags & ROUNDING) uop->rounding = rm;
  if (pattern->flags & FP_FORMAT) uop->double_op = bits_of(inst, 25, 25);
  if (pattern->flags & CONVERSION) {
    uop->size        = 2 + bits_of(inst, 21, 21);
    uop->unsigned_op = bits_of(inst, 20, 20);
  }
  if (pattern->flags & ACCESS) {
    uop->size = bits_of(inst, 13, 12);
    if (pattern->unit == UNIT_LOAD && pattern->format == FORMAT_LOAD) {
      uop->unsigned_op = bits_of(inst, 14, 14);
    }
  }

  switch ((format_t)pattern->format) {
    case FORMAT_UPPER:
      uop->destination   = integer_register(rd);
      uop->immediate     = inst & 0xFFFFF000u;
      uop->use_immediate = 1;
      break;
    case FORMAT_IMMEDIATE:
    case FORMAT_LOAD:
      uop->destination   = integer_register(rd);
      uop->source1       = integer_register(rs1);
      uop->immediate     = imm_i;
      uop->use_immediate = 1;
      break;
    case FORMAT_SHIFT64:
      uop->destination   = integer_register(rd);
      uop->source1       = integer_register(rs1);
      uop->immediate     = bits_of(inst, 25, 20);
      uop->use_immediate = 1;
      break;
    case FORMAT_SHIFT32:
      uop->destination   = integer_register(rd);
      uop->source1       = integer_register(rs1);
      uop->immediate     = bits_of(inst, 24, 20);
      uop->use_immediate = 1;
      break;
    case FORMAT_REGISTER:
    case FORMAT_AMO:
      uop->destination = integer_register(rd);
      uop->source1     = integer_register(rs1);
      uop->source2     = integer_register(rs2);
      break;
    case FORMAT_BRANCH:
      uop->source1       = integer_register(rs1);
      uop->source2       = integer_register(rs2);
      uop->immediate     = imm_b;
      uop->use_immediate = 1;
      uop->branch_kind   = BRANCH_CONDITIONAL;
      break;
    case FORMAT_JAL:
      uop->destination   = integer_register(rd);
      uop->immediate     = imm_j;
      uop->use_immediate = 1;
      uop->branch_kind   = is_link(rd) ? BRANCH_CALL : BRANCH_JUMP;
      break;
    case FORMAT_JALR:
      uop->destination   = integer_register(rd);
      uop->source1       = integer_register(rs1);
      uop->immediate     = imm_i;
      uop->use_immediate = 1;
      uop->branch_kind   = is_link(rd) ? BRANCH_CALL : is_link(rs1) ? BRANCH_RETURN : BRANCH_INDIRECT;
      break;
    case FORMAT_LOAD_FP:
      uop->destination   = float_register(rd);
      uop->source1       = integer_register(rs1);
      uop->immediate     = imm_i;
      uop->use_immediate = 1;
      break;
    case FORMAT_STORE:
      uop->source1       = integer_register(rs1);
      uop->source2       = integer_register(rs2);
      uop->immediate     = imm_s;
      uop->use_immediate = 1;
      break;
    case FORMAT_STORE_FP:
      uop->source1       = integer_register(rs1);
      uop->source2       = float_register(rs2);
      uop->immediate     = imm_s;
      uop->use_immediate = 1;
      break;
    case FORMAT_LR:
      uop->destination = integer_register(rd);
      uop->source1     = integer_register(rs1);
      break;
    case FORMAT_FP3:
      uop->destination = float_register(rd);
      uop->source1     = float_register(rs1);
      uop->source2     = float_register(rs2);
      break;
    case FORMAT_FP2:
      uop->destination = float_register(rd);
      uop->source1     = float_register(rs1);
      break;
    case FORMAT_FP_TO_X:
      uop->destination = integer_register(rd);
      uop->source1     = float_register(rs1);
      break;
    case FORMAT_FP_COMPARE:
      uop->destination = integer_register(rd);
      uop->source1     = float_register(rs1);
      uop->source2     = float_register(rs2);
      break;
    case FORMAT_X_TO_FP:
      uop->destination = float_register(rd);
      uop->source1     = integer_register(rs1);
      break;
    case FORMAT_FUSED:
      uop->destination = float_register(rd);
      uop->source1     = float_register(rs1);
      uop->source2     = float_register(rs2);
      uop->source3     = float_register(rs3);
      break;
    case FORMAT_CSR:
      uop->destination   = integer_register(rd);
      uop->source1       = integer_register(rs1);
      uop->immediate     = inst >> 20;
      uop->use_immediate = 1;
      break;
    case FORMAT_CSR_IMMEDIATE:
      uop->destination   = integer_register(rd);
      uop->immediate     = (inst >> 20) | (rs1 << 12);
      uop->use_immediate = 1;
      break;
    case FORMAT_SFENCE:
      uop->source1 = integer_register(rs1);
      uop->source2 = integer_register(rs2);
      break;
    case FORMAT_FENCE:
      uop->immediate = inst >> 20;
      break;
    case FORMAT_NONE:
      break;
  }
}

/* -------------------------------------------------------------------------- */
/* 16-bit decode                                                              */
/* -------------------------------------------------------------------------- */
/* Each form fills the fields of its 32-bit expansion directly */
static void alu_immediate(efe_ref_uop_t *uop, unsigned op, unsigned rd, unsigned rs1, uint32_t imm,
                          unsigned word) {
  uop->unit          = UNIT_ALU;
  uop->op            = op;
  uop->word          = word;
  uop->destination   = integer_register(rd);
  uop->source1       = integer_register(rs1);
  uop->immediate     = imm;
  uop->use_immediate = 1;
}

static void alu_register(efe_ref_uop_t *uop, unsigned op, unsigned rd, unsigned rs1, unsigned rs2,
                         unsigned word) {
  uop->unit        = UNIT_ALU;
  uop->op          = op;
  uop->word        = word;
  uop->destination = integer_register(rd);
  uop->source1     = integer_register(rs1);
  uop->source2     = integer_register(rs2);
}

static void memory(efe_ref_uop_t *uop, unsigned unit, unsigned size, unsigned data, int fp,
                   unsigned base, uint32_t offset) {
  uop->unit          = unit;
  uop->size          = size;
  uop->source1       = integer_register(base);
  uop->immediate     = offset;
  uop->use_immediate = 1;
  if (unit == UNIT_LOAD) uop->destination = fp ? float_register(data) : integer_register(data);
  else uop->source2 = fp ? float_register(data) : integer_register(data);
}

static void decode_compressed(uint32_t c, efe_ref_uop_t *uop) {
  unsigned quadrant = bits_of(c, 1, 0);
  unsigned funct3   = bits_of(c, 15, 13);
  unsigned rd       = bits_of(c, 11, 7);
  unsigned rs2      = bits_of(c, 6, 2);
  unsigned rd_prime = 8 + bits_of(c, 4, 2);
  unsigned rs1_prime = 8 + bits_of(c, 9, 7);
  uint32_t imm6     = sign_extend32((bits_of(c, 12, 12) << 5) | bits_of(c, 6, 2), 6);
  unsigned shamt    = (bits_of(c, 12, 12) << 5) | bits_of(c, 6, 2);

  uop->branch_kind = BRANCH_NONE;

  if (quadrant == 0) {
    uint32_t word_offset   = (bits_of(c, 5, 5) << 6) | (bits_of(c, 12, 10) << 3) | (bits_of(c, 6, 6) << 2);
    uint32_t double_offset = (bits_of(c, 6, 5) << 6) | (bits_of(c, 12, 10) << 3);
    switch (funct3) {
      case 0: {
        uint32_t imm = (bits_of(c, 10, 7) << 6) | (bits_of(c, 12, 11) << 4) | (bits_of(c, 5, 5) << 3) |
                       (bits_of(c, 6, 6) << 2);
        if (imm == 0) break;
        alu_immediate(uop, OP_ADD, rd_prime, 2, imm, 0);
        return;
      }
      case 1: memory(uop, UNIT_LOAD, 3, rd_prime, 1, rs1_prime, double_offset);  return;
      case 2: memory(uop, UNIT_LOAD, 2, rd_prime, 0, rs1_prime, word_offset);    return;
      case 3: memory(uop, UNIT_LOAD, 3, rd_prime, 0, rs1_prime, double_offset);  return;
      case 5: memory(uop, UNIT_STORE, 3, rd_prime, 1, rs1_prime, double_offset); return;
      case 6: memory(uop, UNIT_STORE, 2, rd_prime, 0, rs1_prime, word_offset);   return;
      case 7: memory(uop, UNIT_STORE, 3, rd_prime, 0, rs1_prime, double_offset); return;
      default: break;
    }
    set_illegal(uop, c);
    return;
  }

  if (quadrant == 1) {
    switch (funct3) {
      case 0: alu_immediate(uop, OP_ADD, rd, rd, imm6, 0); return;
      case 1:
        if (rd == 0) break;
        alu_immediate(uop, OP_ADD, rd, rd, imm6, 1);
        return;
      case 2: alu_immediate(uop, OP_ADD, rd, 0, imm6, 0); return;
      case 3:
        if (rd == 2) {
          uint32_t imm = sign_extend32((bits_of(c, 12, 12) << 9) | (bits_of(c, 4, 3) << 7) |
                                           (bits_of(c, 5, 5) << 6) | (bits_of(c, 2, 2) << 5) |
                                           (bits_of(c, 6, 6) << 4),
                                       10);
          if (imm == 0) break;
          alu_immediate(uop, OP_ADD, 2, 2, imm, 0);
          return;
        }
        if (imm6 == 0) break;
        uop->unit          = UNIT_ALU;
        uop->op            = OP_LUI;
        uop->destination   = integer_register(rd);
        uop->immediate     = imm6 << 12;
        uop->use_immediate = 1;
        return;
      case 4:
        switch (bits_of(c, 11, 10)) {
          case 0: alu_immediate(uop, OP_SRL, rs1_prime, rs1_prime, shamt, 0); return;
          case 1: alu_immediate(uop, OP_SRA, rs1_prime, rs1_prime, shamt, 0); return;
          case 2: alu_immediate(uop, OP_AND, rs1_prime, rs1_prime, imm6, 0);  return;
          default: {
            static const unsigned operations[2][4] = {{OP_SUB, OP_XOR, OP_OR, OP_AND},
                                                      {OP_SUB, OP_ADD, 0, 0}};
            unsigned word      = bits_of(c, 12, 12);
            unsigned selection = bits_of(c, 6, 5);
            if (word && selection > 1) break;
            alu_register(uop, operations[word][selection], rs1_prime, rs1_prime, rd_prime, word);
            return;
          }
        }
        break;
      case 5: {
        uint32_t imm = sign_extend32((bits_of(c, 12, 12) << 11) | (bits_of(c, 8, 8) << 10) |
                                         (bits_of(c, 10, 9) << 8) | (bits_of(c, 6, 6) << 7) |
                                         (bits_of(c, 7, 7) << 6) | (bits_of(c, 2, 2) << 5) |
                                         (bits_of(c, 11, 11) << 4) | (bits_of(c, 5, 3) << 1),
                                     12);
        uop->unit          = UNIT_BRANCH;
        uop->op            = OP_JAL;
        uop->immediate     = imm;
        uop->use_immediate = 1;
        uop->branch_kind   = BRANCH_JUMP;
        return;
      }
      default: {
        uint32_t imm = sign_extend32((bits_of(c, 12, 12) << 8) | (bits_of(c, 6, 5) << 6) |
                                         (bits_of(c, 2, 2) << 5) | (bits_of(c, 11, 10) << 3) |
                                         (bits_of(c, 4, 3) << 1),
                                     9);
        uop->unit          = UNIT_BRANCH;
        uop->op            = funct3 == 6 ? OP_BEQ : OP_BNE;
        uop->source1       = integer_register(rs1_prime);
        uop->immediate     = imm;
        uop->use_immediate = 1;
        uop->branch_kind   = BRANCH_CONDITIONAL;
        return;
      }
    }
    set_illegal(uop, c);
    return;
  }

  switch (funct3) {
    case 0: alu_immediate(uop, OP_SLL, rd, rd, shamt, 0); return;
    case 1:
      memory(uop, UNIT_LOAD, 3, rd, 1, 2,
             (bits_of(c, 4, 2) << 6) | (bits_of(c, 12, 12) << 5) | (bits_of(c, 6, 5) << 3));
      return;
    case 2:
      if (rd == 0) break;
      memory(uop, UNIT_LOAD, 2, rd, 0, 2,
             (bits_of(c, 3, 2) << 6) | (bits_of(c, 12, 12) << 5) | (bits_of(c, 6, 4) << 2));
      return;
    case 3:
      if (rd == 0) break;
      memory(uop, UNIT_LOAD, 3, rd, 0, 2,
             (bits_of(c, 4, 2) << 6) | (bits_of(c, 12, 12) << 5) | (bits_of(c, 6, 5) << 3));
      return;
    case 4:
      if (bits_of(c, 12, 12) == 0) {
        if (rs2 != 0) {
          alu_register(uop, OP_ADD, rd, 0, rs2, 0);
          return;
        }
        if (rd == 0) break;
        uop->unit          = UNIT_BRANCH;
        uop->op            = OP_JALR;
        uop->source1       = integer_register(rd);
        uop->use_immediate = 1;
        uop->branch_kind   = is_link(rd) ? BRANCH_RETURN : BRANCH_INDIRECT;
        return;
      }
      if (rs2 != 0) {
        alu_register(uop, OP_ADD, rd, rd, rs2, 0);
        return;
      }
      if (rd == 0) {
        uop->unit = UNIT_SYSTEM;
        uop->op   = OP_EBREAK;
        return;
      }
      uop->unit          = UNIT_BRANCH;
      uop->op            = OP_JALR;
      uop->destination   = integer_register(1);
      uop->source1       = integer_register(rd);
      uop->use_immediate = 1;
      uop->branch_kind   = BRANCH_CALL;
      return;
    case 5:
      memory(uop, UNIT_STORE, 3, rs2, 1, 2, (bits_of(c, 9, 7) << 6) | (bits_of(c, 12, 10) << 3));
      return;
    case 6:
      memory(uop, UNIT_STORE, 2, rs2, 0, 2, (bits_of(c, 8, 7) << 6) | (bits_of(c, 12, 9) << 2));
      return;
    default:
      memory(uop, UNIT_STORE, 3, rs2, 0, 2, (bits_of(c, 9, 7) << 6) | (bits_of(c, 12, 10) << 3));
      return;
  }
  set_illegal(uop, c);
}

/* -------------------------------------------------------------------------- */
/* Packing                                                                    */
/* -------------------------------------------------------------------------- */
static void put_field(svBitVecVal *vector, unsigned *position, uint32_t value, unsigned width) {
  for (unsigned i = 0; i < width; i++, (*position)++) {
    uint32_t mask = 1u << (*position % 32);
    if ((value >> i) & 1) vector[*position / 32] |= mask;
    else vector[*position / 32] &= ~mask;
  }
}

static unsigned offset_width(int window_bytes) {
  unsigned width = 0;
  while ((2u << width) < (unsigned)window_bytes) width++;
  return width;
}

/* Fields from the least significant, as uop_t places them */
static void pack(const efe_ref_uop_t *uop, unsigned window_width, svBitVecVal *vector) {
  unsigned position = 0;
  put_field(vector, &position, uop->offset, window_width);
  put_field(vector, &position, uop->compressed, 1);
  put_field(vector, &position, uop->branch_kind, 3);
  put_field(vector, &position, uop->immediate, 32);
  put_field(vector, &position, uop->use_immediate, 1);
  put_field(vector, &position, uop->source3, 7);
  put_field(vector, &position, uop->source2, 7);
  put_field(vector, &position, uop->source1, 7);
  put_field(vector, &position, uop->destination, 7);
  put_field(vector, &position, uop->ordering, 2);
  put_field(vector, &position, uop->rounding, 3);
  put_field(vector, &position, uop->double_op, 1);
  put_field(vector, &position, uop->unsigned_op, 1);
  put_field(vector, &position, uop->size, 2);
  put_field(vector, &position, uop->word, 1);
  put_field(vector, &position, uop->op, 5);
  put_field(vector, &position, uop->unit, 4);
  while (position % 32) put_field(vector, &position, 0, 1);
}

/* ========================================================================== */
/* Entry points                                                               */
/* ========================================================================== */
int efe_ref_decode_fields(int bits, long long pc, int window_bytes, efe_ref_uop_t *uop) {
  uint32_t encoding = (uint32_t)bits;
  memset(uop, 0, sizeof(*uop));
  uop->offset = (unsigned)(((unsigned long long)pc % (unsigned)window_bytes) / 2);
  if ((encoding & 3) != 3) {
    uop->compressed = 1;
    decode_compressed(encoding & 0xFFFF, uop);
  } else {
    decode_full(encoding, uop);
  }
  if (uop->unit == UNIT_ATOMIC) uop->ordering = bits_of(encoding, 26, 25);
  return uop->illegal;
}

/* Fills uop with the uop_t of the encoding at pc in a build with windows of
 * window_bytes, and returns 1 when the encoding is illegal */
int efe_ref_decode(int bits, long long pc, int window_bytes, svBitVecVal *uop) {
  efe_ref_uop_t fields;
  int           illegal = efe_ref_decode_fields(bits, pc, window_bytes, &fields);
  pack(&fields, offset_width(window_bytes), uop);
  return illegal;
}

/* Width of uop_t in bits for windows of window_bytes */
int efe_ref_uop_width(int window_bytes) {
  return (int)(84 + offset_width(window_bytes));
}

#ifdef __cplusplus
}
#endif
