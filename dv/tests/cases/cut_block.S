// =============================================================================
// cut_block.S: hot loop cut by mispredicts inside its blocks
// =============================================================================

// A branch steered by a xorshift sits in the middle of a line. Its
// fall-through tail runs to a 32-bit instruction that crosses into the next
// line, and its target is in that next line. Each mispredict of the taken
// direction cuts the block with the tail and the crossing instruction
// squashed, so the micro-op cache must not keep lines built from them. A
// chain of cold lines then branches away before its second region on every
// pass, so that region reaches the micro-op cache only on the wrong path.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      s0, 0x1F83D9AB5BE0CD19
        li      s8, 400
        li      a0, 0
        li      a1, 0
        j       cut_loop

        .balign 64
        .skip   8
cut_loop:
        slli    t2, s0, 13
        xor     s0, s0, t2
        srli    t2, s0, 7
        xor     s0, s0, t2
        slli    t2, s0, 17
        xor     s0, s0, t2
        andi    t2, s0, 3
        beqz    t2, cut_target
        c.addi  a0, 1
        c.mv    a2, a0
        c.add   a3, a2
        c.xor   a4, a3
        c.addi  a5, 1
        c.mv    s2, a5
        c.add   s3, s2
        c.addi  s7, 1
        c.mv    a6, s7
        c.addi  a6, 2
        c.add   s7, a6
        .option push
        .option norvc
        xor     s4, s3, a0
        .option pop
        c.addi  s5, 1
cut_target:
        c.addi  a1, 1
        lui     s6, 0x24680
        addi    s6, s6, 0x135
        c.add   s6, s4
        addi    s8, s8, -1
        bnez    s8, cut_loop

        // cold blocks whose second region runs only on the wrong path
        li      s8, 3
        li      s9, 0
cold_loop:
        call    gz_cold_start
        addi    s8, s8, -1
        bnez    s8, cold_loop

        li      t0, 400
        bne     a1, t0, fail
        li      t0, 192
        bne     s9, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1

// Each copy branches to the next one at byte 28, so its bytes 32 to 63,
// and the instruction crossing into the next line, are fetched only on the
// wrong path. The first pass meets the branch cold and predicts it not taken.
        .balign 64
        .globl  gz_cold_start
gz_cold_start:
        .rept   64
        .balign 64
1:
        c.addi  s9, 1
        c.mv    a2, s9
        c.add   a3, a2
        c.xor   a4, a3
        c.addi  a5, 1
        c.mv    s2, a5
        c.add   s3, s2
        c.addi  s4, 1
        c.mv    s5, s4
        c.add   s6, s5
        c.addi  s7, 1
        c.mv    a6, s7
        c.addi  a6, 2
        c.add   s7, a6
        bnez    s9, 1f
        c.addi  s5, 1
        c.addi  s6, 2
        c.addi  s7, 3
        c.addi  a6, 4
        c.addi  a2, 5
        c.addi  a3, 6
        c.addi  a4, 7
        c.addi  a5, 8
        c.addi  s2, 9
        c.addi  s3, 10
        c.addi  s4, 11
        c.addi  s5, 12
        c.addi  s6, 13
        c.addi  s7, 14
        c.addi  a6, 15
        .option push
        .option norvc
        xor     a2, a3, a4
        .option pop
        .endr
        .balign 64
1:
        ret
