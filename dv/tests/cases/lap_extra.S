// =============================================================================
// lap_extra.S: a cached block whose extra window waits for the L2
// =============================================================================

// The block of gz_extra_block ends in a 4-byte jal at byte 62, which runs
// 12 times so that the BTB learns it with a length of 4. The program then
// writes a c.j with the same target over its first half and runs fence.i,
// which leaves the BTB as it is. Each later block of that line is still
// predicted taken at a crossing jump, so fetch reads the first window of
// the line after it, which nothing else runs, while the micro-op cache
// checks only the line itself, as the c.j does not cross. The testbench
// snoops that line, and a random branch in front of the block sends fetch to
// it on the decode path after each mispredict. The block is then delivered
// from the micro-op cache while its extra window waits for the L2 at the
// head of the fetch queue, and the loop of 30 lines behind it runs from
// the cache until the FTQ head is held for that window.

#include "gz_test.h"

#define PASSES           160
#define CHAIN            30

        .option norelax
        .text
        .globl  main
main:
        li      s2, 0
        li      s3, 0x2545f491
        li      s8, 12
        li      s9, 0
        j       gz_extra_block

// -----------------------------------------------------------------------------
// End of each run of the chain
// -----------------------------------------------------------------------------

gz_extra_resume:
        bnez    s9, second_pass
        addi    s8, s8, -1
        bnez    s8, gz_extra_block_far

        // the c.j over the first half of the jal
        la      t0, gz_extra_template
        lhu     t1, 0(t0)
        la      t0, gz_extra_site
        sh      t1, 0(t0)
        fence.i
        li      s9, 1
        li      s8, PASSES
        j       second_loop

second_pass:
        addi    s8, s8, -1
        beqz    s8, finish

        // xorshift, then a branch either way to the block
second_loop:
        slli    t0, s3, 13
        xor     s3, s3, t0
        srli    t0, s3, 7
        xor     s3, s3, t0
        slli    t0, s3, 17
        xor     s3, s3, t0
        andi    t0, s3, 1
        beqz    t0, gz_extra_block
gz_extra_block_far:
        j       gz_extra_block

finish:
        li      t0, (12 + PASSES) * (CHAIN + 1)
        bne     s2, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1

// -----------------------------------------------------------------------------
// Block with the stale crossing slot
// -----------------------------------------------------------------------------

        .balign 64
gz_extra_block:
        .option push
        .option norvc
        .rept   15
        addi    a1, a1, 1
        .endr
        .option rvc
        c.addi  a2, 1
        .option norvc
gz_extra_site:
        jal     x0, gz_extra_chain
        .option pop

// -----------------------------------------------------------------------------
// Loop behind the block, one block a line
// -----------------------------------------------------------------------------

        .balign 64
gz_extra_chain:
        addi    s2, s2, 1
        .rept   CHAIN
        addi    s2, s2, 1
        addi    a3, a3, 3
        xor     a4, a4, a3
        j       1f
        .balign 64
1:
        .endr
        j       gz_extra_resume

// -----------------------------------------------------------------------------
// Template of the c.j, whose target lies 66 bytes on as the chain lies from
// the site
// -----------------------------------------------------------------------------

        .balign 64
        .skip   62
gz_extra_template:
        .option push
        .option rvc
        c.j     gz_extra_template + 66
        .option pop
