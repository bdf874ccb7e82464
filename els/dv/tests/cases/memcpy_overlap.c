/* ========================================================================== */
/* memcpy_overlap.c : overlapping copies in both directions                   */
/* ========================================================================== */

#define BUFFER_BYTES 320
#define WINDOW       256
#define ROUNDS       36

static unsigned char buffer[BUFFER_BYTES] __attribute__((aligned(64)));
static unsigned char expected[BUFFER_BYTES] __attribute__((aligned(64)));
static unsigned char scratch[BUFFER_BYTES] __attribute__((aligned(64)));

static unsigned long generator_state = 0x9e3779b97f4a7c15ul;

static unsigned long next_random(void)
{
  generator_state = generator_state * 6364136223846793005ul + 1442695040888963407ul;
  return generator_state >> 29;
}

/* -------------------------------------------------------------------------- */
/* Copies under test                                                          */
/* -------------------------------------------------------------------------- */
/* Byte copy in the safe direction for any overlap */
static void move_bytes(unsigned char *destination, const unsigned char *source,
                       unsigned long length)
{
  if (destination < source) {
    for (unsigned long i = 0; i < length; i++) destination[i] = source[i];
  } else {
    for (unsigned long i = length; i > 0; i--) destination[i - 1] = source[i - 1];
  }
}

/* Doubleword copy for equal alignment, with byte head and tail */
static void move_words(unsigned char *destination, const unsigned char *source,
                       unsigned long length)
{
  unsigned long head = (8 - ((unsigned long)source & 7)) & 7;
  if (head > length) head = length;
  unsigned long words = (length - head) / 8;
  unsigned long tail = length - head - 8 * words;

  if (destination < source) {
    for (unsigned long i = 0; i < head; i++) destination[i] = source[i];
    unsigned long *to = (unsigned long *)(destination + head);
    const unsigned long *from = (const unsigned long *)(source + head);
    for (unsigned long i = 0; i < words; i++) to[i] = from[i];
    for (unsigned long i = length - tail; i < length; i++) destination[i] = source[i];
  } else {
    for (unsigned long i = length; i > length - tail; i--) destination[i - 1] = source[i - 1];
    unsigned long *to = (unsigned long *)(destination + head);
    const unsigned long *from = (const unsigned long *)(source + head);
    for (unsigned long i = words; i > 0; i--) to[i - 1] = from[i - 1];
    for (unsigned long i = head; i > 0; i--) destination[i - 1] = source[i - 1];
  }
}

/* Forward copy onto a higher address, so each load reads a byte just stored */
static void smear_bytes(unsigned char *destination, const unsigned char *source,
                        unsigned long length)
{
  for (unsigned long i = 0; i < length; i++) destination[i] = source[i];
}

/* -------------------------------------------------------------------------- */
/* Reference                                                                  */
/* -------------------------------------------------------------------------- */
static void move_reference(unsigned long destination, unsigned long source,
                           unsigned long length)
{
  for (unsigned long i = 0; i < length; i++) scratch[i] = expected[source + i];
  for (unsigned long i = 0; i < length; i++) expected[destination + i] = scratch[i];
}

static void smear_reference(unsigned long destination, unsigned long source,
                            unsigned long length)
{
  unsigned long distance = destination - source;
  for (unsigned long i = 0; i < distance; i++) scratch[i] = expected[source + i];
  for (unsigned long i = 0; i < length; i++) expected[destination + i] = scratch[i % distance];
}

static long compare(void)
{
  const unsigned long *seen = (const unsigned long *)buffer;
  const unsigned long *wanted = (const unsigned long *)expected;
  long mismatches = 0;
  for (unsigned long i = 0; i < BUFFER_BYTES / 8; i++) mismatches += seen[i] != wanted[i];
  return mismatches;
}

long main(void)
{
  long mismatches = 0;

  /* Fill */
  for (unsigned long i = 0; i < BUFFER_BYTES; i++) {
    buffer[i] = (unsigned char)next_random();
    expected[i] = buffer[i];
  }

  /* Copy rounds */
  for (unsigned long round = 0; round < ROUNDS; round++) {
    unsigned long source = next_random() % WINDOW;
    unsigned long distance = 1 + next_random() % 40;
    unsigned long length = 1 + next_random() % 64;
    unsigned long destination;

    /* Downward and upward moves alternate, words when alignment allows */
    if (round & 1) {
      destination = source + distance;
    } else {
      destination = source >= distance ? source - distance : source + distance;
    }
    if ((round % 3) == 2) {
      destination = (destination & ~7ul) | (source & 7);
    }
    if (destination + length > BUFFER_BYTES) length = BUFFER_BYTES - destination;
    if (source + length > BUFFER_BYTES) length = BUFFER_BYTES - source;

    if ((round % 5) == 4 && destination > source && destination - source < length) {
      smear_bytes(buffer + destination, buffer + source, length);
      smear_reference(destination, source, length);
    } else if (((destination ^ source) & 7) == 0) {
      move_words(buffer + destination, buffer + source, length);
      move_reference(destination, source, length);
    } else {
      move_bytes(buffer + destination, buffer + source, length);
      move_reference(destination, source, length);
    }
    mismatches += compare();
  }
  return mismatches;
}
