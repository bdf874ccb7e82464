# ==========================================================================
# crt0.S : machine-mode start, trap exit and exit mailbox
# ==========================================================================

    .option arch, +zicsr

# --------------------------------------------------------------------------
# Start
# --------------------------------------------------------------------------
# The program runs in machine mode from reset. The FP unit is off after
# reset, so mstatus.FS is set before any FP instruction.
    .section .text.start, "ax"
    .globl  _start
_start:
    li      t0, 0x2000
    csrs    mstatus, t0
    la      t0, trap_exit
    csrw    mtvec, t0
    .option push
    .option norelax
    la      gp, __global_pointer$
    .option pop
    la      sp, __stack_top
    call    main

# --------------------------------------------------------------------------
# Exit
# --------------------------------------------------------------------------
# The status goes to tohost as (status << 1) | 1, which stops the reference
# simulator and the instruction-set model alike.
    .globl  exit
exit:
    slli    a0, a0, 1
    ori     a0, a0, 1
    la      t0, tohost
    sd      a0, 0(t0)
1:  j       1b

# An unexpected trap exits with status 128 plus the cause
    .balign 4
trap_exit:
    csrr    a0, mcause
    addi    a0, a0, 128
    j       exit

# --------------------------------------------------------------------------
# Exit mailbox
# --------------------------------------------------------------------------
    .section .host.data, "aw"
    .balign 64
    .globl  tohost
tohost:
    .dword  0
    .balign 64
    .globl  fromhost
fromhost:
    .dword  0
