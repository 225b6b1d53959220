// =============================================================================
// cut_lines.S: returns on an empty stack behind straight lines
// =============================================================================

// M-mode makes no call, so every return meets an empty stack and holds
// fetch until it resolves. Each site starts with a line that holds a
// conditional on a xorshift value, falls through a number of straight lines
// and ends in a line with a return through a hand-set ra to the next site.
// The return block is therefore never the first block after a redirect or
// an override, and P2 cuts it. A cut block gets no micro-BTB entry, so the
// cut repeats in every pass. The straight runs of 0 to 20 lines place the
// cut from a few cycles after the site's first block, where the micro-op
// cache rewinds, to the cycles in which its conditional resolves.

#include "gz_test.h"

        .option norelax

        .macro  cut_site straight
        .balign 64
        srli    t0, s4, 7
        xor     s4, s4, t0
        slli    t0, s4, 9
        xor     s4, s4, t0
        andi    t0, s4, 1
        beqz    t0, 2f
        addi    s2, s2, 1
2:
        addi    a1, a1, 1
        .rept   \straight
        j       3f
        .balign 64
3:
        addi    a2, a2, 3
        xor     a3, a3, a2
        addi    a4, a4, 1
        .endr
        .balign 64
        addi    a5, a5, 1
        la      ra, 1f
        ret
        .balign 64
1:
        .endm

        .text
        .globl  main
main:
        li      s2, 0
        li      s4, 0x2545f491
        li      s8, 40
pass_loop:
        la      ra, gz_cut_start
        ret

        .balign 64
gz_cut_start:
        .rept   2
        cut_site 0
        cut_site 1
        cut_site 2
        cut_site 4
        cut_site 8
        cut_site 12
        cut_site 16
        cut_site 20
        .endr
gz_cut_end:
        addi    s8, s8, -1
        bnez    s8, pass_loop

        GZ_PASS
