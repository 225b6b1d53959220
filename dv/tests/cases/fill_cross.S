// =============================================================================
// fill_cross.S: a cold kernel whose line ends in a crossing instruction
// =============================================================================

// The second line of the kernel ends in a 32-bit addition at byte 62,
// whose second half lies in the third line. The kernel starts cold with
// deferred fill on, so both lines are still in the fill buffer when the
// block of the second line is decoded and built.

#include "gz_test.h"

        .option norelax
        .option norvc
        .text
        .globl  main
main:
        li      s2, 0
        li      s8, 40
        j       gz_khead_cross

        .balign 64
gz_khead_cross:
        .rept   15
        addi    a1, a1, 1
        .endr
        addi    s2, s2, 1
        .rept   15
        addi    a2, a2, 1
        .endr
        .option rvc
        c.addi  a3, 1
        .option norvc
gz_cross_insn:
        addi    a4, a4, 1
        .rept   8
        addi    a5, a5, 1
        .endr
        addi    s8, s8, -1
        bnez    s8, gz_khead_cross
gz_ktail_cross:

        li      t0, 40
        bne     s2, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1
