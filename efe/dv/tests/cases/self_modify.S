# ==========================================================================
# self_modify.S : code rewritten and run again after FENCE.I
# ==========================================================================

    .option norelax

# Each of ten passes rewrites three instructions and runs them after a
# FENCE.I: the immediate of a 32-bit addi that straddles a 32-byte window,
# the immediate of a c.addi, and the target of a jal, which alternates
# between two places.
#define PASSES              10
#define SUM_EXPECTED        55
#define JUMPS_EXPECTED      505
#define ADDI_A0             0x00050513
#define C_ADDI_A1           0x0581
#define JAL_PLUS_8          0x0080006f
#define JAL_PLUS_16         0x0100006f

    .text
    .globl  main
main:
    li      a0, 0
    li      a1, 0
    li      a2, 0
    li      s1, PASSES
    la      s2, straddle_site
    la      s3, compressed_site
    la      s4, jump_site

pass:
    # addi a0, a0, s1
    slli    t0, s1, 20
    li      t1, ADDI_A0
    or      t0, t0, t1
    sh      t0, 0(s2)
    srli    t0, t0, 16
    sh      t0, 2(s2)

    # c.addi a1, s1
    andi    t0, s1, 31
    slli    t0, t0, 2
    ori     t0, t0, C_ADDI_A1
    sh      t0, 0(s3)

    # jal to +8 on odd passes, to +16 on even ones
    li      t0, JAL_PLUS_8
    andi    t1, s1, 1
    bnez    t1, 1f
    li      t0, JAL_PLUS_16
1:  sw      t0, 0(s4)

    fence.i
    j       straddle_site

    # The window is padded with zeros that never run
    .balign 32
    .skip   30
straddle_site:
    .option push
    .option norvc
    addi    a0, a0, 0
    .option pop
compressed_site:
    .option push
    .option rvc
    c.addi  a1, 1
    .option pop

    .option push
    .option norvc
    .balign 4
jump_site:
    jal     zero, 1f
    .word   0
1:  addi    a2, a2, 1
    jal     zero, 2f
    addi    a2, a2, 100
2:
    .option pop

    addi    s1, s1, -1
    bnez    s1, pass

    # Check
    li      t0, SUM_EXPECTED
    sub     t1, a0, t0
    sub     t2, a1, t0
    or      t1, t1, t2
    li      t0, JUMPS_EXPECTED
    sub     t2, a2, t0
    or      t1, t1, t2
    snez    a0, t1
    ret
