// =============================================================================
// ftq_full.S: short blocks that fill the FTQ before a mispredict
// =============================================================================

// A chain of 40 blocks, each two instructions ending in a taken jal and each
// in its own 16-byte slot, gives the FTQ more blocks than entries while the
// testbench holds commit. The chain ends in a branch on an LFSR bit, which is
// mispredicted in about half of the 16 passes. Its youngest block is then
// the one that redirects into a full FTQ.

#include "gz_test.h"

        .text
        .globl  main
main:
        li      s1, 0xace1
        li      s2, 16
        li      s3, 0xb400
        li      a0, 0

chain:
        .set    block, 0
        .rept   40
        .balign 16
        addi    a0, a0, 1
        jal     x0, 1f
1:
        .endr

        andi    t0, s1, 1
        srli    s1, s1, 1
        neg     t0, t0
        and     t0, t0, s3
        xor     s1, s1, t0
        addi    s2, s2, -1
        beqz    s2, done
        andi    t1, s1, 1
        bnez    t1, chain
        j       chain

done:
        li      t0, 40 * 16
        beq     a0, t0, 1f
        GZ_FAIL 1
1:      GZ_PASS
