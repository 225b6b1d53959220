// =============================================================================
// weak_ras_repair.S: wrong paths that pop twice and push once
// =============================================================================

// main calls outer, outer calls inner, and inner ends in a branch on a
// pseudo-random bit with a return on either side. When the branch is
// mispredicted, the wrong path returns from inner and outer and then calls
// spin from the return point of outer, which writes the link of spin over
// the entry below the top of the stack. The correct path then returns from
// inner and outer through the repaired stack. spin loops longer than the
// FTQ, so the wrong path stops there.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      s2, 0
        li      s3, 0
        li      s8, 160
        li      s0, 0x2545F491
        j       loop

        .balign 64
loop:
        call    outer
after_outer:
        call    spin
after_spin:
        addi    s8, s8, -1
        bnez    s8, loop

        li      t0, 160
        bne     s2, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1

        .balign 64
outer:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        call    inner
after_inner:
        ld      ra, 8(sp)
        addi    sp, sp, 16
        ret

        // xorshift state in s0, one fresh bit a call
        .balign 64
inner:
        slli    t0, s0, 13
        xor     s0, s0, t0
        srli    t0, s0, 7
        xor     s0, s0, t0
        slli    t0, s0, 17
        xor     s0, s0, t0
        andi    t1, s0, 1
        .globl  gz_weak_branch
gz_weak_branch:
        bnez    t1, inner_one
        addi    s2, s2, 1
        ret
        .balign 32
inner_one:
        addi    s2, s2, 1
        ret

        .balign 64
spin:
        li      t2, 40
spin_loop:
        addi    s3, s3, 1
        addi    t2, t2, -1
        bnez    t2, spin_loop
        ret
