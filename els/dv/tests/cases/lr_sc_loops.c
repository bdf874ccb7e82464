/* ========================================================================== */
/* lr_sc_loops.c : LR/SC retry loops, a lock and a linked stack               */
/* ========================================================================== */

#define COUNTERS 8
#define ITEMS    24
#define ROUNDS   16

struct item {
  struct item *next;
  long         value;
};

static volatile long counters[COUNTERS * 8] __attribute__((aligned(64)));
static volatile int  narrow[COUNTERS] __attribute__((aligned(64)));
static volatile long lock __attribute__((aligned(64)));
static volatile long guarded[4];
static struct item  *volatile top __attribute__((aligned(64)));
static struct item   items[ITEMS];

/* -------------------------------------------------------------------------- */
/* Reservation primitives                                                     */
/* -------------------------------------------------------------------------- */
static inline long load_reserved(volatile void *address)
{
  long value;
  __asm__ volatile("lr.d %0, (%1)" : "=r"(value) : "r"(address) : "memory");
  return value;
}

static inline long load_reserved_acquire(volatile void *address)
{
  long value;
  __asm__ volatile("lr.d.aq %0, (%1)" : "=r"(value) : "r"(address) : "memory");
  return value;
}

static inline long store_conditional(volatile void *address, long value)
{
  long failed;
  __asm__ volatile("sc.d %0, %2, (%1)" : "=r"(failed) : "r"(address), "r"(value) : "memory");
  return failed;
}

static inline long store_conditional_release(volatile void *address, long value)
{
  long failed;
  __asm__ volatile("sc.d.rl %0, %2, (%1)" : "=r"(failed) : "r"(address), "r"(value) : "memory");
  return failed;
}

static inline long load_reserved_word(volatile int *address)
{
  long value;
  __asm__ volatile("lr.w %0, (%1)" : "=r"(value) : "r"(address) : "memory");
  return value;
}

static inline long store_conditional_word(volatile int *address, long value)
{
  long failed;
  __asm__ volatile("sc.w %0, %2, (%1)" : "=r"(failed) : "r"(address), "r"(value) : "memory");
  return failed;
}

/* -------------------------------------------------------------------------- */
/* Loops                                                                      */
/* -------------------------------------------------------------------------- */
static long fetch_add(volatile long *address, long step)
{
  long old;
  do {
    old = load_reserved(address);
  } while (store_conditional(address, old + step));
  return old;
}

static long fetch_add_word(volatile int *address, long step)
{
  long old;
  do {
    old = load_reserved_word(address);
  } while (store_conditional_word(address, old + step));
  return old;
}

static void acquire(void)
{
  long held;
  do {
    held = load_reserved_acquire(&lock);
  } while (held || store_conditional(&lock, 1));
}

static void release(void)
{
  long held;
  do {
    held = load_reserved(&lock);
  } while (store_conditional_release(&lock, held - 1));
}

/* The stack top is swapped with the item's link written in between */
static void push(struct item *entry)
{
  struct item *head;
  do {
    head = (struct item *)load_reserved(&top);
    entry->next = head;
  } while (store_conditional(&top, (long)entry));
}

static struct item *pop(void)
{
  struct item *head;
  struct item *next;
  do {
    head = (struct item *)load_reserved(&top);
    if (!head) return 0;
    next = head->next;
  } while (store_conditional(&top, (long)next));
  return head;
}

long main(void)
{
  long mismatches = 0;
  long expected = 0;

  for (unsigned long i = 0; i < ITEMS; i++) {
    items[i].value = (long)(i * 613) - 5000;
    push(&items[i]);
  }

  for (long round = 0; round < ROUNDS; round++) {
    /* Counters on separate lines and on one line */
    for (unsigned long i = 0; i < COUNTERS; i++) {
      fetch_add(&counters[i * 8], round + (long)i);
      fetch_add_word(&narrow[i], 3 - (long)i);
    }

    /* A lock around plain accesses */
    acquire();
    guarded[round & 3] += round;
    guarded[(round + 1) & 3] ^= guarded[round & 3];
    release();

    /* Pop a few items, change them and push them back in another order */
    {
      struct item *taken[4];
      long count = 0;
      for (long i = 0; i < 4; i++) {
        taken[count] = pop();
        if (taken[count]) count++;
      }
      for (long i = 0; i < count; i++) {
        taken[i]->value += round;
        push(taken[(i + round) % count]);
      }
    }
  }

  for (unsigned long i = 0; i < COUNTERS; i++) {
    expected = 0;
    for (long round = 0; round < ROUNDS; round++) expected += round + (long)i;
    mismatches += counters[i * 8] != expected;
    mismatches += narrow[i] != (int)(ROUNDS * (3 - (long)i));
  }
  mismatches += lock != 0;
  {
    long count = 0;
    for (struct item *entry = top; entry; entry = entry->next) count++;
    mismatches += count != ITEMS;
  }
  return mismatches;
}
