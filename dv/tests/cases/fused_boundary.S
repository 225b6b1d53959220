// =============================================================================
// fused_boundary.S: fused pair across a 32-byte region boundary
// =============================================================================

// A lui at byte 28 and its addi at byte 32 of a line fuse into one micro-op
// that belongs to the first region. The loop first enters at the line start,
// then jumps straight to the addi at the region base, then alternates. A
// second loop does the same with c.lui at byte 30 and c.addi at byte 32, and
// a third one with a 32-bit instruction at byte 30 whose upper half is a
// c.nop. A jump to the base must run the addi (or the c.nop) alone.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      s8, 90
        li      a1, 0
        j       wide_top

        .balign 64
wide_top:
        c.addi  a2, 1
        c.addi  a3, 2
        c.mv    a4, a2
        c.add   a4, a3
        c.xor   a5, a4
        c.addi  a2, -1
        c.mv    s2, a5
        c.addi  s3, 3
        c.add   s3, s2
        c.addi  a3, -2
        c.or    a5, a3
        c.mv    s4, a5
        c.addi  s4, 1
        c.addi  s5, 1
        .option push
        .option norvc
        lui     a0, 0x12345
wide_base:
        addi    a0, a0, 5
        .option pop
        c.add   a1, a0
        c.addi  s6, 1
        addi    s8, s8, -1
        beqz    s8, wide_done
        li      t1, 60
        bgt     s8, t1, wide_top
        li      t1, 30
        bgt     s8, t1, wide_base
        andi    t2, s8, 1
        bnez    t2, wide_base
        j       wide_top
wide_done:

        li      s8, 90
        j       short_top

        .balign 64
short_top:
        c.addi  a2, 1
        c.addi  a3, 2
        c.mv    a4, a2
        c.add   a4, a3
        c.xor   a5, a4
        c.addi  a2, -1
        c.mv    s2, a5
        c.addi  s3, 3
        c.add   s3, s2
        c.addi  a3, -2
        c.or    a5, a3
        c.mv    s4, a5
        c.addi  s4, 1
        c.addi  s5, 1
        c.addi  s7, 1
        c.lui   a0, 0x1f
short_base:
        c.addi  a0, 7
        c.add   a1, a0
        c.addi  s6, 1
        addi    s8, s8, -1
        beqz    s8, short_done
        li      t1, 60
        bgt     s8, t1, short_top
        li      t1, 30
        bgt     s8, t1, short_base
        andi    t2, s8, 1
        bnez    t2, short_base
        j       short_top
short_done:

        // addi a0, sp, 0 has c.nop as its upper half, which a jump to the
        // region base runs alone
        li      s8, 90
        j       split_top

        .balign 64
split_top:
        c.addi  a2, 1
        c.addi  a3, 2
        c.mv    a4, a2
        c.add   a4, a3
        c.xor   a5, a4
        c.addi  a2, -1
        c.mv    s2, a5
        c.addi  s3, 3
        c.add   s3, s2
        c.addi  a3, -2
        c.or    a5, a3
        c.mv    s4, a5
        c.addi  s4, 1
        c.addi  s5, 1
        c.addi  s7, 1
        .option push
        .option norvc
        addi    a0, sp, 0
        .option pop
        .set    split_base, split_top + 32
        c.add   a1, a0
        c.addi  s6, 1
        addi    s8, s8, -1
        beqz    s8, split_done
        li      t1, 60
        bgt     s8, t1, split_top
        li      t1, 30
        bgt     s8, t1, split_base
        andi    t2, s8, 1
        bnez    t2, split_base
        j       split_top
split_done:
        GZ_PASS
