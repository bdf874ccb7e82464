# ==========================================================================
# crt0.S : program start, exit and bare-metal entry
# ==========================================================================

    .option arch, +zicsr

# --------------------------------------------------------------------------
# Start
# --------------------------------------------------------------------------
    .section .text.start, "ax"
    .globl  _start
_start:
    .option push
    .option norelax
    la      gp, __global_pointer$
    .option pop
    la      sp, __stack_top
    call    main

    # Exit through the Linux system call, status in a0
    li      a7, 93
    ecall
1:  j       1b

# --------------------------------------------------------------------------
# Bare-metal entry
# --------------------------------------------------------------------------
# The reference simulator starts here in machine mode, where the FP unit is
# off after reset, so mstatus.FS is set before any FP load. The exit ecall
# traps to host_trap, which passes the status to the host through tohost.
    .section .host.text, "ax"
    .globl  _host_start
_host_start:
    li      t0, 0x2000
    csrs    mstatus, t0
    la      t0, host_trap
    csrw    mtvec, t0
    j       _start

    .balign 4
host_trap:
    slli    a0, a0, 1
    ori     a0, a0, 1
    la      t0, tohost
    sd      a0, 0(t0)
1:  j       1b

    .section .host.data, "aw"
    .balign 64
    .globl  tohost
tohost:
    .dword  0
    .balign 64
    .globl  fromhost
fromhost:
    .dword  0
