// =============================================================================
// len_fused6_call.S: a fused auipc and c.jalr call
// =============================================================================

// An auipc ra and a c.jalr ra fuse into one micro-op six bytes long, whose
// link is six bytes past the auipc. The callee sits 4 KiB past the pair.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      s8, 40
        li      a1, 0
        j       loop

        .balign 4096
loop:
        auipc   ra, 1
        c.jalr  ra
        c.addi  s8, -1
        bnez    s8, loop
        li      t0, 40
        bne     a1, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1

        .balign 4096
leaf:
        c.addi  a1, 1
        ret
