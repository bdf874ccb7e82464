/* ========================================================================== */
/* efe_random_program.c : seeded random RV64GC instruction streams            */
/* ========================================================================== */

/* A stream is a machine-mode program that always ends by writing tohost. Its
 * main body is a list of segments, and two levels of functions follow it.
 *
 *   segment         content
 *   run             1 to 8 random instructions: integer, multiply and divide,
 *                   loads and stores, FP, atomics, fence, fence.i
 *   skip            a conditional branch (32-bit, c.beqz, c.bnez) over a run
 *   jump            a direct jump (jal x0, c.j) over dead code
 *   loop            a counted loop of 1 to 16 trips around nested segments,
 *                   closed by bne or c.bnez
 *   call            jal ra, auipc ra with jalr ra, or jal t0 from a function
 *   indirect call   auipc, addi and jalr ra (or c.jalr, or jalr t0)
 *   indirect jump   auipc, addi and jr (or c.jr) over dead code
 *   switch          jr into a table of four jumps, chosen by a data register
 *
 * About half of the instructions that have a compressed form are emitted
 * compressed, so 32-bit instructions land on every half-word offset of a
 * window. Termination holds by construction: every branch other than a loop's
 * back branch goes forward, loop counters (s1, s2, s3) are written only by
 * their loops, and the call graph has two levels without recursion.
 * First-level functions return through ra, second-level functions through
 * t0. Every target is emitted code, so control stays inside the code region.
 * Loads and stores use gp, s0 and sp, which point into a data area of
 * random bytes and are never written after the prologue.
 *
 * An SC may fail without cause (the reference simulator drops reservations
 * every few thousand instructions), so each LR and SC pair works on a word
 * of its own through tp, the SC writes back the value just loaded, and its
 * result goes to x0. Success and failure then leave the same state.
 *
 * The image is a Verilog hex file with "// entry", "// tohost" and
 * "// region" lines. The same stream can be written as assembly (.half and
 * .dword lines) that links at the same addresses with the test programs'
 * link.ld, so the reference simulator can run it. */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "efe_isa.h"

/* -------------------------------------------------------------------------- */
/* Layout                                                                     */
/* -------------------------------------------------------------------------- */
#define DATA_OFFSET        0x80u
#define DATA_BYTES         0x1000u
#define GP_OFFSET          0x800u
#define S0_OFFSET          0x100u
#define SP_OFFSET          0x400u
#define RESERVATION_OFFSET 0x10u
#define MAX_HALVES         0x40000
#define MAX_LABELS         0x10000
#define MAX_FIXUPS         0x10000
#define LEVEL1_FUNCTIONS   6
#define LEVEL2_FUNCTIONS   4

/* -------------------------------------------------------------------------- */
/* Registers                                                                  */
/* -------------------------------------------------------------------------- */
#define REG_RA  1
#define REG_SP  2
#define REG_GP  3
#define REG_TP  4
#define REG_T0  5
#define REG_T1  6
#define REG_T2  7
#define REG_S0  8
#define REG_S1  9
#define REG_S2  18
#define REG_S3  19

/* Random instructions write only these */
static const unsigned pool[] = {10, 11, 12, 13, 14, 15, 16, 17, 20, 21, 22, 23,
                                24, 25, 26, 27, 28, 29, 30, 31};
static const unsigned pool_short[] = {10, 11, 12, 13, 14, 15};
#define POOL_SIZE       (sizeof(pool) / sizeof(pool[0]))
#define POOL_SHORT_SIZE (sizeof(pool_short) / sizeof(pool_short[0]))

/* -------------------------------------------------------------------------- */
/* Generator state                                                            */
/* -------------------------------------------------------------------------- */
typedef enum {
  FIXUP_BRANCH,
  FIXUP_JAL,
  FIXUP_C_BRANCH,
  FIXUP_C_JUMP,
  FIXUP_AUIPC_ADDI
} fixup_kind_t;

typedef struct {
  unsigned     position;
  fixup_kind_t kind;
  int          label;
} fixup_t;

static uint16_t code[MAX_HALVES];
static unsigned halves;
static long     labels[MAX_LABELS];
static int      label_count;
static fixup_t  fixups[MAX_FIXUPS];
static int      fixup_count;
static uint8_t  data[DATA_BYTES];

static uint64_t code_base  = 0x10000;
static uint64_t code_size  = 0x8000;
static uint64_t data_base  = 0x20000;
static uint64_t state      = 1;
static int      segments   = 120;
static int      level1[LEVEL1_FUNCTIONS];
static int      level2[LEVEL2_FUNCTIONS];

/* -------------------------------------------------------------------------- */
/* Random numbers                                                             */
/* -------------------------------------------------------------------------- */
static uint64_t next_random(void) {
  state ^= state << 13;
  state ^= state >> 7;
  state ^= state << 17;
  return state;
}

static unsigned pick(unsigned count) {
  return (unsigned)(next_random() % count);
}

static int chance(unsigned percent) {
  return pick(100) < percent;
}

static unsigned pool_register(void) {
  return pool[pick(POOL_SIZE)];
}

static unsigned short_register(void) {
  return pool_short[pick(POOL_SHORT_SIZE)];
}

/* -------------------------------------------------------------------------- */
/* Emission                                                                   */
/* -------------------------------------------------------------------------- */
static uint64_t here(void) {
  return code_base + 2ull * halves;
}

static void emit16(uint32_t value) {
  if (halves >= MAX_HALVES) {
    fprintf(stderr, "efe_random_program: code buffer full\n");
    exit(1);
  }
  code[halves++] = (uint16_t)value;
}

static void emit32(uint32_t value) {
  emit16(value & 0xFFFF);
  emit16(value >> 16);
}

static int new_label(void) {
  if (label_count >= MAX_LABELS) {
    fprintf(stderr, "efe_random_program: too many labels\n");
    exit(1);
  }
  labels[label_count] = -1;
  return label_count++;
}

static void place(int label) {
  labels[label] = (long)halves;
}

static void add_fixup(fixup_kind_t kind, int label) {
  if (fixup_count >= MAX_FIXUPS) {
    fprintf(stderr, "efe_random_program: too many fixups\n");
    exit(1);
  }
  fixups[fixup_count].position = halves;
  fixups[fixup_count].kind     = kind;
  fixups[fixup_count].label    = label;
  fixup_count++;
}

/* -------------------------------------------------------------------------- */
/* Encoders                                                                   */
/* -------------------------------------------------------------------------- */
static uint32_t r_type(unsigned opcode, unsigned rd, unsigned funct3, unsigned rs1, unsigned rs2,
                       unsigned funct7) {
  return (funct7 << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | opcode;
}

static uint32_t i_type(unsigned opcode, unsigned rd, unsigned funct3, unsigned rs1, int imm) {
  return ((uint32_t)(imm & 0xFFF) << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | opcode;
}

static uint32_t s_type(unsigned opcode, unsigned funct3, unsigned rs1, unsigned rs2, int imm) {
  uint32_t value = (uint32_t)imm;
  return (((value >> 5) & 0x7F) << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) |
         ((value & 31) << 7) | opcode;
}

static uint32_t b_type(unsigned funct3, unsigned rs1, unsigned rs2, int imm) {
  uint32_t value = (uint32_t)imm;
  return (((value >> 12) & 1) << 31) | (((value >> 5) & 0x3F) << 25) | (rs2 << 20) | (rs1 << 15) |
         (funct3 << 12) | (((value >> 1) & 0xF) << 8) | (((value >> 11) & 1) << 7) | OPCODE_BRANCH;
}

static uint32_t j_type(unsigned rd, int imm) {
  uint32_t value = (uint32_t)imm;
  return (((value >> 20) & 1) << 31) | (((value >> 1) & 0x3FF) << 21) |
         (((value >> 11) & 1) << 20) | (((value >> 12) & 0xFF) << 12) | (rd << 7) | OPCODE_JAL;
}

static uint32_t u_type(unsigned opcode, unsigned rd, uint32_t upper) {
  return (upper & 0xFFFFF000u) | (rd << 7) | opcode;
}

static uint32_t cb_branch(unsigned funct3, unsigned rs1, int imm) {
  uint32_t value = (uint32_t)imm;
  return (funct3 << 13) | (((value >> 8) & 1) << 12) | (((value >> 3) & 3) << 10) |
         ((rs1 - 8) << 7) | (((value >> 6) & 3) << 5) | (((value >> 1) & 3) << 3) |
         (((value >> 5) & 1) << 2) | 1;
}

static uint32_t cj_jump(int imm) {
  uint32_t value = (uint32_t)imm;
  return (5u << 13) | (((value >> 11) & 1) << 12) | (((value >> 4) & 1) << 11) |
         (((value >> 8) & 3) << 9) | (((value >> 10) & 1) << 8) | (((value >> 6) & 1) << 7) |
         (((value >> 7) & 1) << 6) | (((value >> 1) & 7) << 3) | (((value >> 5) & 1) << 2) | 1;
}

static uint32_t ci_type(unsigned funct3, unsigned rd, int imm, unsigned quadrant) {
  uint32_t value = (uint32_t)imm;
  return (funct3 << 13) | (((value >> 5) & 1) << 12) | (rd << 7) | ((value & 31) << 2) | quadrant;
}

static uint32_t cr_type(unsigned funct4, unsigned rd, unsigned rs2) {
  return (funct4 << 12) | (rd << 7) | (rs2 << 2) | 2;
}

static uint32_t ca_type(unsigned funct6, unsigned rd, unsigned funct2, unsigned rs2) {
  return (funct6 << 10) | ((rd - 8) << 7) | (funct2 << 5) | ((rs2 - 8) << 2) | 1;
}

/* -------------------------------------------------------------------------- */
/* Fixups                                                                     */
/* -------------------------------------------------------------------------- */
static void resolve(void) {
  for (int i = 0; i < fixup_count; i++) {
    fixup_t *fixup    = &fixups[i];
    long     target   = labels[fixup->label];
    long     distance = (target - (long)fixup->position) * 2;
    uint32_t word     = code[fixup->position] | ((uint32_t)code[fixup->position + 1] << 16);
    if (target < 0) {
      fprintf(stderr, "efe_random_program: label %d never placed\n", fixup->label);
      exit(1);
    }
    switch (fixup->kind) {
      case FIXUP_BRANCH:
        if (distance < -4096 || distance > 4094) goto range;
        word = b_type((word >> 12) & 7, (word >> 15) & 31, (word >> 20) & 31, (int)distance);
        code[fixup->position]     = (uint16_t)word;
        code[fixup->position + 1] = (uint16_t)(word >> 16);
        break;
      case FIXUP_JAL:
        if (distance < -(1l << 20) || distance >= (1l << 20)) goto range;
        word = j_type((word >> 7) & 31, (int)distance);
        code[fixup->position]     = (uint16_t)word;
        code[fixup->position + 1] = (uint16_t)(word >> 16);
        break;
      case FIXUP_C_BRANCH:
        if (distance < -256 || distance > 254) goto range;
        code[fixup->position] =
            (uint16_t)cb_branch(code[fixup->position] >> 13, 8 + ((code[fixup->position] >> 7) & 7),
                                (int)distance);
        break;
      case FIXUP_C_JUMP:
        if (distance < -2048 || distance > 2046) goto range;
        code[fixup->position] = (uint16_t)cj_jump((int)distance);
        break;
      case FIXUP_AUIPC_ADDI: {
        uint32_t addi  = code[fixup->position + 2] | ((uint32_t)code[fixup->position + 3] << 16);
        int      low   = (int)(((distance & 0xFFF) ^ 0x800) - 0x800);
        uint32_t upper = (uint32_t)(distance - low);
        word  = u_type(OPCODE_AUIPC, (word >> 7) & 31, upper);
        addi  = (addi & 0xFFFFF) | ((uint32_t)(low & 0xFFF) << 20);
        code[fixup->position]     = (uint16_t)word;
        code[fixup->position + 1] = (uint16_t)(word >> 16);
        code[fixup->position + 2] = (uint16_t)addi;
        code[fixup->position + 3] = (uint16_t)(addi >> 16);
        break;
      }
    }
    continue;
  range:
    fprintf(stderr, "efe_random_program: branch out of range at %llx\n",
            (unsigned long long)(code_base + 2ull * fixup->position));
    exit(1);
  }
}

/* -------------------------------------------------------------------------- */
/* Control transfers                                                          */
/* -------------------------------------------------------------------------- */
static void jump_to(int label, int compressed) {
  if (compressed) {
    add_fixup(FIXUP_C_JUMP, label);
    emit16(cj_jump(0));
  } else {
    add_fixup(FIXUP_JAL, label);
    emit32(j_type(0, 0));
  }
}

static void call_to(int label, unsigned link) {
  add_fixup(FIXUP_JAL, label);
  emit32(j_type(link, 0));
}

/* auipc and addi of a label's address into rd; the addi is 4 bytes */
static void address_of(unsigned rd, int label) {
  add_fixup(FIXUP_AUIPC_ADDI, label);
  emit32(u_type(OPCODE_AUIPC, rd, 0));
  emit32(i_type(OPCODE_OP_IMM, rd, 0, rd, 0));
}

static void jump_register(unsigned link, unsigned rs1) {
  if (link == 0 && chance(50)) emit16(cr_type(8, rs1, 0));
  else if (link == REG_RA && chance(50)) emit16(cr_type(9, rs1, 0));
  else emit32(i_type(OPCODE_JALR, link, 0, rs1, 0));
}

/* -------------------------------------------------------------------------- */
/* Random instructions                                                        */
/* -------------------------------------------------------------------------- */
static int data_offset(unsigned bytes, int low, int high) {
  int span = (high - low) / (int)bytes;
  return low + (int)pick((unsigned)span) * (int)bytes;
}

static void random_compressed(void) {
  unsigned rd  = pool_register();
  unsigned rs  = pool_register();
  unsigned rdc = short_register();
  unsigned rsc = short_register();
  int      imm = (int)pick(64) - 32;
  switch (pick(16)) {
    case 0:  emit16(ci_type(0, rd, imm ? imm : 1, 1));                       break;
    case 1:  emit16(ci_type(1, rd, imm, 1));                                 break;
    case 2:  emit16(ci_type(2, rd, imm, 1));                                 break;
    case 3:  emit16(ci_type(3, rd, imm ? imm : 3, 1));                       break;
    case 4:  emit16((4u << 13) | ((pick(64) >> 5) << 12) | ((rdc - 8) << 7) | (pick(32) << 2) | 1);
             break;
    case 5:  emit16((4u << 13) | (1u << 10) | ((rdc - 8) << 7) | (pick(32) << 2) | 1); break;
    case 6:  emit16((4u << 13) | (2u << 10) | (((unsigned)imm >> 5 & 1) << 12) | ((rdc - 8) << 7) |
                    ((unsigned)(imm & 31) << 2) | 1);
             break;
    case 7:  emit16(ca_type(0x23, rdc, pick(4), rsc));                       break;
    case 8:  emit16(ca_type(0x27, rdc, pick(2), rsc));                       break;
    case 9:  emit16(ci_type(0, rd, (int)pick(64), 2));                       break;
    case 10: emit16(cr_type(8, rd, rs));                                     break;
    case 11: emit16(cr_type(9, rd, rs));                                     break;
    case 12: {
      unsigned offset = pick(32) * 8;
      unsigned word   = chance(50);
      if (word) offset = pick(32) * 4;
      if (word) {
        emit16((2u << 13) | (((offset >> 3) & 7) << 10) | ((REG_S0 - 8) << 7) |
               (((offset >> 2) & 1) << 6) | (((offset >> 6) & 1) << 5) | ((rdc - 8) << 2));
      } else {
        emit16(((chance(50) ? 3u : 1u) << 13) | (((offset >> 3) & 7) << 10) | ((REG_S0 - 8) << 7) |
               (((offset >> 6) & 3) << 5) | ((rdc - 8) << 2));
      }
      break;
    }
    case 13: {
      unsigned offset = pick(32) * 8;
      emit16(((chance(50) ? 7u : 5u) << 13) | (((offset >> 3) & 7) << 10) | ((REG_S0 - 8) << 7) |
             (((offset >> 6) & 3) << 5) | ((rsc - 8) << 2));
      break;
    }
    case 14: {
      unsigned offset = pick(64) * 8;
      unsigned funct3 = chance(50) ? 3 : 1;
      emit16((funct3 << 13) | (((offset >> 5) & 1) << 12) | (rd << 7) | (((offset >> 3) & 3) << 5) |
             (((offset >> 6) & 7) << 2) | 2);
      break;
    }
    default: {
      unsigned offset = pick(64) * 8;
      unsigned funct3 = chance(50) ? 7 : 5;
      emit16((funct3 << 13) | (((offset >> 3) & 7) << 10) | (((offset >> 6) & 7) << 7) | (rs << 2) |
             2);
      break;
    }
  }
}

static void random_full(void) {
  unsigned rd  = pool_register();
  unsigned rs1 = pool_register();
  unsigned rs2 = pool_register();
  unsigned fd  = pick(32), fs1 = pick(32), fs2 = pick(32), fs3 = pick(32);
  int      imm = (int)pick(4096) - 2048;
  switch (pick(20)) {
    case 0:
    case 1: {
      static const unsigned funct3s[8] = {0, 1, 2, 3, 4, 5, 6, 7};
      unsigned funct3 = funct3s[pick(8)];
      unsigned funct7 = (funct3 == 0 || funct3 == 5) && chance(40) ? 0x20 : 0;
      emit32(r_type(OPCODE_OP, rd, funct3, rs1, rs2, funct7));
      break;
    }
    case 2: {
      unsigned funct3     = pick(8);
      int      arithmetic = chance(50) ? 0x400 : 0;
      if (funct3 == 1) emit32(i_type(OPCODE_OP_IMM, rd, 1, rs1, (int)pick(64)));
      else if (funct3 == 5) emit32(i_type(OPCODE_OP_IMM, rd, 5, rs1, (int)pick(64) | arithmetic));
      else emit32(i_type(OPCODE_OP_IMM, rd, funct3, rs1, imm));
      break;
    }
    case 3: {
      static const unsigned funct3s[3] = {0, 1, 5};
      unsigned funct3 = funct3s[pick(3)];
      unsigned funct7 = funct3 != 1 && chance(40) ? 0x20 : 0;
      emit32(r_type(OPCODE_OP_32, rd, funct3, rs1, rs2, funct7));
      break;
    }
    case 4: {
      unsigned funct3 = pick(3);
      if (funct3 == 0) emit32(i_type(OPCODE_OP_IMM_32, rd, 0, rs1, imm));
      else if (funct3 == 1) emit32(i_type(OPCODE_OP_IMM_32, rd, 1, rs1, (int)pick(32)));
      else emit32(i_type(OPCODE_OP_IMM_32, rd, 5, rs1, (int)pick(32) | (chance(50) ? 0x400 : 0)));
      break;
    }
    case 5:
      emit32(r_type(OPCODE_OP, rd, pick(8), rs1, rs2, 1));
      break;
    case 6: {
      static const unsigned funct3s[5] = {0, 4, 5, 6, 7};
      emit32(r_type(OPCODE_OP_32, rd, funct3s[pick(5)], rs1, rs2, 1));
      break;
    }
    case 7:
      emit32(u_type(chance(50) ? OPCODE_LUI : OPCODE_AUIPC, rd, (uint32_t)next_random()));
      break;
    case 8:
    case 9: {
      static const unsigned sizes[7] = {1, 2, 4, 8, 1, 2, 4};
      unsigned funct3 = pick(7);
      emit32(i_type(OPCODE_LOAD, rd, funct3, REG_GP, data_offset(sizes[funct3], -2048, 2047)));
      break;
    }
    case 10: {
      unsigned funct3 = pick(4);
      emit32(s_type(OPCODE_STORE, funct3, REG_GP, rs2, data_offset(1u << funct3, -2048, 2047)));
      break;
    }
    case 11: {
      unsigned funct3 = chance(50) ? 3 : 2;
      int      offset = data_offset(funct3 == 3 ? 8 : 4, -2048, 2047);
      if (chance(50)) emit32(i_type(OPCODE_LOAD_FP, fd, funct3, REG_GP, offset));
      else emit32(s_type(OPCODE_STORE_FP, funct3, REG_GP, fs2, offset));
      break;
    }
    case 12: {
      static const unsigned functions[6] = {0x00, 0x01, 0x02, 0x03, 0x04, 0x05};
      unsigned function = functions[pick(6)];
      unsigned format   = pick(2);
      unsigned rm       = function == 0x04 || function == 0x05 ? pick(2) : pick(5);
      emit32(r_type(OPCODE_OP_FP, fd, rm, fs1, fs2, (function << 2) | format));
      break;
    }
    case 13: {
      unsigned format = pick(2);
      switch (pick(6)) {
        case 0: emit32(r_type(OPCODE_OP_FP, rd, pick(3), fs1, fs2, (0x14 << 2) | format));     break;
        case 1: emit32(r_type(OPCODE_OP_FP, rd, pick(5), fs1, pick(4), (0x18 << 2) | format)); break;
        case 2: emit32(r_type(OPCODE_OP_FP, fd, pick(5), rs1, pick(4), (0x1A << 2) | format)); break;
        case 3: emit32(r_type(OPCODE_OP_FP, rd, pick(2), fs1, 0, (0x1C << 2) | format));       break;
        case 4: emit32(r_type(OPCODE_OP_FP, fd, 0, rs1, 0, (0x1E << 2) | format));             break;
        default:
          emit32(r_type(OPCODE_OP_FP, fd, pick(5), fs1, format ? 0 : 1, (0x08 << 2) | format));
          break;
      }
      break;
    }
    case 14: {
      static const unsigned opcodes[4] = {OPCODE_MADD, OPCODE_MSUB, OPCODE_NMSUB, OPCODE_NMADD};
      emit32(r_type(opcodes[pick(4)], fd, pick(5), fs1, fs2, (fs3 << 2) | pick(2)));
      break;
    }
    case 15:
      if (chance(70)) emit32(r_type(OPCODE_OP_FP, fd, 0, fs1, 0, (0x0B << 2) | pick(2)));
      else emit32(r_type(OPCODE_OP_FP, fd, pick(2), fs1, fs2, (0x05 << 2) | pick(2)));
      break;
    case 16: {
      static const unsigned functions[9] = {0x00, 0x01, 0x04, 0x08, 0x0C, 0x10, 0x14, 0x18, 0x1C};
      unsigned funct3   = chance(50) ? 3 : 2;
      unsigned function = functions[pick(9)];
      emit32(r_type(OPCODE_AMO, rd, funct3, REG_GP, rs2, (function << 2) | pick(4)));
      break;
    }
    case 17: {
      unsigned funct3 = chance(50) ? 3 : 2;
      emit32(r_type(OPCODE_AMO, rd, funct3, REG_TP, 0, (0x02 << 2) | pick(4)));
      emit32(r_type(OPCODE_AMO, 0, funct3, REG_TP, rd, (0x03 << 2) | pick(4)));
      break;
    }
    case 18:
      if (chance(80)) emit32(i_type(OPCODE_MISC_MEM, 0, 0, 0, (int)pick(256)));
      else emit32(i_type(OPCODE_MISC_MEM, 0, 1, 0, 0));
      break;
    default:
      emit32(i_type(OPCODE_SYSTEM, rd, 2, 0, chance(50) ? 0x001 : 0x003));
      break;
  }
}

static void random_instruction(void) {
  if (chance(50)) random_compressed();
  else random_full();
}

static void run(unsigned count) {
  for (unsigned i = 0; i < count; i++) random_instruction();
}

/* -------------------------------------------------------------------------- */
/* Segments                                                                   */
/* -------------------------------------------------------------------------- */
typedef struct {
  int level;
  int loop_depth;
  int nest;
} context_t;

static void segment(context_t context);

static void forward_branch(void) {
  int skip = new_label();
  if (chance(35)) {
    add_fixup(FIXUP_C_BRANCH, skip);
    emit16(cb_branch(chance(50) ? 6 : 7, short_register(), 0));
  } else {
    static const unsigned funct3s[6] = {0, 1, 4, 5, 6, 7};
    add_fixup(FIXUP_BRANCH, skip);
    emit32(b_type(funct3s[pick(6)], pool_register(), chance(20) ? 0 : pool_register(), 0));
  }
  run(1 + pick(6));
  place(skip);
}

static void forward_jump(void) {
  int skip = new_label();
  jump_to(skip, chance(50));
  run(1 + pick(4));
  place(skip);
}

static void loop(context_t context) {
  static const unsigned counters[3] = {REG_S1, REG_S2, REG_S3};
  unsigned  counter = counters[context.level == 0 ? context.loop_depth : 2];
  int       head    = new_label();
  long      start;
  context_t inner   = context;
  inner.loop_depth++;
  inner.nest++;

  emit16(ci_type(2, counter, 1 + (int)pick(16), 1));
  place(head);
  start = (long)halves;
  for (unsigned i = 0, count = 1 + pick(3); i < count; i++) segment(inner);
  emit16(ci_type(0, counter, -1, 1));
  if (counter == REG_S1 && ((long)halves - start) * 2 <= 250 && chance(60)) {
    add_fixup(FIXUP_C_BRANCH, head);
    emit16(cb_branch(7, counter, 0));
  } else {
    add_fixup(FIXUP_BRANCH, head);
    emit32(b_type(1, counter, 0, 0));
  }
}

static void call(context_t context) {
  if (context.level == 0) {
    int target = level1[pick(LEVEL1_FUNCTIONS)];
    switch (pick(3)) {
      case 0:
        call_to(target, REG_RA);
        break;
      case 1:
        add_fixup(FIXUP_AUIPC_ADDI, target);
        emit32(u_type(OPCODE_AUIPC, REG_RA, 0));
        emit32(i_type(OPCODE_JALR, REG_RA, 0, REG_RA, 0));
        break;
      default:
        address_of(REG_T1, target);
        jump_register(REG_RA, REG_T1);
        break;
    }
  } else {
    int target = level2[pick(LEVEL2_FUNCTIONS)];
    if (chance(60)) {
      call_to(target, REG_T0);
    } else {
      address_of(REG_T1, target);
      jump_register(REG_T0, REG_T1);
    }
  }
}

static void indirect_jump(void) {
  int skip = new_label();
  address_of(REG_T2, skip);
  jump_register(0, REG_T2);
  run(1 + pick(3));
  place(skip);
}

/* jr into four 4-byte jumps, chosen by the low bits of a data register */
static void switch_jump(void) {
  int      join = new_label();
  int      cases[4];
  uint64_t auipc_address;
  for (int i = 0; i < 4; i++) cases[i] = new_label();

  emit32(i_type(OPCODE_OP_IMM, REG_T1, 7, pool_register(), 3));
  emit32(i_type(OPCODE_OP_IMM, REG_T1, 1, REG_T1, 2));
  auipc_address = here();
  emit32(u_type(OPCODE_AUIPC, REG_T2, 0));
  if (chance(50)) emit16(cr_type(9, REG_T2, REG_T1));
  else emit32(r_type(OPCODE_OP, REG_T2, 0, REG_T2, REG_T1, 0));
  {
    int offset = (int)(here() + 4 - auipc_address);
    emit32(i_type(OPCODE_JALR, 0, 0, REG_T2, offset));
  }
  for (int i = 0; i < 4; i++) jump_to(cases[i], 0);
  for (int i = 0; i < 4; i++) {
    place(cases[i]);
    run(1 + pick(3));
    if (i != 3) jump_to(join, chance(50));
  }
  place(join);
}

static void segment(context_t context) {
  unsigned choice = pick(100);
  if (choice < 30) run(1 + pick(8));
  else if (choice < 50) forward_branch();
  else if (choice < 58) forward_jump();
  else if (choice < 70 && context.nest < 2 && (context.level == 0 || context.loop_depth == 0) &&
           context.level < 2) {
    loop(context);
  } else if (choice < 82 && context.level < 2) {
    call(context);
  } else if (choice < 91) {
    indirect_jump();
  } else {
    switch_jump();
  }
}

/* -------------------------------------------------------------------------- */
/* Program                                                                    */
/* -------------------------------------------------------------------------- */
/* lui and addiw for a signed 32-bit value, else the upper part, a shift by
 * 12 and an addi of the low 12 bits */
static void load_constant(unsigned rd, uint64_t value) {
  int64_t signed_value = (int64_t)value;
  int     low          = (int)(((value & 0xFFF) ^ 0x800) - 0x800);
  if (signed_value >= INT32_MIN && signed_value <= INT32_MAX) {
    uint32_t upper = (uint32_t)(value - (uint64_t)(int64_t)low);
    emit32(u_type(OPCODE_LUI, rd, upper));
    emit32(i_type(OPCODE_OP_IMM_32, rd, 0, rd, low));
    return;
  }
  load_constant(rd, (uint64_t)((signed_value - low) >> 12));
  emit32(i_type(OPCODE_OP_IMM, rd, 1, rd, 12));
  emit32(i_type(OPCODE_OP_IMM, rd, 0, rd, low));
}

static void function(int label, int level) {
  context_t context = {level, 0, 0};
  place(label);
  for (unsigned i = 0, count = 1 + pick(4); i < count; i++) segment(context);
  jump_register(0, level == 1 ? REG_RA : REG_T0);
}

static void generate(void) {
  int       trap = new_label();
  context_t top  = {0, 0, 0};
  uint64_t  data_address = data_base + DATA_OFFSET;

  for (int i = 0; i < LEVEL1_FUNCTIONS; i++) level1[i] = new_label();
  for (int i = 0; i < LEVEL2_FUNCTIONS; i++) level2[i] = new_label();
  for (unsigned i = 0; i < DATA_BYTES; i++) data[i] = (uint8_t)next_random();

  /* Prologue */
  load_constant(REG_T0, 0x2000);
  emit32(i_type(OPCODE_SYSTEM, 0, 2, REG_T0, 0x300));
  address_of(REG_T0, trap);
  emit32(i_type(OPCODE_SYSTEM, 0, 1, REG_T0, 0x305));
  load_constant(REG_GP, data_address + GP_OFFSET);
  load_constant(REG_S0, data_address + S0_OFFSET);
  load_constant(REG_SP, data_address + SP_OFFSET);
  load_constant(REG_TP, data_base + RESERVATION_OFFSET);
  for (unsigned i = 0; i < POOL_SIZE; i++) {
    emit32(i_type(OPCODE_LOAD, pool[i], 3, REG_GP, (int)(i * 8) - 2048));
  }
  for (unsigned i = 0; i < 32; i++) {
    emit32(i_type(OPCODE_LOAD_FP, i, 3, REG_GP, (int)(i * 8) - 1024));
  }

  /* Body */
  for (int i = 0; i < segments; i++) segment(top);

  /* Exit with status 0, then the trap exit with 128 plus the cause */
  load_constant(REG_T1, data_base);
  emit32(i_type(OPCODE_OP_IMM, REG_T2, 0, 0, 1));
  emit32(s_type(OPCODE_STORE, 3, REG_T1, REG_T2, 0));
  emit16(cj_jump(0));
  while (halves % 2) emit16(0x0001);
  place(trap);
  emit32(i_type(OPCODE_SYSTEM, REG_T2, 2, 0, 0x342));
  emit32(i_type(OPCODE_OP_IMM, REG_T2, 0, REG_T2, 128));
  emit32(i_type(OPCODE_OP_IMM, REG_T2, 1, REG_T2, 1));
  emit32(i_type(OPCODE_OP_IMM, REG_T2, 6, REG_T2, 1));
  load_constant(REG_T1, data_base);
  emit32(s_type(OPCODE_STORE, 3, REG_T1, REG_T2, 0));
  emit16(cj_jump(0));

  /* Functions */
  for (int i = 0; i < LEVEL1_FUNCTIONS; i++) function(level1[i], 1);
  for (int i = 0; i < LEVEL2_FUNCTIONS; i++) function(level2[i], 2);

  resolve();
  if (2ull * halves > code_size) {
    fprintf(stderr, "efe_random_program: %u bytes of code exceed the region of %llu\n",
            2 * halves, (unsigned long long)code_size);
    exit(1);
  }
}

/* -------------------------------------------------------------------------- */
/* Output                                                                     */
/* -------------------------------------------------------------------------- */
static void write_hex_bytes(FILE *file, uint64_t address, const uint8_t *bytes, size_t count) {
  fprintf(file, "@%08llX\n", (unsigned long long)address);
  for (size_t i = 0; i < count; i++) {
    fprintf(file, "%02X%c", bytes[i], (i % 16 == 15 || i + 1 == count) ? '\n' : ' ');
  }
}

static int write_hex(const char *path) {
  FILE    *file = fopen(path, "w");
  uint8_t *bytes;
  if (!file) return -1;
  bytes = (uint8_t *)malloc(2u * halves);
  for (unsigned i = 0; i < halves; i++) {
    bytes[2 * i]     = (uint8_t)code[i];
    bytes[2 * i + 1] = (uint8_t)(code[i] >> 8);
  }
  fprintf(file, "// entry %llx\n", (unsigned long long)code_base);
  fprintf(file, "// tohost %llx\n", (unsigned long long)data_base);
  fprintf(file, "// region %llx %llx\n", (unsigned long long)code_base,
          (unsigned long long)code_size);
  fprintf(file, "// region %llx %llx\n", (unsigned long long)data_base,
          (unsigned long long)(DATA_OFFSET + DATA_BYTES));
  write_hex_bytes(file, code_base, bytes, 2u * halves);
  write_hex_bytes(file, data_base + DATA_OFFSET, data, DATA_BYTES);
  free(bytes);
  return fclose(file);
}

/* Assembly that links at the same addresses with the programs' link.ld */
static int write_assembly(const char *path, unsigned long long seed) {
  FILE *file = fopen(path, "w");
  if (!file) return -1;
  fprintf(file, "# Random stream of seed %llu, written by efe_random_program\n\n", seed);
  fprintf(file, "    .section .text.start, \"ax\"\n    .globl  _start\n_start:\n");
  for (unsigned i = 0; i < halves; i++) fprintf(file, "    .half   0x%04x\n", code[i]);
  fprintf(file, "\n    .section .host.data, \"aw\"\n    .balign 64\n    .globl  tohost\n");
  fprintf(file, "tohost:\n    .dword  0\n    .balign 64\n    .globl  fromhost\n");
  fprintf(file, "fromhost:\n    .dword  0\n    .balign 64\n");
  for (unsigned i = 0; i < DATA_BYTES; i += 8) {
    uint64_t value = 0;
    for (int j = 7; j >= 0; j--) value = (value << 8) | data[i + (unsigned)j];
    fprintf(file, "    .dword  0x%016llx\n", (unsigned long long)value);
  }
  return fclose(file);
}

/* -------------------------------------------------------------------------- */
/* Main                                                                       */
/* -------------------------------------------------------------------------- */
static void usage(void) {
  fprintf(stderr,
          "usage: efe_random_program --seed N [--segments N] [--code-base A] [--code-size B]\n"
          "                          [--data-base A] [--hex FILE] [--assembly FILE]\n");
  exit(2);
}

int main(int argc, char **argv) {
  const char        *hex_path      = NULL;
  const char        *assembly_path = NULL;
  unsigned long long seed          = 0;
  int                seeded        = 0;

  for (int i = 1; i < argc; i++) {
    if (i + 1 >= argc) usage();
    if (strcmp(argv[i], "--seed") == 0) {
      seed   = strtoull(argv[++i], NULL, 0);
      seeded = 1;
    } else if (strcmp(argv[i], "--segments") == 0) {
      segments = atoi(argv[++i]);
    } else if (strcmp(argv[i], "--code-base") == 0) {
      code_base = strtoull(argv[++i], NULL, 0);
    } else if (strcmp(argv[i], "--code-size") == 0) {
      code_size = strtoull(argv[++i], NULL, 0);
    } else if (strcmp(argv[i], "--data-base") == 0) {
      data_base = strtoull(argv[++i], NULL, 0);
    } else if (strcmp(argv[i], "--hex") == 0) {
      hex_path = argv[++i];
    } else if (strcmp(argv[i], "--assembly") == 0) {
      assembly_path = argv[++i];
    } else {
      usage();
    }
  }
  if (!seeded || (!hex_path && !assembly_path) || (code_base & 1)) usage();

  state = seed * 0x9E3779B97F4A7C15ull + 0x2545F4914F6CDD1Dull;
  if (state == 0) state = 1;
  generate();

  if (hex_path && write_hex(hex_path) != 0) {
    fprintf(stderr, "efe_random_program: cannot write %s\n", hex_path);
    return 1;
  }
  if (assembly_path && write_assembly(assembly_path, seed) != 0) {
    fprintf(stderr, "efe_random_program: cannot write %s\n", assembly_path);
    return 1;
  }
  return 0;
}
