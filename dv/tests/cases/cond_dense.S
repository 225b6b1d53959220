// =============================================================================
// cond_dense.S: three, four and five conditionals in one line
// =============================================================================

// Each pass runs four lines of conditional branches that skip one
// instruction each. Some always go one way (a0 is zero), others follow the
// pass count: every second pass (t3), every fourth (t4) and every third
// (t5). The patterned branches come first in their lines, so that the BTB
// holds them, and a branch behind two of them that is always taken is the
// third or fifth conditional of its line. A block ends at its second
// conditional, so each branch gets a direction of its own.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      a0, 0
        li      a1, 0
        li      a2, 0
        li      s8, 96
        li      s9, 0
        j       loop

        .balign 64
loop:
        andi    t3, s8, 1
        andi    t4, s8, 3
        addi    s9, s9, 1
        li      t0, 3
        bne     s9, t0, 1f
        li      s9, 0
1:      mv      t5, s9
        j       line_a

        // every second pass, every fourth pass, always
        .balign 64
line_a:
        beqz    t3, 1f
        c.addi  a1, 1
1:      beqz    t4, 2f
        c.addi  a1, 1
2:      c.beqz  a0, 3f
        c.addi  a2, 1
3:      c.addi  a1, 1

        // never, every second pass, never, every fourth pass
        .balign 64
line_b:
        bnez    a0, 1f
        c.addi  a1, 1
1:      beqz    t3, 2f
        c.addi  a1, 1
2:      c.bnez  a0, 3f
        c.addi  a1, 1
3:      beqz    t4, 4f
        c.addi  a1, 1
4:      c.addi  a1, 1

        // every second, every third and every fourth pass, never, always
        .balign 64
line_c:
        beqz    t3, 1f
        c.addi  a1, 1
1:      beqz    t5, 2f
        c.addi  a1, 1
2:      beqz    t4, 3f
        c.addi  a1, 1
3:      bnez    a0, 4f
        c.addi  a1, 1
4:      beqz    a0, 5f
        c.addi  a2, 1
5:      c.addi  a1, 1

        // every third pass, never, always, at the end of the line
        .balign 64
line_d:
        .rept   20
        c.nop
        .endr
        beqz    t5, 1f
        c.addi  a1, 1
1:      c.bnez  a0, 2f
        c.addi  a1, 1
2:      c.beqz  a0, 3f
        c.addi  a2, 1
3:      addi    s8, s8, -1
        bnez    s8, loop

        // never-taken skips leave a2 at zero
        bnez    a2, fail
        GZ_PASS
fail:
        GZ_FAIL 1
