/* ========================================================================== */
/* jump_table.c : bytecode interpreter on a switch jump table                 */
/* ========================================================================== */

enum opcode {
  OP_PUSH,
  OP_ADD,
  OP_SUB,
  OP_MUL,
  OP_DUP,
  OP_SWAP,
  OP_ROT,
  OP_DROP,
  OP_DEC,
  OP_JNZ,
  OP_CALL,
  OP_HALT,
};

typedef long (*helper_t)(long);

static long helper_square(long value) { return value * value; }
static long helper_half(long value) { return value >> 1; }
static long helper_mix(long value) { return (value ^ 0x5a) + 3; }

static const helper_t helpers[3] = {helper_square, helper_half, helper_mix};

/* Counts down from 25, folding each count into an accumulator. */
static unsigned char bytecode[] = {
  OP_PUSH, 0,
  OP_PUSH, 25,
  /* loop: accumulator counter */
  OP_DUP,
  OP_CALL, 0,
  OP_CALL, 1,
  OP_ROT,
  OP_ADD,
  OP_PUSH, 1,
  OP_SUB,
  OP_CALL, 2,
  OP_SWAP,
  OP_DEC,
  OP_JNZ, 4,
  OP_DROP,
  OP_HALT,
};

static long interpret(const unsigned char *code)
{
  long stack[16];
  long top = 0;
  long pc = 0;

  for (;;) {
    unsigned char op = code[pc++];
    long value;

    switch (op) {
    case OP_PUSH:
      stack[top++] = code[pc++];
      break;
    case OP_ADD:
      top--;
      stack[top - 1] += stack[top];
      break;
    case OP_SUB:
      top--;
      stack[top - 1] -= stack[top];
      break;
    case OP_MUL:
      top--;
      stack[top - 1] *= stack[top];
      break;
    case OP_DUP:
      stack[top] = stack[top - 1];
      top++;
      break;
    case OP_SWAP:
      value = stack[top - 1];
      stack[top - 1] = stack[top - 2];
      stack[top - 2] = value;
      break;
    case OP_ROT:
      value = stack[top - 3];
      stack[top - 3] = stack[top - 2];
      stack[top - 2] = stack[top - 1];
      stack[top - 1] = value;
      break;
    case OP_DROP:
      top--;
      break;
    case OP_DEC:
      stack[top - 1]--;
      break;
    case OP_JNZ:
      if (stack[top - 1] != 0) {
        pc = code[pc];
      } else {
        pc++;
      }
      break;
    case OP_CALL:
      stack[top - 1] = helpers[code[pc++]](stack[top - 1]);
      break;
    default:
      return stack[top - 1];
    }
  }
}

long main(void)
{
  return interpret(bytecode) & 0xff;
}
