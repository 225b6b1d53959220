// =============================================================================
// domain_clear_repair.S: domain switches with branches behind the write
// =============================================================================

// U-mode calls 32 levels deep and writes gzdomain at the bottom. Three
// conditional branches follow the write in its own fetch block and the
// next, so they are predicted before the switch and can resolve between
// the write and its refetch. Every return of the unwind runs after the
// switch, and its link was pushed before it. A loop of plain calls after
// the unwind pushes links of the new domain.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        GZ_ENTER GZ_PRIV_U, user

user:
        li      s2, 0
        li      s3, 0
        li      s8, 6
switch_loop:
        li      a0, 32
        call    nest
        li      s9, 8
leaf_loop:
        call    leaf
        addi    s9, s9, -1
        bnez    s9, leaf_loop
        addi    s8, s8, -1
        bnez    s8, switch_loop

        li      t0, 192
        bne     s2, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1

        .balign 64
nest:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        addi    s2, s2, 1
        addi    a0, a0, -1
        beqz    a0, nest_bottom
        call    nest
        j       nest_unwind

        .balign 64
nest_bottom:
        andi    t1, s8, 3
        GZ_POLICY_WRITE GZ_DOMAIN, t1
        beqz    t1, behind_1
        addi    s3, s3, 1
behind_1:
        andi    t2, s8, 1
        bnez    t2, behind_2
        addi    s3, s3, 2
behind_2:
        bltz    s3, fail
nest_unwind:
        ld      ra, 8(sp)
        addi    sp, sp, 16
gz_empty_start:
        ret
gz_empty_end:
        nop

        .balign 64
leaf:
        c.addi  a1, 1
        ret
