/* ========================================================================== */
/* efe_isa.h : RV64GC encoding and trap constants                             */
/* ========================================================================== */

#ifndef EFE_ISA_H
#define EFE_ISA_H

/* -------------------------------------------------------------------------- */
/* Major opcodes                                                              */
/* -------------------------------------------------------------------------- */
#define OPCODE_LOAD        0x03u
#define OPCODE_LOAD_FP     0x07u
#define OPCODE_MISC_MEM    0x0Fu
#define OPCODE_OP_IMM      0x13u
#define OPCODE_AUIPC       0x17u
#define OPCODE_OP_IMM_32   0x1Bu
#define OPCODE_STORE       0x23u
#define OPCODE_STORE_FP    0x27u
#define OPCODE_AMO         0x2Fu
#define OPCODE_OP          0x33u
#define OPCODE_LUI         0x37u
#define OPCODE_OP_32       0x3Bu
#define OPCODE_MADD        0x43u
#define OPCODE_MSUB        0x47u
#define OPCODE_NMSUB       0x4Bu
#define OPCODE_NMADD       0x4Fu
#define OPCODE_OP_FP       0x53u
#define OPCODE_BRANCH      0x63u
#define OPCODE_JALR        0x67u
#define OPCODE_JAL         0x6Fu
#define OPCODE_SYSTEM      0x73u

/* -------------------------------------------------------------------------- */
/* Privilege modes                                                            */
/* -------------------------------------------------------------------------- */
#define PRIVILEGE_USER       0
#define PRIVILEGE_SUPERVISOR 1
#define PRIVILEGE_MACHINE    3

/* -------------------------------------------------------------------------- */
/* Exception causes                                                           */
/* -------------------------------------------------------------------------- */
#define CAUSE_FETCH_MISALIGNED   0
#define CAUSE_FETCH_ACCESS       1
#define CAUSE_ILLEGAL            2
#define CAUSE_BREAKPOINT         3
#define CAUSE_LOAD_MISALIGNED    4
#define CAUSE_LOAD_ACCESS        5
#define CAUSE_STORE_MISALIGNED   6
#define CAUSE_STORE_ACCESS       7
#define CAUSE_ECALL_USER         8
#define CAUSE_ECALL_SUPERVISOR   9
#define CAUSE_ECALL_MACHINE      11
#define CAUSE_FETCH_PAGE         12
#define CAUSE_LOAD_PAGE          13
#define CAUSE_STORE_PAGE         15

/* -------------------------------------------------------------------------- */
/* Control-transfer kinds reported per step                                   */
/* -------------------------------------------------------------------------- */
#define KIND_NONE          0
#define KIND_CONDITIONAL   1
#define KIND_JUMP          2
#define KIND_CALL          3
#define KIND_RETURN        4
#define KIND_INDIRECT      5
#define KIND_INDIRECT_CALL 6

/* -------------------------------------------------------------------------- */
/* Page permissions and fetch answers                                         */
/* -------------------------------------------------------------------------- */
#define PAGE_READ          0x1
#define PAGE_WRITE         0x2
#define PAGE_EXECUTE       0x4
#define PAGE_USER          0x8

#define ACCESS_FETCH       0
#define ACCESS_LOAD        1
#define ACCESS_STORE       2

#define FAULT_NONE         0
#define FAULT_PAGE         1
#define FAULT_ACCESS       2

#define PAGE_BYTES         4096u
#define VIRTUAL_BITS       48

#endif
