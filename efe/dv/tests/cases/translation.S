# ==========================================================================
# translation.S : page faults, permissions and aliases under Sv39
# ==========================================================================

    .option arch, +zicsr
    .option norelax

# The program builds Sv39 tables for the reference simulator from the
# mapping table below. The instruction-set model takes the same pages from
# the image's map lines (virtual page, physical page, permissions with read
# 1, write 2, execute 4, user 8), which these comment lines become:
#
# map 11000 11000 d
# map 12000 12000 5
# map 13000 13000 5
# map 40000 11000 d
# map 30000 20000 9
#
# Every trap counts once in s1, its cause adds to s2 and its trap value to
# s3. A trap resumes at s5 in the same mode, and an ecall returns to machine
# mode at s6.
#define USER_PAGE           0x11000
#define SPILL_PAGE          0x12000
#define SUPERVISOR_PAGE     0x13000
#define ALIAS_PAGE          0x40000
#define READ_ONLY_PAGE      0x30000
#define TRAPS_EXPECTED      8
#define CAUSES_EXPECTED     93

    .text
    .globl  main

# --------------------------------------------------------------------------
# Machine mode
# --------------------------------------------------------------------------
main:
    addi    sp, sp, -16
    sd      ra, 8(sp)
    li      s1, 0
    li      s2, 0
    li      s3, 0

    # The reference simulator's PMP denies S and U modes everything until an
    # entry grants it
    li      t0, -1
    csrw    pmpaddr0, t0
    li      t0, 0x1f
    csrw    pmpcfg0, t0
    la      t0, machine_trap
    csrw    mtvec, t0

    # The pages must sit where the map lines say
    la      t0, user_start
    li      t1, USER_PAGE
    bne     t0, t1, misplaced
    la      t0, supervisor_start
    li      t1, SUPERVISOR_PAGE
    bne     t0, t1, misplaced

    # Root and middle tables each hold one pointer, the leaf table the pages
    la      t0, table_root
    la      t1, table_middle
    srli    t1, t1, 12
    slli    t1, t1, 10
    ori     t1, t1, 1
    sd      t1, 0(t0)
    la      t0, table_middle
    la      t1, table_leaf
    srli    t1, t1, 12
    slli    t1, t1, 10
    ori     t1, t1, 1
    sd      t1, 0(t0)

    la      t0, mappings
    la      t1, table_leaf
1:  ld      t2, 0(t0)
    beqz    t2, 2f
    ld      t3, 8(t0)
    ld      t4, 16(t0)
    srli    t2, t2, 12
    andi    t2, t2, 511
    slli    t2, t2, 3
    add     t2, t2, t1
    srli    t3, t3, 12
    slli    t3, t3, 10
    or      t3, t3, t4
    sd      t3, 0(t2)
    addi    t0, t0, 24
    j       1b

2:  la      t0, table_root
    srli    t0, t0, 12
    li      t1, 8
    slli    t1, t1, 60
    or      t0, t0, t1
    csrw    satp, t0
    sfence.vma

    # User mode
    la      s6, machine_after_user
    li      t0, 3 << 11
    csrc    mstatus, t0
    la      t0, user_start
    csrw    mepc, t0
    mret

machine_after_user:
    # Supervisor mode
    la      s6, machine_after_supervisor
    li      t0, 3 << 11
    csrc    mstatus, t0
    li      t0, 1 << 11
    csrs    mstatus, t0
    la      t0, supervisor_start
    csrw    mepc, t0
    mret

machine_after_supervisor:
    csrw    satp, zero
    li      a0, 0
    li      t0, TRAPS_EXPECTED
    beq     s1, t0, 3f
    addi    a0, a0, 1
3:  li      t0, CAUSES_EXPECTED
    beq     s2, t0, 4f
    addi    a0, a0, 2
4:  ld      ra, 8(sp)
    addi    sp, sp, 16
    ret

misplaced:
    li      a0, 4
    ld      ra, 8(sp)
    addi    sp, sp, 16
    ret

# --------------------------------------------------------------------------
# Trap handler
# --------------------------------------------------------------------------
    .balign 4
machine_trap:
    csrr    t3, mcause
    csrr    t4, mtval
    csrr    t5, mepc
    addi    s1, s1, 1
    add     s2, s2, t3
    add     s3, s3, t4
    li      t6, 8
    beq     t3, t6, 1f
    li      t6, 9
    beq     t3, t6, 1f
    csrw    mepc, s5
    mret
1:  li      t6, 3 << 11
    csrs    mstatus, t6
    csrw    mepc, s6
    mret

# --------------------------------------------------------------------------
# User page
# --------------------------------------------------------------------------
    .section .text.user, "ax"
    .balign 4096
user_start:
    li      a0, 5
    addi    a0, a0, 3

    # Read the read-only alias, then fault on a store to it
    li      t0, READ_ONLY_PAGE
    ld      a1, 0(t0)
    la      s5, 1f
    sd      a1, 0(t0)

    # Run on the alias of this page, then come back
1:  la      t1, on_alias
    li      t2, ALIAS_PAGE - USER_PAGE
    add     t1, t1, t2
    jr      t1
on_alias:
    addi    a0, a0, 7
    la      t1, back_home
    li      t2, ALIAS_PAGE - USER_PAGE
    sub     t1, t1, t2
    jr      t1
back_home:

    # Fetch from an unmapped page and from a non-canonical address
    la      s5, 2f
    li      t1, 0x50000
    jalr    ra, t1
2:  la      s5, 3f
    li      t1, 0x1234000000001000
    jalr    ra, t1

    # The last instruction of the page straddles into a supervisor page
3:  la      s5, 4f
    la      t1, straddle
    jr      t1
4:  ecall

    .org    0xffe
straddle:
    .option push
    .option norvc
    addi    a0, a0, 1
    .option pop

# --------------------------------------------------------------------------
# Supervisor page
# --------------------------------------------------------------------------
    .section .text.supervisor, "ax"
    .balign 4096
supervisor_start:
    # A user page is readable only with SUM, and never executable
    la      s5, 1f
    li      t0, READ_ONLY_PAGE
    ld      a3, 0(t0)
1:  li      t0, 1 << 18
    csrs    sstatus, t0
    li      t0, READ_ONLY_PAGE
    ld      a3, 0(t0)
    la      s5, 2f
    li      t1, USER_PAGE
    jr      t1
2:  ecall

# --------------------------------------------------------------------------
# Mappings and tables
# --------------------------------------------------------------------------
# Virtual page, physical page and Sv39 leaf flags (V R W X U, accessed and
# dirty set)
    .section .rodata
    .balign 8
mappings:
    .dword  USER_PAGE,       USER_PAGE,       0xdb
    .dword  SPILL_PAGE,      SPILL_PAGE,      0xcb
    .dword  SUPERVISOR_PAGE, SUPERVISOR_PAGE, 0xcb
    .dword  ALIAS_PAGE,      USER_PAGE,       0xdb
    .dword  READ_ONLY_PAGE,  0x20000,         0xd3
    .dword  0

    .bss
    .balign 4096
table_root:
    .skip   4096
table_middle:
    .skip   4096
table_leaf:
    .skip   4096
