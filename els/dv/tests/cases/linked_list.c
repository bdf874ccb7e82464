/* ========================================================================== */
/* linked_list.c : list walk over nodes scattered across lines                */
/* ========================================================================== */

struct node {
  struct node  *next;
  long          key;
  int           weight;
  short         tag;
  signed char   bias;
  unsigned char flags;
};

#define POOL_LINES 96
#define NODES      48
#define ROUNDS     24

static unsigned char pool[POOL_LINES * 64] __attribute__((aligned(64)));
static struct node *nodes[NODES];
static struct node *head;

/* Node i sits on line 37 * i mod 96, at one of six doubleword offsets */
static struct node *place(unsigned long i)
{
  unsigned long line = (i * 37) % POOL_LINES;
  unsigned long offset = 8 * (i % 6);
  return (struct node *)(pool + 64 * line + offset);
}

static long node_value(const struct node *entry)
{
  return entry->key * entry->weight + entry->tag + entry->bias + entry->flags;
}

/* -------------------------------------------------------------------------- */
/* Walks                                                                      */
/* -------------------------------------------------------------------------- */
static long walk(long round)
{
  long sum = 0;
  long count = 0;
  for (struct node *entry = head; entry; entry = entry->next) {
    sum += node_value(entry);
    if (((entry->key + round) & 3) == 0) {
      entry->weight += 1;
      entry->tag = (short)(entry->tag - 0x1234);
      entry->bias = (signed char)(entry->bias ^ 0x55);
    }
    count++;
  }
  return count == NODES ? sum : -1;
}

static long walk_array(void)
{
  long sum = 0;
  for (unsigned long i = 0; i < NODES; i++) sum += node_value(nodes[i]);
  return sum;
}

/* Moves the node after the first to the list's end */
static void rotate(void)
{
  struct node *moved = head->next;
  struct node *last = head;
  head->next = moved->next;
  while (last->next) last = last->next;
  last->next = moved;
  moved->next = 0;
}

long main(void)
{
  long mismatches = 0;

  /* Build in a scattered order */
  for (unsigned long i = 0; i < NODES; i++) {
    struct node *entry = place(i);
    entry->key = (long)(i * 7919) - 100000;
    entry->weight = (int)(i * 3 + 1);
    entry->tag = (short)(0x8000 + i * 1031);
    entry->bias = (signed char)(i * 37);
    entry->flags = (unsigned char)(0xf0 | i);
    nodes[i] = entry;
  }
  head = 0;
  for (unsigned long i = 0; i < NODES; i++) {
    struct node *entry = nodes[(i * 29 + 7) % NODES];
    entry->next = head;
    head = entry;
  }

  /* Walk, update and rotate */
  for (long round = 0; round < ROUNDS; round++) {
    long before = walk_array();
    long seen = walk(round);
    mismatches += seen != before;
    if (round & 1) rotate();
  }
  return mismatches;
}
