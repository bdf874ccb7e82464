/* ========================================================================== */
/* decoder_check.c : reference decoder against the instruction-set model      */
/* ========================================================================== */

#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "efe_iss.h"
#include "efe_ref_decoder.h"

#define RANDOM_ENCODINGS 100000
#define ERRORS_SHOWN     10
#define WINDOW_BYTES     32

typedef uint32_t svBitVecVal;
int efe_ref_decode(int bits, long long pc, int window_bytes, svBitVecVal *uop);

static long errors;

/* -------------------------------------------------------------------------- */
/* Legality and registers                                                     */
/* -------------------------------------------------------------------------- */
static void add_register(unsigned value, uint32_t *integer, uint32_t *fp) {
  unsigned kind = value >> 5, number = value & 31;
  if (kind == 1) *integer |= 1u << number;
  if (kind == 2) *fp |= 1u << number;
  if (kind == 1 && number == 0) errors++;
}

/* Both models must agree on legality and, for a legal encoding, on the
 * registers read and written */
static int compare(uint32_t bits) {
  efe_ref_uop_t uop;
  int           integer_reads, integer_writes, fp_reads, fp_writes;
  uint32_t      decoder_integer_reads = 0, decoder_fp_reads = 0;
  uint32_t      decoder_integer_writes = 0, decoder_fp_writes = 0;
  int           decoder_legal = !efe_ref_decode_fields((int)bits, 0x1000, WINDOW_BYTES, &uop);
  int           model_legal   = efe_iss_probe((int)bits, &integer_reads, &integer_writes, &fp_reads,
                                              &fp_writes);

  if (decoder_legal != model_legal) {
    if (errors++ < ERRORS_SHOWN) {
      printf("  %08x: decoder %s, model %s\n", bits, decoder_legal ? "legal" : "illegal",
             model_legal ? "legal" : "illegal");
    }
    return 0;
  }
  if (!decoder_legal) {
    uint32_t expected = (bits & 3) == 3 ? bits : bits & 0xFFFF;
    if (uop.unit != 15 || uop.immediate != expected || uop.destination || uop.source1) {
      if (errors++ < ERRORS_SHOWN) printf("  %08x: illegal micro-op fields wrong\n", bits);
      return 0;
    }
    return 1;
  }

  add_register(uop.source1, &decoder_integer_reads, &decoder_fp_reads);
  add_register(uop.source2, &decoder_integer_reads, &decoder_fp_reads);
  add_register(uop.source3, &decoder_integer_reads, &decoder_fp_reads);
  add_register(uop.destination, &decoder_integer_writes, &decoder_fp_writes);
  if (decoder_integer_reads != (uint32_t)integer_reads || decoder_fp_reads != (uint32_t)fp_reads ||
      decoder_integer_writes != (uint32_t)integer_writes ||
      decoder_fp_writes != (uint32_t)fp_writes) {
    if (errors++ < ERRORS_SHOWN) {
      printf("  %08x: registers x read %08x/%08x, f read %08x/%08x, x written %08x/%08x, "
             "f written %08x/%08x (decoder/model)\n",
             bits, decoder_integer_reads, (uint32_t)integer_reads, decoder_fp_reads,
             (uint32_t)fp_reads, decoder_integer_writes, (uint32_t)integer_writes,
             decoder_fp_writes, (uint32_t)fp_writes);
    }
    return 0;
  }
  return 1;
}

/* -------------------------------------------------------------------------- */
/* Directed fields                                                            */
/* -------------------------------------------------------------------------- */
/* Expected fields written from the ISA manual and the micro-op format. A
 * register is class << 5 | number (class 1 integer, 2 float). */
typedef struct {
  uint32_t    bits;
  const char *name;
  unsigned    unit, op, word, size, unsigned_op, double_op, rounding, ordering;
  unsigned    destination, source1, source2, source3, use_immediate;
  uint32_t    immediate;
  unsigned    branch_kind;
} directed_t;

#define X(n) (32u + (n))
#define F(n) (64u + (n))

static const directed_t directed[] = {
  /* bits       name               unit op w sz u d rm o  dst    src1   src2   src3 ui imm          kind */
  {0x00a50533, "add a0,a0,a0",     0,  0, 0, 0, 0, 0, 0, 0, X(10), X(10), X(10), 0,   0, 0x00000000, 7},
  {0x40b5053b, "subw a0,a0,a1",    0,  1, 1, 0, 0, 0, 0, 0, X(10), X(10), X(11), 0,   0, 0x00000000, 7},
  {0x4035d513, "srai a0,a1,3",     0,  7, 0, 0, 0, 0, 0, 0, X(10), X(11), 0,     0,   1, 0x00000003, 7},
  {0x8082,     "c.jr ra",          1,  9, 0, 0, 0, 0, 0, 0, 0,     X(1),  0,     0,   1, 0x00000000, 4},
  {0x000080e7, "jalr ra,0(ra)",    1,  9, 0, 0, 0, 0, 0, 0, X(1),  X(1),  0,     0,   1, 0x00000000, 3},
  {0x00078067, "jr a5",            1,  9, 0, 0, 0, 0, 0, 0, 0,     X(15), 0,     0,   1, 0x00000000, 2},
  {0x9782,     "c.jalr a5",        1,  9, 0, 0, 0, 0, 0, 0, X(1),  X(15), 0,     0,   1, 0x00000000, 3},
  {0x4501,     "c.li a0,0",        0,  0, 0, 0, 0, 0, 0, 0, X(10), 0,     0,     0,   1, 0x00000000, 7},
  {0x0001,     "c.nop",            0,  0, 0, 0, 0, 0, 0, 0, 0,     0,     0,     0,   1, 0x00000000, 7},
  {0x7501,     "c.lui a0,-32",     0, 10, 0, 0, 0, 0, 0, 0, X(10), 0,     0,     0,   1, 0xFFFE0000, 7},
  {0xfe0698e3, "bnez a3,-16",      1,  1, 0, 0, 0, 0, 0, 0, 0,     X(13), 0,     0,   1, 0xFFFFFFF0, 0},
  {0x022000ef, "jal ra,34",        1,  8, 0, 0, 0, 0, 0, 0, X(1),  0,     0,     0,   1, 0x00000022, 3},
  {0xa001,     "c.j 0",            1,  8, 0, 0, 0, 0, 0, 0, 0,     0,     0,     0,   1, 0x00000000, 1},
  {0xfdcd,     "c.bnez a1,-70",    1,  1, 0, 0, 0, 0, 0, 0, 0,     X(11), 0,     0,   1, 0xFFFFFFBA, 0},
  {0x34202373, "csrr t1,mcause",   8,  2, 0, 0, 0, 0, 0, 0, X(6),  0,     0,     0,   1, 0x00000342, 7},
  {0x3002a073, "csrs mstatus,t0",  8,  2, 0, 0, 0, 0, 0, 0, 0,     X(5),  0,     0,   1, 0x00000300, 7},
  {0x3401d0f3, "csrrwi ra,mscratch,3", 8, 5, 0, 0, 0, 0, 0, 0, X(1), 0,   0,     0,   1, 0x00003340, 7},
  {0x30200073, "mret",             9,  2, 0, 0, 0, 0, 0, 0, 0,     0,     0,     0,   0, 0x00000000, 7},
  {0x12b50073, "sfence.vma a0,a1", 9,  5, 0, 0, 0, 0, 0, 0, 0,     X(10), X(11), 0,   0, 0x00000000, 7},
  {0x0ff0000f, "fence",            10, 0, 0, 0, 0, 0, 0, 0, 0,     0,     0,     0,   0, 0x000000FF, 7},
  {0x0000100f, "fence.i",          10, 1, 0, 0, 0, 0, 0, 0, 0,     0,     0,     0,   0, 0x00000000, 7},
  {0x0005c503, "lbu a0,0(a1)",     4,  0, 0, 0, 1, 0, 0, 0, X(10), X(11), 0,     0,   1, 0x00000000, 7},
  {0xff85b503, "ld a0,-8(a1)",     4,  0, 0, 3, 0, 0, 0, 0, X(10), X(11), 0,     0,   1, 0xFFFFFFF8, 7},
  {0x00a5a423, "sw a0,8(a1)",      5,  0, 0, 2, 0, 0, 0, 0, 0,     X(11), X(10), 0,   1, 0x00000008, 7},
  {0x6522,     "c.ldsp a0,8(sp)",  4,  0, 0, 3, 0, 0, 0, 0, X(10), X(2),  0,     0,   1, 0x00000008, 7},
  {0x2008,     "c.fld fa0,0(s0)",  4,  0, 0, 3, 0, 0, 0, 0, F(10), X(8),  0,     0,   1, 0x00000000, 7},
  {0x06b6352f, "amoadd.d.aqrl",    6,  3, 0, 3, 0, 0, 0, 3, X(10), X(12), X(11), 0,   0, 0x00000000, 7},
  {0x1405252f, "lr.w.aq a0,(a0)",  6,  0, 0, 2, 0, 0, 0, 2, X(10), X(10), 0,     0,   0, 0x00000000, 7},
  {0xd2257553, "fcvt.d.l fa0,a0",  7, 12, 0, 3, 0, 1, 7, 0, F(10), X(10), 0,     0,   0, 0x00000000, 7},
  {0xc2159553, "fcvt.wu.d a0,fa1,rtz", 7, 11, 0, 2, 1, 1, 1, 0, X(10), F(11), 0, 0,   0, 0x00000000, 7},
  {0x40157553, "fcvt.s.d fa0,fa0", 7, 10, 0, 0, 0, 0, 7, 0, F(10), F(10), 0,     0,   0, 0x00000000, 7},
  {0x22b50553, "fsgnj.d fa0,fa0,fa1", 7, 5, 0, 0, 0, 1, 0, 0, F(10), F(10), F(11), 0, 0, 0x00000000, 7},
  {0x62c5f543, "fmadd.d fa0,fa1,fa2,fa2", 7, 19, 0, 0, 0, 1, 7, 0, F(10), F(11), F(12), F(12), 0, 0, 7},
  {0xa0b52553, "feq.s a0,fa0,fa1", 7, 15, 0, 0, 0, 0, 0, 0, X(10), F(10), F(11), 0,   0, 0x00000000, 7},
  {0xe2050553, "fmv.x.d a0,fa0",   7, 13, 0, 0, 0, 1, 0, 0, X(10), F(10), 0,     0,   0, 0x00000000, 7},
  {0x0000,     "illegal 0000",     15, 0, 0, 0, 0, 0, 0, 0, 0,     0,     0,     0,   0, 0x00000000, 7},
  {0xffffffff, "illegal ffffffff", 15, 0, 0, 0, 0, 0, 0, 0, 0,     0,     0,     0,   0, 0xFFFFFFFF, 7},
  {0x9c41,     "c.addw reserved",  15, 0, 0, 0, 0, 0, 0, 0, 0,     0,     0,     0,   0, 0x00009C41, 7},
};

static void check_directed(void) {
  for (size_t i = 0; i < sizeof(directed) / sizeof(directed[0]); i++) {
    const directed_t *expect = &directed[i];
    efe_ref_uop_t     uop;
    efe_ref_decode_fields((int)expect->bits, 0x1000, WINDOW_BYTES, &uop);
    if (uop.unit != expect->unit || uop.op != expect->op || uop.word != expect->word ||
        uop.size != expect->size || uop.unsigned_op != expect->unsigned_op ||
        uop.double_op != expect->double_op || uop.rounding != expect->rounding ||
        uop.ordering != expect->ordering || uop.destination != expect->destination ||
        uop.source1 != expect->source1 || uop.source2 != expect->source2 ||
        uop.source3 != expect->source3 || uop.use_immediate != expect->use_immediate ||
        uop.immediate != expect->immediate || uop.branch_kind != expect->branch_kind ||
        uop.compressed != ((expect->bits & 3) != 3)) {
      errors++;
      printf("  directed %s (%08x): unit %u op %u dst %02x src %02x %02x %02x imm %08x kind %u\n",
             expect->name, expect->bits, uop.unit, uop.op, uop.destination, uop.source1,
             uop.source2, uop.source3, uop.immediate, uop.branch_kind);
    }
  }
}

/* -------------------------------------------------------------------------- */
/* Packing                                                                    */
/* -------------------------------------------------------------------------- */
/* The illegal all-ones encoding at offset 15 of a 32-byte window puts unit
 * 15 in bits 87:84, the encoding in bits 39:8, KIND_NONE in 7:5 and the
 * offset in 3:0 */
static void check_packing(void) {
  svBitVecVal vector[3] = {0, 0, 0};
  int         illegal   = efe_ref_decode((int)0xFFFFFFFF, 0x1001E, 32, vector);
  if (!illegal || efe_ref_uop_width(32) != 88 || efe_ref_uop_width(16) != 87 ||
      efe_ref_uop_width(8) != 86 || vector[0] != 0xFFFFFFEF || vector[1] != 0x000000FF ||
      vector[2] != 0x00F00000) {
    errors++;
    printf("  packing: %08x %08x %08x\n", vector[2], vector[1], vector[0]);
  }
}

/* -------------------------------------------------------------------------- */
/* Random 32-bit encodings                                                    */
/* -------------------------------------------------------------------------- */
static uint64_t state = 0x853C49E6748FEA9Bull;

static uint32_t next_random(void) {
  state ^= state << 13;
  state ^= state >> 7;
  state ^= state << 17;
  return (uint32_t)(state >> 16);
}

/* Half of the encodings are uniform. The other half take a major opcode of
 * RV64GC and, often, a funct7 or funct5 value that the manual defines, so
 * that most of them are legal or one field away from legal. */
static uint32_t random_encoding(void) {
  static const uint32_t opcodes[] = {0x03, 0x07, 0x0F, 0x13, 0x17, 0x1B, 0x23, 0x27, 0x2F, 0x33,
                                     0x37, 0x3B, 0x43, 0x47, 0x4B, 0x4F, 0x53, 0x63, 0x67, 0x6F,
                                     0x73};
  static const uint32_t funct7s[] = {0x00, 0x20, 0x01, 0x02, 0x04, 0x05, 0x08, 0x09, 0x0C, 0x0D,
                                     0x10, 0x11, 0x14, 0x15, 0x20, 0x21, 0x2C, 0x2D, 0x50, 0x51,
                                     0x60, 0x61, 0x68, 0x69, 0x70, 0x71, 0x78, 0x79, 0x18, 0x30,
                                     0x09};
  uint32_t bits = next_random();
  if (next_random() & 1) return bits | 3;

  bits = (bits & ~0x7Fu) | opcodes[next_random() % (sizeof(opcodes) / sizeof(opcodes[0]))];
  if (next_random() % 4 != 0) {
    bits = (bits & 0x01FFFFFFu) | (funct7s[next_random() % (sizeof(funct7s) / sizeof(funct7s[0]))] << 25);
  }
  if (next_random() % 4 == 0) bits &= ~0x01F00000u;
  if ((bits & 0x7F) == 0x73 && next_random() % 2) bits &= 0xFFF0707F;
  return bits;
}

/* -------------------------------------------------------------------------- */
/* Field dump                                                                 */
/* -------------------------------------------------------------------------- */
/* One line per legal encoding, for the disassembler comparison: bits, unit,
 * op, word, size, unsigned_op, double_op, rounding, ordering, branch kind */
static void dump(FILE *file, uint32_t bits) {
  efe_ref_uop_t uop;
  if (efe_ref_decode_fields((int)bits, 0, WINDOW_BYTES, &uop)) return;
  fprintf(file, "%08x %u %u %u %u %u %u %u %u %u\n", bits, uop.unit, uop.op, uop.word, uop.size,
          uop.unsigned_op, uop.double_op, uop.rounding, uop.ordering, uop.branch_kind);
}

/* -------------------------------------------------------------------------- */
/* Main                                                                       */
/* -------------------------------------------------------------------------- */
int main(int argc, char **argv) {
  long compressed_legal = 0, compressed_total = 0, full_legal = 0, full_total = 0;
  long failed_checks = 0;
  FILE *dump_file = NULL;

  if (argc == 3 && strcmp(argv[1], "--dump") == 0) {
    dump_file = fopen(argv[2], "w");
    if (!dump_file) {
      printf("FAIL cannot write %s\n", argv[2]);
      return 1;
    }
  }

  check_directed();
  check_packing();
  failed_checks += errors != 0;
  printf("%s directed fields and packing\n", errors ? "FAIL" : "PASS");

  errors = 0;
  for (uint32_t bits = 0; bits < 0x10000; bits++) {
    efe_ref_uop_t uop;
    if ((bits & 3) == 3) continue;
    compressed_total++;
    compare(bits);
    if (dump_file) dump(dump_file, bits);
    compressed_legal += !efe_ref_decode_fields((int)bits, 0, WINDOW_BYTES, &uop);
  }
  failed_checks += errors != 0;
  printf("%s every 16-bit encoding: %ld, %ld legal, %ld disagreements\n", errors ? "FAIL" : "PASS",
         compressed_total, compressed_legal, errors);

  errors = 0;
  for (long i = 0; i < RANDOM_ENCODINGS; i++) {
    efe_ref_uop_t uop;
    uint32_t      bits = random_encoding();
    full_total++;
    compare(bits);
    if (dump_file) dump(dump_file, bits);
    full_legal += !efe_ref_decode_fields((int)bits, 0, WINDOW_BYTES, &uop);
  }
  failed_checks += errors != 0;
  printf("%s random 32-bit encodings: %ld, %ld legal, %ld disagreements\n",
         errors ? "FAIL" : "PASS", full_total, full_legal, errors);

  if (dump_file) fclose(dump_file);
  printf("%ld passed, %ld failed\n", 3 - failed_checks, failed_checks);
  return failed_checks != 0;
}
