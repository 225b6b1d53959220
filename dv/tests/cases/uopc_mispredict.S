// =============================================================================
// uopc_mispredict.S: unpredictable branch inside a hot loop
// =============================================================================

// A xorshift picks the direction of a branch in the middle of a loop of
// about thirty micro-ops. Both paths stay inside the loop's two lines, so
// after the first passes every restart lands on code that the micro-op cache
// holds.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      s0, 0x2545F4914F6CDD1D
        li      s8, 600
        li      a0, 0
        li      a1, 0
        j       hot_loop

        .balign 64
hot_loop:
        slli    t2, s0, 13
        xor     s0, s0, t2
        srli    t2, s0, 7
        xor     s0, s0, t2
        slli    t2, s0, 17
        xor     s0, s0, t2
        c.addi  a2, 1
        c.mv    a3, a2
        andi    t2, s0, 1
        beqz    t2, hot_even
        c.addi  a0, 1
        c.add   a4, a3
        c.xor   a5, a4
        xor     a6, a5, a4
        j       hot_join
hot_even:
        c.addi  a1, 1
        c.sub   a5, a3
        c.or    a4, a5
        add     a6, a4, a5
hot_join:
        lui     s2, 0x12345
        addi    s2, s2, 0x678
        c.add   s2, a6
        c.addi  a3, -1
        or      s3, s2, a3
        addi    s8, s8, -1
        bnez    s8, hot_loop

        add     t0, a0, a1
        li      t1, 600
        bne     t0, t1, fail
        GZ_PASS
fail:
        GZ_FAIL 1
