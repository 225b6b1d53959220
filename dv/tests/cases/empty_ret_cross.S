// =============================================================================
// empty_ret_cross.S: restarts into returns that cross the line end
// =============================================================================

// No call is made, so every return meets an empty return stack. A branch
// steered by a xorshift is mispredicted about half the time, and both of its
// restart targets open a block whose return is a 32-bit jr in the last
// halfword of its line. The return's second half lies in the next line, and
// its target is in another line.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      s0, 0x2545f491
        li      s8, 300
        li      a1, 0
        j       cross_loop

        // 34 bytes, then 28 of c.nop put the jr at byte 62
        .balign 64
cross_loop:
        slli    t2, s0, 13
        xor     s0, s0, t2
        srli    t2, s0, 7
        xor     s0, s0, t2
        andi    t2, s0, 1
        la      t0, 1f
        beqz    t2, cross_b
        c.addi  a1, 1
        .rept   14
        c.nop
        .endr
        .option push
        .option norvc
        jr      t0
        .option pop
        j       cross_fail

        .balign 64
1:
        addi    s8, s8, -1
        bnez    s8, cross_loop
        j       cross_done

        // 10 bytes, then 52 of c.nop
        .balign 64
cross_b:
        la      t0, 2f
        c.addi  a1, 2
        .rept   26
        c.nop
        .endr
        .option push
        .option norvc
        jr      t0
        .option pop
        j       cross_fail

        .balign 64
2:
        addi    s8, s8, -1
        bnez    s8, cross_loop

cross_done:
        li      t0, 300
        bltu    a1, t0, cross_fail
        GZ_PASS
cross_fail:
        GZ_FAIL 1
