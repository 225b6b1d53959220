// =============================================================================
// weak_fused_link.S: returns after calls the BTB does not know
// =============================================================================

// A loop warms up one leaf and its return, and 48 call sites, each a fused
// auipc ra and jalr ra that runs once, then call the same leaf. The back end
// reports each such call as mispredicted, and the return stack must then
// hold the address after the jalr, where the leaf returns.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      s2, 0
        li      s3, 0
        li      s8, 8
warm:
        call    leaf
        addi    s8, s8, -1
        bnez    s8, warm

        .balign 64
        .rept   48
        call    leaf
        addi    s2, s2, 1
        .endr

        li      t0, 48
        bne     s2, t0, fail
        li      t0, 56
        bne     s3, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1

        .balign 64
leaf:
        addi    s3, s3, 1
        ret
