# ==========================================================================
# loop_nest_straddle.S : loop nest with instructions across fetch windows
# ==========================================================================

# Every label below sits at a fixed offset in a 32-byte window, padded with
# c.nop. An instruction at offset 30 straddles the windows of both builds
# (32 and 16 bytes), and one at offset 14 straddles only 16-byte windows.
# Relaxation is off and every branch is in range, so the offsets given in
# the comments hold (the disassembly shows them).

    .option norelax

# Result of the same nest computed on the host
#define EXPECTED_CHECKSUM 0x046e000013c0010f

# COUNT c.nop
    .macro  pad count
    .option push
    .option rvc
    .rept   \count
    c.nop
    .endr
    .option pop
    .endm

    .text
    .globl  main

# --------------------------------------------------------------------------
# Nest
# --------------------------------------------------------------------------
# a0 checksum, a1 outer count, a2 middle count, a3 inner count
    .balign 32
main:
    addi    sp, sp, -16
    sd      ra, 8(sp)
    li      a0, 0
    li      a1, 5
    pad     11                          # to offset 30

    # Outer head: a 32-bit target straddling into the next window
outer:
    .option push
    .option norvc
    addi    a2, a1, 3
    .option pop

middle:
    c.mv    a3, a2
    c.slli  a3, 1
    pad     4                           # to offset 14

    # Inner loop: the head straddles a 16-byte window and the back branch
    # straddles both
inner:
    .option push
    .option norvc
    add     a0, a0, a3
    .option pop
    c.addi  a3, -1
    .option push
    .option norvc
    xor     a4, a0, a3
    .option pop
    c.add   a0, a4
    pad     2                           # to offset 30
    .option push
    .option norvc
    bnez    a3, inner
    .option pop

    c.addi  a2, -1
    c.bnez  a2, middle
    pad     12                          # to offset 30

    # Call from the last half-word, so the return address is offset 2
    .option push
    .option norvc
    jal     ra, mix
    .option pop

    c.addi  a1, -1
    c.bnez  a1, outer

    # Check
    la      t0, expected
    ld      t1, 0(t0)
    sub     a0, a0, t1
    snez    a0, a0
    ld      ra, 8(sp)
    addi    sp, sp, 16
    ret

# --------------------------------------------------------------------------
# Mixer
# --------------------------------------------------------------------------
# An indirect jump from offset 30 lands on a straddling instruction at
# offset 30 of the next window.
    .balign 32
mix:
    .option push
    .option norvc
    srli    a5, a0, 3
    .option pop
    c.xor   a0, a5
    c.add   a0, a1
    pad     3                           # to offset 14
    .option push
    .option norvc
1:  auipc   t1, %pcrel_hi(mix_tail)
    addi    t1, t1, %pcrel_lo(1b)
    .option pop
    pad     4                           # to offset 30
    .option push
    .option norvc
    jr      t1
    .option pop

    pad     14                          # to offset 30
mix_tail:
    .option push
    .option norvc
    addi    a0, a0, 7
    .option pop
    ret

# --------------------------------------------------------------------------
# Expected checksum
# --------------------------------------------------------------------------
    .section .rodata
    .balign 8
expected:
    .dword  EXPECTED_CHECKSUM
