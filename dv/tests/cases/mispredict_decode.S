// =============================================================================
// mispredict_decode.S: mispredicts that restart on the decode path
// =============================================================================

// The loop of mispredict_loop.S, with a fused auipc and jalr at both places
// where a restart lands: the loop head and the fall-through of the back
// branch. The pairs link into t1, which holds nothing live there. Each pass
// flushes the micro-op cache just ahead of the back branch, so the blocks
// where its mispredicts restart are not in the micro-op cache and every such
// restart is served by legacy decode from a line in the L1. The flush is
// written twice, because a line of the pass that commits behind the first
// write can still reach the cache.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      s1, 0xace1
        li      s2, 400
        li      s3, 0xb400
        li      a0, 0

loop:
        auipc   t1, 0
        jalr    t1, 8(t1)
        addi    a0, a0, 1
        andi    t0, s1, 1
        srli    s1, s1, 1
        neg     t0, t0
        and     t0, t0, s3
        xor     s1, s1, t0
        addi    s2, s2, -1
        beqz    s2, done
        GZ_POLICY_WRITEI GZ_FLUSH, 1
        GZ_POLICY_WRITEI GZ_FLUSH, 1
        andi    t1, s1, 1
        bnez    t1, loop
2:      auipc   t1, %pcrel_hi(loop)
        jalr    t1, %pcrel_lo(2b)(t1)

done:
        li      t0, 400
        beq     a0, t0, 1f
        GZ_FAIL 1
1:      GZ_PASS
