/* ========================================================================== */
/* regs_check.c : compile-time checks of the register header                  */
/* ========================================================================== */

#include "ebr_regs.h"

/* Offsets */
_Static_assert(EBR_CONTROL_OFFSET == 0x000u, "CONTROL offset");
_Static_assert(EBR_NULL_PAGE_LIMIT_OFFSET == 0x008u, "NULL_PAGE_LIMIT offset");
_Static_assert(EBR_THRESHOLDS_OFFSET == 0x010u, "THRESHOLDS offset");
_Static_assert(EBR_MISPREDICTS_OFFSET == 0x100u, "MISPREDICTS offset");
_Static_assert(EBR_EVENTS_DROPPED_OFFSET == 0x138u, "EVENTS_DROPPED offset");
_Static_assert(EBR_NO_RECORD_OFFSET == 0x140u, "NO_RECORD offset");
_Static_assert(EBR_NO_RECORD_OFFSET < (1u << EBR_ADDRESS_BITS), "offset outside the port");

/* Reset values built from their fields */
_Static_assert(EBR_CONTROL_RESET
                   == ((1ull << EBR_CONTROL_EARLY_ENABLE_SHIFT)
                       | (0xFFull << EBR_CONTROL_CLASS_ENABLE_SHIFT)),
               "CONTROL reset");
_Static_assert(EBR_THRESHOLDS_RESET
                   == ((3ull << EBR_THRESHOLDS_NESTED_SHIFT)
                       | (4ull << EBR_THRESHOLDS_TLB_SHIFT)),
               "THRESHOLDS reset");
_Static_assert(EBR_NULL_PAGE_LIMIT_RESET == 0x1000ull, "NULL_PAGE_LIMIT reset");
_Static_assert(EBR_WALKS_RESET == 0ull, "counter reset");

/* Fields */
_Static_assert(EBR_CONTROL_CLASS_ENABLE_MASK == 0xFF00ull, "class enable field");
_Static_assert(EBR_THRESHOLDS_TLB_MASK >> EBR_THRESHOLDS_TLB_SHIFT == 0xFull, "TLB field");
_Static_assert((EBR_CONTROL_CLASS_ENABLE_MASK >> EBR_CONTROL_CLASS_ENABLE_SHIFT)
                   >> EBR_EVENT_DIVIDE_BY_ZERO == 1ull,
               "event class bits");
