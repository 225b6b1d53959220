// =============================================================================
// len_backend_calls.S: calls that only the back end finds
// =============================================================================

// A loop warms up four leaves and their returns. Then 48 call sites of each
// kind run once: c.jalr, jalr and a fused auipc and jalr. The BTB knows
// none of them, so the back end reports each as a mispredict, and the
// return stack must then hold the address after the call, where the leaf
// returns.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      s2, 0
        li      a1, 0
        li      s8, 4
warm:
        call    leaf_0
        call    leaf_1
        call    leaf_2
        call    leaf_3
        c.addi  s8, -1
        bnez    s8, warm

        .balign 64
        .set    site, 0
        .rept   48
        la      t1, leaf_0 + 32 * (site % 4)
        c.jalr  t1
        c.addi  s2, 1
        .set    site, site + 1
        .endr

        .balign 64
        .set    site, 0
        .rept   48
        la      t1, leaf_0 + 32 * (site % 4)
        jalr    ra, 0(t1)
        c.addi  s2, 1
        .set    site, site + 1
        .endr

        .balign 64
        .set    site, 0
        .rept   48
        call    leaf_0 + 32 * (site % 4)
        c.addi  s2, 1
        .set    site, site + 1
        .endr

        li      t0, 3 * 48
        bne     s2, t0, fail
        li      t0, 3 * 48 + 16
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
