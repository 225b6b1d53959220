// =============================================================================
// lap_hold.S: a long loop of one-block lines, one of them snooped
// =============================================================================

// The loop runs 40 lines, each one block that ends in a jump to the next
// line, so a pass commits 41 blocks. Its lines are snooped by the testbench,
// one every few hundred cycles, at phases that move from pass to pass. A
// snoop that lands after the micro-op cache has delivered a block and before
// its decoded copy reads the line holds that copy behind an L2 miss while
// the cache path commits the blocks that follow.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      s2, 0
        li      s8, 240
        j       gz_lap_start

        .balign 64
gz_lap_start:
        .rept   40
        addi    s2, s2, 1
        addi    a1, a1, 3
        xor     a2, a2, a1
        j       1f
        .balign 64
1:
        .endr
gz_lap_end:
        addi    s8, s8, -1
        bnez    s8, gz_lap_start

        li      t0, 9600
        bne     s2, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1
