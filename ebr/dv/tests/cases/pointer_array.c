/* ========================================================================== */
/* pointer_array.c : pointer-array walk with a long-latency exit              */
/* ========================================================================== */

/* The loop bound lives in the cold region, so every reload of it misses and
 * the exit branch resolves late. The table holds null pointers past the
 * bound, which the wrong path dereferences after a mispredicted exit. This
 * follows the null-pointer example of "Wrong Path Events and Their
 * Application to Early Misprediction Detection and Recovery". */

struct record {
  long x;
  long weight;
};

#define TABLE_ENTRIES 16
#define ROUNDS        40

static struct record records[6] = {
  {1, 7}, {0, 3}, {5, 11}, {2, 1}, {0, 9}, {3, 4},
};

static struct record *table[TABLE_ENTRIES];

volatile long table_length __attribute__((section(".cold"))) = 11;

long main(void)
{
  long sum = 0;

  /* Fill table */
  for (long i = 0; i < table_length; i++) {
    table[i] = &records[(i * 5) % 6];
  }

  /* Walk table */
  for (long round = 0; round < ROUNDS; round++) {
    for (long i = 0; i < table_length; i++) {
      struct record *entry = table[i];
      if (entry->x) {
        sum += entry->weight;
      } else {
        sum -= round & 3;
      }
    }
  }

  return sum & 0xff;
}
