# ==========================================================================
# crt0.S : program start and exit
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
# The reference simulator runs in machine mode with no kernel. It enters
# here, and the exit ecall traps to host_trap, which hands the status to
# the host through tohost. Linux user mode and the fetch model never run
# this code.
    .section .host.text, "ax"
    .globl  _host_start
_host_start:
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
