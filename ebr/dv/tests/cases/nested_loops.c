/* ========================================================================== */
/* nested_loops.c : nested loops with data-dependent branches                 */
/* ========================================================================== */

#define ELEMENTS 28

static long values[ELEMENTS];

static unsigned long generator_state = 0x2545f491;

static long next_random(void)
{
  generator_state = generator_state * 6364136223846793005ul + 1442695040888963407ul;
  return (long)(generator_state >> 33) % 1000;
}

long main(void)
{
  long checksum = 0;

  /* Fill */
  for (long i = 0; i < ELEMENTS; i++) {
    values[i] = next_random();
  }

  /* Insertion sort */
  for (long i = 1; i < ELEMENTS; i++) {
    long key = values[i];
    long j = i - 1;
    while (j >= 0 && values[j] > key) {
      values[j + 1] = values[j];
      j--;
    }
    values[j + 1] = key;
  }

  /* Pair scan */
  for (long i = 0; i < ELEMENTS; i += 2) {
    for (long j = i + 1; j < ELEMENTS; j += 3) {
      long difference = values[j] - values[i];
      if (difference > 300) {
        checksum += difference / 7;
      } else if (difference & 1) {
        checksum ^= difference;
      } else {
        checksum -= 1;
      }
    }
  }

  return (checksum ^ values[ELEMENTS / 2]) & 0xff;
}
