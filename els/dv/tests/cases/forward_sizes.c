/* ========================================================================== */
/* forward_sizes.c : store-to-load forwarding at every size and offset        */
/* ========================================================================== */

typedef unsigned char  u8;
typedef unsigned short u16;
typedef unsigned int   u32;
typedef unsigned long  u64;

#define PATTERNS 4

static u64 area[8] __attribute__((aligned(64)));

static u64 generator_state = 0x2545f4914f6cdd1dul;

/* About half the bytes of a pattern have their top bit set, so extension shows */
static u64 next_pattern(void)
{
  generator_state ^= generator_state >> 12;
  generator_state ^= generator_state << 25;
  generator_state ^= generator_state >> 27;
  return generator_state * 0x2545f4914f6cdd1dul;
}

/* -------------------------------------------------------------------------- */
/* Loads                                                                      */
/* -------------------------------------------------------------------------- */
/* The loads are written out, because the compiler picks an unsigned load and
 * a shift for a signed byte, and an integer load for a float it only moves. */
#define INTEGER_LOAD(name, instruction)                                             \
  static inline u64 name(volatile u8 *address)                                      \
  {                                                                                 \
    u64 value;                                                                      \
    __asm__ volatile(instruction " %0, %1" : "=r"(value) : "m"(*address));          \
    return value;                                                                   \
  }

INTEGER_LOAD(load_byte, "lb")
INTEGER_LOAD(load_byte_unsigned, "lbu")
INTEGER_LOAD(load_half, "lh")
INTEGER_LOAD(load_half_unsigned, "lhu")
INTEGER_LOAD(load_word, "lw")
INTEGER_LOAD(load_word_unsigned, "lwu")
INTEGER_LOAD(load_double, "ld")

static inline u64 load_single(volatile u8 *address)
{
  u64 value;
  float register_value;
  __asm__ volatile("flw %1, %2\n\tfmv.x.w %0, %1"
                   : "=r"(value), "=&f"(register_value)
                   : "m"(*address));
  return value;
}

static inline u64 load_dual(volatile u8 *address)
{
  u64 value;
  double register_value;
  __asm__ volatile("fld %1, %2\n\tfmv.x.d %0, %1"
                   : "=r"(value), "=&f"(register_value)
                   : "m"(*address));
  return value;
}

static inline void store_single(volatile u8 *address, u64 bits)
{
  float register_value;
  __asm__ volatile("fmv.w.x %0, %2\n\tfsw %0, %1"
                   : "=&f"(register_value), "=m"(*address)
                   : "r"(bits));
}

static inline void store_dual(volatile u8 *address, u64 bits)
{
  double register_value;
  __asm__ volatile("fmv.d.x %0, %2\n\tfsd %0, %1"
                   : "=&f"(register_value), "=m"(*address)
                   : "r"(bits));
}

/* -------------------------------------------------------------------------- */
/* Cases                                                                      */
/* -------------------------------------------------------------------------- */
/* Background doubleword, then a store of one size and offset, then a load of
 * another size at every offset of the word: full cover, part cover and none. */
#define STORE_LOAD_CASE(name, store_type, load, load_size)                          \
  static u64 name(volatile u8 *word, u64 pattern, u64 background)                   \
  {                                                                                 \
    u64 sum = 0;                                                                    \
    for (u64 store_offset = 0; store_offset < 8; store_offset += sizeof(store_type)) \
      for (u64 load_offset = 0; load_offset < 8; load_offset += load_size) {        \
        *(volatile u64 *)word = background;                                         \
        *(volatile store_type *)(word + store_offset) = (store_type)pattern;        \
        sum = sum * 31 + load(word + load_offset);                                  \
        pattern = pattern >> 7 | pattern << 57;                                     \
      }                                                                             \
    return sum;                                                                     \
  }

#define STORE_SIZE(suffix, store_type)                                   \
  STORE_LOAD_CASE(lb_after_##suffix, store_type, load_byte, 1)           \
  STORE_LOAD_CASE(lbu_after_##suffix, store_type, load_byte_unsigned, 1) \
  STORE_LOAD_CASE(lh_after_##suffix, store_type, load_half, 2)           \
  STORE_LOAD_CASE(lhu_after_##suffix, store_type, load_half_unsigned, 2) \
  STORE_LOAD_CASE(lw_after_##suffix, store_type, load_word, 4)           \
  STORE_LOAD_CASE(lwu_after_##suffix, store_type, load_word_unsigned, 4) \
  STORE_LOAD_CASE(ld_after_##suffix, store_type, load_double, 8)         \
  STORE_LOAD_CASE(flw_after_##suffix, store_type, load_single, 4)        \
  STORE_LOAD_CASE(fld_after_##suffix, store_type, load_dual, 8)

STORE_SIZE(sb, u8)
STORE_SIZE(sh, u16)
STORE_SIZE(sw, u32)
STORE_SIZE(sd, u64)

/* FP stores, read back by integer loads of every size */
static u64 fp_stores(volatile u8 *word, u64 pattern)
{
  u64 sum = 0;
  for (u64 offset = 0; offset < 8; offset += 4) {
    *(volatile u64 *)word = ~pattern;
    store_single(word + offset, pattern);
    sum = sum * 31 + load_byte(word + offset + 3);
    sum = sum * 31 + load_half_unsigned(word + offset + 2);
    sum = sum * 31 + load_word(word + offset);
    sum = sum * 31 + load_single(word + offset);
    sum = sum * 31 + load_double(word);
    pattern = pattern >> 7 | pattern << 57;
  }
  store_dual(word, pattern);
  sum = sum * 31 + load_half(word + 6);
  sum = sum * 31 + load_word_unsigned(word + 4);
  sum = sum * 31 + load_single(word + 4);
  return sum;
}

typedef u64 (*case_function)(volatile u8 *, u64, u64);

static const case_function cases[] = {
  lb_after_sb, lbu_after_sb, lh_after_sb, lhu_after_sb, lw_after_sb,
  lwu_after_sb, ld_after_sb, flw_after_sb, fld_after_sb,
  lb_after_sh, lbu_after_sh, lh_after_sh, lhu_after_sh, lw_after_sh,
  lwu_after_sh, ld_after_sh, flw_after_sh, fld_after_sh,
  lb_after_sw, lbu_after_sw, lh_after_sw, lhu_after_sw, lw_after_sw,
  lwu_after_sw, ld_after_sw, flw_after_sw, fld_after_sw,
  lb_after_sd, lbu_after_sd, lh_after_sd, lhu_after_sd, lw_after_sd,
  lwu_after_sd, ld_after_sd, flw_after_sd, fld_after_sd,
};

long main(void)
{
  u64 sum = 0;
  unsigned long count = sizeof(cases) / sizeof(cases[0]);

  /* Each case on its own word, so stores of one case never meet the next */
  for (unsigned long pattern = 0; pattern < PATTERNS; pattern++) {
    for (unsigned long i = 0; i < count; i++) {
      volatile u8 *word = (volatile u8 *)&area[i & 7];
      sum += cases[i](word, next_pattern(), next_pattern());
    }
    sum += fp_stores((volatile u8 *)&area[pattern & 7], next_pattern());
  }

  /* The sum goes to memory, so no part of it is dropped */
  area[0] = sum;
  return 0;
}
