// =============================================================================
// ret_cross_restart.S: restarts into returns that cross a line end
// =============================================================================

// No call is ever made, so every return stack stays empty. A branch on a
// pseudo-random bit sits just ahead of a 4-byte return at the last halfword
// of its line, and its taken target is another such return after one
// compressed instruction. Either way the mispredict restarts into a block
// whose return on the empty stack ends in the next line, whose tail only
// that block's successor entry fetches.

#include "gz_test.h"

#define PASSES 120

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
        andi    t2, s0, 1
        la      t0, pass_back
        j       near_site

        .balign 64
        .skip   58
        .option push
        .option norvc
near_site:
        beqz    t2, far_site
        .globl  gz_cross_ret_near
gz_cross_ret_near:
        jalr    x0, 0(t0)
        addi    s5, s5, 1
        addi    s5, s5, 1
        .option pop

        .balign 64
        .skip   60
far_site:
        c.addi  a1, 1
        .option push
        .option norvc
        .globl  gz_cross_ret_far
gz_cross_ret_far:
        jalr    x0, 0(t0)
        addi    s5, s5, 1
        addi    s5, s5, 1
        .option pop

        .balign 64
pass_back:
        addi    s8, s8, -1
        bnez    s8, pass_loop
        bnez    s5, fail
        beqz    a1, fail
        GZ_PASS
fail:
        GZ_FAIL 1
