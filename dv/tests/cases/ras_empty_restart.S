// =============================================================================
// ras_empty_restart.S: returns on an empty stack after indirect mispredicts
// =============================================================================

// No call is ever made, so every return stack stays empty. An indirect jump
// picks one of 64 return blocks from a 16-bit LFSR, so it is mispredicted in
// most passes and its target block is the first block after the redirect.
// The micro-BTB holds 32 entries and cannot keep all 64 blocks, so P2 often
// finds the return in a block that P0 predicted sequential. Each return sits
// in the middle of its line ahead of instructions that must never be queued.

#include "gz_test.h"

#define RET_BLOCKS       64

        .option norelax
        .text
        .globl  main
main:
        li      s2, 0
        li      s3, 0xace1
        li      s5, 0
        li      s8, 600
        la      s6, gz_ret_blocks
        li      s7, 0xb400
pass_loop:
        // one LFSR step picks the block
        srli    t0, s3, 1
        andi    t1, s3, 1
        neg     t1, t1
        and     t1, t1, s7
        xor     s3, t0, t1
        andi    t0, s3, RET_BLOCKS - 1
        slli    t0, t0, 6
        add     t1, s6, t0
        la      ra, pass_back
        jr      t1
pass_back:
        addi    s8, s8, -1
        bnez    s8, pass_loop

        li      t0, 600
        bne     s2, t0, fail
        bnez    s5, fail
        GZ_PASS
fail:
        GZ_FAIL 1

        // Each block counts its pass, returns, and then holds instructions
        // that only a wrong path reaches.
        .balign 64
gz_ret_blocks:
        .rept   RET_BLOCKS
        addi    s2, s2, 1
        nop
        ret
        addi    s5, s5, 1
        addi    s5, s5, 1
        addi    s5, s5, 1
        addi    s5, s5, 1
        addi    s5, s5, 1
        addi    s5, s5, 1
        addi    s5, s5, 1
        addi    s5, s5, 1
        addi    s5, s5, 1
        addi    s5, s5, 1
        addi    s5, s5, 1
        addi    s5, s5, 1
        addi    s5, s5, 1
        .balign 64
        .endr
gz_ret_blocks_end:
