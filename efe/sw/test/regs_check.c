/* ========================================================================== */
/* regs_check.c : register header against the generator's map               */
/* ========================================================================== */

#include <stdint.h>
#include <stdio.h>

#include "efe_regs.h"

/* Compile time: every macro of the header equals its map entry */
#define EFE_REGISTER(name, offset, reset)                                      \
  _Static_assert(EFE_##name##_OFFSET == (offset), #name " offset");           \
  _Static_assert(EFE_##name##_RESET == (reset), #name " reset");              \
  _Static_assert(EFE_##name##_OFFSET % EFE_REGISTER_BYTES == 0u, #name " alignment"); \
  _Static_assert(EFE_##name##_OFFSET < (1u << EFE_ADDRESS_BITS), #name " range");
#define EFE_FIELD(name, field, shift, mask)                                    \
  _Static_assert(EFE_##name##_##field##_SHIFT == (shift), #name "." #field " shift"); \
  _Static_assert(EFE_##name##_##field##_MASK == (mask), #name "." #field " mask");
#include "efe_regs_table.inc"
#undef EFE_REGISTER
#undef EFE_FIELD

/* Run time: offsets are distinct and the map has every register */
struct map_entry {
  const char *name;
  uint32_t    offset;
  uint64_t    reset;
};

static const struct map_entry map[] = {
#define EFE_REGISTER(name, offset, reset) {#name, EFE_##name##_OFFSET, EFE_##name##_RESET},
#define EFE_FIELD(name, field, shift, mask)
#include "efe_regs_table.inc"
#undef EFE_REGISTER
#undef EFE_FIELD
};

#define MAP_ENTRIES (sizeof(map) / sizeof(map[0]))

int main(void) {
  int failures = 0;

  if (MAP_ENTRIES != EFE_REGISTER_COUNT) {
    printf("map has %u registers, header says %u\n", (unsigned)MAP_ENTRIES,
           (unsigned)EFE_REGISTER_COUNT);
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

  /* Every enable of CONTROL is set after reset, as the register map gives it */
  if ((EFE_CONTROL_RESET & EFE_CONTROL_UOP_CACHE_ENABLE_MASK) == 0u ||
      (EFE_CONTROL_RESET & EFE_CONTROL_NEXT_BLOCK_ENABLE_MASK) == 0u ||
      (EFE_CONTROL_RESET & EFE_CONTROL_TAGGED_ENABLE_MASK) == 0u ||
      (EFE_CONTROL_RESET & EFE_CONTROL_RETURN_STACK_ENABLE_MASK) == 0u ||
      (EFE_CONTROL_RESET & EFE_CONTROL_INDIRECT_ENABLE_MASK) == 0u ||
      (EFE_CONTROL_RESET & EFE_CONTROL_PREFETCH_ENABLE_MASK) == 0u) {
    printf("CONTROL reset 0x%016llX does not match its fields\n",
           (unsigned long long)EFE_CONTROL_RESET);
    failures++;
  }

  printf("%u registers checked, %d failures\n", (unsigned)MAP_ENTRIES, failures);
  return failures == 0 ? 0 : 1;
}
