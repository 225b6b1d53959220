// =============================================================================
// weak_rvc_call.S: returns after compressed calls
// =============================================================================

// Every call in the loop is a c.jalr, which links the address two bytes on.
// The calls sit at both halfword alignments, nest two deep and end blocks
// both at and before a line end, so a link formed as pc + 4 sends each
// return to the wrong place.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      s2, 0
        li      a1, 0
        li      s8, 48
        la      s3, leaf_add
        la      s4, nest_outer
        la      s5, leaf_xor
        j       loop

        .balign 64
loop:
        c.jalr  s3
        c.addi  s2, 1
        c.nop
        c.jalr  s4
        addi    s2, s2, 3
        c.jalr  s5
        c.addi  s2, 1

        // a call in the last halfword of its line
        .balign 64
        .rept   31
        c.nop
        .endr
        c.jalr  s3
        c.addi  s2, 2
        addi    s8, s8, -1
        bnez    s8, loop

        // s2 gains 1 + 3 + 1 + 2 and a1 gains 1 + 3 + 1 + 1 each pass
        li      t0, 48 * 7
        bne     s2, t0, fail
        li      t0, 48 * 6
        bne     a1, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1

        .balign 64
leaf_add:
        c.addi  a1, 1
        c.jr    ra

        .balign 32
        c.nop
        c.nop
        c.nop
leaf_xor:
        c.addi  a1, 1
        ret

        .balign 64
nest_outer:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        c.jalr  s3
        c.addi  a1, 1
        c.jalr  s5
        ld      ra, 8(sp)
        addi    sp, sp, 16
        ret
