// =============================================================================
// dr6_second_not_taken.S: blocks ending at their second not-taken branch
// =============================================================================

// One line holds three conditional branches. The first two are not taken,
// so each block ends at its second conditional branch without a taken
// branch. The loop runs cold and then long enough for the micro-BTB to hold
// these blocks. A second loop takes the second branch every fourth pass, so
// the P2 override and the mispredict land on blocks already in fetch.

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

        // never taken
        li      s8, 200
        j       steady_loop
        .balign 64
steady_loop:
        beq     a0, a1, fail
        c.addi  a2, 1
        bne     a3, a3, fail
        c.addi  a2, 1
        blt     a4, x0, fail
        c.addi  a2, 1
        addi    s8, s8, -1
        bnez    s8, steady_loop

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
