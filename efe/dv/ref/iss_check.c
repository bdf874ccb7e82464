/* ========================================================================== */
/* iss_check.c : instruction-set model against reference commit traces        */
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
/* Interrupts and translation                                                 */
/* -------------------------------------------------------------------------- */
/* These entry points have no counterpart in a reference run, so the expected
 * values are written from the privileged architecture */
static int directed_failures;

static void expect(const char *name, unsigned long long actual, unsigned long long wanted) {
  if (actual != wanted) {
    directed_failures++;
    printf("  %s is %llx, expected %llx\n", name, actual, wanted);
  }
}

static void write_word(long long address, unsigned int word) {
  for (int i = 0; i < 4; i++) efe_iss_write_byte(address + i, (int)((word >> (8 * i)) & 0xFF));
}

static int check_directed(void) {
  long long physical = 0;
  long long pc, next_pc, target, cause, trap_value;
  int       bits, length, kind, taken, trap;

  efe_iss_clear_memory();
  efe_iss_add_region(0x10000, 0x20000);

  /* Vectored machine interrupt: mtvec base plus 4 times the cause */
  efe_iss_reset(0x10100, PRIVILEGE_MACHINE);
  write_word(0x10000, 0x30501073u | (10u << 15));
  efe_iss_set_register(10, 0x18001);
  efe_iss_set_pc(0x10000);
  efe_iss_step(&pc, &bits, &length, &next_pc, &kind, &taken, &target, &trap, &cause, &trap_value);
  expect("interrupt vector", (unsigned long long)efe_iss_interrupt(7), 0x18000 + 4 * 7);
  expect("mcause", (unsigned long long)efe_iss_get_csr(0x342), (1ull << 63) | 7);
  expect("mepc", (unsigned long long)efe_iss_get_csr(0x341), 0x10004);

  /* Delegated supervisor interrupt taken in U mode goes to stvec */
  efe_iss_reset(0x10000, PRIVILEGE_USER);
  write_word(0x10200, 0x30301073u | (11u << 15));
  write_word(0x10204, 0x10501073u | (12u << 15));
  efe_iss_reset(0x10200, PRIVILEGE_MACHINE);
  efe_iss_set_register(11, 1 << 5);
  efe_iss_set_register(12, 0x1a000);
  efe_iss_step(&pc, &bits, &length, &next_pc, &kind, &taken, &target, &trap, &cause, &trap_value);
  efe_iss_step(&pc, &bits, &length, &next_pc, &kind, &taken, &target, &trap, &cause, &trap_value);
  expect("mideleg", (unsigned long long)efe_iss_get_csr(0x303), 1 << 5);
  expect("stvec", (unsigned long long)efe_iss_get_csr(0x105), 0x1a000);

  /* Translation: M-mode is untranslated, and the region bounds physical memory */
  expect("M fetch", (unsigned long long)efe_iss_translate(0x10000, 3, 0, &physical), 0);
  expect("M fetch address", (unsigned long long)physical, 0x10000);
  expect("M fetch outside memory", (unsigned long long)efe_iss_translate(0x40000, 3, 0, &physical), 2);
  expect("M non-canonical fetch",
         (unsigned long long)efe_iss_translate(0x1234000000001000ll, 3, 0, &physical), 2);

  /* With satp in Sv39 mode, S and U modes use the pages the memory side maps */
  write_word(0x10208, 0x18001073u | (13u << 15));
  efe_iss_set_register(13, (long long)(8ull << 60));
  efe_iss_set_pc(0x10208);
  efe_iss_step(&pc, &bits, &length, &next_pc, &kind, &taken, &target, &trap, &cause, &trap_value);
  efe_iss_map_page(0x40000, 0x11000, 0xd);
  efe_iss_map_page(0x41000, 0x12000, 0x5);
  expect("U fetch of a user page", (unsigned long long)efe_iss_translate(0x40010, 0, 0, &physical), 0);
  expect("U fetch address", (unsigned long long)physical, 0x11010);
  expect("U store to a read-only page",
         (unsigned long long)efe_iss_translate(0x40010, 0, 2, &physical), 1);
  expect("U fetch of a supervisor page",
         (unsigned long long)efe_iss_translate(0x41000, 0, 0, &physical), 1);
  expect("S fetch of a user page", (unsigned long long)efe_iss_translate(0x40000, 1, 0, &physical), 1);
  expect("S fetch of a supervisor page",
         (unsigned long long)efe_iss_translate(0x41ffe, 1, 0, &physical), 0);
  expect("S fetch of an unmapped page",
         (unsigned long long)efe_iss_translate(0x42000, 1, 0, &physical), 1);
  expect("S non-canonical fetch",
         (unsigned long long)efe_iss_translate(0x1234000000001000ll, 1, 0, &physical), 1);
  expect("M fetch under satp", (unsigned long long)efe_iss_translate(0x40000, 3, 0, &physical), 2);

  /* A remap takes effect at once */
  efe_iss_map_page(0x40000, 0x13000, 0xd);
  efe_iss_translate(0x40010, 0, 0, &physical);
  expect("remapped fetch address", (unsigned long long)physical, 0x13010);
  efe_iss_unmap_page(0x40000);
  expect("unmapped fetch", (unsigned long long)efe_iss_translate(0x40010, 0, 0, &physical), 1);

  /* A straddling fetch whose second half faults reports that half */
  efe_iss_map_page(0x40000, 0x11000, 0xd);
  write_word(0x11ffc, 0x00130001u);
  efe_iss_set_csr(0x305, 0x18000);
  efe_iss_set_privilege(PRIVILEGE_USER);
  efe_iss_set_pc(0x40ffe);
  efe_iss_step(&pc, &bits, &length, &next_pc, &kind, &taken, &target, &trap, &cause, &trap_value);
  expect("straddle trap", (unsigned long long)trap, 1);
  expect("straddle cause", (unsigned long long)cause, 12);
  expect("straddle handler", (unsigned long long)next_pc, 0x18000);

  /* CSR and privilege setters */
  efe_iss_set_csr(0x305, 0x1c000);
  expect("mtvec set", (unsigned long long)efe_iss_get_csr(0x305), 0x1c000);
  expect("privilege after trap", (unsigned long long)efe_iss_privilege(), 3);
  expect("straddle value", (unsigned long long)trap_value, 0x41000);

  printf("%s directed interrupts and translation\n", directed_failures ? "FAIL" : "PASS");
  return directed_failures == 0;
}

/* -------------------------------------------------------------------------- */
/* Main                                                                       */
/* -------------------------------------------------------------------------- */
/* Arguments are build-folder stems: STEM.hex, STEM.trace and STEM.registers */
int main(int argc, char **argv) {
  int passed = 0, failed = 0;
  if (check_directed()) passed++;
  else failed++;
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
