// =============================================================================
// fusion_pairs.S: every fused pair, its compressed forms and near misses
// =============================================================================

// Each pair kind runs in 32-bit and compressed form. The near misses differ
// in one register, have rd x0, are split by a 64-byte line (so by a block),
// or have their second instruction entered by a jump.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      s0, 0

        // lui and addi
        lui     a0, 0x12345
        addi    a0, a0, 0x678
        c.lui   a1, 0x1f
        c.addi  a1, -1
        lui     a2, 0x1
        c.addi  a2, 8
        lui     a3, 0x2
        addi    a4, a3, 1
        lui     x0, 0x3
        addi    x0, x0, 1

        // slli and srli
        li      a5, -1
        slli    a5, a5, 32
        srli    a5, a5, 32
        li      s1, -1
        c.slli  s1, 48
        c.srli  s1, 48
        slli    a7, a5, 8
        srli    a7, a7, 40
        slli    t0, a5, 8
        srai    t0, t0, 8
        slli    t1, a5, 4
        srli    t2, t1, 4

        // auipc and jalr
1:      auipc   ra, %pcrel_hi(leaf)
        jalr    ra, %pcrel_lo(1b)(ra)
2:      auipc   t3, %pcrel_hi(leaf_t3)
        jalr    t3, %pcrel_lo(2b)(t3)
5:      auipc   ra, 1
        c.jalr  ra
3:      auipc   t4, %pcrel_hi(leaf)
        jalr    ra, %pcrel_lo(3b)(t4)

        // pairs split by a line
        j       6f
        .balign 64
        .skip   60
6:      lui     t5, 0x4
        addi    t5, t5, 4
        j       7f
        .balign 64
        .skip   62
7:      c.slli  s1, 2
        c.srli  s1, 2

        // second instruction entered by a jump
        lui     t6, 0x5
        j       4f
        lui     t6, 0x6
4:      addi    t6, t6, 6

        li      t0, 0x5006
        bne     t6, t0, fail
        li      t0, 0x12345678
        bne     a0, t0, fail
        li      t0, 4
        bne     s0, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1

leaf:
        addi    s0, s0, 1
        ret
leaf_t3:
        addi    s0, s0, 1
        jr      t3

        // reached by the compressed auipc and jalr pair, one page on
        .org    5b + 4096
        addi    s0, s0, 1
        ret
