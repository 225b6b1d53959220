// =============================================================================
// pred_cond_dense.S: lines with three and four conditional branches
// =============================================================================

// Each loop body fills one line, with its conditionals ahead of the loop
// branch. They follow periodic patterns of the pass count that TAGE can
// learn, so the branch accuracy shows how many conditionals a line's blocks
// can predict. The first loop holds three conditionals, the second four.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      s2, 0
        li      s8, 400
        j       dense_three
        .balign 64
dense_three:
        andi    t0, s8, 3
        beqz    t0, three_1
        c.addi  s2, 1
three_1:
        andi    t1, s8, 1
        bnez    t1, three_2
        c.addi  s2, 2
three_2:
        c.addi  s8, -1
        bnez    s8, dense_three

        li      s8, 400
        j       dense_four
        .balign 64
dense_four:
        andi    t0, s8, 3
        beqz    t0, four_1
        c.addi  s2, 1
four_1:
        andi    t1, s8, 7
        bnez    t1, four_2
        c.addi  s2, 2
four_2:
        andi    t2, s8, 1
        beqz    t2, four_3
        c.addi  s2, 3
four_3:
        c.addi  s8, -1
        bnez    s8, dense_four

        GZ_PASS
