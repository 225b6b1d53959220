// =============================================================================
// reuse_chain.S: one-instruction blocks entered after a mispredict
// =============================================================================

// Each pass branches on a pseudo-random bit into a chain of jumps, each one
// block of one micro-op. A mispredict of that branch restarts into such a
// block, and every jump of the chain crosses a line end, so the decode path
// needs two lines a block while the micro-op cache delivers it in one.

#include "gz_test.h"

#define PASSES 160

        .option norelax
        .text
        .globl  main
main:
        li      s8, PASSES
        li      s6, 0x2545f491
        j       gz_reuse_pass

        .balign 64
gz_reuse_pass:
        slli    t1, s6, 13
        xor     s6, s6, t1
        srli    t1, s6, 7
        xor     s6, s6, t1
        slli    t1, s6, 17
        xor     s6, s6, t1
        andi    t0, s6, 1
        .option push
        .option norvc
        bnez    t0, gz_reuse_taken
        j       gz_reuse_0
gz_reuse_taken:
        j       gz_reuse_0
        .option pop

        // 32 jumps, each at the last halfword of a line, the next one
        // two lines on
        .balign 64
        .skip   62
        .globl  gz_reuse_0
gz_reuse_0:
        .option push
        .option norvc
        j       1f
        .rept   31
        .balign 64
        .skip   62
1:      j       1f
        .endr
        .option pop

        .balign 64
gz_reuse_end:
1:
        addi    s8, s8, -1
        bnez    s8, gz_reuse_pass
        GZ_PASS
