/* ========================================================================== */
/* recursion.c : deep, mutual and tree recursion                              */
/* ========================================================================== */

#define NOINLINE __attribute__((noinline))

/* Results of a host build of the same functions */
#define EXPECTED_DEPTH_SUM 0xfa4188253c8b48c9ul

/* -------------------------------------------------------------------------- */
/* Tree recursion                                                             */
/* -------------------------------------------------------------------------- */
NOINLINE static long fibonacci(long n) {
  if (n < 2) return n;
  return fibonacci(n - 1) + fibonacci(n - 2);
}

static long moves;

NOINLINE static void hanoi(int disks, int from, int to, int spare) {
  if (disks == 0) return;
  hanoi(disks - 1, from, spare, to);
  moves += from * 3 + to;
  hanoi(disks - 1, spare, to, from);
}

/* -------------------------------------------------------------------------- */
/* Mutual recursion past the return-stack depth                               */
/* -------------------------------------------------------------------------- */
NOINLINE static int is_odd(unsigned n);

NOINLINE static int is_even(unsigned n) {
  if (n == 0) return 1;
  return is_odd(n - 1);
}

NOINLINE static int is_odd(unsigned n) {
  if (n == 0) return 0;
  return is_even(n - 1);
}

/* -------------------------------------------------------------------------- */
/* Deep linear recursion with a frame                                         */
/* -------------------------------------------------------------------------- */
NOINLINE static unsigned long depth_sum(int depth, unsigned long weight) {
  volatile unsigned long frame[4];
  frame[0] = weight;
  frame[1] = (unsigned long)depth;
  if (depth == 0) return frame[0];
  frame[2] = depth_sum(depth - 1, weight * 3 + depth);
  frame[3] = frame[2] ^ frame[1];
  return frame[3] + frame[0];
}

/* -------------------------------------------------------------------------- */
/* Check                                                                      */
/* -------------------------------------------------------------------------- */
int main(void) {
  int  errors = 0;
  long parity = 0;

  if (fibonacci(17) != 1597) errors++;

  hanoi(9, 1, 3, 2);
  if (moves != 4070) errors++;

  for (unsigned n = 30; n < 70; n += 3) parity += is_even(n) * (long)n;
  if (parity != 336) errors++;

  if (depth_sum(48, 1) != EXPECTED_DEPTH_SUM) errors++;

  return errors;
}
