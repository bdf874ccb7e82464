/* ========================================================================== */
/* regs_check.c : register header against the generator's map               */
/* ========================================================================== */

#include <stdint.h>
#include <stdio.h>

#include "els_regs.h"

/* Compile time: every macro of the header equals its map entry */
#define ELS_REGISTER(name, offset, reset)                                      \
  _Static_assert(ELS_##name##_OFFSET == (offset), #name " offset");           \
  _Static_assert(ELS_##name##_RESET == (reset), #name " reset");              \
  _Static_assert(ELS_##name##_OFFSET % ELS_REGISTER_BYTES == 0u, #name " alignment"); \
  _Static_assert(ELS_##name##_OFFSET < (1u << ELS_ADDRESS_BITS), #name " range");
#define ELS_FIELD(name, field, shift, mask)                                    \
  _Static_assert(ELS_##name##_##field##_SHIFT == (shift), #name "." #field " shift"); \
  _Static_assert(ELS_##name##_##field##_MASK == (mask), #name "." #field " mask");
#include "els_regs_table.inc"
#undef ELS_REGISTER
#undef ELS_FIELD

/* Run time: offsets are distinct and the map has every register */
struct map_entry {
  const char *name;
  uint32_t    offset;
  uint64_t    reset;
};

static const struct map_entry map[] = {
#define ELS_REGISTER(name, offset, reset) {#name, ELS_##name##_OFFSET, ELS_##name##_RESET},
#define ELS_FIELD(name, field, shift, mask)
#include "els_regs_table.inc"
#undef ELS_REGISTER
#undef ELS_FIELD
};

#define MAP_ENTRIES (sizeof(map) / sizeof(map[0]))

int main(void) {
  int failures = 0;

  if (MAP_ENTRIES != ELS_REGISTER_COUNT) {
    printf("map has %u registers, header says %u\n", (unsigned)MAP_ENTRIES,
           (unsigned)ELS_REGISTER_COUNT);
    failures++;
  }
  for (size_t first = 0; first < MAP_ENTRIES; first++) {
    for (size_t second = first + 1; second < MAP_ENTRIES; second++) {
      if (map[first].offset == map[second].offset) {
        printf("%s and %s share offset 0x%03X\n", map[first].name, map[second].name,
               (unsigned)map[first].offset);
        failures++;
      }
    }
  }

  /* Fields of CONTROL after reset, as the register map gives them */
  if ((ELS_CONTROL_RESET & ELS_CONTROL_SPECULATION_ENABLE_MASK) == 0u ||
      (ELS_CONTROL_RESET & ELS_CONTROL_FORWARD_ENABLE_MASK) == 0u ||
      ((ELS_CONTROL_RESET & ELS_CONTROL_CLEAR_INTERVAL_MASK) >>
       ELS_CONTROL_CLEAR_INTERVAL_SHIFT) != 16u) {
    printf("CONTROL reset 0x%016llX does not match its fields\n",
           (unsigned long long)ELS_CONTROL_RESET);
    failures++;
  }

  printf("%u registers checked, %d failures\n", (unsigned)MAP_ENTRIES, failures);
  return failures == 0 ? 0 : 1;
}
