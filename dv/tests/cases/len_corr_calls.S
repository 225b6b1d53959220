// =============================================================================
// len_corr_calls.S: direct calls that only decode finds
// =============================================================================

// A loop warms up four leaves and their returns. Then 96 jal calls run
// once each, so the BTB knows none of them and decode corrects each block
// at its call, which must push the address after the jal. Half of the
// calls sit at a halfword offset behind a compressed instruction.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      s2, 0
        li      a1, 0
        li      s8, 4
warm:
        jal     ra, leaf_0
        jal     ra, leaf_1
        jal     ra, leaf_2
        jal     ra, leaf_3
        c.addi  s8, -1
        bnez    s8, warm

        .balign 64
        .set    site, 0
        .rept   96
        jal     ra, leaf_0 + 32 * (site % 4)
        .if     site % 2
        c.addi  s2, 1
        .else
        addi    s2, s2, 1
        .endif
        .set    site, site + 1
        .endr

        li      t0, 96
        bne     s2, t0, fail
        li      t0, 96 + 16
        bne     a1, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1

        .balign 64
leaf_0:
        c.addi  a1, 1
        ret
        .balign 32
leaf_1:
        c.addi  a1, 1
        c.jr    ra
        .balign 32
leaf_2:
        c.nop
        c.addi  a1, 1
        ret
        .balign 32
leaf_3:
        c.addi  a1, 1
        c.jr    ra
