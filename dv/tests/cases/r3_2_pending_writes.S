// =============================================================================
// r3_2_pending_writes.S: cache restarts with committed lines not yet written
// =============================================================================

// Each pass walks twelve lines placed 2 KiB apart, which share one micro-op
// cache set and bank and overflow its eight ways, so they miss and are built
// and written again in every pass. The pass then meets a branch on a random
// bit, whose two targets stay in the cache. Its mispredicts restart from
// the cache while lines of the walk wait to be written.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      s0, 0x2545f491
        li      s8, 200
        j       loop

        .balign 64
loop:
        j       gz_walk_0

        .balign 64
decide:
        slli    t2, s0, 13
        xor     s0, s0, t2
        srli    t2, s0, 7
        xor     s0, s0, t2
        andi    t2, s0, 1
        beqz    t2, path_b
        j       path_a

        .balign 64
        .skip   32
path_a:
        c.addi  a1, 1
        c.addi  a2, 2
        c.addi  s8, -1
        bnez    s8, loop
        j       done

        .balign 64
path_b:
        c.addi  a3, 1
        c.addi  a4, 2
        c.addi  s8, -1
        bnez    s8, loop
        j       done

done:
        GZ_PASS

        .section .text.walk, "ax"
        .balign 4096
        .set    rung, 0
        .rept   12
        .org    2048 * rung
        .if     rung == 0
gz_walk_0:
        .endif
        c.add   a5, a1
        c.xor   a4, a5
        addi    a7, a4, 5
        c.add   a5, a7
        .if     rung == 11
        j       decide
        .else
        j       . + 2048 - 10
        .endif
        .set    rung, rung + 1
        .endr
