// =============================================================================
// cut_corners.S: returns on an empty stack in 48 lines of a loop
// =============================================================================

// M-mode makes no call, so its return stack stays empty, and each of 48
// lines ends in a return through a hand-set ra to the next line. The
// micro-BTB holds 32 blocks, so P0 never knows these returns after the
// first pass and P2 cuts each block at its return. A conditional on a
// xorshift value comes before each return and is mispredicted about half
// the time, so back-end redirects and path switches of the micro-op cache
// fall near the cuts. With GZ_CUT_PATCH every eighth line holds a word that
// the loop toggles between a jump and two additions before fence.i, so the
// BTB is stale there on every pass and decode corrects the block.

#include "gz_test.h"

#define PATCH_JUMP       0x0040006f
#define PATCH_NOP        0x00000013

        .option norelax
        .text
        .globl  main
main:
        li      s2, 0
        li      s4, 0x2545f491
        li      s8, 60
pass_loop:
#ifdef GZ_CUT_PATCH
        // toggle the first word of every eighth line between jump and nop
        la      t3, gz_cut_start + 3 * 64
        li      t4, 6
        li      t2, PATCH_JUMP ^ PATCH_NOP
patch_loop:
        lw      t1, 0(t3)
        xor     t1, t1, t2
        sw      t1, 0(t3)
        addi    t3, t3, 8 * 64
        addi    t4, t4, -1
        bnez    t4, patch_loop
        fence.i
#endif
        la      ra, gz_cut_start
        ret

        .balign 64
gz_cut_start:
        .set    site, 0
        .rept   48
#ifdef GZ_CUT_PATCH
        .if     (site % 8) == 3
        .word   PATCH_JUMP
        .endif
#endif
        srli    t0, s4, 7
        xor     s4, s4, t0
        slli    t0, s4, 9
        xor     s4, s4, t0
        andi    t0, s4, 1
        beqz    t0, 2f
        addi    s2, s2, 1
2:
        la      ra, 1f
        ret
        .balign 64
1:
        .set    site, site + 1
        .endr
gz_cut_end:
        addi    s8, s8, -1
        bnez    s8, pass_loop

        GZ_PASS
