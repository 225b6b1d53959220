// =============================================================================
// weak_fused_call.S: fused auipc and jalr pairs in hot loops
// =============================================================================

// Each loop is small enough to run from the micro-op cache, and its blocks
// end at fused pairs: calls through auipc ra and jalr ra, and a jump through
// auipc t1 and jalr t1. Their targets never change, so once the predictors
// know them they must not be mispredicted again. The pairs end blocks in the
// first region, in the second region after a block that began at the line
// start, in a line entered sequentially, and at a line end. The leaf
// functions lie inside their loop's kernel range, so the kernel figures see
// the whole loop. The jump loop is no kernel, because it does not run from
// the micro-op cache in its steady passes.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      s2, 0
        li      s3, 0
        li      s8, 120
        j       gz_khead_calls

        // calls in both regions of one line
        .balign 64
gz_khead_calls:
        .option push
        .option norvc
        addi    s2, s2, 1
        call    leaf_one
        addi    s2, s2, 2
        xor     s4, s2, s3
        add     s5, s4, s2
        or      s6, s5, s3
        sub     s7, s6, s4
        and     a0, s7, s5
        call    leaf_two
        addi    s8, s8, -1
        bnez    s8, gz_khead_calls
        .option pop
        j       calls_done

        .balign 64
leaf_one:
        addi    s3, s3, 1
        ret

        .balign 32
leaf_two:
        addi    s3, s3, 1
        ret
gz_ktail_calls:

        // a call in a line entered sequentially from the loop head
calls_done:
        li      s8, 120
        j       gz_khead_seq

        .balign 64
        .rept   28
        c.nop
        .endr
gz_khead_seq:
        addi    s2, s2, 1
        addi    s4, s4, 3
        .option push
        .option norvc
        xor     s5, s4, s2
        add     s6, s5, s3
        or      a0, s6, s4
        sub     a1, a0, s5
        and     a2, a1, s6
        xor     a3, a2, a0
        add     a4, a3, a1
        or      a5, a4, a2
        sub     a6, a5, a3
        and     a7, a6, a4
        call    leaf_three
        addi    s8, s8, -1
        bnez    s8, gz_khead_seq
        .option pop
        j       seq_done

        .balign 64
leaf_three:
        addi    s3, s3, 1
        ret
gz_ktail_seq:

        // jumps, the second pair ending at the line end
seq_done:
        li      s8, 120
        j       jump_loop

        .balign 64
jump_loop:
        addi    s2, s2, 1
1:      auipc   t1, %pcrel_hi(jump_mid)
        jalr    t1, %pcrel_lo(1b)(t1)
        .balign 64
        .skip   48
jump_mid:
        addi    s3, s3, 1
        add     s4, s4, s3
2:      auipc   t1, %pcrel_hi(jump_end)
        jalr    t1, %pcrel_lo(2b)(t1)
jump_end:
        addi    s8, s8, -1
        bnez    s8, jump_loop

        // s2 gains 3 a call pass and 1 a sequential or jump pass, s3 2 a
        // call pass and 1 a sequential or jump pass
        li      t0, 120 * 5
        bne     s2, t0, fail
        li      t0, 120 * 4
        bne     s3, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1
