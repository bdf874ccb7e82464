/* ========================================================================== */
/* iss_check.c : instruction-set model against reference commit traces       */
/* ========================================================================== */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "efe_isa.h"
#include "efe_iss.h"

#define STEP_LIMIT    10000000
#define ERRORS_SHOWN  5

/* -------------------------------------------------------------------------- */
/* Register writes of one reference line                                      */
/* -------------------------------------------------------------------------- */
/* Checks each "x5=VALUE" or "f10=VALUE" against the model's registers */
static int check_writes(const char *line, char *message, size_t size) {
  char copy[1024];
  char *token;
  strncpy(copy, line, sizeof(copy) - 1);
  copy[sizeof(copy) - 1] = 0;
  for (token = strtok(copy, " \n"); token; token = strtok(NULL, " \n")) {
    char               file;
    int                index;
    unsigned long long expected, actual;
    if (strcmp(token, "-") == 0) continue;
    if (sscanf(token, "%c%d=%llx", &file, &index, &expected) != 3 || (file != 'x' && file != 'f')) {
      snprintf(message, size, "unparsed register write %s", token);
      return 0;
    }
    actual = (unsigned long long)efe_iss_get_register(index + (file == 'f' ? 32 : 0));
    if (actual != expected) {
      snprintf(message, size, "%c%d is %016llx, reference %016llx", file, index, actual, expected);
      return 0;
    }
  }
  return 1;
}

/* -------------------------------------------------------------------------- */
/* One program                                                                */
/* -------------------------------------------------------------------------- */
static int check_program(const char *image, const char *trace_path, const char *registers_path) {
  FILE *trace     = fopen(trace_path, "r");
  FILE *registers = fopen(registers_path, "r");
  char  line[1024];
  long  committed = 0, traps = 0, errors = 0;
  long  kinds[7] = {0}, compressed = 0, straddles32 = 0, straddles16 = 0;
  int   exited = 0;

  if (!trace || !registers) {
    printf("FAIL %s: cannot open %s or %s\n", image, trace_path, registers_path);
    return 0;
  }
  efe_iss_clear_memory();
  if (efe_iss_load_image(image) != 0 || efe_iss_tohost() < 0) {
    printf("FAIL %s: image not loaded or without tohost\n", image);
    return 0;
  }

  for (long step = 0; step < STEP_LIMIT && !exited; step++) {
    long long          pc, next_pc, target, cause, trap_value;
    int                bits, length, kind, taken, trap;
    unsigned long long reference_pc;
    unsigned int       reference_bits;
    char               message[256];

    exited = efe_iss_step(&pc, &bits, &length, &next_pc, &kind, &taken, &target, &trap, &cause,
                          &trap_value);
    if (trap) {
      traps++;
      continue;
    }
    committed++;
    kinds[kind % 7]++;
    compressed += length == 2;
    straddles32 += length == 4 && (pc & 31) == 30;
    straddles16 += length == 4 && (pc & 15) == 14;

    if (!fgets(line, sizeof(line), trace) ||
        sscanf(line, "%llx %x", &reference_pc, &reference_bits) != 2) {
      printf("FAIL %s: model commits past the reference trace at %016llx\n", image, pc);
      return 0;
    }
    if ((unsigned long long)pc != reference_pc || (unsigned int)bits != reference_bits) {
      if (errors++ < ERRORS_SHOWN) {
        printf("  %s #%ld: model %016llx %08x, reference %016llx %08x\n", image, committed,
               (unsigned long long)pc, (unsigned int)bits, reference_pc, reference_bits);
      }
      break;
    }
    if (!fgets(line, sizeof(line), registers)) {
      printf("FAIL %s: register trace ends early\n", image);
      return 0;
    }
    if (!check_writes(line, message, sizeof(message))) {
      if (errors++ < ERRORS_SHOWN) {
        printf("  %s #%ld at %016llx (%08x): %s\n", image, committed, (unsigned long long)pc,
               (unsigned int)bits, message);
      }
    }
  }

  if (!errors && !exited) {
    printf("FAIL %s: no exit within %d steps\n", image, STEP_LIMIT);
    return 0;
  }
  if (!errors && fgets(line, sizeof(line), trace)) {
    printf("FAIL %s: reference trace continues past the model's exit\n", image);
    return 0;
  }
  if (!errors && efe_iss_exit_code() != 0) {
    printf("FAIL %s: exit status %d\n", image, efe_iss_exit_code());
    return 0;
  }
  fclose(trace);
  fclose(registers);
  if (errors) {
    printf("FAIL %s: %ld mismatches\n", image, errors);
    return 0;
  }
  printf("PASS %s: %ld instructions committed, %ld traps, trace and registers equal\n", image,
         committed, traps);
  printf("     %ld compressed, 32-bit across 32-byte windows %ld and 16-byte windows %ld; "
         "conditional %ld, jump %ld, call %ld, return %ld, indirect %ld, indirect call %ld\n",
         compressed, straddles32, straddles16, kinds[KIND_CONDITIONAL], kinds[KIND_JUMP],
         kinds[KIND_CALL], kinds[KIND_RETURN], kinds[KIND_INDIRECT], kinds[KIND_INDIRECT_CALL]);
  return 1;
}

/* -------------------------------------------------------------------------- */
/* Main                                                                       */
/* -------------------------------------------------------------------------- */
/* Arguments are build-folder stems: STEM.hex, STEM.trace and STEM.registers */
int main(int argc, char **argv) {
  int passed = 0, failed = 0;
  for (int i = 1; i < argc; i++) {
    char image[1024], trace[1024], registers[1024];
    snprintf(image, sizeof(image), "%s.hex", argv[i]);
    snprintf(trace, sizeof(trace), "%s.trace", argv[i]);
    snprintf(registers, sizeof(registers), "%s.registers", argv[i]);
    if (check_program(image, trace, registers)) passed++;
    else failed++;
  }
  if (argc < 2) failed++;
  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}
