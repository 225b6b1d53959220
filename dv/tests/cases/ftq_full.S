// =============================================================================
// ftq_full.S: short random branch blocks that fill the FTQ
// =============================================================================

// A chain of 40 blocks, each in its own 16-byte slot, ends every block in a
// conditional branch on a fresh random bit, and both directions lead to the
// next slot, so every block is one FTQ entry and many of them mispredict.
// While the testbench holds commit, only the youngest block resolves, so the
// FTQ refills after each mispredict until it is full, and the next mispredict
// of its youngest entry redirects into a full FTQ. The chain runs 24 times,
// with one 64-bit xorshift value a pass.

#include "gz_test.h"

        .text
        .globl  main
main:
        li      s0, 0x2545f4914f6cdd1d
        li      s2, 24
        li      a0, 0

pass:
        slli    t0, s0, 13
        xor     s0, s0, t0
        srli    t0, s0, 7
        xor     s0, s0, t0
        slli    t0, s0, 17
        xor     s0, s0, t0
        mv      s1, s0
        j       chain

        .balign 16
chain:
        .rept   40
        addi    a0, a0, 1
        andi    a2, s1, 1
        srli    s1, s1, 1
        bnez    a2, 2f
        j       2f
        .balign 16
2:
        .endr

        addi    s2, s2, -1
        bnez    s2, pass

        li      t0, 40 * 24
        beq     a0, t0, 1f
        GZ_FAIL 1
1:      GZ_PASS
