// =============================================================================
// dr6_second_not_taken.S: blocks ending at their second not-taken branch
// =============================================================================

// One line holds three conditional branches. Each is taken in the first pass
// only, so the BTB learns all three, and none is taken in the 200 passes
// that follow. Each block from the line start then ends right after its
// second conditional branch, not taken, and the next block starts behind it.
// A second loop takes the second branch every fourth pass, so the P2
// override and the mispredict land on blocks already in fetch.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      a0, 0
        li      a1, 1
        li      a2, 0
        li      a3, 5
        li      a4, 9

        // taken in the first pass only
        li      s9, 1
        li      s8, 201
        j       gz_dr6_line
        .balign 64
gz_dr6_line:
        beq     s9, a1, steady_1
        c.addi  a2, 1
steady_1:
gz_dr6_second:
        beq     s9, a1, steady_2
gz_dr6_after:
        c.addi  a2, 1
steady_2:
        beq     s9, a1, steady_3
        c.addi  a2, 1
steady_3:
        li      s9, 0
        addi    s8, s8, -1
        bnez    s8, gz_dr6_line

        // second branch taken on every fourth pass
        li      s8, 200
        j       pattern_loop
        .balign 64
pattern_loop:
        beq     a0, a1, fail
        c.addi  a2, 1
        andi    t0, s8, 3
        beqz    t0, pattern_skip
        c.addi  a2, 1
pattern_skip:
        blt     a4, x0, fail
        c.addi  a2, 1
        addi    s8, s8, -1
        bnez    s8, pattern_loop

        li      t0, 1150
        bne     a2, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1
