/* ========================================================================== */
/* recursion.c : call and return heavy recursion                              */
/* ========================================================================== */

#define NO_TAIL __attribute__((noinline, optimize("no-optimize-sibling-calls")))

static long descend_even(long depth);

/* Tree recursion */
static NO_TAIL long fibonacci(long n)
{
  if (n < 2) {
    return n;
  }
  return fibonacci(n - 1) + fibonacci(n - 2);
}

/* Mutual recursion deeper than the return stack */
static NO_TAIL long descend_odd(long depth)
{
  if (depth <= 0) {
    return 1;
  }
  return (descend_even(depth - 1) * 3) ^ depth;
}

static NO_TAIL long descend_even(long depth)
{
  if (depth <= 0) {
    return 2;
  }
  return (descend_odd(depth - 1) + depth) & 0xffff;
}

long main(void)
{
  long sum = fibonacci(11);

  for (long depth = 30; depth < 46; depth += 5) {
    sum += descend_odd(depth);
  }

  return sum & 0xff;
}
