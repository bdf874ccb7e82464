/* ========================================================================== */
/* ebr_iss.c : RV64IMC model for program-driven fetch                         */
/* ========================================================================== */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

/* -------------------------------------------------------------------------- */
/* Memory map                                                                 */
/* -------------------------------------------------------------------------- */
/* These follow dv/tests/cases/link.ld. Code and constants are read-only,
 * the cold region always misses, and the first page is the null page. */
#define MEMORY_BASE        0x10000ull
#define MEMORY_END         0x40000ull
#define READ_ONLY_END      0x20000ull
#define COLD_BASE          0x30000ull
#define NULL_PAGE_END      0x1000ull
#define MEMORY_BYTES       (MEMORY_END - MEMORY_BASE)
#define LINE_BYTES         64u
#define LINES              (MEMORY_BYTES / LINE_BYTES)

/* -------------------------------------------------------------------------- */
/* Latency hints                                                              */
/* -------------------------------------------------------------------------- */
/* A miss taints its destination. Instructions that read a tainted register
 * report the miss latency too, for as long as the miss lies within the
 * taint window of instructions behind them. */
#define MISS_LATENCY       200u
#define TAINT_WINDOW       256u

/* -------------------------------------------------------------------------- */
/* Capacities                                                                 */
/* -------------------------------------------------------------------------- */
#define SNAPSHOT_CAPACITY  32768u
#define UNDO_CAPACITY      (1u << 20)

/* -------------------------------------------------------------------------- */
/* Report encoding                                                            */
/* -------------------------------------------------------------------------- */
/* Branch kinds and event classes carry the codes of ebr_pkg. */
enum {
  KIND_CONDITIONAL = 0,
  KIND_JUMP        = 1,
  KIND_INDIRECT    = 2,
  KIND_CALL        = 3,
  KIND_RETURN      = 4
};

enum {
  EVENT_NULL_PAGE        = 0,
  EVENT_READ_ONLY_STORE  = 1,
  EVENT_OUT_OF_RANGE     = 2,
  EVENT_MISALIGNED_FETCH = 6,
  EVENT_DIVIDE_BY_ZERO   = 7
};

enum {
  FLAG_COMPRESSED        = 1 << 0,
  FLAG_BRANCH            = 1 << 1,
  FLAG_TAKEN             = 1 << 2,
  FLAG_DESTINATION       = 1 << 3,
  FLAG_EXCEPTION         = 1 << 4,
  FLAG_DONE              = 1 << 5,
  FLAG_EVENT             = 1 << 6
};

#define SYSCALL_EXIT       93u

/* -------------------------------------------------------------------------- */
/* State                                                                      */
/* -------------------------------------------------------------------------- */
typedef struct {
  uint64_t x[32];
  uint32_t taint[32];
  uint64_t pc;
  int32_t  exit_code;
} hart_t;

typedef struct {
  int32_t  id;
  hart_t   hart;
  uint64_t undo_position;
} snapshot_t;

typedef struct {
  uint64_t address;
  uint64_t value;
  uint32_t size;
} undo_t;

typedef struct {
  uint64_t pc;
  uint32_t flags;
  uint32_t kind;
  uint64_t decoded_target;
  uint64_t next_pc;
  uint32_t destination;
  uint32_t latency;
  uint64_t address;
  uint32_t event_class;
} report_t;

static uint8_t     image[MEMORY_BYTES];
static uint8_t     memory[MEMORY_BYTES];
static uint8_t     line_touched[LINES];
static hart_t      hart;

static snapshot_t *snapshots;
static uint32_t    snapshot_head;
static uint32_t    snapshot_count;
static int32_t     snapshot_next_id;

static undo_t     *undo_log;
static uint64_t    undo_begin;
static uint64_t    undo_end;

static int         loaded;

/* -------------------------------------------------------------------------- */
/* Failure                                                                    */
/* -------------------------------------------------------------------------- */
/* The testbench has no way to recover a lost state, so stop the run. */
static void fail(const char *message)
{
  fprintf(stderr, "ebr_iss: %s\n", message);
  exit(1);
}

/* -------------------------------------------------------------------------- */
/* Memory access                                                              */
/* -------------------------------------------------------------------------- */
static int mapped(uint64_t address, uint32_t size)
{
  return address >= MEMORY_BASE && address < MEMORY_END && size <= MEMORY_END - address;
}

static uint64_t memory_read(uint64_t address, uint32_t size)
{
  uint64_t value = 0;
  for (uint32_t i = 0; i < size; i++) {
    value |= (uint64_t)memory[address - MEMORY_BASE + i] << (8 * i);
  }
  return value;
}

static void memory_write(uint64_t address, uint32_t size, uint64_t value)
{
  for (uint32_t i = 0; i < size; i++) {
    memory[address - MEMORY_BASE + i] = (uint8_t)(value >> (8 * i));
  }
}

static void store_logged(uint64_t address, uint32_t size, uint64_t value)
{
  if (undo_end - undo_begin >= UNDO_CAPACITY) {
    fail("undo log full, instructions are not being retired");
  }
  undo_t *entry = &undo_log[undo_end % UNDO_CAPACITY];
  entry->address = address;
  entry->size = size;
  entry->value = memory_read(address, size);
  undo_end++;
  memory_write(address, size, value);
}

/* Returns nonzero on a miss. Lines stay warm across redirects. */
static int touch(uint64_t address)
{
  uint64_t line = (address - MEMORY_BASE) / LINE_BYTES;
  int miss = !line_touched[line] || address >= COLD_BASE;
  line_touched[line] = 1;
  return miss;
}

/* -------------------------------------------------------------------------- */
/* Compressed expansion                                                       */
/* -------------------------------------------------------------------------- */
static uint32_t bits(uint32_t word, int high, int low)
{
  return (word >> low) & ((1u << (high - low + 1)) - 1);
}

static int32_t sign(uint32_t value, int width)
{
  uint32_t shift = 32 - width;
  return (int32_t)(value << shift) >> shift;
}

static uint32_t encode_i(int32_t imm, uint32_t rs1, uint32_t funct3, uint32_t rd, uint32_t opcode)
{
  return ((uint32_t)imm & 0xfff) << 20 | rs1 << 15 | funct3 << 12 | rd << 7 | opcode;
}

static uint32_t encode_s(int32_t imm, uint32_t rs2, uint32_t rs1, uint32_t funct3, uint32_t opcode)
{
  uint32_t u = (uint32_t)imm;
  return bits(u, 11, 5) << 25 | rs2 << 20 | rs1 << 15 | funct3 << 12 | bits(u, 4, 0) << 7 | opcode;
}

static uint32_t encode_r(uint32_t funct7, uint32_t rs2, uint32_t rs1, uint32_t funct3, uint32_t rd,
                         uint32_t opcode)
{
  return funct7 << 25 | rs2 << 20 | rs1 << 15 | funct3 << 12 | rd << 7 | opcode;
}

static uint32_t encode_b(int32_t imm, uint32_t rs2, uint32_t rs1, uint32_t funct3)
{
  uint32_t u = (uint32_t)imm;
  return bits(u, 12, 12) << 31 | bits(u, 10, 5) << 25 | rs2 << 20 | rs1 << 15 | funct3 << 12 |
         bits(u, 4, 1) << 8 | bits(u, 11, 11) << 7 | 0x63;
}

static uint32_t encode_j(int32_t imm, uint32_t rd)
{
  uint32_t u = (uint32_t)imm;
  return bits(u, 20, 20) << 31 | bits(u, 10, 1) << 21 | bits(u, 11, 11) << 20 |
         bits(u, 19, 12) << 12 | rd << 7 | 0x6f;
}

/* Returns the 32-bit equivalent, or 0 for an illegal encoding. */
static uint32_t expand(uint32_t c)
{
  uint32_t funct3 = bits(c, 15, 13);
  uint32_t rd = bits(c, 11, 7);
  uint32_t rs2 = bits(c, 6, 2);
  uint32_t rd_short = 8 + bits(c, 4, 2);
  uint32_t rs1_short = 8 + bits(c, 9, 7);
  int32_t imm6 = sign(bits(c, 12, 12) << 5 | bits(c, 6, 2), 6);
  uint32_t word_offset = bits(c, 12, 10) << 3 | bits(c, 6, 6) << 2 | bits(c, 5, 5) << 6;
  uint32_t double_offset = bits(c, 12, 10) << 3 | bits(c, 6, 5) << 6;
  int32_t offset;

  switch (bits(c, 1, 0) << 3 | funct3) {

  /* Quadrant 0 */
  case 0x00:
    offset = (int32_t)(bits(c, 12, 11) << 4 | bits(c, 10, 7) << 6 | bits(c, 6, 6) << 2 |
                       bits(c, 5, 5) << 3);
    return offset ? encode_i(offset, 2, 0, rd_short, 0x13) : 0;
  case 0x02:
    return encode_i((int32_t)word_offset, rs1_short, 2, rd_short, 0x03);
  case 0x03:
    return encode_i((int32_t)double_offset, rs1_short, 3, rd_short, 0x03);
  case 0x06:
    return encode_s((int32_t)word_offset, rd_short, rs1_short, 2, 0x23);
  case 0x07:
    return encode_s((int32_t)double_offset, rd_short, rs1_short, 3, 0x23);

  /* Quadrant 1 */
  case 0x08:
    return encode_i(imm6, rd, 0, rd, 0x13);
  case 0x09:
    return rd ? encode_i(imm6, rd, 0, rd, 0x1b) : 0;
  case 0x0a:
    return encode_i(imm6, 0, 0, rd, 0x13);
  case 0x0b:
    if (rd == 2) {
      offset = sign(bits(c, 12, 12) << 9 | bits(c, 6, 6) << 4 | bits(c, 5, 5) << 6 |
                    bits(c, 4, 3) << 7 | bits(c, 2, 2) << 5, 10);
      return offset ? encode_i(offset, 2, 0, 2, 0x13) : 0;
    }
    return (imm6 && rd) ? ((uint32_t)imm6 << 12 | rd << 7 | 0x37) : 0;
  case 0x0c:
    switch (bits(c, 11, 10)) {
    case 0:
      return encode_r(0x00, 0, rs1_short, 5, rs1_short, 0x13) | bits(c, 12, 12) << 25 | rs2 << 20;
    case 1:
      return encode_r(0x20, 0, rs1_short, 5, rs1_short, 0x13) | bits(c, 12, 12) << 25 | rs2 << 20;
    case 2:
      return encode_i(imm6, rs1_short, 7, rs1_short, 0x13);
    default: {
      static const uint32_t funct3_of[4] = {0, 4, 6, 7};
      uint32_t operation = bits(c, 6, 5);
      if (!bits(c, 12, 12)) {
        return encode_r(operation == 0 ? 0x20 : 0x00, rd_short, rs1_short, funct3_of[operation],
                        rs1_short, 0x33);
      }
      if (operation == 0) {
        return encode_r(0x20, rd_short, rs1_short, 0, rs1_short, 0x3b);
      }
      if (operation == 1) {
        return encode_r(0x00, rd_short, rs1_short, 0, rs1_short, 0x3b);
      }
      return 0;
    }
    }
  case 0x0d:
    offset = sign(bits(c, 12, 12) << 11 | bits(c, 11, 11) << 4 | bits(c, 10, 9) << 8 |
                  bits(c, 8, 8) << 10 | bits(c, 7, 7) << 6 | bits(c, 6, 6) << 7 |
                  bits(c, 5, 3) << 1 | bits(c, 2, 2) << 5, 12);
    return encode_j(offset, 0);
  case 0x0e:
  case 0x0f:
    offset = sign(bits(c, 12, 12) << 8 | bits(c, 11, 10) << 3 | bits(c, 6, 5) << 6 |
                  bits(c, 4, 3) << 1 | bits(c, 2, 2) << 5, 9);
    return encode_b(offset, 0, rs1_short, funct3 == 6 ? 0 : 1);

  /* Quadrant 2 */
  case 0x10:
    return encode_r(0x00, 0, rd, 1, rd, 0x13) | bits(c, 12, 12) << 25 | rs2 << 20;
  case 0x12:
    offset = (int32_t)(bits(c, 12, 12) << 5 | bits(c, 6, 4) << 2 | bits(c, 3, 2) << 6);
    return rd ? encode_i(offset, 2, 2, rd, 0x03) : 0;
  case 0x13:
    offset = (int32_t)(bits(c, 12, 12) << 5 | bits(c, 6, 5) << 3 | bits(c, 4, 2) << 6);
    return rd ? encode_i(offset, 2, 3, rd, 0x03) : 0;
  case 0x14:
    if (!bits(c, 12, 12)) {
      if (rs2 == 0) {
        return rd ? encode_i(0, rd, 0, 0, 0x67) : 0;
      }
      return encode_r(0x00, rs2, 0, 0, rd, 0x33);
    }
    if (rs2 == 0) {
      return rd ? encode_i(0, rd, 0, 1, 0x67) : 0x00100073;
    }
    return encode_r(0x00, rs2, rd, 0, rd, 0x33);
  case 0x16:
    offset = (int32_t)(bits(c, 12, 9) << 2 | bits(c, 8, 7) << 6);
    return encode_s(offset, rs2, 2, 2, 0x23);
  case 0x17:
    offset = (int32_t)(bits(c, 12, 10) << 3 | bits(c, 9, 7) << 6);
    return encode_s(offset, rs2, 2, 3, 0x23);
  default:
    return 0;
  }
}

/* -------------------------------------------------------------------------- */
/* Arithmetic                                                                 */
/* -------------------------------------------------------------------------- */
static uint64_t multiply_high(uint64_t a, uint64_t b, int a_signed, int b_signed)
{
  __int128 wide_a = a_signed ? (__int128)(int64_t)a : (__int128)a;
  __int128 wide_b = b_signed ? (__int128)(int64_t)b : (__int128)b;
  return (uint64_t)((unsigned __int128)(wide_a * wide_b) >> 64);
}

static uint64_t divide(uint64_t a, uint64_t b, uint32_t funct3, int word, int *by_zero)
{
  *by_zero = (word ? (uint32_t)b : b) == 0;
  if (word) {
    int32_t sa = (int32_t)a, sb = (int32_t)b;
    uint32_t ua = (uint32_t)a, ub = (uint32_t)b;
    int32_t result;
    switch (funct3) {
    case 4: result = ub == 0 ? -1 : (sa == INT32_MIN && sb == -1) ? sa : sa / sb; break;
    case 5: result = (int32_t)(ub == 0 ? 0xffffffffu : ua / ub); break;
    case 6: result = ub == 0 ? sa : (sa == INT32_MIN && sb == -1) ? 0 : sa % sb; break;
    default: result = (int32_t)(ub == 0 ? ua : ua % ub); break;
    }
    return (uint64_t)(int64_t)result;
  }
  int64_t sa = (int64_t)a, sb = (int64_t)b;
  switch (funct3) {
  case 4: return b == 0 ? ~0ull : (sa == INT64_MIN && sb == -1) ? a : (uint64_t)(sa / sb);
  case 5: return b == 0 ? ~0ull : a / b;
  case 6: return b == 0 ? a : (sa == INT64_MIN && sb == -1) ? 0 : (uint64_t)(sa % sb);
  default: return b == 0 ? a : a % b;
  }
}

static uint64_t alu(uint64_t a, uint64_t b, uint32_t funct3, uint32_t funct7, int immediate)
{
  uint32_t shift = (uint32_t)(b & 63);
  switch (funct3) {
  case 0: return (!immediate && funct7 == 0x20) ? a - b : a + b;
  case 1: return a << shift;
  case 2: return (int64_t)a < (int64_t)b;
  case 3: return a < b;
  case 4: return a ^ b;
  case 5: return (funct7 & 0x20) ? (uint64_t)((int64_t)a >> shift) : a >> shift;
  case 6: return a | b;
  default: return a & b;
  }
}

static uint64_t alu_word(uint64_t a, uint64_t b, uint32_t funct3, uint32_t funct7, int immediate)
{
  uint32_t shift = (uint32_t)(b & 31);
  uint32_t result;
  switch (funct3) {
  case 0: result = (uint32_t)((!immediate && funct7 == 0x20) ? a - b : a + b); break;
  case 1: result = (uint32_t)a << shift; break;
  default:
    result = (funct7 & 0x20) ? (uint32_t)((int32_t)a >> shift) : (uint32_t)a >> shift;
    break;
  }
  return (uint64_t)(int64_t)(int32_t)result;
}

/* -------------------------------------------------------------------------- */
/* Snapshots                                                                  */
/* -------------------------------------------------------------------------- */
static snapshot_t *snapshot_at(uint32_t position)
{
  return &snapshots[(snapshot_head + position) % SNAPSHOT_CAPACITY];
}

static void snapshot_push(int32_t id)
{
  if (snapshot_count >= SNAPSHOT_CAPACITY) {
    fail("snapshot ring full, instructions are not being retired");
  }
  snapshot_t *entry = snapshot_at(snapshot_count);
  entry->id = id;
  entry->hart = hart;
  entry->undo_position = undo_end;
  snapshot_count++;
}

/* Ids rise along the ring, so a binary search finds one. */
static int snapshot_find(int32_t id, uint32_t *position)
{
  uint32_t low = 0, high = snapshot_count;
  while (low < high) {
    uint32_t middle = low + (high - low) / 2;
    if (snapshot_at(middle)->id < id) {
      low = middle + 1;
    } else {
      high = middle;
    }
  }
  *position = low;
  return low < snapshot_count && snapshot_at(low)->id == id;
}

/* -------------------------------------------------------------------------- */
/* Execute                                                                    */
/* -------------------------------------------------------------------------- */
static uint32_t source_taint(uint32_t rs1, uint32_t rs2, int uses_rs2, uint32_t id)
{
  uint32_t newest = 0;
  if (rs1 && hart.taint[rs1] && id - hart.taint[rs1] <= TAINT_WINDOW) {
    newest = hart.taint[rs1];
  }
  if (uses_rs2 && rs2 && hart.taint[rs2] && id - hart.taint[rs2] <= TAINT_WINDOW &&
      hart.taint[rs2] > newest) {
    newest = hart.taint[rs2];
  }
  return newest;
}

static void execute(report_t *report, uint32_t id)
{
  uint64_t pc = hart.pc;
  uint32_t length = 4;
  uint32_t word;

  memset(report, 0, sizeof(*report));
  report->pc = pc;

  /* Fetch */
  if (pc & 1) {
    report->flags = FLAG_EXCEPTION | FLAG_EVENT;
    report->event_class = EVENT_MISALIGNED_FETCH;
    report->next_pc = pc + 4;
    hart.pc = report->next_pc;
    return;
  }
  if (!mapped(pc, 2) || ((memory_read(pc, 2) & 3) == 3 && !mapped(pc, 4))) {
    report->flags = FLAG_EXCEPTION | FLAG_EVENT;
    report->event_class = EVENT_OUT_OF_RANGE;
    report->next_pc = pc + 4;
    hart.pc = report->next_pc;
    return;
  }
  word = (uint32_t)memory_read(pc, 2);
  if ((word & 3) == 3) {
    word = (uint32_t)memory_read(pc, 4);
  } else {
    length = 2;
    report->flags |= FLAG_COMPRESSED;
    word = expand(word);
  }

  /* Decode */
  uint32_t opcode = bits(word, 6, 0);
  uint32_t rd = bits(word, 11, 7);
  uint32_t funct3 = bits(word, 14, 12);
  uint32_t rs1 = bits(word, 19, 15);
  uint32_t rs2 = bits(word, 24, 20);
  uint32_t funct7 = bits(word, 31, 25);
  int64_t imm_i = sign(bits(word, 31, 20), 12);
  int64_t imm_s = sign(bits(word, 31, 25) << 5 | bits(word, 11, 7), 12);
  int64_t imm_b = sign(bits(word, 31, 31) << 12 | bits(word, 7, 7) << 11 |
                       bits(word, 30, 25) << 5 | bits(word, 11, 8) << 1, 13);
  int64_t imm_j = sign(bits(word, 31, 31) << 20 | bits(word, 19, 12) << 12 |
                       bits(word, 20, 20) << 11 | bits(word, 30, 21) << 1, 21);
  int64_t imm_u = (int64_t)(int32_t)(word & 0xfffff000u);
  uint64_t a = hart.x[rs1];
  uint64_t b = hart.x[rs2];
  uint64_t next_pc = pc + length;
  uint64_t result = 0;
  int writes = 0;
  int uses_rs2 = 0;
  int miss = 0;
  int by_zero = 0;
  uint32_t size = 1u << (funct3 & 3);

  switch (opcode) {
  case 0x37:
    result = (uint64_t)imm_u;
    writes = 1;
    rs1 = 0;
    break;
  case 0x17:
    result = pc + (uint64_t)imm_u;
    writes = 1;
    rs1 = 0;
    break;

  /* Jumps */
  case 0x6f:
    report->flags |= FLAG_BRANCH | FLAG_TAKEN;
    report->kind = rd == 1 ? KIND_CALL : KIND_JUMP;
    next_pc = pc + (uint64_t)imm_j;
    report->decoded_target = next_pc;
    result = pc + length;
    writes = 1;
    rs1 = 0;
    break;
  case 0x67:
    if (funct3 != 0) {
      goto illegal;
    }
    report->flags |= FLAG_BRANCH | FLAG_TAKEN;
    report->kind = rd == 1 ? KIND_CALL : (rd == 0 && rs1 == 1) ? KIND_RETURN : KIND_INDIRECT;
    next_pc = (a + (uint64_t)imm_i) & ~1ull;
    report->decoded_target = next_pc;
    result = pc + length;
    writes = 1;
    break;

  /* Conditional branches */
  case 0x63: {
    int taken;
    uses_rs2 = 1;
    switch (funct3) {
    case 0: taken = a == b; break;
    case 1: taken = a != b; break;
    case 4: taken = (int64_t)a < (int64_t)b; break;
    case 5: taken = (int64_t)a >= (int64_t)b; break;
    case 6: taken = a < b; break;
    case 7: taken = a >= b; break;
    default: goto illegal;
    }
    report->flags |= FLAG_BRANCH;
    report->kind = KIND_CONDITIONAL;
    report->decoded_target = pc + (uint64_t)imm_b;
    if (taken) {
      report->flags |= FLAG_TAKEN;
      next_pc = report->decoded_target;
    }
    break;
  }

  /* Loads */
  case 0x03:
    if (funct3 == 7) {
      goto illegal;
    }
    report->address = a + (uint64_t)imm_i;
    writes = 1;
    if (report->address < NULL_PAGE_END) {
      report->flags |= FLAG_EXCEPTION | FLAG_EVENT;
      report->event_class = EVENT_NULL_PAGE;
    } else if (!mapped(report->address, size)) {
      report->flags |= FLAG_EXCEPTION | FLAG_EVENT;
      report->event_class = EVENT_OUT_OF_RANGE;
    } else {
      miss = touch(report->address);
      result = memory_read(report->address, size);
      if (!(funct3 & 4) && size < 8) {
        result = (uint64_t)((int64_t)(result << (64 - 8 * size)) >> (64 - 8 * size));
      }
    }
    break;

  /* Stores */
  case 0x23:
    if (funct3 > 3) {
      goto illegal;
    }
    uses_rs2 = 1;
    report->address = a + (uint64_t)imm_s;
    if (report->address < NULL_PAGE_END) {
      report->flags |= FLAG_EXCEPTION | FLAG_EVENT;
      report->event_class = EVENT_NULL_PAGE;
    } else if (!mapped(report->address, size)) {
      report->flags |= FLAG_EXCEPTION | FLAG_EVENT;
      report->event_class = EVENT_OUT_OF_RANGE;
    } else if (report->address < READ_ONLY_END) {
      report->flags |= FLAG_EXCEPTION | FLAG_EVENT;
      report->event_class = EVENT_READ_ONLY_STORE;
    } else {
      touch(report->address);
      store_logged(report->address, size, b);
    }
    break;

  /* Integer */
  case 0x13:
    if ((funct3 == 1 && bits(word, 31, 26) != 0) ||
        (funct3 == 5 && (bits(word, 31, 26) & ~0x10u) != 0)) {
      goto illegal;
    }
    result = alu(a, (uint64_t)imm_i, funct3, funct7, 1);
    writes = 1;
    break;
  case 0x1b:
    if (funct3 != 0 && funct3 != 1 && funct3 != 5) {
      goto illegal;
    }
    result = alu_word(a, (uint64_t)imm_i, funct3, funct7, 1);
    writes = 1;
    break;
  case 0x33:
    uses_rs2 = 1;
    writes = 1;
    if (funct7 == 0x01) {
      switch (funct3) {
      case 0: result = a * b; break;
      case 1: result = multiply_high(a, b, 1, 1); break;
      case 2: result = multiply_high(a, b, 1, 0); break;
      case 3: result = multiply_high(a, b, 0, 0); break;
      default: result = divide(a, b, funct3, 0, &by_zero); break;
      }
    } else if (funct7 == 0x00 || (funct7 == 0x20 && (funct3 == 0 || funct3 == 5))) {
      result = alu(a, b, funct3, funct7, 0);
    } else {
      goto illegal;
    }
    break;
  case 0x3b:
    uses_rs2 = 1;
    writes = 1;
    if (funct7 == 0x01 && funct3 == 0) {
      result = (uint64_t)(int64_t)(int32_t)(uint32_t)(a * b);
    } else if (funct7 == 0x01 && funct3 >= 4) {
      result = divide(a, b, funct3, 1, &by_zero);
    } else if ((funct7 == 0x00 && (funct3 == 0 || funct3 == 1 || funct3 == 5)) ||
               (funct7 == 0x20 && (funct3 == 0 || funct3 == 5))) {
      result = alu_word(a, b, funct3, funct7, 0);
    } else {
      goto illegal;
    }
    break;

  /* Fence and system */
  case 0x0f:
    break;
  case 0x73:
    if (word == 0x00000073 && hart.x[17] == SYSCALL_EXIT) {
      report->flags |= FLAG_DONE;
      hart.exit_code = (int32_t)(hart.x[10] & 0xff);
      break;
    }
    goto illegal;

  default:
  illegal:
    report->flags |= FLAG_EXCEPTION;
    writes = 0;
    uses_rs2 = 0;
    rs1 = 0;
    break;
  }

  if (by_zero) {
    report->flags |= FLAG_EVENT;
    report->event_class = EVENT_DIVIDE_BY_ZERO;
  }

  /* Latency hint */
  uint32_t inherited = source_taint(rs1, rs2, uses_rs2, id);
  report->latency = (miss || inherited) ? MISS_LATENCY : 0;

  /* Write back */
  if (writes && rd != 0) {
    hart.x[rd] = result;
    hart.taint[rd] = miss ? id : inherited;
    report->flags |= FLAG_DESTINATION;
    report->destination = rd;
  }
  report->next_pc = next_pc;
  hart.pc = next_pc;
}

/* -------------------------------------------------------------------------- */
/* DPI functions                                                              */
/* -------------------------------------------------------------------------- */
static void restart(uint64_t pc)
{
  memcpy(memory, image, sizeof(memory));
  memset(line_touched, 0, sizeof(line_touched));
  memset(&hart, 0, sizeof(hart));
  hart.pc = pc;
  hart.exit_code = -1;
  undo_begin = 0;
  undo_end = 0;
  snapshot_head = 0;
  snapshot_count = 0;

  /* Snapshot 0 is the state before the first instruction */
  snapshot_push(0);
  if (snapshot_next_id < 1) {
    snapshot_next_id = 1;
  }
}

int ebr_iss_load(const char *image_path, long long base, long long entry)
{
  FILE *file = fopen(image_path, "rb");
  if (!file) {
    fprintf(stderr, "ebr_iss: cannot open image %s\n", image_path);
    return -1;
  }
  if ((uint64_t)base < MEMORY_BASE || (uint64_t)base >= MEMORY_END) {
    fprintf(stderr, "ebr_iss: image base %llx is outside the memory map\n", base);
    fclose(file);
    return -1;
  }

  memset(image, 0, sizeof(image));
  size_t room = (size_t)(MEMORY_END - (uint64_t)base);
  size_t length = fread(image + (base - (long long)MEMORY_BASE), 1, room, file);
  int too_long = fgetc(file) != EOF;
  fclose(file);
  if (length == 0 || too_long) {
    fprintf(stderr, "ebr_iss: image %s is empty or larger than memory\n", image_path);
    return -1;
  }

  if (!snapshots) {
    snapshots = (snapshot_t *)malloc(sizeof(snapshot_t) * SNAPSHOT_CAPACITY);
    undo_log = (undo_t *)malloc(sizeof(undo_t) * UNDO_CAPACITY);
    if (!snapshots || !undo_log) {
      fail("out of memory");
    }
  }
  snapshot_next_id = 1;
  restart((uint64_t)entry);
  loaded = 1;
  return 0;
}

/* Executes the next instruction on the current path and returns its
 * snapshot. Flags and codes are those of the report encoding above. */
int ebr_iss_step(long long *pc, int *flags, int *kind, long long *decoded_target,
                 long long *next_pc, int *destination, int *latency, long long *address,
                 int *event_class)
{
  report_t report;
  int32_t id;

  if (!loaded) {
    fail("step before an image was loaded");
  }
  id = snapshot_next_id++;
  execute(&report, (uint32_t)id);
  snapshot_push(id);

  *pc = (long long)report.pc;
  *flags = (int)report.flags;
  *kind = (int)report.kind;
  *decoded_target = (long long)report.decoded_target;
  *next_pc = (long long)report.next_pc;
  *destination = (int)report.destination;
  *latency = (int)report.latency;
  *address = (long long)report.address;
  *event_class = (int)report.event_class;
  return id;
}

/* Restores the state right after the snapshot's instruction and continues
 * at pc. Every younger snapshot is dropped. */
int ebr_iss_redirect(int snapshot, long long pc)
{
  uint32_t position;

  /* A negative snapshot restarts the program from its loaded image */
  if (snapshot < 0) {
    restart((uint64_t)pc);
    return 0;
  }
  if (!snapshot_find(snapshot, &position)) {
    fprintf(stderr, "ebr_iss: redirect to snapshot %d, which is not live\n", snapshot);
    return -1;
  }
  snapshot_t *entry = snapshot_at(position);
  while (undo_end > entry->undo_position) {
    undo_end--;
    undo_t *undo = &undo_log[undo_end % UNDO_CAPACITY];
    memory_write(undo->address, undo->size, undo->value);
  }
  hart = entry->hart;
  hart.pc = (uint64_t)pc;
  snapshot_count = position + 1;
  return 0;
}

/* Drops every snapshot older than the retired one and trims the undo log. */
int ebr_iss_retire(int snapshot)
{
  uint32_t position;

  if (!snapshot_find(snapshot, &position)) {
    fprintf(stderr, "ebr_iss: retire of snapshot %d, which is not live\n", snapshot);
    return -1;
  }
  snapshot_head = (snapshot_head + position) % SNAPSHOT_CAPACITY;
  snapshot_count -= position;
  undo_begin = snapshot_at(0)->undo_position;
  return 0;
}

/* Status passed to the exit call on the current path, or -1 */
int ebr_iss_exit_code(void)
{
  return hart.exit_code;
}

int ebr_iss_live_snapshots(void)
{
  return (int)snapshot_count;
}

#ifdef __cplusplus
}
#endif
