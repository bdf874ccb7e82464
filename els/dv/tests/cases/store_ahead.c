/* ========================================================================== */
/* store_ahead.c : loads ahead of late store addresses on a few lines         */
/* ========================================================================== */

#define ITERATIONS 1200
#define SLOTS      32

static long lines[4][8] __attribute__((aligned(64)));
static long counter __attribute__((aligned(64)));
static unsigned char slot_table[SLOTS];
static volatile long results[16];

static unsigned long generator_state = 0x853c49e6748fea9bul;

static unsigned long next_random(void)
{
  generator_state = generator_state * 6364136223846793005ul + 1442695040888963407ul;
  return generator_state >> 33;
}

long main(void)
{
  volatile long *flat = &lines[0][0];
  long sum = 0;
  long added = 0;

  /* Store slots and line contents */
  for (unsigned long i = 0; i < SLOTS; i++) {
    slot_table[i] = (unsigned char)(next_random() % 32);
  }
  for (unsigned long i = 0; i < 32; i++) flat[i] = (long)(next_random() << 17) - (1l << 40);

  /* Each store's address comes from a table load and a divide, so it is
   * known late, while the loads that follow have their addresses at once. */
  for (unsigned long i = 0; i < ITERATIONS; i++) {
    unsigned long divisor = 3 + (i & 7);
    unsigned long slot = (slot_table[i % SLOTS] + (i / divisor)) % 32;
    long value = (long)(i * 0x9e3779b97f4a7c15ul);

    flat[slot] = value;
    if (i & 1) ((volatile int *)flat)[(2 * slot + 1) % 64] = (int)(value >> 13);
    if ((i & 3) == 2) ((volatile short *)flat)[(4 * slot + 3) % 128] = (short)i;

    sum += flat[(i + 1) % 32];
    sum += ((volatile int *)flat)[(2 * i + 3) % 64];
    sum += ((volatile signed char *)flat)[(8 * i + 5) % 256];
    sum += ((volatile unsigned short *)flat)[(4 * i + 2) % 128];
    sum ^= flat[slot];

    /* Barriers now and then */
    if ((i & 31) == 31) {
      __atomic_fetch_add(&counter, (long)i, __ATOMIC_RELAXED);
      added += (long)i;
    }
    if ((i & 63) == 47) __asm__ volatile("fence rw, rw" ::: "memory");
    results[i & 15] = sum;
  }
  return counter != added;
}
