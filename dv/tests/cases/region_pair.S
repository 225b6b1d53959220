// =============================================================================
// region_pair.S: two blocks entered in one 32-byte region
// =============================================================================

// The loop jumps into a 32-byte region twice a pass, at its first byte and
// at byte 16. Each of the two blocks holds a constant conditional, the
// first never taken and the second always taken, so the two are trained in
// turn into one region row of the bimodal base.

#include "gz_test.h"

        .option norelax
        .option norvc
        .text
        .globl  main
main:
        li      s2, 0
        li      s8, 200
        li      t5, 5
pass_loop:
        j       gz_region_a
back_a:
        j       gz_region_b
back_b:
        addi    s8, s8, -1
        bnez    s8, pass_loop

        li      t0, 400
        bne     s2, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1

        .balign 64
gz_region_a:
        addi    s2, s2, 1
gz_learn_a:
        bltu    t5, zero, fail
        j       back_a
        nop
gz_region_b:
        addi    s2, s2, 1
gz_learn_b:
        bgeu    t5, zero, taken_b
        j       fail
taken_b:
        j       back_b
