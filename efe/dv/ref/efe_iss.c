/* ========================================================================== */
/* efe_iss.c : RV64GC instruction-set model                                   */
/* ========================================================================== */

#include <fenv.h>
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "efe_isa.h"
#include "efe_iss.h"

#ifdef __cplusplus
extern "C" {
#endif

/* -------------------------------------------------------------------------- */
/* CSR numbers                                                                */
/* -------------------------------------------------------------------------- */
#define CSR_FFLAGS      0x001
#define CSR_FRM         0x002
#define CSR_FCSR        0x003
#define CSR_SSTATUS     0x100
#define CSR_SIE         0x104
#define CSR_STVEC       0x105
#define CSR_SCOUNTEREN  0x106
#define CSR_SENVCFG     0x10A
#define CSR_SSCRATCH    0x140
#define CSR_SEPC        0x141
#define CSR_SCAUSE      0x142
#define CSR_STVAL       0x143
#define CSR_SIP         0x144
#define CSR_SATP        0x180
#define CSR_MSTATUS     0x300
#define CSR_MISA        0x301
#define CSR_MEDELEG     0x302
#define CSR_MIDELEG     0x303
#define CSR_MIE         0x304
#define CSR_MTVEC       0x305
#define CSR_MCOUNTEREN  0x306
#define CSR_MENVCFG     0x30A
#define CSR_MSCRATCH    0x340
#define CSR_MEPC        0x341
#define CSR_MCAUSE      0x342
#define CSR_MTVAL       0x343
#define CSR_MIP         0x344
#define CSR_PMPCFG0     0x3A0
#define CSR_PMPADDR0    0x3B0
#define CSR_MCYCLE      0xB00
#define CSR_MINSTRET    0xB02
#define CSR_CYCLE       0xC00
#define CSR_TIME        0xC01
#define CSR_INSTRET     0xC02
#define CSR_MVENDORID   0xF11
#define CSR_MARCHID     0xF12
#define CSR_MIMPID      0xF13
#define CSR_MHARTID     0xF14

/* -------------------------------------------------------------------------- */
/* Status fields                                                              */
/* -------------------------------------------------------------------------- */
#define STATUS_SIE      (1ull << 1)
#define STATUS_MIE      (1ull << 3)
#define STATUS_SPIE     (1ull << 5)
#define STATUS_MPIE     (1ull << 7)
#define STATUS_SPP      (1ull << 8)
#define STATUS_MPP      (3ull << 11)
#define STATUS_FS       (3ull << 13)
#define STATUS_MPRV     (1ull << 17)
#define STATUS_SUM      (1ull << 18)
#define STATUS_MXR      (1ull << 19)
#define STATUS_UXL      (3ull << 32)
#define STATUS_SXL      (3ull << 34)
#define STATUS_SD       (1ull << 63)

#define MSTATUS_WRITABLE (STATUS_SIE | STATUS_MIE | STATUS_SPIE | STATUS_MPIE | STATUS_SPP | \
                          STATUS_MPP | STATUS_FS | STATUS_MPRV | STATUS_SUM | STATUS_MXR)
#define SSTATUS_VISIBLE  (STATUS_SIE | STATUS_SPIE | STATUS_SPP | STATUS_FS | STATUS_SUM | \
                          STATUS_MXR | STATUS_UXL | STATUS_SD)
#define SSTATUS_WRITABLE (STATUS_SIE | STATUS_SPIE | STATUS_SPP | STATUS_FS | STATUS_SUM | \
                          STATUS_MXR)

#define SUPERVISOR_INTERRUPTS 0x222ull
#define DELEGABLE_EXCEPTIONS  0xB3FFull

#define MISA_VALUE ((2ull << 62) | (1u << 0) | (1u << 2) | (1u << 3) | (1u << 5) | \
                    (1u << 8) | (1u << 12) | (1u << 18) | (1u << 20))

/* -------------------------------------------------------------------------- */
/* FP flags                                                                   */
/* -------------------------------------------------------------------------- */
#define FLAG_INEXACT    0x01u
#define FLAG_UNDERFLOW  0x02u
#define FLAG_OVERFLOW   0x04u
#define FLAG_DIVIDE     0x08u
#define FLAG_INVALID    0x10u

#define NAN_SINGLE      0x7FC00000u
#define NAN_DOUBLE      0x7FF8000000000000ull
#define BOX_SINGLE      0xFFFFFFFF00000000ull

/* -------------------------------------------------------------------------- */
/* Sparse memory                                                              */
/* -------------------------------------------------------------------------- */
/* Byte pages in an open-addressed table, keyed by page number. */
typedef struct {
  uint64_t  number;
  uint8_t  *bytes;
} memory_page_t;

typedef struct {
  uint64_t virtual_page;
  uint64_t physical_page;
  int      permissions;
  int      used;
} mapping_t;

typedef struct {
  memory_page_t *pages;
  size_t         capacity;
  size_t         count;
  mapping_t     *mappings;
  size_t         mapping_capacity;
  size_t         mapping_count;
  uint64_t      *faulting;
  size_t         faulting_count;
  size_t         faulting_capacity;
  uint64_t       region_base[8];
  uint64_t       region_size[8];
  int            region_count;
} memory_t;

/* -------------------------------------------------------------------------- */
/* Hart state                                                                 */
/* -------------------------------------------------------------------------- */
typedef struct {
  uint64_t x[32];
  uint64_t f[32];
  uint64_t pc;
  int      privilege;

  uint64_t mstatus;
  uint64_t medeleg;
  uint64_t mideleg;
  uint64_t mie;
  uint64_t mip;
  uint64_t mtvec;
  uint64_t mscratch;
  uint64_t mepc;
  uint64_t mcause;
  uint64_t mtval;
  uint64_t mcounteren;
  uint64_t stvec;
  uint64_t sscratch;
  uint64_t sepc;
  uint64_t scause;
  uint64_t stval;
  uint64_t scounteren;
  uint64_t satp;
  uint32_t fflags;
  uint32_t frm;
  uint64_t instret;

  uint64_t reservation;
  int      reservation_valid;
} hart_t;

/* Effects of the instruction being executed */
typedef struct {
  uint64_t next_pc;
  int      kind;
  int      taken;
  uint64_t target;
  int      trapped;
  uint64_t cause;
  uint64_t trap_value;
  int      exited;

  int      probing;
  uint32_t integer_reads;
  uint32_t integer_writes;
  uint32_t fp_reads;
  uint32_t fp_writes;
} effect_t;

static memory_t memory;
static hart_t   hart;
static uint64_t entry_pc;
static uint64_t tohost_address;
static int      tohost_valid;
static int      exit_code = -1;

/* ========================================================================== */
/* Memory                                                                     */
/* ========================================================================== */
static size_t page_slot(uint64_t number, size_t capacity) {
  uint64_t hash = number * 0x9E3779B97F4A7C15ull;
  return (size_t)(hash >> 20) & (capacity - 1);
}

static void memory_grow(void) {
  size_t         capacity = memory.capacity ? memory.capacity * 2 : 1024;
  memory_page_t *pages    = (memory_page_t *)calloc(capacity, sizeof(memory_page_t));
  for (size_t i = 0; i < memory.capacity; i++) {
    if (memory.pages[i].bytes) {
      size_t slot = page_slot(memory.pages[i].number, capacity);
      while (pages[slot].bytes) slot = (slot + 1) & (capacity - 1);
      pages[slot] = memory.pages[i];
    }
  }
  free(memory.pages);
  memory.pages    = pages;
  memory.capacity = capacity;
}

static uint8_t *memory_page(uint64_t address, int create) {
  uint64_t number = address / PAGE_BYTES;
  if (memory.capacity == 0) {
    if (!create) return NULL;
    memory_grow();
  }
  size_t slot = page_slot(number, memory.capacity);
  while (memory.pages[slot].bytes) {
    if (memory.pages[slot].number == number) return memory.pages[slot].bytes;
    slot = (slot + 1) & (memory.capacity - 1);
  }
  if (!create) return NULL;
  if ((memory.count + 1) * 2 > memory.capacity) {
    memory_grow();
    return memory_page(address, create);
  }
  memory.pages[slot].number = number;
  memory.pages[slot].bytes  = (uint8_t *)calloc(PAGE_BYTES, 1);
  memory.count++;
  return memory.pages[slot].bytes;
}

static uint8_t physical_read_byte(uint64_t address) {
  uint8_t *page = memory_page(address, 0);
  return page ? page[address % PAGE_BYTES] : 0;
}

static void physical_write_byte(uint64_t address, uint8_t value) {
  memory_page(address, 1)[address % PAGE_BYTES] = value;
}

static uint64_t physical_read(uint64_t address, int bytes) {
  uint64_t value = 0;
  for (int i = bytes - 1; i >= 0; i--) value = (value << 8) | physical_read_byte(address + i);
  return value;
}

static void physical_write(uint64_t address, uint64_t value, int bytes) {
  for (int i = 0; i < bytes; i++) physical_write_byte(address + i, (uint8_t)(value >> (8 * i)));
}

static void memory_clear(void) {
  for (size_t i = 0; i < memory.capacity; i++) free(memory.pages[i].bytes);
  free(memory.pages);
  free(memory.mappings);
  free(memory.faulting);
  memset(&memory, 0, sizeof(memory));
}

/* -------------------------------------------------------------------------- */
/* Page map                                                                   */
/* -------------------------------------------------------------------------- */
/* The memory side owns translation. It names each virtual page of the S and
 * U modes with its physical page and permissions, and the model looks them up
 * here instead of walking page tables. */
static mapping_t *mapping_find(uint64_t virtual_page, int create) {
  if (memory.mapping_capacity == 0) {
    if (!create) return NULL;
    memory.mapping_capacity = 256;
    memory.mappings         = (mapping_t *)calloc(memory.mapping_capacity, sizeof(mapping_t));
  }
  size_t slot = page_slot(virtual_page, memory.mapping_capacity);
  while (memory.mappings[slot].used) {
    if (memory.mappings[slot].virtual_page == virtual_page) return &memory.mappings[slot];
    slot = (slot + 1) & (memory.mapping_capacity - 1);
  }
  if (!create) return NULL;
  if ((memory.mapping_count + 1) * 2 > memory.mapping_capacity) {
    size_t     capacity = memory.mapping_capacity * 2;
    mapping_t *old      = memory.mappings;
    size_t     old_size = memory.mapping_capacity;
    memory.mappings         = (mapping_t *)calloc(capacity, sizeof(mapping_t));
    memory.mapping_capacity = capacity;
    memory.mapping_count    = 0;
    for (size_t i = 0; i < old_size; i++) {
      if (old[i].used) *mapping_find(old[i].virtual_page, 1) = old[i];
    }
    free(old);
    return mapping_find(virtual_page, create);
  }
  memory.mappings[slot].used         = 1;
  memory.mappings[slot].virtual_page = virtual_page;
  memory.mapping_count++;
  return &memory.mappings[slot];
}

/* With regions declared, an address outside all of them faults */
static int physical_faults(uint64_t address) {
  uint64_t page   = address / PAGE_BYTES;
  int      inside = memory.region_count == 0;
  for (size_t i = 0; i < memory.faulting_count; i++) {
    if (memory.faulting[i] == page) return 1;
  }
  for (int i = 0; i < memory.region_count; i++) {
    if (address - memory.region_base[i] < memory.region_size[i]) inside = 1;
  }
  return !inside;
}

static int canonical(uint64_t address) {
  int64_t upper = (int64_t)address >> (VIRTUAL_BITS - 1);
  return upper == 0 || upper == -1;
}

static int translation_on(int privilege) {
  return privilege != PRIVILEGE_MACHINE && (hart.satp >> 60) != 0;
}

/* Returns FAULT_NONE, FAULT_PAGE or FAULT_ACCESS. A non-canonical address
 * faults as a page fault under translation and as an access fault without. */
static int translate(uint64_t address, int privilege, int access, uint64_t *physical) {
  if (!canonical(address)) return translation_on(privilege) ? FAULT_PAGE : FAULT_ACCESS;

  if (translation_on(privilege)) {
    mapping_t *mapping = mapping_find(address / PAGE_BYTES, 0);
    if (!mapping) return FAULT_PAGE;

    int need = access == ACCESS_FETCH ? PAGE_EXECUTE : access == ACCESS_LOAD ? PAGE_READ
                                                                             : PAGE_WRITE;
    int user = (mapping->permissions & PAGE_USER) != 0;
    if (access == ACCESS_LOAD && (hart.mstatus & STATUS_MXR) &&
        (mapping->permissions & PAGE_EXECUTE)) {
      need = PAGE_EXECUTE;
    }
    if (!(mapping->permissions & need)) return FAULT_PAGE;
    if (privilege == PRIVILEGE_USER && !user) return FAULT_PAGE;
    if (privilege == PRIVILEGE_SUPERVISOR && user &&
        (access == ACCESS_FETCH || !(hart.mstatus & STATUS_SUM))) {
      return FAULT_PAGE;
    }
    address = mapping->physical_page * PAGE_BYTES + address % PAGE_BYTES;
  }

  if (physical_faults(address)) return FAULT_ACCESS;
  *physical = address;
  return FAULT_NONE;
}

/* ========================================================================== */
/* Registers                                                                  */
/* ========================================================================== */
static effect_t *current;

static uint64_t read_x(unsigned index) {
  if (index) current->integer_reads |= 1u << index;
  return hart.x[index];
}

static void write_x(unsigned index, uint64_t value) {
  if (index) {
    current->integer_writes |= 1u << index;
    hart.x[index] = value;
  }
}

static uint64_t read_f(unsigned index) {
  current->fp_reads |= 1u << index;
  return hart.f[index];
}

static void mark_fp_dirty(void) {
  hart.mstatus |= STATUS_FS | STATUS_SD;
}

static void write_f(unsigned index, uint64_t value) {
  current->fp_writes |= 1u << index;
  hart.f[index] = value;
  mark_fp_dirty();
}

static int64_t sign_extend(uint64_t value, int bits) {
  uint64_t mask = 1ull << (bits - 1);
  value &= bits == 64 ? ~0ull : (1ull << bits) - 1;
  return (int64_t)((value ^ mask) - mask);
}

/* ========================================================================== */
/* Traps                                                                      */
/* ========================================================================== */
static void raise_exception(uint64_t cause, uint64_t value) {
  if (current->trapped) return;
  current->trapped    = 1;
  current->cause      = cause;
  current->trap_value = value;
}

static void illegal(uint32_t bits) {
  raise_exception(CAUSE_ILLEGAL, bits);
}

static uint64_t trap_vector(uint64_t base, uint64_t cause, int interrupt) {
  if ((base & 3) == 1 && interrupt) return (base & ~3ull) + 4 * cause;
  return base & ~3ull;
}

static void enter_trap(uint64_t cause, uint64_t value, int interrupt) {
  uint64_t code      = cause;
  uint64_t delegated = interrupt ? hart.mideleg : hart.medeleg;
  if (interrupt) cause |= 1ull << 63;

  if (hart.privilege <= PRIVILEGE_SUPERVISOR && ((delegated >> code) & 1)) {
    hart.sepc    = hart.pc;
    hart.scause  = cause;
    hart.stval   = value;
    hart.mstatus = (hart.mstatus & ~STATUS_SPP) | (hart.privilege ? STATUS_SPP : 0);
    hart.mstatus = (hart.mstatus & ~STATUS_SPIE) | ((hart.mstatus & STATUS_SIE) ? STATUS_SPIE : 0);
    hart.mstatus &= ~STATUS_SIE;
    hart.privilege = PRIVILEGE_SUPERVISOR;
    hart.pc        = trap_vector(hart.stvec, code, interrupt);
  } else {
    hart.mepc    = hart.pc;
    hart.mcause  = cause;
    hart.mtval   = value;
    hart.mstatus = (hart.mstatus & ~STATUS_MPP) | ((uint64_t)hart.privilege << 11);
    hart.mstatus = (hart.mstatus & ~STATUS_MPIE) | ((hart.mstatus & STATUS_MIE) ? STATUS_MPIE : 0);
    hart.mstatus &= ~STATUS_MIE;
    hart.privilege = PRIVILEGE_MACHINE;
    hart.pc        = trap_vector(hart.mtvec, code, interrupt);
  }
  hart.reservation_valid = 0;
}

/* ========================================================================== */
/* Data access                                                                */
/* ========================================================================== */
static int load(uint64_t address, int bytes, uint64_t *value) {
  uint64_t physical = 0;
  if (current->probing) {
    *value = 0;
    return 1;
  }
  if (address & (bytes - 1)) {
    raise_exception(CAUSE_LOAD_MISALIGNED, address);
    return 0;
  }
  int fault = translate(address, hart.privilege, ACCESS_LOAD, &physical);
  if (fault != FAULT_NONE) {
    raise_exception(fault == FAULT_PAGE ? CAUSE_LOAD_PAGE : CAUSE_LOAD_ACCESS, address);
    return 0;
  }
  *value = physical_read(physical, bytes);
  return 1;
}

static int store_check(uint64_t address, int bytes, uint64_t *physical) {
  if (current->probing) return 0;
  if (address & (bytes - 1)) {
    raise_exception(CAUSE_STORE_MISALIGNED, address);
    return 0;
  }
  int fault = translate(address, hart.privilege, ACCESS_STORE, physical);
  if (fault != FAULT_NONE) {
    raise_exception(fault == FAULT_PAGE ? CAUSE_STORE_PAGE : CAUSE_STORE_ACCESS, address);
    return 0;
  }
  return 1;
}

static void store(uint64_t address, int bytes, uint64_t value) {
  uint64_t physical = 0;
  if (!store_check(address, bytes, &physical)) return;
  physical_write(physical, value, bytes);
  if (hart.reservation_valid && (hart.reservation >> 3) == (address >> 3)) {
    hart.reservation_valid = 0;
  }
  if (tohost_valid && physical == tohost_address && (value & 1)) {
    current->exited = 1;
    exit_code       = (int)(value >> 1);
  }
}

/* ========================================================================== */
/* CSRs                                                                       */
/* ========================================================================== */
static uint64_t status_read(void) {
  uint64_t value = hart.mstatus | (2ull << 32) | (2ull << 34);
  if ((value & STATUS_FS) == STATUS_FS) value |= STATUS_SD;
  return value;
}

/* Returns 0 when the CSR does not exist or the mode may not access it */
static int csr_read(unsigned number, uint64_t *value) {
  if (current->probing) {
    *value = 0;
    return 1;
  }
  if ((int)((number >> 8) & 3) > hart.privilege) return 0;
  if (number >= CSR_PMPCFG0 && number < CSR_PMPADDR0 + 64) {
    *value = 0;
    return 1;
  }
  switch (number) {
    case CSR_FFLAGS:
    case CSR_FRM:
    case CSR_FCSR:
      if (!(hart.mstatus & STATUS_FS)) return 0;
      *value = number == CSR_FFLAGS ? hart.fflags
             : number == CSR_FRM    ? hart.frm
                                    : (hart.frm << 5) | hart.fflags;
      return 1;
    case CSR_SSTATUS:    *value = status_read() & SSTATUS_VISIBLE;     return 1;
    case CSR_SIE:        *value = hart.mie & hart.mideleg;             return 1;
    case CSR_SIP:        *value = hart.mip & hart.mideleg;             return 1;
    case CSR_STVEC:      *value = hart.stvec;                          return 1;
    case CSR_SCOUNTEREN: *value = hart.scounteren;                     return 1;
    case CSR_SENVCFG:    *value = 0;                                   return 1;
    case CSR_SSCRATCH:   *value = hart.sscratch;                       return 1;
    case CSR_SEPC:       *value = hart.sepc;                           return 1;
    case CSR_SCAUSE:     *value = hart.scause;                         return 1;
    case CSR_STVAL:      *value = hart.stval;                          return 1;
    case CSR_SATP:       *value = hart.satp;                           return 1;
    case CSR_MSTATUS:    *value = status_read();                       return 1;
    case CSR_MISA:       *value = MISA_VALUE;                          return 1;
    case CSR_MEDELEG:    *value = hart.medeleg;                        return 1;
    case CSR_MIDELEG:    *value = hart.mideleg;                        return 1;
    case CSR_MIE:        *value = hart.mie;                            return 1;
    case CSR_MIP:        *value = hart.mip;                            return 1;
    case CSR_MTVEC:      *value = hart.mtvec;                          return 1;
    case CSR_MCOUNTEREN: *value = hart.mcounteren;                     return 1;
    case CSR_MENVCFG:    *value = 0;                                   return 1;
    case CSR_MSCRATCH:   *value = hart.mscratch;                       return 1;
    case CSR_MEPC:       *value = hart.mepc;                           return 1;
    case CSR_MCAUSE:     *value = hart.mcause;                         return 1;
    case CSR_MTVAL:      *value = hart.mtval;                          return 1;
    case CSR_MCYCLE:
    case CSR_MINSTRET:
    case CSR_CYCLE:
    case CSR_TIME:
    case CSR_INSTRET:    *value = hart.instret;                        return 1;
    case CSR_MVENDORID:
    case CSR_MARCHID:
    case CSR_MIMPID:
    case CSR_MHARTID:    *value = 0;                                   return 1;
    default:             return 0;
  }
}

static void csr_write(unsigned number, uint64_t value) {
  if (current->probing) return;
  if (number >= CSR_PMPCFG0 && number < CSR_PMPADDR0 + 64) return;
  switch (number) {
    case CSR_FFLAGS: hart.fflags = value & 0x1F; mark_fp_dirty(); break;
    case CSR_FRM:    hart.frm = value & 7;       mark_fp_dirty(); break;
    case CSR_FCSR:
      hart.fflags = value & 0x1F;
      hart.frm    = (value >> 5) & 7;
      mark_fp_dirty();
      break;
    case CSR_SSTATUS:
      hart.mstatus = (hart.mstatus & ~SSTATUS_WRITABLE) | (value & SSTATUS_WRITABLE);
      break;
    case CSR_SIE:
      hart.mie = (hart.mie & ~hart.mideleg) | (value & hart.mideleg);
      break;
    case CSR_SIP:
      hart.mip = (hart.mip & ~(hart.mideleg & 2)) | (value & hart.mideleg & 2);
      break;
    case CSR_STVEC:      hart.stvec = value & ~2ull;                 break;
    case CSR_SCOUNTEREN: hart.scounteren = value & 0xFFFFFFFF;       break;
    case CSR_SSCRATCH:   hart.sscratch = value;                      break;
    case CSR_SEPC:       hart.sepc = value & ~1ull;                  break;
    case CSR_SCAUSE:     hart.scause = value;                        break;
    case CSR_STVAL:      hart.stval = value;                         break;
    case CSR_SATP: {
      uint64_t mode = value >> 60;
      if (mode == 0 || mode == 8 || mode == 9) hart.satp = value;
      break;
    }
    case CSR_MSTATUS: {
      uint64_t next = (hart.mstatus & ~MSTATUS_WRITABLE) | (value & MSTATUS_WRITABLE);
      if (((next >> 11) & 3) == 2) next &= ~STATUS_MPP;
      hart.mstatus = next & ~STATUS_SD;
      break;
    }
    case CSR_MEDELEG:    hart.medeleg = value & DELEGABLE_EXCEPTIONS;  break;
    case CSR_MIDELEG:    hart.mideleg = value & SUPERVISOR_INTERRUPTS; break;
    case CSR_MIE:        hart.mie = value & 0xAAA;                     break;
    case CSR_MIP:        hart.mip = (hart.mip & ~0x222ull) | (value & 0x222); break;
    case CSR_MTVEC:      hart.mtvec = value & ~2ull;                   break;
    case CSR_MCOUNTEREN: hart.mcounteren = value & 0xFFFFFFFF;         break;
    case CSR_MSCRATCH:   hart.mscratch = value;                        break;
    case CSR_MEPC:       hart.mepc = value & ~1ull;                    break;
    case CSR_MCAUSE:     hart.mcause = value;                          break;
    case CSR_MTVAL:      hart.mtval = value;                           break;
    case CSR_MCYCLE:
    case CSR_MINSTRET:   hart.instret = value;                         break;
    default:             break;
  }
}

static void execute_csr(uint32_t bits) {
  unsigned rd       = (bits >> 7) & 31;
  unsigned funct3   = (bits >> 12) & 7;
  unsigned source   = (bits >> 15) & 31;
  unsigned number   = bits >> 20;
  int      writes   = (funct3 & 3) == 1 || source != 0;
  uint64_t operand  = (funct3 & 4) ? source : read_x(source);
  uint64_t old      = 0;

  if (writes && (number >> 10) == 3 && !current->probing) {
    illegal(bits);
    return;
  }
  if (!csr_read(number, &old)) {
    illegal(bits);
    return;
  }
  if (writes) {
    uint64_t value = (funct3 & 3) == 1 ? operand
                   : (funct3 & 3) == 2 ? old | operand
                                       : old & ~operand;
    csr_write(number, value);
  }
  write_x(rd, old);
}

/* ========================================================================== */
/* Integer arithmetic                                                         */
/* ========================================================================== */
static uint64_t multiply_high_unsigned(uint64_t a, uint64_t b) {
  uint64_t a_low  = a & 0xFFFFFFFF, a_high = a >> 32;
  uint64_t b_low  = b & 0xFFFFFFFF, b_high = b >> 32;
  uint64_t low    = a_low * b_low;
  uint64_t middle = a_high * b_low + (low >> 32);
  uint64_t cross  = a_low * b_high + (middle & 0xFFFFFFFF);
  return a_high * b_high + (middle >> 32) + (cross >> 32);
}

static uint64_t multiply_high_signed(int64_t a, int64_t b) {
  uint64_t high = multiply_high_unsigned((uint64_t)a, (uint64_t)b);
  if (a < 0) high -= (uint64_t)b;
  if (b < 0) high -= (uint64_t)a;
  return high;
}

static uint64_t multiply_high_signed_unsigned(int64_t a, uint64_t b) {
  uint64_t high = multiply_high_unsigned((uint64_t)a, b);
  if (a < 0) high -= b;
  return high;
}

static uint64_t divide_signed(int64_t a, int64_t b, int remainder) {
  if (b == 0) return remainder ? (uint64_t)a : ~0ull;
  if (a == INT64_MIN && b == -1) return remainder ? 0 : (uint64_t)a;
  return remainder ? (uint64_t)(a % b) : (uint64_t)(a / b);
}

static uint64_t divide_unsigned(uint64_t a, uint64_t b, int remainder) {
  if (b == 0) return remainder ? a : ~0ull;
  return remainder ? a % b : a / b;
}

static int execute_multiply(unsigned funct3, uint64_t a, uint64_t b, int word, uint64_t *result) {
  if (word) {
    int32_t  a32 = (int32_t)a, b32 = (int32_t)b;
    uint32_t ua  = (uint32_t)a, ub = (uint32_t)b;
    switch (funct3) {
      case 0: *result = (uint64_t)sign_extend((uint64_t)ua * ub, 32); return 1;
      case 4:
        *result = (uint64_t)(int64_t)(b32 == 0 ? -1 : (a32 == INT32_MIN && b32 == -1) ? a32
                                                                                    : a32 / b32);
        return 1;
      case 5: *result = (uint64_t)sign_extend(ub == 0 ? 0xFFFFFFFFu : ua / ub, 32); return 1;
      case 6:
        *result = (uint64_t)(int64_t)(b32 == 0 ? a32 : (a32 == INT32_MIN && b32 == -1) ? 0
                                                                                    : a32 % b32);
        return 1;
      case 7: *result = (uint64_t)sign_extend(ub == 0 ? ua : ua % ub, 32); return 1;
      default: return 0;
    }
  }
  switch (funct3) {
    case 0: *result = a * b;                                                return 1;
    case 1: *result = multiply_high_signed((int64_t)a, (int64_t)b);         return 1;
    case 2: *result = multiply_high_signed_unsigned((int64_t)a, b);         return 1;
    case 3: *result = multiply_high_unsigned(a, b);                         return 1;
    case 4: *result = divide_signed((int64_t)a, (int64_t)b, 0);             return 1;
    case 5: *result = divide_unsigned(a, b, 0);                             return 1;
    case 6: *result = divide_signed((int64_t)a, (int64_t)b, 1);             return 1;
    default: *result = divide_unsigned(a, b, 1);                            return 1;
  }
}

/* ========================================================================== */
/* Floating point                                                             */
/* ========================================================================== */
/* Arithmetic runs on the host's float and double. RNE, RTZ, RDN and RUP are
 * set in the host's rounding mode, and RMM rounds as RNE, so RMM arithmetic
 * is not modelled. Conversions to integers round in every mode exactly. */
typedef union {
  float    value;
  uint32_t bits;
} single_t;

typedef union {
  double   value;
  uint64_t bits;
} double_bits_t;

static float unbox_single(uint64_t value) {
  single_t single;
  single.bits = (value >> 32) == 0xFFFFFFFFu ? (uint32_t)value : NAN_SINGLE;
  return single.value;
}

static uint32_t unbox_single_bits(uint64_t value) {
  return (value >> 32) == 0xFFFFFFFFu ? (uint32_t)value : NAN_SINGLE;
}

static uint64_t box_single(float value) {
  single_t single;
  single.value = value;
  if (isnan(value)) single.bits = NAN_SINGLE;
  return BOX_SINGLE | single.bits;
}

static double as_double(uint64_t value) {
  double_bits_t number;
  number.bits = value;
  return number.value;
}

static uint64_t double_bits(double value) {
  double_bits_t number;
  number.value = value;
  if (isnan(value)) number.bits = NAN_DOUBLE;
  return number.bits;
}

static int single_signaling(uint32_t bits) {
  return ((bits >> 23) & 0xFF) == 0xFF && (bits & 0x7FFFFF) && !(bits & 0x400000);
}

static int double_signaling(uint64_t bits) {
  return ((bits >> 52) & 0x7FF) == 0x7FF && (bits & 0xFFFFFFFFFFFFFull) &&
         !(bits & 0x8000000000000ull);
}

static int resolve_rounding(unsigned rm, uint32_t bits) {
  if (rm == 7) rm = hart.frm;
  if (rm > 4) {
    illegal(bits);
    return -1;
  }
  return (int)rm;
}

static void host_rounding(int rm) {
  static const int modes[5] = {FE_TONEAREST, FE_TOWARDZERO, FE_DOWNWARD, FE_UPWARD, FE_TONEAREST};
  fesetround(modes[rm]);
  feclearexcept(FE_ALL_EXCEPT);
}

static void collect_flags(void) {
  int raised = fetestexcept(FE_ALL_EXCEPT);
  if (raised & FE_INEXACT) hart.fflags |= FLAG_INEXACT;
  if (raised & FE_UNDERFLOW) hart.fflags |= FLAG_UNDERFLOW;
  if (raised & FE_OVERFLOW) hart.fflags |= FLAG_OVERFLOW;
  if (raised & FE_DIVBYZERO) hart.fflags |= FLAG_DIVIDE;
  if (raised & FE_INVALID) hart.fflags |= FLAG_INVALID;
  fesetround(FE_TONEAREST);
  feclearexcept(FE_ALL_EXCEPT);
}

static double round_integral(double value, int rm) {
  switch (rm) {
    case 1:  return trunc(value);
    case 2:  return floor(value);
    case 3:  return ceil(value);
    case 4:  return round(value);
    default: {
      double down = floor(value), rest = value - down;
      if (rest > 0.5) return down + 1;
      if (rest < 0.5) return down;
      return fmod(down, 2.0) == 0.0 ? down : down + 1;
    }
  }
}

/* Conversion to a 32- or 64-bit integer with saturation */
static uint64_t convert_to_integer(double value, int rm, int is_unsigned, int bits) {
  double rounded;
  double high, low;
  if (isnan(value)) {
    hart.fflags |= FLAG_INVALID;
    if (is_unsigned) return bits == 64 ? ~0ull : (uint64_t)sign_extend(0xFFFFFFFFu, 32);
    return bits == 64 ? (uint64_t)INT64_MAX : (uint64_t)INT32_MAX;
  }
  rounded = round_integral(value, rm);
  if (is_unsigned) {
    low  = 0.0;
    high = bits == 64 ? 18446744073709551616.0 : 4294967296.0;
  } else {
    low  = bits == 64 ? -9223372036854775808.0 : -2147483648.0;
    high = bits == 64 ? 9223372036854775808.0 : 2147483648.0;
  }
  if (rounded < low) {
    hart.fflags |= FLAG_INVALID;
    if (is_unsigned) return 0;
    return bits == 64 ? (uint64_t)INT64_MIN : (uint64_t)(int64_t)INT32_MIN;
  }
  if (rounded >= high) {
    hart.fflags |= FLAG_INVALID;
    if (is_unsigned) return bits == 64 ? ~0ull : (uint64_t)sign_extend(0xFFFFFFFFu, 32);
    return bits == 64 ? (uint64_t)INT64_MAX : (uint64_t)INT32_MAX;
  }
  if (rounded != value) hart.fflags |= FLAG_INEXACT;
  if (is_unsigned) {
    uint64_t result = (uint64_t)rounded;
    return bits == 64 ? result : (uint64_t)sign_extend(result, 32);
  }
  return (uint64_t)(int64_t)rounded;
}

static unsigned classify(int negative, int exponent_all_ones, int exponent_zero, int fraction_zero,
                         int quiet) {
  if (exponent_all_ones) {
    if (fraction_zero) return negative ? 1u << 0 : 1u << 7;
    return quiet ? 1u << 9 : 1u << 8;
  }
  if (exponent_zero) {
    if (fraction_zero) return negative ? 1u << 3 : 1u << 4;
    return negative ? 1u << 2 : 1u << 5;
  }
  return negative ? 1u << 1 : 1u << 6;
}

static uint64_t min_max_double(uint64_t a, uint64_t b, int maximum) {
  double x = as_double(a), y = as_double(b);
  if (double_signaling(a) || double_signaling(b)) hart.fflags |= FLAG_INVALID;
  if (isnan(x) && isnan(y)) return NAN_DOUBLE;
  if (isnan(x)) return b;
  if (isnan(y)) return a;
  if (x == y) {
    int a_negative = (int)(a >> 63);
    return (maximum ? !a_negative : a_negative) ? a : b;
  }
  return (maximum ? x > y : x < y) ? a : b;
}

static uint64_t min_max_single(uint32_t a, uint32_t b, int maximum) {
  single_t x, y;
  x.bits = a;
  y.bits = b;
  if (single_signaling(a) || single_signaling(b)) hart.fflags |= FLAG_INVALID;
  if (isnan(x.value) && isnan(y.value)) return BOX_SINGLE | NAN_SINGLE;
  if (isnan(x.value)) return BOX_SINGLE | b;
  if (isnan(y.value)) return BOX_SINGLE | a;
  if (x.value == y.value) {
    int a_negative = (int)(a >> 31);
    return BOX_SINGLE | ((maximum ? !a_negative : a_negative) ? a : b);
  }
  return BOX_SINGLE | ((maximum ? x.value > y.value : x.value < y.value) ? a : b);
}

static uint64_t compare(double x, double y, int signaling_a, int signaling_b, unsigned funct3) {
  int unordered = isnan(x) || isnan(y);
  if (unordered) {
    if (funct3 != 2 || signaling_a || signaling_b) hart.fflags |= FLAG_INVALID;
    return 0;
  }
  switch (funct3) {
    case 0:  return x <= y;
    case 1:  return x < y;
    default: return x == y;
  }
}

static void execute_fp_op(uint32_t bits) {
  unsigned rd     = (bits >> 7) & 31;
  unsigned rm     = (bits >> 12) & 7;
  unsigned rs1    = (bits >> 15) & 31;
  unsigned rs2    = (bits >> 20) & 31;
  unsigned format = (bits >> 25) & 3;
  unsigned funct5 = bits >> 27;
  int      is_double = format == 1;
  int      mode;

  if (format > 1) {
    illegal(bits);
    return;
  }

  switch (funct5) {
    case 0x00:
    case 0x01:
    case 0x02:
    case 0x03:
    case 0x0B: {
      if (funct5 == 0x0B && rs2 != 0) break;
      if ((mode = resolve_rounding(rm, bits)) < 0) return;
      uint64_t a = read_f(rs1);
      uint64_t b = funct5 == 0x0B ? 0 : read_f(rs2);
      host_rounding(mode);
      if (is_double) {
        volatile double x = as_double(a), y = as_double(b), result;
        switch (funct5) {
          case 0x00: result = x + y;   break;
          case 0x01: result = x - y;   break;
          case 0x02: result = x * y;   break;
          case 0x03: result = x / y;   break;
          default:   result = sqrt(x); break;
        }
        collect_flags();
        write_f(rd, double_bits(result));
      } else {
        volatile float x = unbox_single(a), y = unbox_single(b), result;
        switch (funct5) {
          case 0x00: result = x + y;    break;
          case 0x01: result = x - y;    break;
          case 0x02: result = x * y;    break;
          case 0x03: result = x / y;    break;
          default:   result = sqrtf(x); break;
        }
        collect_flags();
        write_f(rd, box_single(result));
      }
      return;
    }

    case 0x04: {
      if (rm > 2) break;
      uint64_t a = read_f(rs1), b = read_f(rs2);
      if (is_double) {
        uint64_t sign = rm == 0 ? b & (1ull << 63)
                      : rm == 1 ? ~b & (1ull << 63)
                                : (a ^ b) & (1ull << 63);
        write_f(rd, (a & ~(1ull << 63)) | sign);
      } else {
        uint32_t x = unbox_single_bits(a), y = unbox_single_bits(b);
        uint32_t sign = rm == 0 ? y & 0x80000000u
                      : rm == 1 ? ~y & 0x80000000u
                                : (x ^ y) & 0x80000000u;
        write_f(rd, BOX_SINGLE | (x & 0x7FFFFFFFu) | sign);
      }
      return;
    }

    case 0x05: {
      if (rm > 1) break;
      uint64_t a = read_f(rs1), b = read_f(rs2);
      if (is_double) write_f(rd, min_max_double(a, b, rm));
      else write_f(rd, min_max_single(unbox_single_bits(a), unbox_single_bits(b), rm));
      return;
    }

    case 0x08: {
      if (rs2 != (is_double ? 0u : 1u)) break;
      if ((mode = resolve_rounding(rm, bits)) < 0) return;
      uint64_t a = read_f(rs1);
      host_rounding(mode);
      if (is_double) {
        volatile float source = unbox_single(a);
        volatile double result = (double)source;
        collect_flags();
        write_f(rd, double_bits(result));
      } else {
        volatile double source = as_double(a);
        volatile float result = (float)source;
        collect_flags();
        write_f(rd, box_single(result));
      }
      return;
    }

    case 0x14: {
      if (rm > 2) break;
      uint64_t a = read_f(rs1), b = read_f(rs2);
      uint64_t result;
      if (is_double) {
        result = compare(as_double(a), as_double(b), double_signaling(a), double_signaling(b), rm);
      } else {
        uint32_t x = unbox_single_bits(a), y = unbox_single_bits(b);
        result = compare(unbox_single(a), unbox_single(b), single_signaling(x),
                         single_signaling(y), rm);
      }
      mark_fp_dirty();
      write_x(rd, result);
      return;
    }

    case 0x18: {
      if (rs2 > 3) break;
      if ((mode = resolve_rounding(rm, bits)) < 0) return;
      uint64_t a = read_f(rs1);
      double value = is_double ? as_double(a) : (double)unbox_single(a);
      uint64_t result = convert_to_integer(value, mode, rs2 & 1, (rs2 & 2) ? 64 : 32);
      mark_fp_dirty();
      write_x(rd, result);
      return;
    }

    case 0x1A: {
      if (rs2 > 3) break;
      if ((mode = resolve_rounding(rm, bits)) < 0) return;
      uint64_t a = read_x(rs1);
      host_rounding(mode);
      if (is_double) {
        volatile double result;
        switch (rs2) {
          case 0:  result = (double)(int32_t)a;  break;
          case 1:  result = (double)(uint32_t)a; break;
          case 2:  result = (double)(int64_t)a;  break;
          default: result = (double)a;           break;
        }
        collect_flags();
        write_f(rd, double_bits(result));
      } else {
        volatile float result;
        switch (rs2) {
          case 0:  result = (float)(int32_t)a;  break;
          case 1:  result = (float)(uint32_t)a; break;
          case 2:  result = (float)(int64_t)a;  break;
          default: result = (float)a;           break;
        }
        collect_flags();
        write_f(rd, box_single(result));
      }
      return;
    }

    case 0x1C: {
      if (rs2 != 0 || rm > 1) break;
      uint64_t a = read_f(rs1);
      if (rm == 0) {
        write_x(rd, is_double ? a : (uint64_t)sign_extend(a, 32));
      } else if (is_double) {
        write_x(rd, classify((int)(a >> 63), ((a >> 52) & 0x7FF) == 0x7FF, ((a >> 52) & 0x7FF) == 0,
                             (a & 0xFFFFFFFFFFFFFull) == 0, (int)((a >> 51) & 1)));
      } else {
        uint32_t x = unbox_single_bits(a);
        write_x(rd, classify((int)(x >> 31), ((x >> 23) & 0xFF) == 0xFF, ((x >> 23) & 0xFF) == 0,
                             (x & 0x7FFFFF) == 0, (int)((x >> 22) & 1)));
      }
      return;
    }

    case 0x1E: {
      if (rs2 != 0 || rm != 0) break;
      uint64_t a = read_x(rs1);
      write_f(rd, is_double ? a : BOX_SINGLE | (uint32_t)a);
      return;
    }

    default:
      break;
  }
  illegal(bits);
}

static void execute_fused(uint32_t bits, unsigned opcode) {
  unsigned rd     = (bits >> 7) & 31;
  unsigned rm     = (bits >> 12) & 7;
  unsigned format = (bits >> 25) & 3;
  int      negate_product = opcode == OPCODE_NMSUB || opcode == OPCODE_NMADD;
  int      negate_addend  = opcode == OPCODE_MSUB || opcode == OPCODE_NMADD;
  int      mode;

  if (format > 1) {
    illegal(bits);
    return;
  }
  if ((mode = resolve_rounding(rm, bits)) < 0) return;
  uint64_t a = read_f((bits >> 15) & 31);
  uint64_t b = read_f((bits >> 20) & 31);
  uint64_t c = read_f(bits >> 27);
  host_rounding(mode);
  if (format == 1) {
    volatile double x = as_double(a), y = as_double(b), z = as_double(c), result;
    if (negate_product) x = -x;
    if (negate_addend) z = -z;
    result = fma(x, y, z);
    collect_flags();
    write_f(rd, double_bits(result));
  } else {
    volatile float x = unbox_single(a), y = unbox_single(b), z = unbox_single(c), result;
    if (negate_product) x = -x;
    if (negate_addend) z = -z;
    result = fmaf(x, y, z);
    collect_flags();
    write_f(rd, box_single(result));
  }
}

/* ========================================================================== */
/* Atomics                                                                    */
/* ========================================================================== */
static void execute_atomic(uint32_t bits) {
  unsigned rd     = (bits >> 7) & 31;
  unsigned funct3 = (bits >> 12) & 7;
  unsigned rs1    = (bits >> 15) & 31;
  unsigned rs2    = (bits >> 20) & 31;
  unsigned funct5 = bits >> 27;
  int      bytes  = funct3 == 2 ? 4 : 8;
  uint64_t physical = 0;
  uint64_t old = 0;

  if (funct3 != 2 && funct3 != 3) {
    illegal(bits);
    return;
  }

  switch (funct5) {
    case 0x02: {
      if (rs2 != 0) break;
      uint64_t address = read_x(rs1);
      if (!load(address, bytes, &old)) return;
      hart.reservation       = address;
      hart.reservation_valid = 1;
      write_x(rd, bytes == 4 ? (uint64_t)sign_extend(old, 32) : old);
      return;
    }

    case 0x03: {
      uint64_t address = read_x(rs1);
      uint64_t data    = read_x(rs2);
      int      success;
      if (current->probing) {
        write_x(rd, 0);
        return;
      }
      if (!store_check(address, bytes, &physical)) return;
      success = hart.reservation_valid && hart.reservation == address;
      hart.reservation_valid = 0;
      if (success) store(address, bytes, data);
      write_x(rd, success ? 0 : 1);
      return;
    }

    case 0x00: case 0x01: case 0x04: case 0x08: case 0x0C:
    case 0x10: case 0x14: case 0x18: case 0x1C: {
      uint64_t address = read_x(rs1);
      uint64_t operand = read_x(rs2);
      uint64_t result;
      if (current->probing) {
        write_x(rd, 0);
        return;
      }
      if (!store_check(address, bytes, &physical)) return;
      old = physical_read(physical, bytes);
      if (bytes == 4) {
        old     = (uint64_t)sign_extend(old, 32);
        operand = (uint64_t)sign_extend(operand, 32);
      }
      switch (funct5) {
        case 0x00: result = old + operand;                                       break;
        case 0x01: result = operand;                                             break;
        case 0x04: result = old ^ operand;                                       break;
        case 0x08: result = old | operand;                                       break;
        case 0x0C: result = old & operand;                                       break;
        case 0x10: result = (int64_t)old < (int64_t)operand ? old : operand;     break;
        case 0x14: result = (int64_t)old > (int64_t)operand ? old : operand;     break;
        case 0x18: result = old < operand ? old : operand;                       break;
        default:   result = old > operand ? old : operand;                       break;
      }
      store(address, bytes, result);
      write_x(rd, old);
      return;
    }

    default:
      break;
  }
  illegal(bits);
}

/* ========================================================================== */
/* System                                                                     */
/* ========================================================================== */
static void execute_system(uint32_t bits) {
  unsigned funct3 = (bits >> 12) & 7;

  if (funct3 == 4) {
    illegal(bits);
    return;
  }
  if (funct3 != 0) {
    execute_csr(bits);
    return;
  }

  if ((bits >> 25) == 0x09 && ((bits >> 7) & 31) == 0) {
    read_x((bits >> 15) & 31);
    read_x((bits >> 20) & 31);
    if (hart.privilege == PRIVILEGE_USER) illegal(bits);
    return;
  }

  switch (bits) {
    case 0x00000073:
      raise_exception(hart.privilege == PRIVILEGE_USER        ? CAUSE_ECALL_USER
            : hart.privilege == PRIVILEGE_SUPERVISOR ? CAUSE_ECALL_SUPERVISOR
                                                     : CAUSE_ECALL_MACHINE, 0);
      return;

    case 0x00100073:
      raise_exception(CAUSE_BREAKPOINT, hart.pc);
      return;

    case 0x10500073:
      if (hart.privilege == PRIVILEGE_USER) illegal(bits);
      return;

    case 0x30200073: {
      if (hart.privilege != PRIVILEGE_MACHINE) {
        illegal(bits);
        return;
      }
      int previous = (int)((hart.mstatus >> 11) & 3);
      hart.mstatus = (hart.mstatus & ~STATUS_MIE) | ((hart.mstatus & STATUS_MPIE) ? STATUS_MIE : 0);
      hart.mstatus |= STATUS_MPIE;
      hart.mstatus &= ~STATUS_MPP;
      if (previous != PRIVILEGE_MACHINE) hart.mstatus &= ~STATUS_MPRV;
      hart.privilege   = previous;
      current->next_pc = hart.mepc;
      return;
    }

    case 0x10200073: {
      if (hart.privilege == PRIVILEGE_USER) {
        illegal(bits);
        return;
      }
      int previous = (hart.mstatus & STATUS_SPP) ? PRIVILEGE_SUPERVISOR : PRIVILEGE_USER;
      hart.mstatus = (hart.mstatus & ~STATUS_SIE) | ((hart.mstatus & STATUS_SPIE) ? STATUS_SIE : 0);
      hart.mstatus |= STATUS_SPIE;
      hart.mstatus &= ~STATUS_SPP;
      hart.mstatus &= ~STATUS_MPRV;
      hart.privilege   = previous;
      current->next_pc = hart.sepc;
      return;
    }

    default:
      illegal(bits);
      return;
  }
}

/* ========================================================================== */
/* 32-bit instructions                                                        */
/* ========================================================================== */
static void execute_full(uint32_t bits, int length) {
  unsigned opcode = bits & 0x7F;
  unsigned rd     = (bits >> 7) & 31;
  unsigned funct3 = (bits >> 12) & 7;
  unsigned rs1    = (bits >> 15) & 31;
  unsigned rs2    = (bits >> 20) & 31;
  unsigned funct7 = bits >> 25;
  int64_t  imm_i  = sign_extend(bits >> 20, 12);
  int64_t  imm_s  = sign_extend(((bits >> 25) << 5) | ((bits >> 7) & 31), 12);
  int64_t  imm_b  = sign_extend(((bits >> 31) << 12) | (((bits >> 7) & 1) << 11) |
                                (((bits >> 25) & 0x3F) << 5) | (((bits >> 8) & 0xF) << 1), 13);
  int64_t  imm_u  = sign_extend(bits & 0xFFFFF000u, 32);
  int64_t  imm_j  = sign_extend(((bits >> 31) << 20) | (((bits >> 12) & 0xFF) << 12) |
                                (((bits >> 20) & 1) << 11) | (((bits >> 21) & 0x3FF) << 1), 21);
  uint64_t pc     = hart.pc;

  switch (opcode) {
    case OPCODE_LUI:
      write_x(rd, (uint64_t)imm_u);
      return;

    case OPCODE_AUIPC:
      write_x(rd, pc + (uint64_t)imm_u);
      return;

    case OPCODE_JAL: {
      uint64_t target  = pc + (uint64_t)imm_j;
      int      link    = rd == 1 || rd == 5;
      current->kind    = link ? KIND_CALL : KIND_JUMP;
      current->taken   = 1;
      current->target  = target;
      current->next_pc = target;
      write_x(rd, pc + length);
      return;
    }

    case OPCODE_JALR: {
      if (funct3 != 0) break;
      uint64_t target      = (read_x(rs1) + (uint64_t)imm_i) & ~1ull;
      int      link_rd     = rd == 1 || rd == 5;
      int      link_rs1    = rs1 == 1 || rs1 == 5;
      if (link_rd) current->kind = KIND_INDIRECT_CALL;
      else if (link_rs1) current->kind = KIND_RETURN;
      else current->kind = KIND_INDIRECT;
      current->taken   = 1;
      current->target  = target;
      current->next_pc = target;
      write_x(rd, pc + length);
      return;
    }

    case OPCODE_BRANCH: {
      uint64_t a = read_x(rs1), b = read_x(rs2);
      int      taken;
      switch (funct3) {
        case 0: taken = a == b;                     break;
        case 1: taken = a != b;                     break;
        case 4: taken = (int64_t)a < (int64_t)b;    break;
        case 5: taken = (int64_t)a >= (int64_t)b;   break;
        case 6: taken = a < b;                      break;
        case 7: taken = a >= b;                     break;
        default:
          illegal(bits);
          return;
      }
      current->kind   = KIND_CONDITIONAL;
      current->taken  = taken;
      current->target = pc + (uint64_t)imm_b;
      if (taken) current->next_pc = current->target;
      return;
    }

    case OPCODE_LOAD: {
      static const int sizes[7] = {1, 2, 4, 8, 1, 2, 4};
      uint64_t value;
      if (funct3 == 7) break;
      uint64_t address = read_x(rs1) + (uint64_t)imm_i;
      if (!load(address, sizes[funct3], &value)) return;
      if (funct3 < 3) value = (uint64_t)sign_extend(value, 8 * sizes[funct3]);
      write_x(rd, value);
      return;
    }

    case OPCODE_STORE: {
      if (funct3 > 3) break;
      uint64_t address = read_x(rs1) + (uint64_t)imm_s;
      uint64_t data    = read_x(rs2);
      store(address, 1 << funct3, data);
      return;
    }

    case OPCODE_LOAD_FP: {
      uint64_t value;
      if (funct3 != 2 && funct3 != 3) break;
      if (!(hart.mstatus & STATUS_FS)) break;
      uint64_t address = read_x(rs1) + (uint64_t)imm_i;
      if (!load(address, funct3 == 2 ? 4 : 8, &value)) return;
      write_f(rd, funct3 == 2 ? BOX_SINGLE | value : value);
      return;
    }

    case OPCODE_STORE_FP: {
      if (funct3 != 2 && funct3 != 3) break;
      if (!(hart.mstatus & STATUS_FS)) break;
      uint64_t address = read_x(rs1) + (uint64_t)imm_s;
      uint64_t data    = read_f(rs2);
      store(address, funct3 == 2 ? 4 : 8, data);
      return;
    }

    case OPCODE_OP_IMM: {
      uint64_t a = read_x(rs1);
      unsigned shift = (bits >> 20) & 63;
      switch (funct3) {
        case 0: write_x(rd, a + (uint64_t)imm_i);                      return;
        case 2: write_x(rd, (int64_t)a < imm_i);                       return;
        case 3: write_x(rd, a < (uint64_t)imm_i);                      return;
        case 4: write_x(rd, a ^ (uint64_t)imm_i);                      return;
        case 6: write_x(rd, a | (uint64_t)imm_i);                      return;
        case 7: write_x(rd, a & (uint64_t)imm_i);                      return;
        case 1:
          if ((bits >> 26) != 0) break;
          write_x(rd, a << shift);
          return;
        default:
          if ((bits >> 26) == 0) {
            write_x(rd, a >> shift);
            return;
          }
          if ((bits >> 26) == 0x10) {
            write_x(rd, (uint64_t)((int64_t)a >> shift));
            return;
          }
          break;
      }
      break;
    }

    case OPCODE_OP_IMM_32: {
      uint64_t a = read_x(rs1);
      unsigned shift = (bits >> 20) & 31;
      if (funct3 == 0) {
        write_x(rd, (uint64_t)sign_extend(a + (uint64_t)imm_i, 32));
        return;
      }
      if (funct3 == 1 && funct7 == 0) {
        write_x(rd, (uint64_t)sign_extend(a << shift, 32));
        return;
      }
      if (funct3 == 5 && funct7 == 0) {
        write_x(rd, (uint64_t)sign_extend((uint32_t)a >> shift, 32));
        return;
      }
      if (funct3 == 5 && funct7 == 0x20) {
        write_x(rd, (uint64_t)(int64_t)((int32_t)a >> shift));
        return;
      }
      break;
    }

    case OPCODE_OP: {
      if (funct7 == 0x01) {
        uint64_t result = 0;
        uint64_t a = read_x(rs1), b = read_x(rs2);
        execute_multiply(funct3, a, b, 0, &result);
        write_x(rd, result);
        return;
      }
      if (funct7 != 0 && !(funct7 == 0x20 && (funct3 == 0 || funct3 == 5))) break;
      uint64_t a = read_x(rs1), b = read_x(rs2);
      uint64_t result;
      switch (funct3) {
        case 0:  result = funct7 ? a - b : a + b;                                      break;
        case 1:  result = a << (b & 63);                                               break;
        case 2:  result = (int64_t)a < (int64_t)b;                                     break;
        case 3:  result = a < b;                                                       break;
        case 4:  result = a ^ b;                                                       break;
        case 5:  result = funct7 ? (uint64_t)((int64_t)a >> (b & 63)) : a >> (b & 63); break;
        case 6:  result = a | b;                                                       break;
        default: result = a & b;                                                       break;
      }
      write_x(rd, result);
      return;
    }

    case OPCODE_OP_32: {
      if (funct7 == 0x01) {
        uint64_t result = 0;
        if (funct3 != 0 && funct3 < 4) break;
        uint64_t a = read_x(rs1), b = read_x(rs2);
        execute_multiply(funct3, a, b, 1, &result);
        write_x(rd, result);
        return;
      }
      int plain  = funct7 == 0 && (funct3 == 0 || funct3 == 1 || funct3 == 5);
      int negate = funct7 == 0x20 && (funct3 == 0 || funct3 == 5);
      if (!plain && !negate) break;
      uint64_t a = read_x(rs1), b = read_x(rs2);
      uint64_t result;
      switch (funct3) {
        case 0:  result = negate ? a - b : a + b;                   break;
        case 1:  result = (uint32_t)a << (b & 31);                  break;
        default:
          result = negate ? (uint64_t)(int64_t)((int32_t)a >> (b & 31)) : (uint32_t)a >> (b & 31);
          break;
      }
      write_x(rd, (uint64_t)sign_extend(result, 32));
      return;
    }

    case OPCODE_MISC_MEM:
      if (funct3 == 0 || funct3 == 1) return;
      break;

    case OPCODE_AMO:
      execute_atomic(bits);
      return;

    case OPCODE_OP_FP:
      if (!(hart.mstatus & STATUS_FS)) break;
      execute_fp_op(bits);
      return;

    case OPCODE_MADD:
    case OPCODE_MSUB:
    case OPCODE_NMSUB:
    case OPCODE_NMADD:
      if (!(hart.mstatus & STATUS_FS)) break;
      execute_fused(bits, opcode);
      return;

    case OPCODE_SYSTEM:
      execute_system(bits);
      return;

    default:
      break;
  }
  illegal(bits);
}

/* ========================================================================== */
/* Compressed expansion                                                       */
/* ========================================================================== */
/* Each 16-bit instruction becomes its 32-bit equivalent. Zero means reserved. */
static uint32_t encode_i(unsigned opcode, unsigned rd, unsigned funct3, unsigned rs1, int64_t imm) {
  return ((uint32_t)(imm & 0xFFF) << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | opcode;
}

static uint32_t encode_s(unsigned opcode, unsigned funct3, unsigned rs1, unsigned rs2,
                         int64_t imm) {
  return ((uint32_t)((imm >> 5) & 0x7F) << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) |
         ((uint32_t)(imm & 31) << 7) | opcode;
}

static uint32_t encode_r(unsigned opcode, unsigned rd, unsigned funct3, unsigned rs1, unsigned rs2,
                         unsigned funct7) {
  return (funct7 << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | opcode;
}

static uint32_t encode_b(unsigned funct3, unsigned rs1, unsigned rs2, int64_t imm) {
  uint32_t value = (uint32_t)imm;
  return (((value >> 12) & 1) << 31) | (((value >> 5) & 0x3F) << 25) | (rs2 << 20) | (rs1 << 15) |
         (funct3 << 12) | (((value >> 1) & 0xF) << 8) | (((value >> 11) & 1) << 7) | OPCODE_BRANCH;
}

static uint32_t encode_j(unsigned rd, int64_t imm) {
  uint32_t value = (uint32_t)imm;
  return (((value >> 20) & 1) << 31) | (((value >> 1) & 0x3FF) << 21) | (((value >> 11) & 1) << 20) |
         (((value >> 12) & 0xFF) << 12) | (rd << 7) | OPCODE_JAL;
}

static unsigned field(uint32_t bits, int high, int low) {
  return (bits >> low) & ((1u << (high - low + 1)) - 1);
}

static uint32_t expand(uint32_t c) {
  unsigned quadrant = c & 3;
  unsigned funct3   = c >> 13;
  unsigned rd       = field(c, 11, 7);
  unsigned rs2      = field(c, 6, 2);
  unsigned rd_short = 8 + field(c, 4, 2);
  unsigned rs1_short = 8 + field(c, 9, 7);

  if (quadrant == 0) {
    unsigned word_offset   = (field(c, 5, 5) << 6) | (field(c, 12, 10) << 3) | (field(c, 6, 6) << 2);
    unsigned double_offset = (field(c, 6, 5) << 6) | (field(c, 12, 10) << 3);
    switch (funct3) {
      case 0: {
        unsigned imm = (field(c, 10, 7) << 6) | (field(c, 12, 11) << 4) | (field(c, 5, 5) << 3) |
                       (field(c, 6, 6) << 2);
        if (imm == 0) return 0;
        return encode_i(OPCODE_OP_IMM, rd_short, 0, 2, imm);
      }
      case 1: return encode_i(OPCODE_LOAD_FP, rd_short, 3, rs1_short, double_offset);
      case 2: return encode_i(OPCODE_LOAD, rd_short, 2, rs1_short, word_offset);
      case 3: return encode_i(OPCODE_LOAD, rd_short, 3, rs1_short, double_offset);
      case 5: return encode_s(OPCODE_STORE_FP, 3, rs1_short, rd_short, double_offset);
      case 6: return encode_s(OPCODE_STORE, 2, rs1_short, rd_short, word_offset);
      case 7: return encode_s(OPCODE_STORE, 3, rs1_short, rd_short, double_offset);
      default: return 0;
    }
  }

  if (quadrant == 1) {
    int64_t imm6 = sign_extend((field(c, 12, 12) << 5) | field(c, 6, 2), 6);
    switch (funct3) {
      case 0: return encode_i(OPCODE_OP_IMM, rd, 0, rd, imm6);
      case 1:
        if (rd == 0) return 0;
        return encode_i(OPCODE_OP_IMM_32, rd, 0, rd, imm6);
      case 2: return encode_i(OPCODE_OP_IMM, rd, 0, 0, imm6);
      case 3:
        if (rd == 2) {
          int64_t imm = sign_extend((field(c, 12, 12) << 9) | (field(c, 4, 3) << 7) |
                                    (field(c, 5, 5) << 6) | (field(c, 2, 2) << 5) |
                                    (field(c, 6, 6) << 4), 10);
          if (imm == 0) return 0;
          return encode_i(OPCODE_OP_IMM, 2, 0, 2, imm);
        }
        if (imm6 == 0) return 0;
        return ((uint32_t)(imm6 << 12) & 0xFFFFF000u) | (rd << 7) | OPCODE_LUI;
      case 4: {
        unsigned operation = field(c, 11, 10);
        unsigned shift     = (field(c, 12, 12) << 5) | field(c, 6, 2);
        if (operation == 0) return encode_i(OPCODE_OP_IMM, rs1_short, 5, rs1_short, shift);
        if (operation == 1) return encode_i(OPCODE_OP_IMM, rs1_short, 5, rs1_short, shift | 0x400);
        if (operation == 2) return encode_i(OPCODE_OP_IMM, rs1_short, 7, rs1_short, imm6);
        {
          static const unsigned funct3s[4] = {0, 4, 6, 7};
          unsigned selection = field(c, 6, 5);
          if (!field(c, 12, 12)) {
            return encode_r(OPCODE_OP, rs1_short, funct3s[selection], rs1_short, rd_short,
                            selection == 0 ? 0x20 : 0);
          }
          if (selection > 1) return 0;
          return encode_r(OPCODE_OP_32, rs1_short, 0, rs1_short, rd_short,
                          selection == 0 ? 0x20 : 0);
        }
      }
      case 5: {
        int64_t imm = sign_extend((field(c, 12, 12) << 11) | (field(c, 8, 8) << 10) |
                                  (field(c, 10, 9) << 8) | (field(c, 6, 6) << 7) |
                                  (field(c, 7, 7) << 6) | (field(c, 2, 2) << 5) |
                                  (field(c, 11, 11) << 4) | (field(c, 5, 3) << 1), 12);
        return encode_j(0, imm);
      }
      default: {
        int64_t imm = sign_extend((field(c, 12, 12) << 8) | (field(c, 6, 5) << 6) |
                                  (field(c, 2, 2) << 5) | (field(c, 11, 10) << 3) |
                                  (field(c, 4, 3) << 1), 9);
        return encode_b(funct3 == 6 ? 0 : 1, rs1_short, 0, imm);
      }
    }
  }

  {
    unsigned shift     = (field(c, 12, 12) << 5) | field(c, 6, 2);
    unsigned lwsp      = (field(c, 3, 2) << 6) | (field(c, 12, 12) << 5) | (field(c, 6, 4) << 2);
    unsigned ldsp      = (field(c, 4, 2) << 6) | (field(c, 12, 12) << 5) | (field(c, 6, 5) << 3);
    unsigned swsp      = (field(c, 8, 7) << 6) | (field(c, 12, 9) << 2);
    unsigned sdsp      = (field(c, 9, 7) << 6) | (field(c, 12, 10) << 3);
    switch (funct3) {
      case 0: return encode_i(OPCODE_OP_IMM, rd, 1, rd, shift);
      case 1: return encode_i(OPCODE_LOAD_FP, rd, 3, 2, ldsp);
      case 2:
        if (rd == 0) return 0;
        return encode_i(OPCODE_LOAD, rd, 2, 2, lwsp);
      case 3:
        if (rd == 0) return 0;
        return encode_i(OPCODE_LOAD, rd, 3, 2, ldsp);
      case 4:
        if (!field(c, 12, 12)) {
          if (rs2 == 0) {
            if (rd == 0) return 0;
            return encode_i(OPCODE_JALR, 0, 0, rd, 0);
          }
          return encode_r(OPCODE_OP, rd, 0, 0, rs2, 0);
        }
        if (rs2 == 0) {
          if (rd == 0) return 0x00100073;
          return encode_i(OPCODE_JALR, 1, 0, rd, 0);
        }
        return encode_r(OPCODE_OP, rd, 0, rd, rs2, 0);
      case 5: return encode_s(OPCODE_STORE_FP, 3, 2, rs2, sdsp);
      case 6: return encode_s(OPCODE_STORE, 2, 2, rs2, swsp);
      default: return encode_s(OPCODE_STORE, 3, 2, rs2, sdsp);
    }
  }
}

/* ========================================================================== */
/* Step                                                                       */
/* ========================================================================== */
static void execute(uint32_t bits, int length) {
  if (length == 2) {
    uint32_t expanded = expand(bits);
    if (expanded == 0) {
      illegal(bits);
      return;
    }
    execute_full(expanded, 2);
    if (current->trapped && current->cause == CAUSE_ILLEGAL) current->trap_value = bits;
  } else {
    execute_full(bits, 4);
  }
}

/* Fetches the instruction at the PC. Returns 0 and raises the fault when
 * either half cannot be fetched. */
static int fetch(uint32_t *bits, int *length) {
  uint64_t physical = 0;
  int      fault    = translate(hart.pc, hart.privilege, ACCESS_FETCH, &physical);
  if (fault != FAULT_NONE) {
    raise_exception(fault == FAULT_PAGE ? CAUSE_FETCH_PAGE : CAUSE_FETCH_ACCESS, hart.pc);
    return 0;
  }
  *bits   = (uint32_t)physical_read(physical, 2);
  *length = (*bits & 3) == 3 ? 4 : 2;
  if (*length == 4) {
    fault = translate(hart.pc + 2, hart.privilege, ACCESS_FETCH, &physical);
    if (fault != FAULT_NONE) {
      raise_exception(fault == FAULT_PAGE ? CAUSE_FETCH_PAGE : CAUSE_FETCH_ACCESS, hart.pc + 2);
      return 0;
    }
    *bits |= (uint32_t)physical_read(physical, 2) << 16;
  }
  return 1;
}

/* ========================================================================== */
/* Image loading                                                              */
/* ========================================================================== */
/* The image is a Verilog hex file (an @ line gives a byte address, then hex
 * bytes follow). Lines "// entry ADDRESS" and "// tohost ADDRESS" name the
 * start PC and the exit mailbox, "// region BASE SIZE" a range of physical
 * memory and "// map VIRTUAL PHYSICAL PERMISSIONS" a page (all hex). */
static int load_image(const char *path) {
  FILE    *file = fopen(path, "r");
  char     line[4096];
  uint64_t address = 0;
  if (!file) return -1;
  tohost_valid = 0;
  while (fgets(line, sizeof(line), file)) {
    char *cursor = line;
    if (line[0] == '/' && line[1] == '/') {
      unsigned long long value;
      if (sscanf(line, "// entry %llx", &value) == 1) entry_pc = value;
      unsigned long long size;
      if (sscanf(line, "// tohost %llx", &value) == 1) {
        tohost_address = value;
        tohost_valid   = 1;
      }
      unsigned long long physical;
      unsigned           permissions;
      if (sscanf(line, "// region %llx %llx", &value, &size) == 2) efe_iss_add_region(value, size);
      if (sscanf(line, "// map %llx %llx %x", &value, &physical, &permissions) == 3) {
        efe_iss_map_page((long long)value, (long long)physical, (int)permissions);
      }
      continue;
    }
    while (*cursor) {
      char *end;
      while (*cursor == ' ' || *cursor == '\t' || *cursor == '\n' || *cursor == '\r') cursor++;
      if (!*cursor) break;
      if (*cursor == '@') {
        address = strtoull(cursor + 1, &end, 16);
      } else {
        unsigned long value = strtoul(cursor, &end, 16);
        if (end == cursor) {
          fclose(file);
          return -1;
        }
        physical_write_byte(address++, (uint8_t)value);
      }
      cursor = end;
    }
  }
  fclose(file);
  return 0;
}

/* ========================================================================== */
/* DPI functions                                                              */
/* ========================================================================== */
int efe_iss_reset(long long pc, int privilege) {
  memset(&hart, 0, sizeof(hart));
  hart.pc        = (uint64_t)pc;
  hart.privilege = privilege;
  exit_code      = -1;
  return 0;
}

void efe_iss_clear_memory(void) {
  memory_clear();
  tohost_valid = 0;
  entry_pc     = 0;
}

int efe_iss_load_image(const char *path) {
  if (load_image(path) != 0) return -1;
  efe_iss_reset((long long)entry_pc, PRIVILEGE_MACHINE);
  return 0;
}

long long efe_iss_entry(void) {
  return (long long)entry_pc;
}

long long efe_iss_tohost(void) {
  return tohost_valid ? (long long)tohost_address : -1;
}

void efe_iss_set_tohost(long long address) {
  tohost_address = (uint64_t)address;
  tohost_valid   = 1;
}

void efe_iss_write_byte(long long address, int value) {
  physical_write_byte((uint64_t)address, (uint8_t)value);
}

int efe_iss_read_byte(long long address) {
  return physical_read_byte((uint64_t)address);
}

long long efe_iss_read_doubleword(long long address) {
  return (long long)physical_read((uint64_t)address, 8);
}

/* Declares physical memory; once one region exists, any access outside every
 * region is an access fault */
int efe_iss_add_region(long long base, long long size) {
  if (memory.region_count == 8) return -1;
  memory.region_base[memory.region_count] = (uint64_t)base;
  memory.region_size[memory.region_count] = (uint64_t)size;
  memory.region_count++;
  return 0;
}

void efe_iss_map_page(long long virtual_address, long long physical_address, int permissions) {
  mapping_t *mapping     = mapping_find((uint64_t)virtual_address / PAGE_BYTES, 1);
  mapping->physical_page = (uint64_t)physical_address / PAGE_BYTES;
  mapping->permissions   = permissions;
}

void efe_iss_unmap_page(long long virtual_address) {
  mapping_t *mapping = mapping_find((uint64_t)virtual_address / PAGE_BYTES, 0);
  if (mapping) mapping->permissions = 0;
}

void efe_iss_set_access_fault(long long physical_address, int fault) {
  uint64_t page = (uint64_t)physical_address / PAGE_BYTES;
  size_t   i;
  for (i = 0; i < memory.faulting_count; i++) {
    if (memory.faulting[i] == page) break;
  }
  if (fault && i == memory.faulting_count) {
    if (memory.faulting_count == memory.faulting_capacity) {
      memory.faulting_capacity = memory.faulting_capacity ? memory.faulting_capacity * 2 : 16;
      memory.faulting = (uint64_t *)realloc(memory.faulting,
                                            memory.faulting_capacity * sizeof(uint64_t));
    }
    memory.faulting[memory.faulting_count++] = page;
  } else if (!fault && i < memory.faulting_count) {
    memory.faulting[i] = memory.faulting[--memory.faulting_count];
  }
}

int efe_iss_translate(long long virtual_address, int privilege, int access,
                      long long *physical_address) {
  uint64_t physical = 0;
  int      fault    = translate((uint64_t)virtual_address, privilege, access, &physical);
  *physical_address = (long long)physical;
  return fault;
}

/* Executes one instruction. Returns 1 once the program has written its exit
 * status, else 0. A trapping instruction commits nothing: trap is 1, cause
 * and trap_value hold the exception and next_pc the handler. */
int efe_iss_step(long long *pc, int *bits, int *length, long long *next_pc, int *kind, int *taken,
                 long long *target, int *trap, long long *cause, long long *trap_value) {
  effect_t effect;
  uint32_t instruction = 0;
  int      size        = 0;

  memset(&effect, 0, sizeof(effect));
  current = &effect;
  *pc     = (long long)hart.pc;

  if (fetch(&instruction, &size)) {
    effect.next_pc = hart.pc + size;
    execute(instruction, size);
  }

  if (effect.trapped) {
    enter_trap(effect.cause, effect.trap_value, 0);
  } else {
    hart.pc = effect.next_pc;
    hart.instret++;
  }

  *bits       = (int)instruction;
  *length     = size;
  *next_pc    = (long long)hart.pc;
  *kind       = effect.kind;
  *taken      = effect.taken;
  *target     = (long long)effect.target;
  *trap       = effect.trapped;
  *cause      = (long long)effect.cause;
  *trap_value = (long long)effect.trap_value;
  return effect.exited;
}

/* Takes an interrupt before the next instruction, whatever the enables */
long long efe_iss_interrupt(int cause) {
  enter_trap((uint64_t)cause, 0, 1);
  return (long long)hart.pc;
}

long long efe_iss_pc(void) {
  return (long long)hart.pc;
}

void efe_iss_set_pc(long long pc) {
  hart.pc = (uint64_t)pc;
}

int efe_iss_privilege(void) {
  return hart.privilege;
}

/* Index 0 to 31 is an integer register and 32 to 63 an FP register */
long long efe_iss_get_register(int index) {
  return (long long)(index < 32 ? hart.x[index & 31] : hart.f[index & 31]);
}

void efe_iss_set_register(int index, long long value) {
  if (index >= 32) hart.f[index & 31] = (uint64_t)value;
  else if (index) hart.x[index] = (uint64_t)value;
}

long long efe_iss_get_csr(int number) {
  effect_t effect;
  uint64_t value = 0;
  memset(&effect, 0, sizeof(effect));
  current = &effect;
  if (number == CSR_MSTATUS) return (long long)status_read();
  int saved = hart.privilege;
  hart.privilege = PRIVILEGE_MACHINE;
  if (!csr_read((unsigned)number, &value)) value = 0;
  hart.privilege = saved;
  return (long long)value;
}

void efe_iss_set_csr(int number, long long value) {
  effect_t effect;
  memset(&effect, 0, sizeof(effect));
  current = &effect;
  csr_write((unsigned)number, (uint64_t)value);
}

void efe_iss_set_privilege(int privilege) {
  hart.privilege = privilege;
}

int efe_iss_exit_code(void) {
  return exit_code;
}

long long efe_iss_instret(void) {
  return (long long)hart.instret;
}

/* Executes one encoding on a scratch hart in machine mode with the FP unit
 * on and no memory access. Returns 1 when the encoding is a legal RV64GC
 * instruction, and gives the registers it read and wrote as masks (bit i is
 * register i, x0 left out). CSR numbers and modes are never checked here. */
int efe_iss_probe(int bits, int *integer_reads, int *integer_writes, int *fp_reads,
                  int *fp_writes) {
  hart_t   saved = hart;
  effect_t effect;
  uint32_t instruction = (uint32_t)bits;
  int      length      = (instruction & 3) == 3 ? 4 : 2;

  memset(&effect, 0, sizeof(effect));
  effect.probing = 1;
  current        = &effect;
  memset(&hart, 0, sizeof(hart));
  hart.privilege = PRIVILEGE_MACHINE;
  hart.mstatus   = STATUS_FS;
  hart.pc        = 0x1000;

  execute(length == 2 ? instruction & 0xFFFF : instruction, length);

  *integer_reads  = (int)effect.integer_reads;
  *integer_writes = (int)effect.integer_writes;
  *fp_reads       = (int)effect.fp_reads;
  *fp_writes      = (int)effect.fp_writes;
  hart = saved;
  fesetround(FE_TONEAREST);
  return !(effect.trapped && effect.cause == CAUSE_ILLEGAL);
}

#ifdef __cplusplus
}
#endif
