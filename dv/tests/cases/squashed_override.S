// =============================================================================
// squashed_override.S: P2 override on a wrong-path block
// =============================================================================

// Block X follows branch B. Both are trained with B not taken, and a chain
// of 48 blocks then evicts X from the 32-entry micro-BTB while the BTB keeps
// its taken jump. B is then taken, so X is fetched only on the wrong path
// and its P2 override falls on a squashed block. X then runs on the correct
// path again. Each episode repeats this ten times.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      a1, 0
        li      a2, 0
        li      s8, 10
episode:
        li      s9, 6
train:
        li      t2, 0
        call    branch_b
        addi    s9, s9, -1
        bnez    s9, train

        call    evict_chain
        li      t2, 1
        call    branch_b
        li      t2, 0
        call    branch_b
        addi    s8, s8, -1
        bnez    s8, episode

        li      t0, 70
        bne     a1, t0, fail
        li      t0, 10
        bne     a2, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1

// -----------------------------------------------------------------------------
// B and X
// -----------------------------------------------------------------------------

        .balign 64
        .skip   60
branch_b:
        bnez    t2, b_taken
        .balign 64
block_x:
        c.addi  a1, 1
        c.addi  a3, 3
        j       x_target
        c.addi  a3, 5
x_target:
        ret
b_taken:
        addi    a2, a2, 1
        ret

// -----------------------------------------------------------------------------
// Micro-BTB eviction
// -----------------------------------------------------------------------------

        .balign 64
evict_chain:
        .rept   48
        j       1f
        .balign 64
1:
        .endr
        ret
