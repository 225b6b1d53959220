// =============================================================================
// r3_4_inner_flip.S: a loop whose inner branch turns after warm-up
// =============================================================================

// The inner branch is taken while s8 is at least 36, for the first 13 of 48
// passes, and skips the middle part of the body. After that it falls
// through, so the blocks of the loop change, and the new blocks must be
// built and the loop must return to the micro-op cache.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      s8, 48
        li      s7, 36
        j       gz_khead_flip
        .balign 64
        .skip   8
gz_khead_flip:
        .rept   8
        c.add   a1, a2
        addi    a3, a1, 7
        .endr
        bge     s8, s7, 1f
        .rept   6
        c.xor   a4, a1
        addi    a5, a4, 3
        .endr
1:
        .rept   8
        c.add   a2, a3
        xori    a1, a2, 5
        .endr
        c.addi  s8, -1
        bnez    s8, gz_khead_flip
gz_ktail_flip:
        GZ_PASS
