// =============================================================================
// len_rvc_calls.S: compressed calls and returns at every halfword
// =============================================================================

// Every call in the loop is a c.jalr, which links the address two bytes on.
// The calls start at both halfword alignments, at the last halfword of a
// line and two deep, and the leaves return through c.jr and ret. A 32-bit
// jalr call in the same loop links four bytes on.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      s2, 0
        li      a1, 0
        li      s8, 40
        la      s3, leaf_rvc
        la      s4, nest
        la      s5, leaf_wide
        j       loop

        .balign 64
loop:
        c.jalr  s3
        c.addi  s2, 1
        c.jalr  s5
        addi    s2, s2, 1
        c.nop
        c.jalr  s3
        c.jalr  s4
        jalr    ra, 0(s5)
        c.addi  s2, 1

        // a call in the last halfword of its line
        .balign 64
        .rept   31
        c.nop
        .endr
        c.jalr  s5
        c.addi  s2, 1

        // a call at byte 30, the end of the first region
        .balign 64
        .rept   15
        c.nop
        .endr
        c.jalr  s3
        c.addi  s8, -1
        bnez    s8, loop

        // s2 gains 4 and a1 gains 8 each pass
        li      t0, 40 * 4
        bne     s2, t0, fail
        li      t0, 40 * 8
        bne     a1, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1

        .balign 64
leaf_rvc:
        c.addi  a1, 1
        c.jr    ra

        .balign 32
        c.nop
leaf_wide:
        c.addi  a1, 1
        ret

        .balign 64
        c.nop
nest:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        c.jalr  s3
        c.jalr  s5
        ld      ra, 8(sp)
        addi    sp, sp, 16
        c.jr    ra
