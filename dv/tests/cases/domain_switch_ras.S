// =============================================================================
// domain_switch_ras.S: returns after a gzdomain write at call depth 32
// =============================================================================

// U-mode calls 32 levels deep in one domain, writes gzdomain at the bottom,
// and returns through every level in the new domain. The return stacks are
// empty after the switch, so each of these returns stalls until it resolves
// and never follows an address pushed in the old domain. A loop of plain
// calls after the unwind shows that return prediction works again.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        GZ_ENTER GZ_PRIV_U, user

user:
        li      s2, 0
        li      s8, 3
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

        li      t0, 96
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
nest_bottom:
        GZ_POLICY_WRITE GZ_DOMAIN, s8
nest_unwind:
        ld      ra, 8(sp)
        addi    sp, sp, 16
gz_empty_start:
        ret
gz_empty_end:
        nop

leaf:
        c.addi  a1, 1
        ret
