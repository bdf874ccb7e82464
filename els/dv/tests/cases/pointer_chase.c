/* ========================================================================== */
/* pointer_chase.c : pointer chains on lines another hart writes              */
/* ========================================================================== */

/* One node per line of the pool. The testbench's second hart writes the     */
/* first two doublewords of every line of the pool while this program runs,  */
/* so those words are read but never trusted, and each of their writes takes */
/* the line away from this hart in the middle of a chain.                    */
struct node {
  volatile long noise[2];
  struct node  *next;
  struct node  *skip;
  long          key;
  int           weight;
  short         tag;
  signed char   bias;
  unsigned char flags;
  long          spare[2];
};

#define POOL   ((struct node *)0x28000)
#define NODES  64
#define ROUNDS 12

static struct node *head;
static volatile long sink;

/* Node i follows node 23 * i + 5 mod 64, so the chain jumps across lines */
static struct node *node_at(unsigned long i)
{
  return &POOL[(i * 23 + 5) % NODES];
}

/* -------------------------------------------------------------------------- */
/* Walks                                                                      */
/* -------------------------------------------------------------------------- */
/* Every address below comes from the load before it, and the noise reads    */
/* sit between the pointer loads of one chain.                               */
static long walk(void)
{
  long sum = 0;
  long seen = 0;
  for (struct node *entry = head; entry; entry = entry->next) {
    seen ^= entry->noise[(unsigned long)entry->key & 1];
    sum += entry->key * entry->weight + entry->tag + entry->bias + entry->flags;
  }
  sink = seen;
  return sum;
}

/* Two pointers per step: the skip chain and the chain it lands on. Relinks */
/* can leave a skip pointing back, so the walk stops after NODES steps.      */
static long walk_skips(void)
{
  long sum = 0;
  long steps = 0;
  for (struct node *entry = head; entry && steps < NODES; entry = entry->skip, steps++) {
    struct node *after = entry->next;
    if (after) sum += after->key - entry->next->weight;
  }
  return sum;
}

/* Stores whose address and data both come from loaded pointers */
static void relink(long round)
{
  for (struct node *entry = head; entry && entry->next; entry = entry->next) {
    struct node *after = entry->next;
    if (((after->key + round) & 3) == 0 && after->next) {
      entry->next = after->next;
      after->next = entry->next->next;
      entry->next->next = after;
      after->weight += 1;
    }
    entry->skip = after->next ? after->next->next : 0;
  }
}

static long checksum(void)
{
  long sum = 0;
  for (unsigned long i = 0; i < NODES; i++) {
    struct node *entry = &POOL[i];
    sum += entry->key * entry->weight + entry->tag + entry->bias + entry->flags;
  }
  return sum;
}

long main(void)
{
  long mismatches = 0;
  long count;

  /* Build the chain in the scattered order */
  for (unsigned long i = 0; i < NODES; i++) {
    struct node *entry = node_at(i);
    entry->key = (long)(i * 7919) - 100000;
    entry->weight = (int)(i * 3 + 1);
    entry->tag = (short)(0x8000 + i * 1031);
    entry->bias = (signed char)(i * 37);
    entry->flags = (unsigned char)(0xf0 | i);
    entry->next = (i + 1 < NODES) ? node_at(i + 1) : 0;
    entry->skip = (i + 2 < NODES) ? node_at(i + 2) : 0;
  }
  head = node_at(0);

  /* Walk, follow the skips and relink, and check that no node was lost */
  for (long round = 0; round < ROUNDS; round++) {
    long before = checksum();
    mismatches += walk() != before;
    sink = walk_skips();
    relink(round);
    count = 0;
    for (struct node *entry = head; entry; entry = entry->next) count++;
    mismatches += count != NODES;
  }
  return mismatches;
}
