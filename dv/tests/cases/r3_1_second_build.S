// =============================================================================
// r3_1_second_build.S: loops built again while they run from the cache
// =============================================================================

// Two loops for a back end that commits late. Their first passes all miss
// in the micro-op cache and build the same lines, and the later builds of
// each line commit and are written while the loop already runs from the
// cache. The first loop is 40 32-bit micro-ops from a line start, the
// second 39 mixed micro-ops, nine of them fused pairs, from byte 20.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      s8, 48
        j       gz_khead_wide40
        .balign 64
gz_khead_wide40:
        .option push
        .option norvc
        .rept   19
        add     a1, a1, a2
        xor     a3, a3, a1
        .endr
        addi    s8, s8, -1
        .option pop
        bnez    s8, gz_khead_wide40
gz_ktail_wide40:

        li      s8, 48
        j       gz_khead_mixed
        .balign 64
        .skip   20
gz_khead_mixed:
        .rept   9
        c.add   a1, a2
        addi    a3, a1, 100
        lui     a4, 0x12345
        addi    a4, a4, 0x678
        c.xor   a5, a1
        .endr
        c.addi  a0, 1
        c.addi  s8, -1
        bnez    s8, gz_khead_mixed
gz_ktail_mixed:
        GZ_PASS
