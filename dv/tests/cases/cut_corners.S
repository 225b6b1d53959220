// =============================================================================
// cut_corners.S: returns on an empty stack after cached lines, in a loop
// =============================================================================

// M-mode makes no call, so its return stack stays empty. Each of 24 sites
// is three lines: two that end in a jump to the next line, then one that
// ends in a return through a hand-set ra to the next site. The micro-BTB
// holds 32 blocks and the loop has 72, so P0 never knows the returns after
// the first pass and P2 cuts each return block, while the two lines before
// it can come from the micro-op cache. The first line of a site holds a
// conditional on a xorshift value, which is mispredicted about half the
// time, so back-end redirects and path switches fall near the cuts.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      s2, 0
        li      s4, 0x2545f491
        li      s8, 60
pass_loop:
        la      ra, gz_cut_start
        ret

        .balign 64
gz_cut_start:
        .rept   24
        srli    t0, s4, 7
        xor     s4, s4, t0
        slli    t0, s4, 9
        xor     s4, s4, t0
        andi    t0, s4, 1
        beqz    t0, 2f
        addi    s2, s2, 1
2:
        j       3f
        .balign 64
3:
        addi    a1, a1, 1
        xor     a2, a2, a1
        j       4f
        .balign 64
4:
        addi    a3, a3, 1
        la      ra, 1f
        ret
        .balign 64
1:
        .endr
gz_cut_end:
        addi    s8, s8, -1
        bnez    s8, pass_loop

        GZ_PASS
