# ==========================================================================
# privilege.S : traps, delegation and returns across M, S and U modes
# ==========================================================================

    .option arch, +zicsr
    .option norelax

# Every trap handled here counts once in s1, its cause adds to s2 and its
# trap value to s3. The counts are checked at the end, and the reference
# simulator's register log checks the values read from the CSRs.
#define TRAPS_EXPECTED      18
#define CAUSES_EXPECTED     61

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
    la      t0, supervisor_trap
    csrw    stvec, t0
    li      t0, (1 << 3) | (1 << 8)
    csrw    medeleg, t0

    # Illegal encodings: the all-zero half-word and a reserved c.addi4spn
    .half   0x0000
    .half   0x0000

    # Load from outside memory, then a misaligned load
    li      t0, 0x400
    ld      t1, 0(t0)
    la      t0, data_word
    lw      t1, 2(t0)

    # Fetch from outside memory: the handler returns through ra
    li      t0, 0x800
    jalr    ra, 0(t0)

    # FP rounding modes and flags
    li      t0, 7
    fcvt.d.l ft0, t0
    li      t0, 2
    fcvt.d.l ft1, t0
    fdiv.d  ft2, ft0, ft1
    fcvt.l.d a4, ft2, rtz
    fcvt.l.d a5, ft2, rne
    fcvt.l.d a6, ft2, rup
    fcvt.w.d a7, ft2, rdn
    frflags t2
    fsflags x0
    fcvt.s.d ft3, ft2
    fsqrt.s ft4, ft3
    fmv.x.w t3, ft4
    fclass.d t4, ft2
    fmin.d  ft5, ft0, ft1
    fmadd.d ft6, ft0, ft1, ft2
    fmv.x.d t5, ft6
    frflags t2

    # Enter S mode
    li      t0, 3 << 11
    csrc    mstatus, t0
    li      t0, 1 << 11
    csrs    mstatus, t0
    la      t0, supervisor_entry
    csrw    mepc, t0
    mret

    # Back in M mode after the final ecall from S
machine_done:
    csrr    t0, mstatus
    li      a0, 0
    li      t0, TRAPS_EXPECTED
    beq     s1, t0, 1f
    addi    a0, a0, 1
1:  li      t0, CAUSES_EXPECTED
    beq     s2, t0, 2f
    addi    a0, a0, 2
2:  ld      ra, 8(sp)
    addi    sp, sp, 16
    ret

# --------------------------------------------------------------------------
# Supervisor mode
# --------------------------------------------------------------------------
supervisor_entry:
    # mret and an M-mode CSR are illegal here
    mret
    csrr    t0, mscratch

    # ecall to M ends the test once U mode has finished
    bnez    s4, supervisor_finish

    # Enter U mode
    li      t0, 1 << 8
    csrc    sstatus, t0
    la      t0, user_entry
    csrw    sepc, t0
    sret

supervisor_finish:
    ecall

# --------------------------------------------------------------------------
# User mode
# --------------------------------------------------------------------------
user_entry:
    li      a1, 21
    add     a2, a1, a1
    ecall
    c.ebreak
    ebreak
    wfi
    sret
    sfence.vma
    csrr    t0, sstatus
    # FP works in U mode while mstatus.FS is on
    fcvt.d.l ft7, a2
    fadd.d  ft7, ft7, ft7
    fcvt.l.d a3, ft7
    # Final ecall: the S handler sees s4 set and goes back to S mode
    li      s4, 1
    ecall

# --------------------------------------------------------------------------
# Handlers
# --------------------------------------------------------------------------
# Both handlers skip the trapping instruction, 2 or 4 bytes, except where
# the cause asks for another return.
    .balign 4
machine_trap:
    csrr    t0, mcause
    csrr    t1, mtval
    csrr    t2, mepc
    csrr    t3, mstatus
    addi    s1, s1, 1
    add     s2, s2, t0
    add     s3, s3, t1

    li      t4, 9
    beq     t0, t4, machine_from_supervisor
    li      t4, 1
    beq     t0, t4, machine_fetch_fault

    lhu     t4, 0(t2)
    andi    t4, t4, 3
    li      t5, 3
    addi    t2, t2, 2
    bne     t4, t5, 1f
    addi    t2, t2, 2
1:  csrw    mepc, t2
    mret

machine_fetch_fault:
    csrw    mepc, ra
    mret

machine_from_supervisor:
    li      t0, 3 << 11
    csrs    mstatus, t0
    la      t0, machine_done
    csrw    mepc, t0
    mret

    .balign 4
supervisor_trap:
    csrr    t0, scause
    csrr    t1, stval
    csrr    t2, sepc
    csrr    t3, sstatus
    addi    s1, s1, 1
    add     s2, s2, t0
    add     s3, s3, t1

    li      t4, 8
    bne     t0, t4, 1f
    beqz    s4, 1f
    la      t0, supervisor_entry
    csrw    sepc, t0
    li      t0, 1 << 8
    csrs    sstatus, t0
    sret

1:  lhu     t4, 0(t2)
    andi    t4, t4, 3
    li      t5, 3
    addi    t2, t2, 2
    bne     t4, t5, 2f
    addi    t2, t2, 2
2:  csrw    sepc, t2
    sret

    .data
    .balign 8
data_word:
    .dword  0x1122334455667788
