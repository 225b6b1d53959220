// =============================================================================
// lap_cross.S: a long loop whose middle line ends in a crossing instruction
// =============================================================================

// The loop runs 40 lines, each one block that ends in a jump to the next
// line, except line 20, whose last instruction is a 32-bit addition at byte
// 62 that crosses into line 21. The testbench snoops line 19 every few
// hundred cycles, so fetch returns to the decode path there and then to the
// micro-op cache at line 20, whose decoded copy waits for the first window
// of line 21 while the cache path runs on. With GZ_LAP_FLUSH the crossing
// instruction is a jump to line 21 and the predictors are flushed every
// fourth pass, so the held copy ends in a jump that decode corrects.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      s2, 0
        li      s8, 240
        j       gz_lap_start

        .balign 64
gz_lap_start:
        .rept   19
        addi    s2, s2, 1
        addi    a1, a1, 3
        xor     a2, a2, a1
        j       1f
        .balign 64
1:
        .endr
gz_lap_before:
        addi    s2, s2, 1
        j       gz_lap_cross_line
        .balign 64
gz_lap_cross_line:
        .option push
        .option norvc
        .rept   15
        addi    a3, a3, 1
        .endr
        .option rvc
        c.addi  a4, 1
        .option norvc
gz_lap_cross:
#ifdef GZ_LAP_FLUSH
        jal     x0, 2f
        .option pop
        .balign 64
2:
        addi    s2, s2, 1
#else
        addi    a5, a5, 1
        .option pop
        addi    s2, s2, 1
        j       2f
        .balign 64
2:
#endif
        .rept   19
        addi    s2, s2, 1
        addi    a1, a1, 3
        xor     a2, a2, a1
        j       1f
        .balign 64
1:
        .endr
#ifdef GZ_LAP_FLUSH
        andi    t0, s8, 3
        bnez    t0, 3f
        GZ_POLICY_WRITEI GZ_FLUSH, 2
3:
#endif
        addi    s8, s8, -1
        bnez    s8, gz_lap_start

        li      t0, 9600
        bne     s2, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1
