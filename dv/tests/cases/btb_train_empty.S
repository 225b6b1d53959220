// =============================================================================
// btb_train_empty.S: empty-stack returns among branch-dense blocks
// =============================================================================

// No call is ever made, so every return meets an empty return stack. Each of
// eight sites holds three conditional branches on bits of a xorshift state
// and ends in a return to the next site, few enough for the micro-BTB to keep
// the returns. The branches commit one block after
// another, so BTB training reads run in most cycles while returns on the
// empty stack are predicted. Instructions after each return only run on a
// wrong path.

#include "gz_test.h"

#define PASSES 150
#define SITES  8

        .option norelax
        .text
        .globl  main
main:
        li      s0, 0x2545f491
        li      s8, PASSES
        li      a1, 0
        li      s5, 0
        j       pass_loop

        .balign 64
pass_loop:
        slli    t2, s0, 13
        xor     s0, s0, t2
        srli    t2, s0, 7
        xor     s0, s0, t2
        slli    t2, s0, 17
        xor     s0, s0, t2
        la      t0, gz_train_site
        jr      t0

        .balign 64
gz_train_site:
        .set    site, 0
        .rept   SITES
        andi    t2, s0, 1 << (site % 7)
        beqz    t2, 1f
        c.addi  a1, 1
1:      andi    t2, s0, 2 << (site % 5)
        bnez    t2, 2f
        c.addi  a1, 1
2:      andi    t2, s0, 4 << (site % 3)
        beqz    t2, 3f
        c.addi  a1, 1
3:      la      t0, 4f
        jr      t0
        addi    s5, s5, 1
        addi    s5, s5, 1
        .balign 32
4:
        .set    site, site + 1
        .endr

        addi    s8, s8, -1
        bnez    s8, pass_loop
        bnez    s5, fail
        GZ_PASS
fail:
        GZ_FAIL 1
