// =============================================================================
// lap_fused_corr.S: slowly decoded blocks corrected at the FTQ head
// =============================================================================

// The loop runs 24 lines, each one block of 15 fused c.slli and c.srli
// pairs and a c.j to the next line at byte 60. A block is 16 micro-ops, one
// packet of the micro-op cache, but 31 instructions that the aligner picks
// over 8 cycles. The predictors are flushed every fourth pass, so in the
// pass after it every c.j is an unpredicted jump. Each correction sends
// fetch to the next line on the decode path, where the block hits but is
// left to decode because it needs a correction. The aligner then corrects
// it once every older block has committed, or one block before that.

#include "gz_test.h"

#define PASSES           240
#define LINES            24

        .option norelax
        .text
        .globl  main
main:
        li      s2, 0
        li      s8, PASSES
        j       gz_fused_start

        .balign 64
gz_fused_start:
        .option push
        .option rvc
        .rept   LINES
        .rept   15
        c.slli  a4, 3
        c.srli  a4, 3
        .endr
        c.j     1f
        .balign 64
1:
        .endr
        .option pop
gz_fused_end:
        addi    s2, s2, 1
        andi    t0, s8, 3
        bnez    t0, 2f
        GZ_POLICY_WRITEI GZ_FLUSH, 2
2:
        addi    s8, s8, -1
        bnez    s8, gz_fused_start

        li      t0, PASSES
        bne     s2, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1
