/* ========================================================================== */
/* jump_table.c : switch-table interpreter and function pointers              */
/* ========================================================================== */

#define NOINLINE __attribute__((noinline))

/* Results of a host build of the same interpreter */
#define EXPECTED_RESULT    (-1292439822439619988l)
#define EXPECTED_STEPS     378

enum {
  OP_PUSH, OP_ADD, OP_SUB, OP_MUL, OP_XOR, OP_SHIFT, OP_DUP, OP_SWAP,
  OP_JUMP_NONZERO, OP_CALL, OP_SCALE, OP_DIVIDE, OP_HALT
};

/* -------------------------------------------------------------------------- */
/* Helpers called through a table                                             */
/* -------------------------------------------------------------------------- */
typedef long (*helper_t)(long);

NOINLINE static long helper_square(long value) {
  return (long)((unsigned long)value * (unsigned long)value);
}
NOINLINE static long helper_negate(long value) { return -value; }
NOINLINE static long helper_rotate(long value) {
  return (long)(((unsigned long)value << 7) | ((unsigned long)value >> 57));
}
NOINLINE static long helper_half(long value) { return value / 2; }

static helper_t const helpers[4] = {helper_square, helper_negate, helper_rotate, helper_half};

/* -------------------------------------------------------------------------- */
/* Interpreter                                                                */
/* -------------------------------------------------------------------------- */
/* Each instruction is an opcode byte and an operand byte. */
static const unsigned char program[] = {
  OP_PUSH, 5,
  OP_PUSH, 3,
  OP_ADD, 0,
  OP_ADD, 0,
  OP_DUP, 0,
  OP_CALL, 0,
  OP_SCALE, 3,
  OP_XOR, 0,
  OP_PUSH, 9,
  OP_SWAP, 0,
  OP_SHIFT, 2,
  OP_CALL, 2,
  OP_DIVIDE, 7,
  OP_SUB, 0,
  OP_CALL, 3,
  OP_DUP, 0,
  OP_JUMP_NONZERO, 28,
  OP_CALL, 1,
  OP_HALT, 0,
};

NOINLINE static long interpret(long seed, int *steps) {
  long   stack[32];
  int    top = 0;
  int    pc  = 0;
  double scale = 1.5;
  long   checksum = 0;

  stack[top++] = seed;
  for (;;) {
    unsigned char opcode  = program[pc];
    unsigned char operand = program[pc + 1];
    long          a, b;
    pc += 2;
    (*steps)++;
    checksum = (long)((unsigned long)checksum * 3 + (unsigned long)stack[top - 1]);
    switch (opcode) {
      case OP_PUSH:
        stack[top++] = operand;
        break;
      case OP_ADD:
        b = stack[--top];
        a = stack[--top];
        stack[top++] = a + b;
        break;
      case OP_SUB:
        b = stack[--top];
        a = stack[--top];
        stack[top++] = a - b;
        break;
      case OP_MUL:
        b = stack[--top];
        a = stack[--top];
        stack[top++] = (long)((unsigned long)a * (unsigned long)b);
        break;
      case OP_XOR:
        b = stack[--top];
        a = stack[--top];
        stack[top++] = a ^ b;
        break;
      case OP_SHIFT:
        stack[top - 1] = (long)((unsigned long)stack[top - 1] << operand);
        break;
      case OP_DUP:
        stack[top] = stack[top - 1];
        top++;
        break;
      case OP_SWAP:
        a = stack[top - 1];
        stack[top - 1] = stack[top - 2];
        stack[top - 2] = a;
        break;
      case OP_JUMP_NONZERO:
        if (stack[--top] != 0) pc = operand;
        break;
      case OP_CALL:
        stack[top - 1] = helpers[operand & 3](stack[top - 1]);
        break;
      case OP_SCALE:
        scale = scale * operand + 0.25;
        stack[top - 1] = (long)(stack[top - 1] * scale);
        break;
      case OP_DIVIDE:
        stack[top - 1] = (long)((double)stack[top - 1] / (operand + 0.5));
        break;
      default:
        return checksum + top;
    }
  }
}

/* -------------------------------------------------------------------------- */
/* Check                                                                      */
/* -------------------------------------------------------------------------- */
int main(void) {
  long result = 0;
  int  steps  = 0;

  for (long seed = 1; seed <= 6; seed++) {
    unsigned long value = (unsigned long)interpret(seed, &steps);
    result = (long)((unsigned long)result * 31 + value);
  }

  return (result != EXPECTED_RESULT) + (steps != EXPECTED_STEPS);
}
